// Victim selector
//
// Closed superblocks sit in 32 doubly linked lists by valid count, scaled so that a full superblock lands in the top
// bucket. Count events pass a two-stage lookup; one that crosses a bucket, or closes a superblock, runs a short list
// operation while the event queue holds. Greedy takes the head of the lowest bucket, cost-benefit scores the heads of
// the four lowest buckets by cross-multiplication and takes the best. A second list keeps every listed superblock in
// close order, and its head is what static wear leveling forces; refresh names its own superblock.
module hsw_victim_select
  import hsw_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  cfg_t          cfg_i,
    input  wear_cfg_t     wear_cfg_i,
    input  logic          format_i,
    input  seq_t          seq_cur_i,
    input  logic          cnt_evt_valid_i,
    input  sb_count_evt_t cnt_evt_i,
    output logic          cnt_evt_room_o,
    input  logic          gc_run_i,
    input  logic          gc_urgent_i,
    input  logic          force_valid_i,
    output logic          force_ready_o,
    input  sb_id_t        force_sb_i,
    input  logic          wear_force_i,
    output logic          victim_valid_o,
    input  logic          victim_ready_i,
    output victim_t       victim_o,
    output victim_reason_e victim_reason_o,
    output logic          pick_valid_o,
    output victim_t       pick_o,
    output logic          ordinary_avail_o,
    output stat_inc_t     stat_o
);

  `include "hsw_assert.svh"

  localparam int unsigned NumBuckets = 32;
  localparam int unsigned BucketWidth = $clog2(NumBuckets);
  localparam int unsigned Candidates = 4;
  localparam int unsigned CandWidth = $clog2(Candidates);
  localparam int unsigned EventDepth = 64;
  // The tracker's events reach the queue four cycles after it sequences their record or close, and it sees the
  // room flag a cycle late, so six places are kept free when the flag falls
  localparam int unsigned EventLatency = 4;
  localparam int unsigned EventSlack = EventLatency + 2;
  // Two multiplies of three stages each, then the compare register
  localparam int unsigned ScoreLatency = 7;

  typedef logic [BucketWidth-1:0] bucket_t;

  typedef struct packed {
    logic      in_list;
    bucket_t   bucket;
    sb_count_t count;
  } info_t;

  typedef struct packed {
    stream_e stream;
    seq_t    seq;
  } close_t;

  typedef enum logic [2:0] {
    ListIdle,
    ListRead,
    ListUnlink,
    ListLink
  } list_state_e;

  typedef enum logic [1:0] {
    OpMove,
    OpInsert,
    OpRemove
  } list_op_e;

  typedef enum logic [2:0] {
    PickIdle,
    PickLowChoose,
    PickCandRead,
    PickCandWait,
    PickCompare,
    PickRemove
  } pick_state_e;

  // ---------------------------------------------------------------------------
  // Capacity and bucket shift from the geometry, and the candidate scores
  logic [SbCountWidth-1:0] capacity;
  logic [4:0] bucket_shift;
  logic cand_rd_q;
  logic [CandWidth-1:0] cand_rd_idx_q;
  logic age_lo_valid;
  logic age_hi_valid;
  logic [CandWidth-1:0] best_q;
  logic [CandWidth:0] challenger_q;
  logic [CandWidth-1:0] challenger_idx;
  logic challenger_wins;
  info_t info_rdata;
  close_t close_rdata;

  assign challenger_idx = challenger_q[CandWidth-1:0];

  hsw_victim_score #(
      .Candidates(Candidates)
  ) u_score (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .format_i         (format_i),
      .seq_cur_i        (seq_cur_i),
      .capacity_o       (capacity),
      .shift_o          (bucket_shift),
      .rd_valid_i       (cand_rd_q),
      .rd_idx_i         (cand_rd_idx_q),
      .rd_count_i       (info_rdata.count),
      .rd_close_seq_i   (close_rdata.seq),
      .age_lo_valid_o   (age_lo_valid),
      .age_hi_valid_o   (age_hi_valid),
      .challenger_i     (challenger_idx),
      .best_i           (best_q),
      .challenger_wins_o(challenger_wins)
  );

  function automatic bucket_t bucket_of(sb_count_t count, logic [4:0] shift);
    sb_count_t scaled;
    scaled = count >> shift;
    return (scaled >= sb_count_t'(NumBuckets)) ? bucket_t'(NumBuckets - 1) : bucket_t'(scaled);
  endfunction

  // A full superblock lands in the bucket of the capacity, and everything in that bucket frees less than S/16. GC
  // takes ordinary victims only from the buckets below it, because relocating a full superblock costs an erase and
  // frees nothing.
  logic [NumBuckets-1:0] useful_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_q <= '0;
    end else begin
      for (int b = 0; b < NumBuckets; b++) begin
        useful_q[b] <= bucket_t'(b) < bucket_of(capacity, bucket_shift);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tables
  logic   info_rd_req;
  sb_id_t info_rd_addr;
  logic   info_wr_req;
  sb_id_t info_wr_addr;
  info_t  info_wdata;

  logic   close_rd_req;
  sb_id_t close_rd_addr;
  logic   close_wr_req;
  sb_id_t close_wr_addr;
  close_t close_wdata;

  logic   link_rd_req;
  sb_id_t link_rd_addr;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width($bits(info_t))
  ) u_info_ram (
      .clk_i    (clk_i),
      .rd_req_i (info_rd_req),
      .rd_addr_i(info_rd_addr),
      .rd_data_o(info_rdata),
      .wr_req_i (info_wr_req),
      .wr_addr_i(info_wr_addr),
      .wr_data_i(info_wdata)
  );

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width($bits(close_t))
  ) u_close_ram (
      .clk_i    (clk_i),
      .rd_req_i (close_rd_req),
      .rd_addr_i(close_rd_addr),
      .rd_data_o(close_rdata),
      .wr_req_i (close_wr_req),
      .wr_addr_i(close_wr_addr),
      .wr_data_i(close_wdata)
  );

  // Bucket and close-order lists
  sb_id_t [NumBuckets-1:0] bucket_head;
  logic [NumBuckets-1:0] bucket_nonempty;
  sb_id_t close_head;
  logic close_nonempty;
  bucket_t lowest_bucket;

  always_comb begin
    lowest_bucket = '0;
    for (int b = NumBuckets - 1; b >= 0; b--) begin
      if (bucket_nonempty[b]) lowest_bucket = bucket_t'(b);
    end
  end

  // Lowest count of each bucket, tracked from the events it takes. A bucket's entry is set by the first event after
  // it was cleared and then by every lower count, and it is cleared when its superblock leaves the bucket. Members
  // without an event since then are not seen, so greedy also reads the count of the bucket's head.
  logic [NumBuckets-1:0] min_valid_q;
  sb_id_t [NumBuckets-1:0] min_sb_q;
  sb_count_t [NumBuckets-1:0] min_count_q;
  logic min_offer;
  bucket_t min_offer_bucket;
  sb_id_t min_offer_sb;
  sb_count_t min_offer_count;
  logic min_leave;
  bucket_t min_leave_bucket;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_valid_q <= '0;
    end else if (format_i) begin
      min_valid_q <= '0;
    end else if (min_leave) begin
      min_valid_q[min_leave_bucket] <= 1'b0;
    end else if (min_offer && (!min_valid_q[min_offer_bucket] ||
                               (min_offer_count < min_count_q[min_offer_bucket]))) begin
      min_valid_q[min_offer_bucket] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!min_leave && min_offer && (!min_valid_q[min_offer_bucket] ||
                                    (min_offer_count < min_count_q[min_offer_bucket]))) begin
      min_sb_q[min_offer_bucket]    <= min_offer_sb;
      min_count_q[min_offer_bucket] <= min_offer_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Info table clear after reset, so no stale list membership survives
  logic   init_q;
  sb_id_t init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (format_i) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == sb_id_t'(NumSuperblocks - 1)) init_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Event queue and lookup
  logic ev_pop_valid;
  logic ev_pop;
  sb_count_evt_t ev_head;
  logic [$clog2(EventDepth):0] ev_count;
  logic ev_push_ready;

  hsw_fifo #(
      .Width($bits(sb_count_evt_t)),
      .Depth(EventDepth)
  ) u_event_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (format_i),
      .push_valid_i(cnt_evt_valid_i && !format_i),
      .push_ready_o(ev_push_ready),
      .push_data_i (cnt_evt_i),
      .pop_valid_o (ev_pop_valid),
      .pop_ready_i (ev_pop),
      .pop_data_o  (ev_head),
      .count_o     (ev_count)
  );

  // Room for the tracker. It holds its records and closes while the flag is low, and we count the events that still
  // arrive in a run of low cycles to check the latency above.
  logic room_q;
  logic [$clog2(EventSlack):0] late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
      late_q <= '0;
    end else begin
      room_q <= 32'(ev_count) <= EventDepth - EventSlack;
      if (room_q) late_q <= '0;
      else if (cnt_evt_valid_i) late_q <= late_q + 1'b1;
    end
  end

  assign cnt_evt_room_o = room_q;

  list_state_e list_state_q;
  list_op_e list_op_q;
  sb_id_t list_sb_q;
  bucket_t list_new_q;
  sb_count_t list_count_q;
  close_t list_close_q;

  pick_state_e pick_state_q;
  logic pick_want;
  logic pick_start;
  logic force_take;

  logic dec_valid_q;
  sb_count_evt_t dec_evt_q;
  bucket_t dec_bucket_q;
  logic dec_plain;
  logic dec_move;
  logic dec_insert;
  logic dec_other;

  assign dec_plain = dec_valid_q && info_rdata.in_list && (info_rdata.bucket == dec_bucket_q);
  assign dec_move = dec_valid_q && info_rdata.in_list && (info_rdata.bucket != dec_bucket_q);
  assign dec_insert = dec_valid_q && !info_rdata.in_list && dec_evt_q.closing;
  assign dec_other = dec_valid_q && !info_rdata.in_list && !dec_evt_q.closing;

  assign ev_pop = ev_pop_valid && !init_q && (list_state_q == ListIdle) && (pick_state_q == PickIdle) &&
      !pick_want && !dec_move && !dec_insert;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= ev_pop && !format_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_pop) begin
      dec_evt_q    <= ev_head;
      dec_bucket_q <= bucket_of(ev_head.count, bucket_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // List operations
  logic list_start;
  list_op_e list_start_op;
  sb_id_t list_start_sb;
  logic remove_done;
  logic close_unlink;
  logic close_link;

  assign remove_done = (list_state_q == ListUnlink) && (list_op_q == OpRemove);
  assign close_unlink = remove_done && info_rdata.in_list;
  assign close_link = (list_state_q == ListLink) && (list_op_q == OpInsert);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_state_q <= ListIdle;
    end else if (format_i) begin
      list_state_q <= ListIdle;
    end else begin
      unique case (list_state_q)
        ListIdle: begin
          if (list_start) begin
            list_state_q <= (list_start_op == OpInsert) ? ListLink : ListRead;
          end
        end
        ListRead: list_state_q <= ListUnlink;
        ListUnlink: list_state_q <= (list_op_q == OpMove) ? ListLink : ListIdle;
        ListLink: list_state_q <= ListIdle;
        default:  list_state_q <= ListIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_start) begin
      list_op_q    <= list_start_op;
      list_sb_q    <= list_start_sb;
      list_new_q   <= dec_bucket_q;
      list_count_q <= dec_evt_q.count;
      list_close_q <= '{stream: dec_evt_q.stream, seq: dec_evt_q.seq};
    end
  end

  hsw_victim_lists #(
      .NumBuckets(NumBuckets)
  ) u_lists (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .format_i        (format_i),
      .link_rd_req_i   (link_rd_req),
      .link_rd_addr_i  (link_rd_addr),
      .sb_i            (list_sb_q),
      .unlink_i        (list_state_q == ListUnlink),
      .in_list_i       (info_rdata.in_list),
      .old_bucket_i    (info_rdata.bucket),
      .link_i          (list_state_q == ListLink),
      .new_bucket_i    (list_new_q),
      .close_unlink_i  (close_unlink),
      .close_link_i    (close_link),
      .head_o          (bucket_head),
      .nonempty_o      (bucket_nonempty),
      .close_head_o    (close_head),
      .close_nonempty_o(close_nonempty)
  );

  // ---------------------------------------------------------------------------
  // Victim choice
  logic cost_benefit;
  logic [NumBuckets-1:0] cand_left_q;
  logic [CandWidth:0] cand_count_q;
  sb_id_t [Candidates-1:0] cand_sb_q;
  logic [CandWidth:0] cand_done_q;
  logic [3:0] score_wait_q;
  bucket_t cand_bucket;
  sb_id_t cand_offer;
  sb_id_t pick_sb;
  logic low_two;
  bucket_t low_bucket_q;
  logic low_pick_min;

  // A bucket offers cost-benefit its tracked minimum where it has one, or else its head
  assign cand_offer = min_valid_q[cand_bucket] ? min_sb_q[cand_bucket] : bucket_head[cand_bucket];

  // Greedy compares the lowest bucket's head with its tracked minimum, and takes the head on a tie
  assign low_two = min_valid_q[lowest_bucket] && (min_sb_q[lowest_bucket] != bucket_head[lowest_bucket]);
  assign low_pick_min = min_count_q[low_bucket_q] < info_rdata.count;

  // Forced victims only once force_gap ordinary victims have gone since the last forced one. In urgent mode at least
  // one ordinary victim goes between two forced ones, so a run of full forced victims cannot hold the pool down.
  // Refresh waits for the gap only while an ordinary victim can come, or a drive that only reads would never refresh
  // again after its first forced victim. When both ask in a slot, refresh and wear take turns.
  logic [ForceGapWidth-1:0] normal_since_force_q;
  logic [ForceGapWidth-1:0] gap_needed;
  logic gap_open;
  logic ordinary_avail;
  logic ordinary_ready;
  logic last_refresh_q;
  logic refresh_take;
  logic wear_take;
  victim_reason_e start_reason;
  victim_reason_e pick_reason_q;

  assign cost_benefit = cfg_i.victim_cost_benefit;
  assign gap_needed   = (gc_urgent_i && (wear_cfg_i.force_gap == '0)) ? ForceGapWidth'(1) : wear_cfg_i.force_gap;
  assign gap_open     = normal_since_force_q >= gap_needed;
  assign ordinary_avail = (bucket_nonempty & useful_q) != '0;
  assign ordinary_ready = gc_run_i && ordinary_avail;
  assign wear_take    = wear_force_i && close_nonempty && gap_open && (!force_valid_i || last_refresh_q);
  assign refresh_take = force_valid_i && (gap_open || !ordinary_ready) && !wear_take;
  assign force_take   = refresh_take || wear_take;

  always_comb begin
    if (refresh_take) start_reason = ReasonRefresh;
    else if (wear_take) start_reason = ReasonWear;
    else if (cost_benefit) start_reason = ReasonCostBenefit;
    else start_reason = ReasonGreedy;
  end

  always_comb begin
    cand_bucket = '0;
    for (int b = NumBuckets - 1; b >= 0; b--) begin
      if (cand_left_q[b]) cand_bucket = bucket_t'(b);
    end
  end

  // Output register
  logic out_valid_q;
  logic out_shown_q;
  victim_t out_q;
  logic drained;
  logic handshake;

  assign drained = (ev_count == '0) && !dec_valid_q;
  assign victim_valid_o = out_valid_q && (out_shown_q || drained);
  assign victim_o = out_q;
  assign handshake = victim_valid_o && victim_ready_i;
  assign pick_valid_o = handshake;
  assign pick_o = out_q;

  assign pick_want = victim_ready_i && !out_valid_q && !init_q && !format_i &&
      (ordinary_ready || force_take);
  assign pick_start = pick_want && (pick_state_q == PickIdle) && (list_state_q == ListIdle) && !dec_valid_q;
  assign force_ready_o = pick_start && refresh_take;
  assign ordinary_avail_o = ordinary_avail;
  assign victim_reason_o = pick_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_reason_q        <= ReasonGreedy;
      normal_since_force_q <= '1;
      last_refresh_q       <= 1'b0;
    end else if (format_i) begin
      normal_since_force_q <= '1;
      last_refresh_q       <= 1'b0;
    end else begin
      if (pick_start) pick_reason_q <= start_reason;
      if (handshake && (pick_reason_q == ReasonRefresh)) last_refresh_q <= 1'b1;
      if (handshake && (pick_reason_q == ReasonWear)) last_refresh_q <= 1'b0;
      if (handshake) begin
        if (pick_reason_q == ReasonWear || pick_reason_q == ReasonRefresh) begin
          normal_since_force_q <= '0;
        end else if (normal_since_force_q != '1) begin
          normal_since_force_q <= normal_since_force_q + 1'b1;
        end
      end
    end
  end

  // Pick sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_state_q   <= PickIdle;
      cand_left_q    <= '0;
      cand_count_q   <= '0;
      cand_done_q    <= '0;
      cand_rd_q      <= 1'b0;
      cand_rd_idx_q  <= '0;
      best_q         <= '0;
      challenger_q   <= '0;
      score_wait_q   <= '0;
      low_bucket_q   <= '0;
    end else if (format_i) begin
      pick_state_q <= PickIdle;
      cand_rd_q    <= 1'b0;
    end else begin
      cand_rd_q <= 1'b0;
      if (age_hi_valid) cand_done_q <= cand_done_q + 1'b1;
      unique case (pick_state_q)
        PickIdle: begin
          if (pick_start) begin
            low_bucket_q <= lowest_bucket;
            if (force_take || (!cost_benefit && !low_two)) begin
              pick_state_q <= PickRemove;
            end else if (!cost_benefit) begin
              pick_state_q <= PickLowChoose;
            end else begin
              pick_state_q <= PickCandRead;
              cand_left_q  <= bucket_nonempty & useful_q;
              cand_count_q <= '0;
              cand_done_q  <= '0;
            end
          end
        end
        PickLowChoose: pick_state_q <= PickRemove;
        PickCandRead: begin
          if (cand_left_q == '0 || cand_count_q == (CandWidth + 1)'(Candidates)) begin
            pick_state_q <= PickCandWait;
          end else begin
            cand_sb_q[cand_count_q[CandWidth-1:0]] <= cand_offer;
            cand_left_q[cand_bucket] <= 1'b0;
            cand_rd_q <= 1'b1;
            cand_rd_idx_q <= cand_count_q[CandWidth-1:0];
            cand_count_q <= cand_count_q + 1'b1;
          end
        end
        PickCandWait: begin
          if (cand_done_q == cand_count_q && !cand_rd_q && !age_lo_valid && !age_hi_valid) begin
            best_q       <= '0;
            challenger_q <= (CandWidth + 1)'(1);
            score_wait_q <= '0;
            pick_state_q <= (cand_count_q == (CandWidth + 1)'(1)) ? PickRemove : PickCompare;
          end
        end
        PickCompare: begin
          // Operands are held for the whole multiply, so the compare result is read after the latency
          if (score_wait_q == 4'(ScoreLatency)) begin
            if (challenger_wins) best_q <= challenger_idx;
            challenger_q <= challenger_q + 1'b1;
            score_wait_q <= '0;
            if (challenger_q + 1'b1 == cand_count_q) pick_state_q <= PickRemove;
          end else begin
            score_wait_q <= score_wait_q + 1'b1;
          end
        end
        PickRemove: begin
          if (remove_done) pick_state_q <= PickIdle;
        end
        default: pick_state_q <= PickIdle;
      endcase
    end
  end

  always_comb begin
    if (refresh_take) begin
      pick_sb = force_sb_i;
    end else if (wear_take) begin
      pick_sb = close_head;
    end else if (pick_state_q == PickIdle) begin
      pick_sb = bucket_head[lowest_bucket];
    end else begin
      pick_sb = cand_sb_q[best_q];
    end
  end

  // List operation start
  always_comb begin
    list_start    = 1'b0;
    list_start_op = OpMove;
    list_start_sb = dec_evt_q.sb;
    if (dec_move) begin
      list_start = 1'b1;
    end else if (dec_insert) begin
      list_start    = 1'b1;
      list_start_op = OpInsert;
    end else if (pick_start && (force_take || (!cost_benefit && !low_two))) begin
      list_start    = 1'b1;
      list_start_op = OpRemove;
      list_start_sb = pick_sb;
    end else if (pick_state_q == PickLowChoose) begin
      list_start    = 1'b1;
      list_start_op = OpRemove;
      list_start_sb = low_pick_min ? min_sb_q[low_bucket_q] : bucket_head[low_bucket_q];
    end else if (pick_state_q == PickCandWait && cand_done_q == cand_count_q && !cand_rd_q &&
                 !age_lo_valid && !age_hi_valid && cand_count_q == (CandWidth + 1)'(1)) begin
      list_start    = 1'b1;
      list_start_op = OpRemove;
      list_start_sb = cand_sb_q[0];
    end else if (pick_state_q == PickCompare && score_wait_q == 4'(ScoreLatency) &&
                 challenger_q + 1'b1 == cand_count_q) begin
      list_start    = 1'b1;
      list_start_op = OpRemove;
      list_start_sb = challenger_wins ? cand_sb_q[challenger_idx] : cand_sb_q[best_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Table ports. The four readers never meet, because events pop only while the list operation and the pick are
  // idle, and the pick reads the head's count or gathers candidates while no list operation runs. The read enables
  // and addresses therefore select on state alone and do not wait for the event pop.
  logic list_read;
  logic cand_read;
  logic low_read;

  assign list_read = list_state_q == ListRead;
  assign cand_read = pick_state_q == PickCandRead && cand_left_q != '0 &&
      cand_count_q != (CandWidth + 1)'(Candidates);
  assign low_read = pick_start && !force_take && !cost_benefit && low_two;

  always_comb begin
    info_rd_req   = ev_pop || list_read || cand_read || low_read;
    info_rd_addr  = ev_head.sb;
    close_rd_req  = list_read || cand_read;
    close_rd_addr = list_sb_q;
    link_rd_req   = list_read;
    link_rd_addr  = list_sb_q;
    if (list_read) begin
      info_rd_addr = list_sb_q;
    end else if (cand_read) begin
      info_rd_addr  = cand_offer;
      close_rd_addr = cand_offer;
    end else if (low_read) begin
      info_rd_addr = bucket_head[lowest_bucket];
    end
  end

  // Tracked minimum updates: a count event within its bucket or a link offers a count, and an unlink of the tracked
  // superblock clears its bucket. Events decode only while no list operation runs, so at most one comes per cycle.
  assign min_leave        = (list_state_q == ListUnlink) && info_rdata.in_list &&
      min_valid_q[info_rdata.bucket] && (min_sb_q[info_rdata.bucket] == list_sb_q);
  assign min_leave_bucket = info_rdata.bucket;
  assign min_offer        = dec_plain || (list_state_q == ListLink);
  assign min_offer_bucket = dec_plain ? dec_bucket_q : list_new_q;
  assign min_offer_sb     = dec_plain ? dec_evt_q.sb : list_sb_q;
  assign min_offer_count  = dec_plain ? dec_evt_q.count : list_count_q;

  always_comb begin
    info_wr_req   = 1'b0;
    info_wr_addr  = list_sb_q;
    info_wdata    = '{in_list: 1'b1, bucket: list_new_q, count: list_count_q};
    close_wr_req  = 1'b0;
    close_wr_addr = list_sb_q;
    close_wdata   = list_close_q;
    if (init_q) begin
      info_wr_req  = 1'b1;
      info_wr_addr = init_addr_q;
      info_wdata   = '0;
    end else if (list_state_q == ListLink) begin
      info_wr_req  = 1'b1;
      close_wr_req = (list_op_q == OpInsert);
    end else if (remove_done && info_rdata.in_list) begin
      info_wr_req = 1'b1;
      info_wdata  = '{in_list: 1'b0, bucket: info_rdata.bucket, count: info_rdata.count};
    end else if (dec_plain) begin
      info_wr_req  = 1'b1;
      info_wr_addr = dec_evt_q.sb;
      info_wdata   = '{in_list: 1'b1, bucket: dec_bucket_q, count: dec_evt_q.count};
    end
  end

  // ---------------------------------------------------------------------------
  // Output register. Until it is offered, count changes reach it through the event queue. From the first cycle it
  // is offered they come straight from the event input, because the GC engine sees only events from the handshake
  // on and the queue may still hold the offer cycle's event.
  logic wire_hit;
  logic queue_hit;

  assign wire_hit  = victim_valid_o && cnt_evt_valid_i && (cnt_evt_i.sb == out_q.sb);
  assign queue_hit = out_valid_q && !victim_valid_o && dec_other && (dec_evt_q.sb == out_q.sb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_shown_q <= 1'b0;
    end else if (format_i) begin
      out_valid_q <= 1'b0;
      out_shown_q <= 1'b0;
    end else begin
      if (handshake) begin
        out_valid_q <= 1'b0;
        out_shown_q <= 1'b0;
      end else if (victim_valid_o) begin
        out_shown_q <= 1'b1;
      end
      if (remove_done && info_rdata.in_list) out_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (remove_done && info_rdata.in_list) begin
      out_q.sb     <= list_sb_q;
      out_q.count  <= info_rdata.count;
      out_q.stream <= close_rdata.stream;
      out_q.seq    <= seq_cur_i;
    end else if (wire_hit && !handshake) begin
      out_q.count <= cnt_evt_i.count;
      if (cnt_evt_i.count == '0) out_q.seq <= cnt_evt_i.seq;
    end else if (queue_hit) begin
      out_q.count <= dec_evt_q.count;
      if (dec_evt_q.count == '0) out_q.seq <= dec_evt_q.seq;
    end
  end

  // Statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
    end else begin
      stat_o <= '0;
      stat_o[StatVictims] <= StatIncWidth'(handshake);
      stat_o[StatVictimGreedy] <= StatIncWidth'(handshake && (pick_reason_q == ReasonGreedy));
      stat_o[StatVictimCostBen] <= StatIncWidth'(handshake && (pick_reason_q == ReasonCostBenefit));
      stat_o[StatVictimWear] <= StatIncWidth'(handshake && (pick_reason_q == ReasonWear));
      stat_o[StatVictimRefresh] <= StatIncWidth'(handshake && (pick_reason_q == ReasonRefresh));
    end
  end

  // Only the geometry and the choice of policy are read here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.blocks_per_plane, cfg_i.lba_count, cfg_i.map_base, cfg_i.bitmap_base,
                        cfg_i.bbt_base, cfg_i.gc_buf_base, cfg_i.gc_buf_count, cfg_i.wm_start_on, cfg_i.wm_start_off,
                        cfg_i.wm_urgent_on, cfg_i.wm_urgent_off, cfg_i.wm_reserve, wear_cfg_i.wear_spread,
                        wear_cfg_i.refresh_reads};

  // ---------------------------------------------------------------------------
  // Checks
  `HSW_ASSERT(EventQueueNoOverflow, cnt_evt_valid_i |-> ev_push_ready)
  `HSW_ASSERT(EventsAfterRoomBounded, cnt_evt_valid_i && !room_q |-> 32'(late_q) < EventLatency)
  `HSW_ASSERT(VictimSbStable, victim_valid_o && !victim_ready_i |=> victim_valid_o && $stable
                              ({victim_o.sb, victim_o.stream}))
  `HSW_ASSERT(ListOpOnlyWhenIdle, list_start |-> list_state_q == ListIdle)
  `HSW_ASSERT(TableReadersApart, $onehot0({ev_pop, list_read, cand_read, low_read}))
  `HSW_ASSERT(MinUpdatesApart, !(dec_plain && (list_state_q != ListIdle)))
  `HSW_ASSERT(TrackedMinListed, pick_state_q == PickLowChoose |-> info_rdata.in_list &&
                                (info_rdata.bucket == low_bucket_q))
  `HSW_ASSERT(MoveFindsListed,
              list_state_q == ListUnlink && list_op_q == OpMove |-> info_rdata.in_list)
  `HSW_ASSERT(UnlinkFromNonEmpty,
              list_state_q == ListUnlink && info_rdata.in_list |-> bucket_nonempty[info_rdata.bucket])
  `HSW_ASSERT_KNOWN(VictimValidKnown, victim_valid_o)
  `HSW_ASSERT_KNOWN(EventValidKnown, cnt_evt_valid_i)
  `HSW_ASSERT(CloseListWithBuckets, !init_q && list_state_q == ListIdle |-> close_nonempty == (bucket_nonempty != '0))
  `HSW_ASSERT(ReasonStable, victim_valid_o && !victim_ready_i |=> $stable(victim_reason_o))
  `HSW_ASSERT(OrdinaryPickUseful,
              pick_start && !force_take && !cost_benefit |-> useful_q[lowest_bucket])

endmodule
