// Map update engine
//
// Takes map ops from intake, GC and its own trim walker, reserves a slot and a commit-record place for every op
// that may change the map, and hands them to the map cache in one arrival order. In the cache's write stage it
// binds the sequence number and the stream's next slot, emits the commit record and answers the issuer. A trim
// takes its sequence number only once every earlier map change has committed, then walks its range as UNMAPs.
// Trims and uncorrectable marks are also reported to the journal, and rebuild and checkpoints get unconditional
// SETs and a clean of the cache.
module hsw_map_update
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic format_i,

    // Intake
    input  logic     host_req_valid_i,
    output logic     host_req_ready_o,
    input  map_req_t host_req_i,
    output logic     host_rsp_valid_o,
    output map_rsp_t host_rsp_o,

    // GC
    input  logic     gc_req_valid_i,
    output logic     gc_req_ready_o,
    input  map_req_t gc_req_i,
    output logic     gc_rsp_valid_o,
    output map_rsp_t gc_rsp_o,

    // Trims
    input  logic                           trim_req_valid_i,
    output logic                           trim_req_ready_o,
    input  trim_req_t                      trim_req_i,
    output logic                           trim_done_valid_o,
    output logic         [ CmdIdWidth-1:0] trim_done_cmd_o,
    output trim_window_t [TrimWindows-1:0] trim_win_o,

    // Slots
    input  logic [NumStreams-1:0][SlotCountWidth-1:0] slot_count_i,
    input  ppa_t [NumStreams-1:0]                     slot_ppa_i,
    output logic [NumStreams-1:0]                     slot_pop_o,
    input  logic [NumStreams-1:0]                     slot_hold_i,
    output logic [NumStreams-1:0]                     slot_busy_o,

    // Commit records
    output logic        commit_valid_o,
    output commit_rec_t commit_o,
    input  logic        rec_credit_i,
    output seq_t        seq_cur_o,

    // Journal
    output logic      trim_rec_valid_o,
    output trim_rec_t trim_rec_o,
    output logic      unc_rec_valid_o,
    output unc_rec_t  unc_rec_o,
    input  logic      jrnl_room_i,

    // Rebuild
    input  logic         set_req_valid_i,
    output logic         set_req_ready_o,
    input  map_set_req_t set_req_i,
    output logic         set_done_o,
    output logic         set_idle_o,
    input  logic         seq_load_valid_i,
    input  seq_t         seq_load_i,

    // Checkpoints
    input  logic           clean_req_valid_i,
    output logic           clean_req_ready_o,
    input  map_clean_req_t clean_req_i,
    output logic           clean_done_o,
    output logic           trim_oldest_valid_o,
    output seq_t           trim_oldest_seq_o,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i,
    input  axi_b_t    dram_b_i,

    output stat_inc_t stat_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Requesters = 4;
  localparam int unsigned ReqHost = 0;
  localparam int unsigned ReqGc = 1;
  localparam int unsigned ReqTrim = 2;
  localparam int unsigned ReqSet = 3;
  localparam int unsigned CreditWidth = $clog2(RecQueueDepth) + 1;
  localparam int unsigned ReserveWidth = SlotCountWidth + 1;
  localparam int unsigned WindowCountWidth = CreditWidth;
  localparam int unsigned SetCountWidth = 8;
  // Uncorrectable CAS ops in flight, each of which may need a journal place
  localparam int unsigned UncInflightMax = 2;
  localparam int unsigned UncCountWidth = 2;

  // ---------------------------------------------------------------------------
  // Declarations

  logic [CreditWidth-1:0] credit_q;
  logic [ReserveWidth-1:0] reserved_q[NumStreams];
  logic [NumStreams-1:0] pop_d1_q;
  logic [NumStreams-1:0] pop_d2_q;
  logic [CreditWidth-1:0] inflight_q;
  seq_t seq_next;
  logic [1:0] rr_q;

  logic [TrimWindows-1:0] win_active_q;
  logic [TrimWindows-1:0] win_started_q;
  logic [TrimWindows-1:0] win_issued_q;
  lba_t win_cursor_q[TrimWindows];
  lba_t win_last_q[TrimWindows];
  logic [CmdIdWidth-1:0] win_cmd_q[TrimWindows];
  seq_t win_seq_q[TrimWindows];
  logic [WindowCountWidth-1:0] win_outstanding_q[TrimWindows];
  logic [TrimWinIdxWidth-1:0] win_rank_q[TrimWindows];
  logic [UncCountWidth-1:0] unc_inflight_q;
  logic [SetCountWidth-1:0] set_inflight_q;
  logic trim_done_q;
  logic [CmdIdWidth-1:0] trim_done_cmd_q;

  logic cache_valid;
  logic cache_ready;
  map_cache_op_t cache_op;
  logic done_valid;
  map_cache_op_t done_op;
  logic done_landed;
  ppa_t done_old;
  ppa_t done_new;
  logic stat_hit;
  logic stat_miss;

  // ---------------------------------------------------------------------------
  // Trim windows

  logic [TrimWindows-1:0] win_walking;
  logic [TrimWindows-1:0] win_pending;
  logic [TrimWindows-1:0] win_finished;
  logic win_free;
  logic [TrimWinIdxWidth-1:0] win_free_idx;
  logic walk_valid;
  logic [TrimWinIdxWidth-1:0] walk_idx;
  logic finish_valid;
  logic [TrimWinIdxWidth-1:0] finish_idx;
  logic pending_valid;
  logic [TrimWinIdxWidth-1:0] pending_idx;
  logic trim_accept;
  logic trim_start;
  logic [TrimWindows-1:0] win_running;
  logic [TrimWinIdxWidth-1:0] running_count;

  for (genvar i = 0; i < TrimWindows; i++) begin : g_window_state
    assign win_pending[i] = win_active_q[i] && !win_started_q[i];
    assign win_walking[i] = win_active_q[i] && win_started_q[i] && !win_issued_q[i];
    assign win_finished[i] = win_active_q[i] && win_started_q[i] && win_issued_q[i] &&
                             win_outstanding_q[i] == '0;
    assign trim_win_o[i].active = win_active_q[i] && !win_issued_q[i];
    assign trim_win_o[i].cursor = win_cursor_q[i];
    assign trim_win_o[i].last = win_last_q[i];
    assign win_running[i] = win_active_q[i] && win_started_q[i];
  end

  // At most three windows run when a fourth starts
  always_comb begin
    running_count = '0;
    for (int i = 0; i < TrimWindows; i++) running_count += TrimWinIdxWidth'(win_running[i]);
  end

  always_comb begin
    win_free      = 1'b0;
    win_free_idx  = '0;
    walk_valid    = 1'b0;
    walk_idx      = '0;
    finish_valid  = 1'b0;
    finish_idx    = '0;
    pending_valid = 1'b0;
    pending_idx   = '0;
    for (int i = TrimWindows - 1; i >= 0; i--) begin
      if (!win_active_q[i]) begin
        win_free = 1'b1;
        win_free_idx = TrimWinIdxWidth'(i);
      end
      if (win_walking[i]) begin
        walk_valid = 1'b1;
        walk_idx   = TrimWinIdxWidth'(i);
      end
      if (win_finished[i]) begin
        finish_valid = 1'b1;
        finish_idx   = TrimWinIdxWidth'(i);
      end
      if (win_pending[i]) begin
        pending_valid = 1'b1;
        pending_idx   = TrimWinIdxWidth'(i);
      end
    end
  end

  // One trim waits for its start at a time, so trims take their sequence numbers in arrival order
  assign trim_req_ready_o = win_free && !pending_valid;
  assign trim_accept = trim_req_valid_i && trim_req_ready_o;
  assign trim_start = pending_valid && inflight_q == '0 && jrnl_room_i;

  // A CAS inside the unwalked part of a running trim is discarded, because it would take a sequence above the
  // trim's. A trim that waits for its start does not discard, and its walk later unmaps the unit that landed.
  logic gc_in_window;
  always_comb begin
    gc_in_window = 1'b0;
    for (int i = 0; i < TrimWindows; i++) begin
      if (win_walking[i] && gc_req_i.lba >= win_cursor_q[i] && gc_req_i.lba <= win_last_q[i]) begin
        gc_in_window = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reservations and arbitration

  logic credit_ok;
  logic barrier;
  logic gc_barrier;
  logic [NumStreams-1:0] slot_ok;
  logic [Requesters-1:0] eligible;
  logic [Requesters-1:0] grant;
  logic host_changes;
  logic gc_changes;
  logic gc_uses_slot;
  logic gc_unc_ok;

  assign credit_ok = credit_q != '0;
  assign barrier   = pending_valid;

  // A trim that waits for journal room lets GC changes by. The journal drains only through the system stream,
  // which gets a superblock at the pool floor only for an erase record, and only a finished victim brings one. The
  // trim still takes its sequence above them, because it starts only once they have all committed.
  assign gc_barrier = pending_valid && jrnl_room_i;

  for (genvar s = 0; s < NumStreams; s++) begin : g_slot_ok
    assign slot_ok[s] = !slot_hold_i[s] &&
                        (32'(reserved_q[s]) + 32'(pop_d1_q[s]) + 32'(pop_d2_q[s]) < 32'(slot_count_i[s]));
  end

  assign host_changes = host_req_i.op == MapExchange;
  assign gc_changes = gc_req_i.op inside {MapCas, MapCasUncorrectable};
  assign gc_uses_slot = gc_req_i.op == MapCas;
  assign gc_unc_ok = gc_req_i.op != MapCasUncorrectable ||
                     (jrnl_room_i && 32'(unc_inflight_q) < UncInflightMax);

  assign eligible[ReqHost] = host_req_valid_i &&
                             (host_req_i.op == MapRead ||
                              (host_changes && slot_ok[StreamHost] && credit_ok && !barrier));
  assign eligible[ReqGc] = gc_req_valid_i &&
                           (gc_req_i.op == MapRead ||
                            (gc_changes && credit_ok && !gc_barrier && gc_unc_ok &&
                             (!gc_uses_slot || slot_ok[gc_req_i.stream])));
  assign eligible[ReqTrim] = walk_valid && credit_ok;
  assign eligible[ReqSet] = set_req_valid_i;

  // Round-robin from the requester after the last one granted
  always_comb begin
    grant = '0;
    for (int k = Requesters - 1; k >= 0; k--) begin
      logic [1:0] r;
      r = rr_q + 2'(k);
      if (eligible[r]) grant = Requesters'(1) << r;
    end
    if (!cache_ready) grant = '0;
  end

  assign cache_valid = |eligible;
  assign host_req_ready_o = grant[ReqHost];
  assign gc_req_ready_o = grant[ReqGc];
  assign set_req_ready_o = grant[ReqSet];

  always_comb begin
    cache_op = '0;
    if (grant[ReqGc]) begin
      cache_op.op         = gc_req_i.op;
      cache_op.lba        = gc_req_i.lba;
      cache_op.expect_ppa = gc_req_i.expect_ppa;
      cache_op.stream     = gc_req_i.stream;
      cache_op.handle     = gc_req_i.handle;
      cache_op.fua        = gc_req_i.fua;
      cache_op.id         = gc_req_i.id;
      cache_op.src        = MapSrcGc;
      cache_op.trim_hit   = gc_in_window;
    end else if (grant[ReqTrim]) begin
      cache_op.op     = MapUnmap;
      cache_op.lba    = win_cursor_q[walk_idx];
      cache_op.stream = StreamHost;
      cache_op.src    = MapSrcTrim;
      cache_op.window = walk_idx;
    end else if (grant[ReqSet]) begin
      cache_op.op         = MapSet;
      cache_op.lba        = set_req_i.lba;
      cache_op.expect_ppa = set_req_i.ppa;
      cache_op.stream     = StreamHost;
      cache_op.src        = MapSrcSet;
    end else begin
      cache_op.op         = host_req_i.op;
      cache_op.lba        = host_req_i.lba;
      cache_op.expect_ppa = host_req_i.expect_ppa;
      cache_op.stream     = StreamHost;
      cache_op.handle     = host_req_i.handle;
      cache_op.fua        = host_req_i.fua;
      cache_op.id         = host_req_i.id;
      cache_op.src        = MapSrcHost;
    end
  end

  logic take_credit;
  logic take_slot;
  logic take_change;
  assign take_credit = (grant[ReqHost] && host_changes) || (grant[ReqGc] && gc_changes) || grant[ReqTrim];
  assign take_slot = (grant[ReqHost] && host_changes) || (grant[ReqGc] && gc_uses_slot);
  assign take_change = (grant[ReqHost] && host_changes) || (grant[ReqGc] && gc_changes);

  // ---------------------------------------------------------------------------
  // Clean sweep

  logic clean_slot_valid;
  logic clean_slot_urgent;
  map_set_t clean_slot_set;
  map_way_t clean_slot_way;
  logic clean_slot_take;
  map_line_addr_t clean_first_line;
  map_line_addr_t clean_last_line;
  logic [MapCacheWays-1:0] clean_dirty_row;
  logic clean_slot_pass;
  logic [MapWbTrackers-1:0] clean_wb_open;

  hsw_map_clean u_clean (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (clean_req_valid_i),
      .req_ready_o  (clean_req_ready_o),
      .req_i        (clean_req_i),
      .done_o       (clean_done_o),
      .slot_valid_o (clean_slot_valid),
      .slot_urgent_o(clean_slot_urgent),
      .slot_set_o   (clean_slot_set),
      .slot_way_o   (clean_slot_way),
      .slot_take_i  (clean_slot_take),
      .first_line_o (clean_first_line),
      .last_line_o  (clean_last_line),
      .dirty_row_i  (clean_dirty_row),
      .slot_pass_i  (clean_slot_pass),
      .wb_open_i    (clean_wb_open)
  );

  // ---------------------------------------------------------------------------
  // Cache

  hsw_map_cache u_cache (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .map_base_i      (cfg_i.map_base),
      .req_valid_i     (cache_valid),
      .req_ready_o     (cache_ready),
      .req_i           (cache_op),
      .slot_ppa_i      (slot_ppa_i),
      .done_valid_o    (done_valid),
      .done_op_o       (done_op),
      .done_landed_o   (done_landed),
      .done_old_o      (done_old),
      .done_new_o      (done_new),
      .stat_hit_o      (stat_hit),
      .stat_miss_o     (stat_miss),
      .clean_valid_i   (clean_slot_valid),
      .clean_urgent_i  (clean_slot_urgent),
      .clean_set_i     (clean_slot_set),
      .clean_way_i     (clean_slot_way),
      .clean_take_o    (clean_slot_take),
      .clean_first_i   (clean_first_line),
      .clean_last_i    (clean_last_line),
      .clean_row_o     (clean_dirty_row),
      .clean_pass_o    (clean_slot_pass),
      .wb_open_o       (clean_wb_open),
      .dram_req_valid_o(dram_req_valid_o),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (dram_req_o),
      .dram_w_valid_o  (dram_w_valid_o),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (dram_w_o),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i),
      .dram_b_i        (dram_b_i)
  );

  // ---------------------------------------------------------------------------
  // Commit

  logic done_change;
  logic done_seq;
  logic done_unmap;
  logic done_uncorrectable;
  logic done_credit_back;
  logic [NumStreams-1:0] release_slot;

  hsw_map_commit u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .format_i        (format_i),
      .seq_init_i      (cfg_i.seq_init),
      .seq_load_valid_i(seq_load_valid_i),
      .seq_load_i      (seq_load_i),
      .trim_start_i    (trim_start),
      .seq_cur_o       (seq_cur_o),
      .seq_next_o      (seq_next),
      .done_valid_i    (done_valid),
      .done_op_i       (done_op),
      .done_landed_i   (done_landed),
      .done_old_i      (done_old),
      .done_new_i      (done_new),
      .unmap_seq_i     (win_seq_q[done_op.window]),
      .change_o        (done_change),
      .seq_taken_o     (done_seq),
      .unmap_o         (done_unmap),
      .uncorrectable_o (done_uncorrectable),
      .credit_back_o   (done_credit_back),
      .release_slot_o  (release_slot),
      .slot_pop_o      (slot_pop_o),
      .commit_valid_o  (commit_valid_o),
      .commit_o        (commit_o),
      .host_rsp_valid_o(host_rsp_valid_o),
      .host_rsp_o      (host_rsp_o),
      .gc_rsp_valid_o  (gc_rsp_valid_o),
      .gc_rsp_o        (gc_rsp_o),
      .set_done_o      (set_done_o),
      .unc_rec_valid_o (unc_rec_valid_o),
      .unc_rec_o       (unc_rec_o)
  );

  for (genvar s = 0; s < NumStreams; s++) begin : g_busy
    assign slot_busy_o[s] = reserved_q[s] != '0;
  end

  // Journal record of a trim, in the cycle its sequence number is taken
  always_comb begin
    trim_rec_o.lba   = win_cursor_q[pending_idx];
    trim_rec_o.count = CountWidth'(win_last_q[pending_idx] - win_cursor_q[pending_idx]) + 1'b1;
    trim_rec_o.seq   = seq_next;
  end

  assign trim_rec_valid_o = trim_start;
  assign set_idle_o = set_inflight_q == '0;

  // ---------------------------------------------------------------------------
  // Counters

  logic seq_take;
  assign seq_take = done_seq || trim_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= CreditWidth'(RecQueueDepth);
      inflight_q <= '0;
      rr_q       <= '0;
      pop_d1_q   <= '0;
      pop_d2_q   <= '0;
      unc_inflight_q <= '0;
      set_inflight_q <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        reserved_q[s] <= '0;
      end
    end else begin
      credit_q <= credit_q - CreditWidth'(take_credit) + CreditWidth'(rec_credit_i)
                  + CreditWidth'(done_credit_back);
      inflight_q <= inflight_q + CreditWidth'(take_change) - CreditWidth'(done_change);
      unc_inflight_q <= unc_inflight_q
                        + UncCountWidth'(grant[ReqGc] && gc_req_i.op == MapCasUncorrectable)
                        - UncCountWidth'(done_uncorrectable);
      set_inflight_q <= set_inflight_q + SetCountWidth'(grant[ReqSet]) - SetCountWidth'(set_done_o);
      for (int r = 0; r < Requesters; r++) begin
        if (grant[r]) rr_q <= 2'(r + 1);
      end
      pop_d1_q <= slot_pop_o;
      pop_d2_q <= pop_d1_q;
      for (int s = 0; s < NumStreams; s++) begin
        reserved_q[s] <= reserved_q[s]
                         + ReserveWidth'(take_slot && cache_op.stream == stream_e'(s))
                         - ReserveWidth'(release_slot[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trim walker

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_active_q    <= '0;
      win_started_q   <= '0;
      win_issued_q    <= '0;
      trim_done_q     <= 1'b0;
      trim_done_cmd_q <= '0;
      for (int i = 0; i < TrimWindows; i++) begin
        win_cursor_q[i]      <= '0;
        win_last_q[i]        <= '0;
        win_cmd_q[i]         <= '0;
        win_seq_q[i]         <= '0;
        win_outstanding_q[i] <= '0;
        win_rank_q[i]        <= '0;
      end
    end else begin
      trim_done_q <= finish_valid;
      if (finish_valid) begin
        trim_done_cmd_q <= win_cmd_q[finish_idx];
        win_active_q[finish_idx] <= 1'b0;
      end
      if (trim_accept) begin
        win_active_q[win_free_idx]      <= 1'b1;
        win_started_q[win_free_idx]     <= 1'b0;
        win_issued_q[win_free_idx]      <= trim_req_i.count == '0;
        win_cursor_q[win_free_idx]      <= trim_req_i.lba;
        win_last_q[win_free_idx]        <= trim_req_i.lba + trim_req_i.count + '1;
        win_cmd_q[win_free_idx]         <= trim_req_i.cmd_id;
        win_outstanding_q[win_free_idx] <= '0;
      end
      if (trim_start) begin
        win_started_q[pending_idx] <= 1'b1;
        win_seq_q[pending_idx]     <= seq_next;
        win_rank_q[pending_idx]    <= running_count - TrimWinIdxWidth'(finish_valid);
      end
      if (finish_valid) begin
        for (int i = 0; i < TrimWindows; i++) begin
          if (win_running[i] && win_rank_q[i] > win_rank_q[finish_idx]) win_rank_q[i] <= win_rank_q[i] - 1'b1;
        end
      end
      if (grant[ReqTrim]) begin
        win_cursor_q[walk_idx] <= win_cursor_q[walk_idx] + 1'b1;
        if (win_cursor_q[walk_idx] == win_last_q[walk_idx]) win_issued_q[walk_idx] <= 1'b1;
      end
      for (int i = 0; i < TrimWindows; i++) begin
        logic up;
        logic down;
        up   = grant[ReqTrim] && walk_idx == TrimWinIdxWidth'(i);
        down = done_unmap && done_op.window == TrimWinIdxWidth'(i);
        if (up && !down) win_outstanding_q[i] <= win_outstanding_q[i] + 1'b1;
        if (down && !up) win_outstanding_q[i] <= win_outstanding_q[i] - 1'b1;
      end
    end
  end

  assign trim_done_valid_o = trim_done_q;
  assign trim_done_cmd_o   = trim_done_cmd_q;

  // Oldest trim still walking. Trims start in sequence order, so each running window keeps its start rank and the
  // oldest is rank 0, with no compare of sequence numbers.
  always_comb begin
    trim_oldest_valid_o = 1'b0;
    trim_oldest_seq_o   = '0;
    for (int i = 0; i < TrimWindows; i++) begin
      if (win_running[i] && win_rank_q[i] == '0) begin
        trim_oldest_valid_o = 1'b1;
        trim_oldest_seq_o   = win_seq_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics

  stat_inc_t stat_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= '0;
      stat_q[StatMapHits] <= StatIncWidth'(stat_hit);
      stat_q[StatMapMisses] <= StatIncWidth'(stat_miss);
    end
  end
  assign stat_o = stat_q;

  // ---------------------------------------------------------------------------
  // Checks

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.channels, cfg_i.dies_per_channel, cfg_i.blocks_per_plane,
                        cfg_i.pages_per_block, cfg_i.lba_count, cfg_i.bitmap_base, cfg_i.bbt_base,
                        cfg_i.gc_buf_base, cfg_i.gc_buf_count, cfg_i.wm_start_on, cfg_i.wm_start_off,
                        cfg_i.wm_urgent_on, cfg_i.wm_urgent_off, cfg_i.wm_reserve, cfg_i.victim_cost_benefit,
                        cfg_i.footer_base, cfg_i.journal_base, cfg_i.ckpt_base, cfg_i.rebuild_base,
                        cfg_i.journal_units, cfg_i.ckpt_interval, cfg_i.ckpt_periodic};

  `HSW_ASSERT(CreditBound, 32'(credit_q) <= RecQueueDepth)
  `HSW_ASSERT(HostOpKnown, host_req_valid_i |-> host_req_i.op inside {MapRead, MapExchange})
  `HSW_ASSERT(GcOpKnown,
              gc_req_valid_i |-> gc_req_i.op inside {MapRead, MapCas, MapCasUncorrectable})
  `HSW_ASSERT(PopWithinReserve, slot_pop_o[0] |-> reserved_q[0] != '0)
  `HSW_ASSERT(TrimCompleteOnce, done_unmap |-> win_outstanding_q[done_op.window] != '0)
  `HSW_ASSERT(HoldStopsReservation, take_slot |-> !slot_hold_i[cache_op.stream])
  `HSW_ASSERT_KNOWN(HostReadyKnown, host_req_ready_o)
  `HSW_ASSERT_KNOWN(GcReadyKnown, gc_req_ready_o)
  // The intake may withdraw a waiting EXCHANGE in favour of a READ, so only a READ must be held
  `HSW_ASSERT(
      HostReadHeld,
      host_req_valid_i && !host_req_ready_o && (host_req_i.op == MapRead) |=> host_req_valid_i && $stable
      (host_req_i))
  `HSW_ASSERT_HANDSHAKE(GcReqHandshake, gc_req_valid_i, gc_req_ready_o, gc_req_i)
  `HSW_ASSERT_HANDSHAKE(TrimReqHandshake, trim_req_valid_i, trim_req_ready_o, trim_req_i)
  `HSW_ASSERT_HANDSHAKE(SetReqHandshake, set_req_valid_i, set_req_ready_o, set_req_i)
  `HSW_ASSERT_HANDSHAKE(CleanReqHandshake, clean_req_valid_i, clean_req_ready_o, clean_req_i)
  `HSW_ASSERT(HostBehindTrim, grant[ReqHost] && host_changes |-> !pending_valid)
  `HSW_ASSERT(GcPassesTrimWithoutRoom, grant[ReqGc] && gc_changes && pending_valid |-> !jrnl_room_i)
  `HSW_ASSERT(TrimStartsQuiet, trim_start |-> inflight_q == '0 && !take_change)
  `HSW_ASSERT(UncWithinLimit, 32'(unc_inflight_q) <= UncInflightMax)
  `HSW_ASSERT(OldestIsRunning, trim_oldest_valid_o == (win_running != '0))
  `HSW_ASSERT(SeqLoadWhenQuiet, seq_load_valid_i |-> !seq_take && inflight_q == '0)
  `HSW_ASSERT(SetCountNoWrap, !(set_inflight_q == '1 && grant[ReqSet]))

`ifndef SYNTHESIS
  // Only a running trim discards a CAS, never one that waits for journal room
  logic gc_in_running;
  always_comb begin
    gc_in_running = 1'b0;
    for (int i = 0; i < TrimWindows; i++) begin
      gc_in_running |= win_running[i] && trim_win_o[i].active && gc_req_i.lba >= trim_win_o[i].cursor &&
                       gc_req_i.lba <= trim_win_o[i].last;
    end
  end

  `HSW_ASSERT(CasDiscardedOnlyByRunningTrim, grant[ReqGc] && cache_op.trim_hit |-> gc_in_running)
`endif

endmodule
