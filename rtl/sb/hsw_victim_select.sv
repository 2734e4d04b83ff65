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
    output stat_inc_t     stat_o
);

  `include "hsw_assert.svh"

  localparam int unsigned NumBuckets = 32;
  localparam int unsigned BucketWidth = $clog2(NumBuckets);
  localparam int unsigned Candidates = 4;
  localparam int unsigned CandWidth = $clog2(Candidates);
  localparam int unsigned EventDepth = 64;
  localparam int unsigned AgeWidth = 32;
  localparam int unsigned CapWidth = SbCountWidth;
  localparam int unsigned InnerWidth = 2 * CapWidth;
  localparam int unsigned ScoreWidth = InnerWidth + AgeWidth;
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
    PickCandRead,
    PickCandWait,
    PickCompare,
    PickRemove
  } pick_state_e;

  // ---------------------------------------------------------------------------
  // Capacity and bucket shift from the geometry
  logic [7:0] dies_q;
  logic [18:0] die_pages_q;
  logic [18:0] data_die_pages_q;
  logic [CapWidth-1:0] capacity_q;
  logic [4:0] shift_q;
  logic [CapWidth-1:0] capacity_less_one;
  logic [4:0] capacity_log2;

  always_comb begin
    capacity_less_one = capacity_q - 1'b1;
    capacity_log2 = '0;
    for (int i = 0; i < CapWidth; i++) begin
      if (capacity_less_one[i]) capacity_log2 = 5'(i + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dies_q           <= '0;
      die_pages_q      <= '0;
      data_die_pages_q <= '0;
      capacity_q       <= '0;
      shift_q          <= '0;
    end else begin
      dies_q           <= cfg_i.channels * cfg_i.dies_per_channel;
      die_pages_q      <= 19'(dies_q * cfg_i.pages_per_block);
      data_die_pages_q <= die_pages_q - ((die_pages_q + 19'd255) >> 8);
      capacity_q       <= CapWidth'({data_die_pages_q, 4'b0});
      shift_q          <= (capacity_log2 > 5'd5) ? capacity_log2 - 5'd5 : 5'd0;
    end
  end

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
        useful_q[b] <= bucket_t'(b) < bucket_of(capacity_q, shift_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tables
  logic   info_rd_req;
  sb_id_t info_rd_addr;
  info_t  info_rdata;
  logic   info_wr_req;
  sb_id_t info_wr_addr;
  info_t  info_wdata;

  logic   close_rd_req;
  sb_id_t close_rd_addr;
  close_t close_rdata;
  logic   close_wr_req;
  sb_id_t close_wr_addr;
  close_t close_wdata;

  logic   link_rd_req;
  sb_id_t link_rd_addr;
  sb_id_t next_rdata;
  sb_id_t prev_rdata;
  logic   next_wr_req;
  sb_id_t next_wr_addr;
  sb_id_t next_wdata;
  logic   prev_wr_req;
  sb_id_t prev_wr_addr;
  sb_id_t prev_wdata;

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

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_next_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req),
      .rd_addr_i(link_rd_addr),
      .rd_data_o(next_rdata),
      .wr_req_i (next_wr_req),
      .wr_addr_i(next_wr_addr),
      .wr_data_i(next_wdata)
  );

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_prev_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req),
      .rd_addr_i(link_rd_addr),
      .rd_data_o(prev_rdata),
      .wr_req_i (prev_wr_req),
      .wr_addr_i(prev_wr_addr),
      .wr_data_i(prev_wdata)
  );

  // Close-order list, read beside the bucket links
  sb_id_t close_next_rdata;
  sb_id_t close_prev_rdata;
  logic   close_next_wr_req;
  sb_id_t close_next_wr_addr;
  sb_id_t close_next_wdata;
  logic   close_prev_wr_req;
  sb_id_t close_prev_wr_addr;
  sb_id_t close_prev_wdata;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_close_next_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req),
      .rd_addr_i(link_rd_addr),
      .rd_data_o(close_next_rdata),
      .wr_req_i (close_next_wr_req),
      .wr_addr_i(close_next_wr_addr),
      .wr_data_i(close_next_wdata)
  );

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_close_prev_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req),
      .rd_addr_i(link_rd_addr),
      .rd_data_o(close_prev_rdata),
      .wr_req_i (close_prev_wr_req),
      .wr_addr_i(close_prev_wr_addr),
      .wr_data_i(close_prev_wdata)
  );

  // Bucket heads and tails
  sb_id_t [NumBuckets-1:0] head_q;
  sb_id_t [NumBuckets-1:0] tail_q;
  logic [NumBuckets-1:0] nonempty_q;
  bucket_t lowest_bucket;

  always_comb begin
    lowest_bucket = '0;
    for (int b = NumBuckets - 1; b >= 0; b--) begin
      if (nonempty_q[b]) lowest_bucket = bucket_t'(b);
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
      dec_bucket_q <= bucket_of(ev_head.count, shift_q);
    end
  end

  // ---------------------------------------------------------------------------
  // List operations
  logic list_start;
  list_op_e list_start_op;
  sb_id_t list_start_sb;
  logic remove_done;
  logic unlink_head;
  logic unlink_tail;

  assign unlink_head = head_q[info_rdata.bucket] == list_sb_q;
  assign unlink_tail = tail_q[info_rdata.bucket] == list_sb_q;
  assign remove_done = (list_state_q == ListUnlink) && (list_op_q == OpRemove);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_state_q <= ListIdle;
      head_q       <= '0;
      tail_q       <= '0;
      nonempty_q   <= '0;
    end else if (format_i) begin
      list_state_q <= ListIdle;
      nonempty_q   <= '0;
    end else begin
      unique case (list_state_q)
        ListIdle: begin
          if (list_start) begin
            list_state_q <= (list_start_op == OpInsert) ? ListLink : ListRead;
          end
        end
        ListRead: list_state_q <= ListUnlink;
        ListUnlink: begin
          // A removal of something not listed (a forced pick) changes nothing
          if (info_rdata.in_list) begin
            if (unlink_head && unlink_tail) begin
              nonempty_q[info_rdata.bucket] <= 1'b0;
            end else if (unlink_head) begin
              head_q[info_rdata.bucket] <= next_rdata;
            end else if (unlink_tail) begin
              tail_q[info_rdata.bucket] <= prev_rdata;
            end
          end
          list_state_q <= (list_op_q == OpMove) ? ListLink : ListIdle;
        end
        ListLink: begin
          if (!nonempty_q[list_new_q]) begin
            head_q[list_new_q]     <= list_sb_q;
            nonempty_q[list_new_q] <= 1'b1;
          end
          tail_q[list_new_q] <= list_sb_q;
          list_state_q <= ListIdle;
        end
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

  // Pointer writes
  always_comb begin
    next_wr_req  = 1'b0;
    next_wr_addr = prev_rdata;
    next_wdata   = next_rdata;
    prev_wr_req  = 1'b0;
    prev_wr_addr = next_rdata;
    prev_wdata   = prev_rdata;
    if (list_state_q == ListUnlink && info_rdata.in_list && !unlink_head && !unlink_tail) begin
      next_wr_req = 1'b1;
      prev_wr_req = 1'b1;
    end else if (list_state_q == ListLink && nonempty_q[list_new_q]) begin
      next_wr_req  = 1'b1;
      next_wr_addr = tail_q[list_new_q];
      next_wdata   = list_sb_q;
      prev_wr_req  = 1'b1;
      prev_wr_addr = list_sb_q;
      prev_wdata   = tail_q[list_new_q];
    end
  end

  // Close-order list
  sb_id_t close_head_q;
  sb_id_t close_tail_q;
  logic close_nonempty_q;
  logic close_unlink;
  logic close_link;
  logic close_unlink_head;
  logic close_unlink_tail;

  assign close_unlink = remove_done && info_rdata.in_list;
  assign close_link = (list_state_q == ListLink) && (list_op_q == OpInsert);
  assign close_unlink_head = close_head_q == list_sb_q;
  assign close_unlink_tail = close_tail_q == list_sb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_head_q     <= '0;
      close_tail_q     <= '0;
      close_nonempty_q <= 1'b0;
    end else if (format_i) begin
      close_nonempty_q <= 1'b0;
    end else begin
      if (close_unlink) begin
        if (close_unlink_head && close_unlink_tail) begin
          close_nonempty_q <= 1'b0;
        end else if (close_unlink_head) begin
          close_head_q <= close_next_rdata;
        end else if (close_unlink_tail) begin
          close_tail_q <= close_prev_rdata;
        end
      end
      if (close_link) begin
        if (!close_nonempty_q) begin
          close_head_q     <= list_sb_q;
          close_nonempty_q <= 1'b1;
        end
        close_tail_q <= list_sb_q;
      end
    end
  end

  always_comb begin
    close_next_wr_req  = 1'b0;
    close_next_wr_addr = close_prev_rdata;
    close_next_wdata   = close_next_rdata;
    close_prev_wr_req  = 1'b0;
    close_prev_wr_addr = close_next_rdata;
    close_prev_wdata   = close_prev_rdata;
    if (close_unlink && !close_unlink_head && !close_unlink_tail) begin
      close_next_wr_req = 1'b1;
      close_prev_wr_req = 1'b1;
    end else if (close_link && close_nonempty_q) begin
      close_next_wr_req  = 1'b1;
      close_next_wr_addr = close_tail_q;
      close_next_wdata   = list_sb_q;
      close_prev_wr_req  = 1'b1;
      close_prev_wr_addr = list_sb_q;
      close_prev_wdata   = close_tail_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim choice
  logic cost_benefit;
  logic [NumBuckets-1:0] cand_left_q;
  logic [CandWidth:0] cand_count_q;
  sb_id_t [Candidates-1:0] cand_sb_q;
  sb_count_t [Candidates-1:0] cand_valid_count_q;
  logic [Candidates-1:0][AgeWidth-1:0] cand_age_q;
  logic [CandWidth:0] cand_done_q;
  logic cand_rd_q;
  logic [CandWidth-1:0] cand_rd_idx_q;
  logic age_lo_valid_q;
  logic [CandWidth-1:0] age_idx_q;
  logic [AgeWidth-1:0] age_lo_q;
  logic age_borrow_q;
  logic age_hi_valid_q;
  logic [CandWidth-1:0] age_hi_idx_q;
  logic [SeqWidth-AgeWidth:0] age_hi_q;
  logic [AgeWidth-1:0] age_lo_hold_q;
  logic [SeqWidth-AgeWidth-1:0] age_hi_cur_q;
  logic [SeqWidth-AgeWidth-1:0] age_hi_close_q;
  logic [CandWidth-1:0] best_q;
  logic [CandWidth:0] challenger_q;
  logic [3:0] score_wait_q;
  bucket_t cand_bucket;
  sb_id_t pick_sb;

  // Forced victims: refresh ahead of wear, never in urgent mode, and only once force_gap ordinary victims have
  // gone since the last forced one
  logic [ForceGapWidth-1:0] normal_since_force_q;
  logic gap_open;
  logic refresh_take;
  logic wear_take;
  victim_reason_e start_reason;
  victim_reason_e pick_reason_q;

  assign cost_benefit = cfg_i.victim_cost_benefit;
  assign gap_open     = normal_since_force_q >= wear_cfg_i.force_gap;
  assign refresh_take = force_valid_i && !gc_urgent_i && gap_open;
  assign wear_take    = wear_force_i && close_nonempty_q && !gc_urgent_i && gap_open && !force_valid_i;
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
      ((gc_run_i && ((nonempty_q & useful_q) != '0)) || force_take);
  assign pick_start = pick_want && (pick_state_q == PickIdle) && (list_state_q == ListIdle) && !dec_valid_q;
  assign force_ready_o = pick_start && refresh_take;
  assign victim_reason_o = pick_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_reason_q        <= ReasonGreedy;
      normal_since_force_q <= '1;
    end else if (format_i) begin
      normal_since_force_q <= '1;
    end else begin
      if (pick_start) pick_reason_q <= start_reason;
      if (handshake) begin
        if (pick_reason_q == ReasonWear || pick_reason_q == ReasonRefresh) begin
          normal_since_force_q <= '0;
        end else if (normal_since_force_q != '1) begin
          normal_since_force_q <= normal_since_force_q + 1'b1;
        end
      end
    end
  end

  // Scores of the challenger and of the best so far
  logic [CapWidth-1:0] room_challenger;
  logic [CapWidth-1:0] room_best;
  logic [InnerWidth-1:0] inner_challenger;
  logic [InnerWidth-1:0] inner_best;
  logic [ScoreWidth-1:0] score_challenger;
  logic [ScoreWidth-1:0] score_best;
  logic [AgeWidth-1:0] age_challenger_d1;
  logic [AgeWidth-1:0] age_challenger_d2;
  logic [AgeWidth-1:0] age_challenger_d3;
  logic [AgeWidth-1:0] age_best_d1;
  logic [AgeWidth-1:0] age_best_d2;
  logic [AgeWidth-1:0] age_best_d3;
  logic [CandWidth-1:0] challenger_idx;
  sb_count_t count_challenger;
  sb_count_t count_best;
  logic challenger_wins;

  assign challenger_idx = challenger_q[CandWidth-1:0];
  assign count_challenger = cand_valid_count_q[challenger_idx];
  assign count_best = cand_valid_count_q[best_q];

  // An over-full count gives no room and scores zero
  assign room_challenger = (count_challenger >= capacity_q) ? '0 : capacity_q - count_challenger;
  assign room_best = (count_best >= capacity_q) ? '0 : capacity_q - count_best;

  // The challenger wins when (S-c_j) x age_j x c_b > (S-c_b) x age_b x c_j; an empty superblock beats any other
  hsw_victim_mul #(
      .AWidth(CapWidth),
      .BWidth(CapWidth)
  ) u_mul_inner_challenger (
      .clk_i (clk_i),
      .a_i   (room_challenger),
      .b_i   (count_best),
      .prod_o(inner_challenger)
  );

  hsw_victim_mul #(
      .AWidth(CapWidth),
      .BWidth(CapWidth)
  ) u_mul_inner_best (
      .clk_i (clk_i),
      .a_i   (room_best),
      .b_i   (count_challenger),
      .prod_o(inner_best)
  );

  always_ff @(posedge clk_i) begin
    age_challenger_d1 <= cand_age_q[challenger_idx];
    age_challenger_d2 <= age_challenger_d1;
    age_challenger_d3 <= age_challenger_d2;
    age_best_d1       <= cand_age_q[best_q];
    age_best_d2       <= age_best_d1;
    age_best_d3       <= age_best_d2;
  end

  hsw_victim_mul #(
      .AWidth(InnerWidth),
      .BWidth(AgeWidth)
  ) u_mul_score_challenger (
      .clk_i (clk_i),
      .a_i   (inner_challenger),
      .b_i   (age_challenger_d3),
      .prod_o(score_challenger)
  );

  hsw_victim_mul #(
      .AWidth(InnerWidth),
      .BWidth(AgeWidth)
  ) u_mul_score_best (
      .clk_i (clk_i),
      .a_i   (inner_best),
      .b_i   (age_best_d3),
      .prod_o(score_best)
  );

  logic score_greater_q;

  always_ff @(posedge clk_i) begin
    score_greater_q <= score_challenger > score_best;
  end

  assign challenger_wins = (count_challenger == '0) ? (count_best != '0) :
      ((count_best != '0) && score_greater_q);

  // Pick sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_state_q   <= PickIdle;
      cand_left_q    <= '0;
      cand_count_q   <= '0;
      cand_done_q    <= '0;
      cand_rd_q      <= 1'b0;
      cand_rd_idx_q  <= '0;
      age_lo_valid_q <= 1'b0;
      age_idx_q      <= '0;
      best_q         <= '0;
      challenger_q   <= '0;
      score_wait_q   <= '0;
    end else if (format_i) begin
      pick_state_q <= PickIdle;
      cand_rd_q    <= 1'b0;
    end else begin
      cand_rd_q      <= 1'b0;
      age_lo_valid_q <= cand_rd_q;
      age_idx_q      <= cand_rd_idx_q;
      if (age_hi_valid_q) cand_done_q <= cand_done_q + 1'b1;
      unique case (pick_state_q)
        PickIdle: begin
          if (pick_start) begin
            if (force_take || !cost_benefit) begin
              pick_state_q <= PickRemove;
            end else begin
              pick_state_q <= PickCandRead;
              cand_left_q  <= nonempty_q & useful_q;
              cand_count_q <= '0;
              cand_done_q  <= '0;
            end
          end
        end
        PickCandRead: begin
          if (cand_left_q == '0 || cand_count_q == (CandWidth + 1)'(Candidates)) begin
            pick_state_q <= PickCandWait;
          end else begin
            cand_sb_q[cand_count_q[CandWidth-1:0]] <= head_q[cand_bucket];
            cand_left_q[cand_bucket] <= 1'b0;
            cand_rd_q <= 1'b1;
            cand_rd_idx_q <= cand_count_q[CandWidth-1:0];
            cand_count_q <= cand_count_q + 1'b1;
          end
        end
        PickCandWait: begin
          if (cand_done_q == cand_count_q && !cand_rd_q && !age_lo_valid_q && !age_hi_valid_q) begin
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

  // Candidate ages, saturated to 32 bits, over three stages

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_hi_valid_q <= 1'b0;
    end else begin
      age_hi_valid_q <= age_lo_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_rd_q) begin
      cand_valid_count_q[cand_rd_idx_q] <= info_rdata.count;
      {age_borrow_q, age_lo_q} <= {1'b0, seq_cur_i[AgeWidth-1:0]} - {1'b0, close_rdata.seq[AgeWidth-1:0]};
      age_hi_cur_q <= seq_cur_i[SeqWidth-1:AgeWidth];
      age_hi_close_q <= close_rdata.seq[SeqWidth-1:AgeWidth];
    end
    if (age_lo_valid_q) begin
      age_hi_idx_q <= age_idx_q;
      age_hi_q      <= {1'b0, age_hi_cur_q} - {1'b0, age_hi_close_q} - (SeqWidth - AgeWidth + 1)'(age_borrow_q);
      age_lo_hold_q <= age_lo_q;
    end
    if (age_hi_valid_q) begin
      if (age_hi_q == '0) begin
        cand_age_q[age_hi_idx_q] <= age_lo_hold_q;
      end else if (age_hi_q[SeqWidth-AgeWidth]) begin
        cand_age_q[age_hi_idx_q] <= '0;
      end else begin
        cand_age_q[age_hi_idx_q] <= '1;
      end
    end
  end

  always_comb begin
    if (refresh_take) begin
      pick_sb = force_sb_i;
    end else if (wear_take) begin
      pick_sb = close_head_q;
    end else if (pick_state_q == PickIdle) begin
      pick_sb = head_q[lowest_bucket];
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
    end else if (pick_start && (force_take || !cost_benefit)) begin
      list_start    = 1'b1;
      list_start_op = OpRemove;
      list_start_sb = pick_sb;
    end else if (pick_state_q == PickCandWait && cand_done_q == cand_count_q && !cand_rd_q &&
                 !age_lo_valid_q && !age_hi_valid_q && cand_count_q == (CandWidth + 1)'(1)) begin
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
  // Table ports
  always_comb begin
    info_rd_req   = 1'b0;
    info_rd_addr  = ev_head.sb;
    close_rd_req  = 1'b0;
    close_rd_addr = ev_head.sb;
    link_rd_req   = 1'b0;
    link_rd_addr  = list_sb_q;
    if (ev_pop) begin
      info_rd_req = 1'b1;
    end else if (list_state_q == ListRead) begin
      info_rd_req   = 1'b1;
      info_rd_addr  = list_sb_q;
      close_rd_req  = 1'b1;
      close_rd_addr = list_sb_q;
      link_rd_req   = 1'b1;
    end else if (pick_state_q == PickCandRead && cand_left_q != '0 &&
                 cand_count_q != (CandWidth + 1)'(Candidates)) begin
      info_rd_req   = 1'b1;
      info_rd_addr  = head_q[cand_bucket];
      close_rd_req  = 1'b1;
      close_rd_addr = head_q[cand_bucket];
    end
  end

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
  `HSW_ASSERT(VictimSbStable, victim_valid_o && !victim_ready_i |=> victim_valid_o && $stable
                              ({victim_o.sb, victim_o.stream}))
  `HSW_ASSERT(ListOpOnlyWhenIdle, list_start |-> list_state_q == ListIdle)
  `HSW_ASSERT(MoveFindsListed,
              list_state_q == ListUnlink && list_op_q == OpMove |-> info_rdata.in_list)
  `HSW_ASSERT(UnlinkFromNonEmpty,
              list_state_q == ListUnlink && info_rdata.in_list |-> nonempty_q[info_rdata.bucket])
  `HSW_ASSERT_KNOWN(VictimValidKnown, victim_valid_o)
  `HSW_ASSERT_KNOWN(EventValidKnown, cnt_evt_valid_i)
  `HSW_ASSERT(CloseListWithBuckets, !init_q && list_state_q == ListIdle |-> close_nonempty_q == (nonempty_q != '0))
  `HSW_ASSERT(ReasonStable, victim_valid_o && !victim_ready_i |=> $stable(victim_reason_o))
  `HSW_ASSERT(OrdinaryPickUseful,
              pick_start && !force_take && !cost_benefit |-> useful_q[lowest_bucket])

endmodule
