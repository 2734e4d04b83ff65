// Command intake and LBA hazard tracker
//
// Every host command takes one of 64 table entries, in flops, for its whole life. On arrival its LBA range is
// compared with every older entry over a short pipeline, and the matches that have not yet executed at the map
// become its dependency vector; a command issues once all of them have cleared. Reads go to the map, then to
// staging and, on a miss, to the flash scheduler, writes exchange their buffer into the map, trims go to the map
// walker, and flushes and FUA writes wait for the host durability mark. Completions leave through one port, shared
// fairly with buffer releases.
module hsw_cmd_intake
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_t cfg_i,
    input logic ready_i,

    // Host commands
    input  logic      hcmd_valid_i,
    output logic      hcmd_ready_o,
    input  host_cmd_t hcmd_i,
    output logic      hcmd_wr_credit_o,

    // Host completions
    output logic      hcpl_valid_o,
    input  logic      hcpl_ready_i,
    output host_cpl_t hcpl_o,

    // Copy done
    input  logic hcopy_valid_i,
    output logic hcopy_ready_o,
    input  tag_t hcopy_tag_i,

    // Map ops
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // Trims
    output logic                           trim_req_valid_o,
    input  logic                           trim_req_ready_i,
    output trim_req_t                      trim_req_o,
    input  logic                           trim_done_valid_i,
    input  logic         [ CmdIdWidth-1:0] trim_done_cmd_i,
    input  trim_window_t [TrimWindows-1:0] trim_win_i,
    input  seq_t                           seq_cur_i,

    // Staging lookup and unpin
    output logic                               lookup_valid_o,
    output ppa_t                               lookup_ppa_o,
    input  logic                               lookup_rsp_valid_i,
    input  buf_lookup_rsp_t                    lookup_rsp_i,
    output logic                               unpin_valid_o,
    output logic            [StageIdWidth-1:0] unpin_stage_id_o,

    // Buffer releases
    input  logic    rel_valid_i,
    output logic    rel_ready_o,
    input  handle_t rel_handle_i,

    // Host reads to the scheduler
    output logic           hrd_valid_o,
    input  logic           hrd_ready_i,
    output host_read_req_t hrd_o,
    input  logic           hrd_cpl_valid_i,
    input  host_read_cpl_t hrd_cpl_i,

    // Durability and throttle
    input  seq_t host_durable_i,
    output logic pad_req_o,
    input  logic wr_allow_i,
    input  logic wr_credit_i,

    // In-flight read query
    input  logic   rdq_valid_i,
    input  sb_id_t rdq_sb_i,
    output logic   rdq_rsp_valid_o,
    output logic   rdq_busy_o,

    output stat_inc_t stat_o,
    output logic      exc_valid_o,
    output exc_t      exc_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Slots = CmdSlots;
  localparam int unsigned SlotWidth = CmdIdWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [Slots-1:0] slot_vec_t;

  typedef enum logic [3:0] {
    StFree     = 4'd0,
    StNew      = 4'd1,
    StWait     = 4'd2,
    StMapWait  = 4'd3,
    StLookup   = 4'd4,
    StHrdWait  = 4'd5,
    StHrdSent  = 4'd6,
    StDurable  = 4'd7,
    StTrimWait = 4'd8,
    StCplReady = 4'd9,
    StCplOut   = 4'd10,
    StCopyWait = 4'd11
  } entry_state_e;

  function automatic slot_vec_t slot_onehot(logic valid, slot_t idx);
    slot_vec_t vec;
    vec = '0;
    if (valid) vec[idx] = 1'b1;
    return vec;
  endfunction

  function automatic slot_t slot_index(slot_vec_t vec);
    slot_t idx;
    idx = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (vec[i]) idx = slot_t'(i);
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // Command table
  entry_state_e [Slots-1:0]                   state_q;
  host_op_e     [Slots-1:0]                   op_q;
  logic         [Slots-1:0]                   fua_q;
  tag_t         [Slots-1:0]                   tag_q;
  lba_t         [Slots-1:0]                   lba_q;
  lba_t         [Slots-1:0]                   last_q;
  handle_t      [Slots-1:0]                   handle_q;
  seq_t         [Slots-1:0]                   seq_q;
  ppa_t         [Slots-1:0]                   ppa_q;
  cpl_status_e  [Slots-1:0]                   status_q;
  logic         [Slots-1:0][StageIdWidth-1:0] stage_q;
  slot_vec_t                                  pending_q;
  slot_vec_t                                  hold_q;
  slot_vec_t                                  credited_q;
  slot_vec_t    [Slots-1:0]                   dep_q;

  slot_vec_t                                  in_use;
  always_comb begin
    for (int i = 0; i < Slots; i++) in_use[i] = (state_q[i] != StFree);
  end

  // ---------------------------------------------------------------------------
  // Acceptance
  logic  free_avail_q;
  slot_t free_idx_q;
  logic  accept;
  logic  is_write_in;
  logic  write_credited;

  assign hcmd_ready_o = ready_i && free_avail_q;
  assign accept = hcmd_valid_i && hcmd_ready_o;
  assign is_write_in = hcmd_i.opcode == HostWrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_avail_q <= 1'b0;
      free_idx_q   <= '0;
    end else begin
      free_avail_q <= (~in_use & ~slot_onehot(accept, free_idx_q)) != '0;
      free_idx_q   <= slot_index(~in_use & ~slot_onehot(accept, free_idx_q));
    end
  end

  // Credits
  logic write_done;
  logic throttle;

  hsw_intake_credit u_credit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (ready_i),
      .wr_allow_i      (wr_allow_i),
      .wr_credit_i     (wr_credit_i),
      .write_accept_i  (accept && is_write_in),
      .write_credited_o(write_credited),
      .write_done_i    (write_done),
      .credit_o        (hcmd_wr_credit_o),
      .throttle_o      (throttle)
  );

  // ---------------------------------------------------------------------------
  // Insertion pipeline: I1 range arithmetic, I2 compare with older entries, I3 dependency install
  logic                       i1_valid_q;
  slot_t                      i1_slot_q;
  host_op_e                   i1_op_q;
  lba_t                       i1_lba_q;
  logic      [CountWidth-1:0] i1_count_q;
  logic                       i1_credit_q;
  slot_vec_t                  i1_older_q;

  logic                       i2_valid_q;
  slot_t                      i2_slot_q;
  host_op_e                   i2_op_q;
  lba_t                       i2_lba_q;
  lba_t                       i2_last_q;
  logic                       i2_count_zero_q;
  logic      [    LbaWidth:0] i2_end_q;
  logic                       i2_rw_ok_q;
  slot_vec_t                  i2_older_q;

  logic                       i3_valid_q;
  slot_t                      i3_slot_q;
  logic                       i3_ok_q;
  slot_vec_t                  i3_match_q;

  logic      [    LbaWidth:0] i1_end;
  logic                       i2_cmd_ok;
  slot_vec_t                  i2_match;
  assign i1_end = {1'b0, i1_lba_q} + {1'b0, i1_count_q} - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q      <= 1'b0;
      i1_slot_q       <= '0;
      i1_op_q         <= HostRead;
      i1_lba_q        <= '0;
      i1_count_q      <= '0;
      i1_credit_q     <= 1'b0;
      i1_older_q      <= '0;
      i2_valid_q      <= 1'b0;
      i2_slot_q       <= '0;
      i2_op_q         <= HostRead;
      i2_lba_q        <= '0;
      i2_last_q       <= '0;
      i2_count_zero_q <= 1'b0;
      i2_end_q        <= '0;
      i2_rw_ok_q      <= 1'b0;
      i2_older_q      <= '0;
      i3_valid_q      <= 1'b0;
      i3_slot_q       <= '0;
      i3_ok_q         <= 1'b0;
      i3_match_q      <= '0;
    end else begin
      i1_valid_q <= accept && (hcmd_i.opcode != HostFlush);
      if (accept) begin
        i1_slot_q   <= free_idx_q;
        i1_op_q     <= hcmd_i.opcode;
        i1_lba_q    <= hcmd_i.lba;
        i1_count_q  <= hcmd_i.count;
        i1_credit_q <= !is_write_in || write_credited;
        i1_older_q  <= in_use;
      end

      i2_valid_q <= i1_valid_q;
      if (i1_valid_q) begin
        i2_slot_q       <= i1_slot_q;
        i2_op_q         <= i1_op_q;
        i2_lba_q        <= i1_lba_q;
        i2_last_q       <= (i1_op_q == HostTrim) ? i1_end[LbaWidth-1:0] : i1_lba_q;
        i2_count_zero_q <= i1_count_q == '0;
        i2_end_q        <= i1_end;
        i2_rw_ok_q      <= (i1_lba_q < cfg_i.lba_count) && i1_credit_q;
        i2_older_q      <= i1_older_q & in_use;
      end else begin
        i2_older_q <= i2_older_q & in_use;
      end

      i3_valid_q <= i2_valid_q;
      if (i2_valid_q) begin
        i3_slot_q  <= i2_slot_q;
        i3_ok_q    <= i2_cmd_ok;
        i3_match_q <= i2_match & i2_older_q & in_use;
      end
    end
  end

  // I2: range check and overlap with every older entry still pending
  always_comb begin
    if (i2_op_q == HostTrim) begin
      i2_cmd_ok = !i2_count_zero_q && (i2_end_q < {1'b0, cfg_i.lba_count});
    end else begin
      i2_cmd_ok = i2_rw_ok_q;
    end
    for (int j = 0; j < Slots; j++) begin
      i2_match[j] = pending_q[j] && !((op_q[j] == HostTrim) && (i2_op_q == HostTrim)) &&
                    (lba_q[j] <= i2_last_q) && (i2_lba_q <= last_q[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: map ops
  slot_vec_t deps_clear;
  slot_vec_t map_elig;
  slot_vec_t trim_elig;
  slot_vec_t hrd_elig;
  slot_vec_t cpl_elig;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      deps_clear[i] = dep_q[i] == '0;
      map_elig[i]   = (state_q[i] == StWait) && (op_q[i] != HostTrim) && deps_clear[i];
      trim_elig[i]  = (state_q[i] == StWait) && (op_q[i] == HostTrim) && deps_clear[i];
      hrd_elig[i]   = state_q[i] == StHrdWait;
      cpl_elig[i]   = state_q[i] == StCplReady;
    end
  end

  // Map issue in two lanes, reads and writes, each with a select and an output register. A write that waits
  // for a slot would otherwise hold the single map port, and every read behind it would wait for GC with it.
  localparam int unsigned LaneRead = 0;
  localparam int unsigned LaneWrite = 1;
  localparam int unsigned Lanes = 2;
  localparam int unsigned WriteStallLimit = 4;

  slot_vec_t [Lanes-1:0] lane_elig;
  logic      [Lanes-1:0] lane_pick_valid;
  slot_t     [Lanes-1:0] lane_pick_idx;
  logic      [Lanes-1:0] lane_pick;
  logic      [Lanes-1:0] lane_sel_valid_q;
  slot_t     [Lanes-1:0] lane_sel_idx_q;
  logic      [Lanes-1:0] lane_out_valid_q;
  map_req_t  [Lanes-1:0] lane_out_q;
  logic      [Lanes-1:0] lane_out_free;
  logic      [Lanes-1:0] lane_sel_move;
  logic      [Lanes-1:0] lane_in_window;
  logic      [Lanes-1:0] lane_ready;
  logic      [Lanes-1:0] lane_sent;
  logic                  port_lane;
  logic                  read_held_q;
  logic      [      2:0] write_stall_q;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      lane_elig[LaneRead][i]  = map_elig[i] && (op_q[i] == HostRead);
      lane_elig[LaneWrite][i] = map_elig[i] && (op_q[i] == HostWrite);
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign lane_out_free[l] = !lane_out_valid_q[l] || lane_sent[l];
    assign lane_sel_move[l] = lane_sel_valid_q[l] && lane_out_free[l];
    assign lane_pick[l] = lane_pick_valid[l] && (!lane_sel_valid_q[l] || lane_sel_move[l]);

    hsw_intake_pick #(
        .Count(Slots)
    ) u_map_pick (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (lane_elig[l]),
        .take_i (lane_pick[l]),
        .valid_o(lane_pick_valid[l]),
        .idx_o  (lane_pick_idx[l])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_sel_valid_q[l] <= 1'b0;
        lane_sel_idx_q[l]   <= '0;
        lane_out_valid_q[l] <= 1'b0;
        lane_out_q[l]       <= '0;
      end else begin
        if (lane_pick[l]) begin
          lane_sel_valid_q[l] <= 1'b1;
          lane_sel_idx_q[l]   <= lane_pick_idx[l];
        end else if (lane_sel_move[l]) begin
          lane_sel_valid_q[l] <= 1'b0;
        end
        if (lane_out_free[l]) begin
          lane_out_valid_q[l] <= lane_sel_valid_q[l];
          if (lane_sel_valid_q[l]) begin
            lane_out_q[l].op         <= (l == LaneWrite) ? MapExchange : MapRead;
            lane_out_q[l].lba        <= lba_q[lane_sel_idx_q[l]];
            lane_out_q[l].expect_ppa <= '0;
            lane_out_q[l].stream     <= StreamHost;
            lane_out_q[l].handle     <= handle_q[lane_sel_idx_q[l]];
            lane_out_q[l].fua        <= (l == LaneWrite) && fua_q[lane_sel_idx_q[l]];
            lane_out_q[l].id         <= MapReqIdWidth'(lane_sel_idx_q[l]);
          end
        end
      end
    end

    // An op whose LBA lies in the unwalked part of an active trim window is held in its lane
    always_comb begin
      lane_in_window[l] = 1'b0;
      for (int w = 0; w < TrimWindows; w++) begin
        lane_in_window[l] |= trim_win_i[w].active && (lane_out_q[l].lba >= trim_win_i[w].cursor) &&
                             (lane_out_q[l].lba <= trim_win_i[w].last);
      end
    end

    assign lane_ready[l] = lane_out_valid_q[l] && !lane_in_window[l];
    assign lane_sent[l]  = lane_ready[l] && (port_lane == 1'(l)) && map_req_ready_i;
  end

  // Port choice. A read on the port stays until taken. A write goes first, but once it has waited
  // WriteStallLimit cycles (no slot or no record credit behind the port) a waiting read may take the port;
  // an EXCHANGE may be withdrawn this way, a READ never.
  always_comb begin
    if (read_held_q) begin
      port_lane = 1'(LaneRead);
    end else if (lane_ready[LaneWrite] &&
                 (!lane_ready[LaneRead] || (write_stall_q < 3'(WriteStallLimit)))) begin
      port_lane = 1'(LaneWrite);
    end else begin
      port_lane = 1'(LaneRead);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held_q   <= 1'b0;
      write_stall_q <= '0;
    end else begin
      read_held_q <= lane_ready[LaneRead] && (port_lane == 1'(LaneRead)) && !map_req_ready_i;
      if (lane_sent[LaneWrite] || !lane_ready[LaneWrite]) begin
        write_stall_q <= '0;
      end else if (lane_sent[LaneRead]) begin
        write_stall_q <= 3'(WriteStallLimit - 1);
      end else if ((port_lane == 1'(LaneWrite)) && (write_stall_q < 3'(WriteStallLimit))) begin
        write_stall_q <= write_stall_q + 3'd1;
      end
    end
  end

  assign map_req_valid_o = lane_ready[port_lane];
  assign map_req_o = lane_out_q[port_lane];

  // Issue: trims
  logic      trim_pick_valid;
  slot_t     trim_pick_idx;
  logic      trim_pick;
  logic      trim_sel_valid_q;
  slot_t     trim_sel_idx_q;
  logic      trim_range_valid_q;
  lba_t      trim_range_lba_q;
  lba_t      trim_range_last_q;
  slot_t     trim_range_idx_q;
  logic      trim_out_valid_q;
  trim_req_t trim_out_q;
  logic      trim_out_free;
  logic      trim_range_free;
  logic      trim_sel_move;

  // The selected trim's range is registered before its count is formed, to keep the 64-way select and the
  // subtract in separate cycles
  assign trim_out_free   = !trim_out_valid_q || trim_req_ready_i;
  assign trim_range_free = !trim_range_valid_q || trim_out_free;
  assign trim_sel_move   = trim_sel_valid_q && trim_range_free;
  assign trim_pick = trim_pick_valid && (!trim_sel_valid_q || trim_sel_move);

  hsw_intake_pick #(
      .Count(Slots)
  ) u_trim_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (trim_elig),
      .take_i (trim_pick),
      .valid_o(trim_pick_valid),
      .idx_o  (trim_pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_sel_valid_q <= 1'b0;
      trim_sel_idx_q   <= '0;
      trim_range_valid_q <= 1'b0;
      trim_range_lba_q   <= '0;
      trim_range_last_q  <= '0;
      trim_range_idx_q   <= '0;
      trim_out_valid_q <= 1'b0;
      trim_out_q       <= '0;
    end else begin
      if (trim_pick) begin
        trim_sel_valid_q <= 1'b1;
        trim_sel_idx_q   <= trim_pick_idx;
      end else if (trim_sel_move) begin
        trim_sel_valid_q <= 1'b0;
      end
      if (trim_range_free) begin
        trim_range_valid_q <= trim_sel_valid_q;
        if (trim_sel_valid_q) begin
          trim_range_lba_q  <= lba_q[trim_sel_idx_q];
          trim_range_last_q <= last_q[trim_sel_idx_q];
          trim_range_idx_q  <= trim_sel_idx_q;
        end
      end
      if (trim_out_free) begin
        trim_out_valid_q <= trim_range_valid_q;
        if (trim_range_valid_q) begin
          trim_out_q.lba    <= trim_range_lba_q;
          trim_out_q.count  <= trim_range_last_q - trim_range_lba_q + 1'b1;
          trim_out_q.cmd_id <= trim_range_idx_q;
        end
      end
    end
  end

  assign trim_req_valid_o = trim_out_valid_q;
  assign trim_req_o = trim_out_q;

  // Issue: host reads that missed staging
  logic           hrd_pick_valid;
  slot_t          hrd_pick_idx;
  logic           hrd_pick;
  logic           hrd_sel_valid_q;
  slot_t          hrd_sel_idx_q;
  logic           hrd_out_valid_q;
  host_read_req_t hrd_out_q;
  logic           hrd_out_free;
  logic           hrd_sel_move;

  assign hrd_out_free = !hrd_out_valid_q || hrd_ready_i;
  assign hrd_sel_move = hrd_sel_valid_q && hrd_out_free;
  assign hrd_pick = hrd_pick_valid && (!hrd_sel_valid_q || hrd_sel_move);

  hsw_intake_pick #(
      .Count(Slots)
  ) u_hrd_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (hrd_elig),
      .take_i (hrd_pick),
      .valid_o(hrd_pick_valid),
      .idx_o  (hrd_pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hrd_sel_valid_q <= 1'b0;
      hrd_sel_idx_q   <= '0;
      hrd_out_valid_q <= 1'b0;
      hrd_out_q       <= '0;
    end else begin
      if (hrd_pick) begin
        hrd_sel_valid_q <= 1'b1;
        hrd_sel_idx_q   <= hrd_pick_idx;
      end else if (hrd_sel_move) begin
        hrd_sel_valid_q <= 1'b0;
      end
      if (hrd_out_free) begin
        hrd_out_valid_q <= hrd_sel_valid_q;
        if (hrd_sel_valid_q) begin
          hrd_out_q.ppa        <= ppa_q[hrd_sel_idx_q];
          hrd_out_q.buf_handle <= handle_q[hrd_sel_idx_q];
          hrd_out_q.cmd_id     <= hrd_sel_idx_q;
        end
      end
    end
  end

  assign hrd_valid_o = hrd_out_valid_q;
  assign hrd_o = hrd_out_q;

  // ---------------------------------------------------------------------------
  // Map responses and staging lookup
  slot_t rsp_idx;
  logic  rsp_read;
  logic  rsp_unmapped;
  logic  rsp_uncorrectable;
  logic  rsp_lookup;
  logic  rsp_write;

  assign rsp_idx = map_rsp_i.id[SlotWidth-1:0];
  assign rsp_read = map_rsp_valid_i && (op_q[rsp_idx] == HostRead);
  assign rsp_write = map_rsp_valid_i && (op_q[rsp_idx] == HostWrite);
  assign rsp_unmapped = rsp_read && (map_rsp_i.old_ppa == PpaUnmapped);
  assign rsp_uncorrectable = rsp_read && (map_rsp_i.old_ppa == PpaUncorrectable);
  assign rsp_lookup = rsp_read && !rsp_unmapped && !rsp_uncorrectable;

  // The staging answer comes exactly two cycles after the lookup leaves
  logic  [1:0] lookup_pipe_valid_q;
  slot_t [1:0] lookup_pipe_idx_q;
  slot_t       lookup_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_o      <= 1'b0;
      lookup_ppa_o        <= '0;
      lookup_idx_q        <= '0;
      lookup_pipe_valid_q <= '0;
      lookup_pipe_idx_q   <= '0;
    end else begin
      lookup_valid_o <= rsp_lookup;
      if (rsp_lookup) begin
        lookup_ppa_o <= map_rsp_i.old_ppa;
        lookup_idx_q <= rsp_idx;
      end
      lookup_pipe_valid_q <= {lookup_pipe_valid_q[0], lookup_valid_o};
      lookup_pipe_idx_q   <= {lookup_pipe_idx_q[0], lookup_idx_q};
    end
  end

  slot_t lk_idx;
  logic  lk_hit;
  logic  lk_miss;
  assign lk_idx  = lookup_pipe_idx_q[1];
  assign lk_hit  = lookup_rsp_valid_i && lookup_rsp_i.hit;
  assign lk_miss = lookup_rsp_valid_i && !lookup_rsp_i.hit;

  // Host read completions
  slot_t hrd_idx;
  logic  hrd_bad;
  assign hrd_idx = hrd_cpl_i.cmd_id;
  assign hrd_bad = hrd_cpl_valid_i && (hrd_cpl_i.result != FopOk);

  // ---------------------------------------------------------------------------
  // Durability scan: one entry per cycle, so a waiting flush or FUA write completes within a table sweep
  slot_t scan_ptr_q;
  logic scan_valid_q;
  slot_t scan_idx_q;
  seq_t scan_seq_q;
  seq_t durable_q;
  logic dur_done;
  slot_vec_t dur_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_ptr_q   <= '0;
      scan_valid_q <= 1'b0;
      scan_idx_q   <= '0;
      scan_seq_q   <= '0;
      durable_q    <= '0;
      pad_req_o    <= 1'b0;
    end else begin
      scan_ptr_q   <= scan_ptr_q + 1'b1;
      scan_valid_q <= state_q[scan_ptr_q] == StDurable;
      scan_idx_q   <= scan_ptr_q;
      scan_seq_q   <= seq_q[scan_ptr_q];
      durable_q    <= host_durable_i;
      pad_req_o    <= dur_waiting != '0;
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) dur_waiting[i] = state_q[i] == StDurable;
  end

  assign dur_done = scan_valid_q && (state_q[scan_idx_q] == StDurable) && (durable_q >= scan_seq_q);

  // ---------------------------------------------------------------------------
  // Completions and buffer releases
  logic      cpl_pick_valid;
  slot_t     cpl_pick_idx;
  logic      cpl_pick;
  logic      cpl_sel_valid_q;
  slot_t     cpl_sel_idx_q;
  logic      out_valid_q;
  host_cpl_t out_q;
  logic      out_cmd_q;
  slot_t     out_idx_q;
  logic      out_take;
  logic      prefer_release_q;
  logic      load_release;
  logic      load_cmd;
  logic      cmd_left;

  assign out_take = !out_valid_q || hcpl_ready_i;
  assign load_release = out_take && rel_valid_i && (!cpl_sel_valid_q || prefer_release_q);
  assign load_cmd = out_take && cpl_sel_valid_q && !load_release;
  assign rel_ready_o = load_release;
  assign cpl_pick = cpl_pick_valid && (!cpl_sel_valid_q || load_cmd);
  assign cmd_left = out_valid_q && hcpl_ready_i && out_cmd_q;

  hsw_intake_pick #(
      .Count(Slots)
  ) u_cpl_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cpl_elig),
      .take_i (cpl_pick),
      .valid_o(cpl_pick_valid),
      .idx_o  (cpl_pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_sel_valid_q  <= 1'b0;
      cpl_sel_idx_q    <= '0;
      out_valid_q      <= 1'b0;
      out_q            <= '0;
      out_cmd_q        <= 1'b0;
      out_idx_q        <= '0;
      prefer_release_q <= 1'b0;
    end else begin
      if (cpl_pick) begin
        cpl_sel_valid_q <= 1'b1;
        cpl_sel_idx_q   <= cpl_pick_idx;
      end else if (load_cmd) begin
        cpl_sel_valid_q <= 1'b0;
      end
      if (out_take) begin
        out_valid_q <= load_release || load_cmd;
        out_cmd_q   <= load_cmd;
        if (load_release) begin
          out_q.kind       <= CplBufRelease;
          out_q.tag        <= '0;
          out_q.status     <= StatusOk;
          out_q.buf_handle <= rel_handle_i;
          prefer_release_q <= 1'b0;
        end else if (load_cmd) begin
          out_q.kind       <= CplCmdDone;
          out_q.tag        <= tag_q[cpl_sel_idx_q];
          out_q.status     <= status_q[cpl_sel_idx_q];
          out_q.buf_handle <= handle_q[cpl_sel_idx_q];
          out_idx_q        <= cpl_sel_idx_q;
          prefer_release_q <= 1'b1;
        end
      end
    end
  end

  assign hcpl_valid_o = out_valid_q;
  assign hcpl_o = out_q;
  assign write_done = cmd_left && credited_q[out_idx_q];

  // ---------------------------------------------------------------------------
  // Copy done: tag compare, then unpin and retire
  logic      copy_valid_q;
  tag_t      copy_tag_q;
  logic      copy_match_valid_q;
  slot_vec_t copy_match_q;
  slot_vec_t copy_match;

  logic      ready_q;
  assign hcopy_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      copy_match[i] = (state_q[i] == StCopyWait) && (tag_q[i] == copy_tag_q);
    end
  end

  logic [StageIdWidth-1:0] copy_stage;
  always_comb begin
    copy_stage = '0;
    for (int i = 0; i < Slots; i++) begin
      if (copy_match_q[i]) copy_stage |= stage_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q       <= 1'b0;
      copy_tag_q         <= '0;
      copy_match_valid_q <= 1'b0;
      copy_match_q       <= '0;
      unpin_valid_o      <= 1'b0;
      unpin_stage_id_o   <= '0;
    end else begin
      copy_valid_q <= hcopy_valid_i && hcopy_ready_o;
      if (hcopy_valid_i && hcopy_ready_o) copy_tag_q <= hcopy_tag_i;
      copy_match_valid_q <= copy_valid_q;
      copy_match_q       <= copy_valid_q ? copy_match : '0;
      unpin_valid_o      <= copy_match_valid_q && (copy_match_q != '0);
      unpin_stage_id_o   <= copy_stage;
    end
  end

  // ---------------------------------------------------------------------------
  // In-flight read query for the erase barrier
  slot_vec_t rdq_match_q;
  logic      rdq_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdq_valid_q     <= 1'b0;
      rdq_match_q     <= '0;
      rdq_rsp_valid_o <= 1'b0;
      rdq_busy_o      <= 1'b0;
    end else begin
      rdq_valid_q <= rdq_valid_i;
      for (int i = 0; i < Slots; i++) begin
        rdq_match_q[i] <= rdq_valid_i && hold_q[i] && (ppa_q[i][PpaWidth-1-:BlockWidth] == rdq_sb_i);
      end
      rdq_rsp_valid_o <= rdq_valid_q;
      rdq_busy_o      <= rdq_match_q != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Table update
  slot_vec_t accept_oh;
  slot_vec_t i3_oh;
  slot_vec_t map_pick_oh;
  slot_vec_t trim_pick_oh;
  slot_vec_t hrd_pick_oh;
  slot_vec_t cpl_pick_oh;
  slot_vec_t rsp_oh;
  slot_vec_t lk_oh;
  slot_vec_t hrd_cpl_oh;
  slot_vec_t trim_done_oh;
  slot_vec_t dur_oh;
  slot_vec_t left_oh;
  slot_vec_t pending_d;

  assign accept_oh = slot_onehot(accept, free_idx_q);
  assign i3_oh = slot_onehot(i3_valid_q, i3_slot_q);
  assign map_pick_oh = slot_onehot(
      lane_pick[LaneRead], lane_pick_idx[LaneRead]
  ) | slot_onehot(
      lane_pick[LaneWrite], lane_pick_idx[LaneWrite]
  );
  assign trim_pick_oh = slot_onehot(trim_pick, trim_pick_idx);
  assign hrd_pick_oh = slot_onehot(hrd_pick, hrd_pick_idx);
  assign cpl_pick_oh = slot_onehot(cpl_pick, cpl_pick_idx);
  assign rsp_oh = slot_onehot(map_rsp_valid_i, rsp_idx);
  assign lk_oh = slot_onehot(lookup_rsp_valid_i, lk_idx);
  assign hrd_cpl_oh = slot_onehot(hrd_cpl_valid_i, hrd_idx);
  assign trim_done_oh = slot_onehot(trim_done_valid_i, trim_done_cmd_i);
  assign dur_oh = slot_onehot(dur_done, scan_idx_q);
  assign left_oh = slot_onehot(cmd_left, out_idx_q);

  always_comb begin
    pending_d = pending_q;
    pending_d &= ~rsp_oh;
    pending_d &= ~trim_done_oh;
    if (i3_valid_q && !i3_ok_q) pending_d &= ~i3_oh;
    if (accept) pending_d[free_idx_q] = hcmd_i.opcode != HostFlush;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {Slots{StFree}};
      pending_q  <= '0;
      hold_q     <= '0;
      credited_q <= '0;
      dep_q      <= '0;
    end else begin
      pending_q <= pending_d;

      for (int i = 0; i < Slots; i++) begin
        dep_q[i] <= dep_q[i] & pending_d;
        if (i3_oh[i]) dep_q[i] <= i3_match_q & pending_d;

        if (accept_oh[i]) begin
          state_q[i]    <= (hcmd_i.opcode == HostFlush) ? StDurable : StNew;
          credited_q[i] <= is_write_in && write_credited;
          hold_q[i]     <= 1'b0;
        end
        if (i3_oh[i]) state_q[i] <= i3_ok_q ? StWait : StCplReady;
        if (map_pick_oh[i]) state_q[i] <= StMapWait;
        if (trim_pick_oh[i]) state_q[i] <= StTrimWait;
        if (hrd_pick_oh[i]) state_q[i] <= StHrdSent;
        if (cpl_pick_oh[i]) state_q[i] <= StCplOut;
        if (rsp_oh[i]) begin
          if (rsp_lookup) begin
            state_q[i] <= StLookup;
            hold_q[i]  <= 1'b1;
          end else if (rsp_write && fua_q[i]) begin
            state_q[i] <= StDurable;
          end else begin
            state_q[i] <= StCplReady;
          end
        end
        if (lk_oh[i]) state_q[i] <= lookup_rsp_i.hit ? StCplReady : StHrdWait;
        if (hrd_cpl_oh[i]) state_q[i] <= StCplReady;
        if (trim_done_oh[i]) state_q[i] <= StCplReady;
        if (dur_oh[i]) state_q[i] <= StCplReady;
        if (left_oh[i]) begin
          if (out_q.status == StatusBufferHit) begin
            state_q[i] <= StCopyWait;
          end else begin
            state_q[i] <= StFree;
            hold_q[i]  <= 1'b0;
          end
        end
        if (copy_match_q[i]) begin
          state_q[i] <= StFree;
          hold_q[i]  <= 1'b0;
        end
      end
    end
  end

  // Payload fields are not reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Slots; i++) begin
      if (accept_oh[i]) begin
        op_q[i]     <= hcmd_i.opcode;
        fua_q[i]    <= hcmd_i.fua;
        tag_q[i]    <= hcmd_i.tag;
        lba_q[i]    <= hcmd_i.lba;
        last_q[i]   <= hcmd_i.lba;
        handle_q[i] <= hcmd_i.buf_handle;
        seq_q[i]    <= seq_cur_i;
        status_q[i] <= StatusOk;
      end
      if (i2_valid_q && (i2_slot_q == slot_t'(i))) last_q[i] <= i2_last_q;
      if (i3_oh[i] && !i3_ok_q) status_q[i] <= StatusInvalid;
      if (rsp_oh[i]) begin
        if (rsp_read) ppa_q[i] <= map_rsp_i.old_ppa;
        if (rsp_write) seq_q[i] <= map_rsp_i.seq;
        if (rsp_unmapped) status_q[i] <= StatusUnmapped;
        if (rsp_uncorrectable) status_q[i] <= StatusUncorrectable;
      end
      if (lk_oh[i] && lookup_rsp_i.hit) begin
        status_q[i] <= StatusBufferHit;
        handle_q[i] <= lookup_rsp_i.buf_handle;
        stage_q[i]  <= lookup_rsp_i.stage_id;
      end
      if (hrd_cpl_oh[i] && hrd_bad) status_q[i] <= StatusUncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics and exceptions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o      <= '0;
      exc_valid_o <= 1'b0;
      exc_o       <= '0;
    end else begin
      stat_o <= '0;
      stat_o[StatHostWrites] <= StatIncWidth'(accept && (hcmd_i.opcode == HostWrite));
      stat_o[StatHostReads] <= StatIncWidth'(accept && (hcmd_i.opcode == HostRead));
      stat_o[StatHostTrims] <= StatIncWidth'(accept && (hcmd_i.opcode == HostTrim));
      stat_o[StatHostFlushes] <= StatIncWidth'(accept && (hcmd_i.opcode == HostFlush));
      stat_o[StatBufferHits] <= StatIncWidth'(lk_hit);
      stat_o[StatUncorrectable] <= StatIncWidth'(rsp_uncorrectable) + StatIncWidth'(hrd_bad);
      stat_o[StatThrottleCycles] <= StatIncWidth'(throttle);
      exc_valid_o <= hrd_bad;
      exc_o.code <= ExcUncorrectable;
      exc_o.info <= 28'(tag_q[hrd_idx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.channels, cfg_i.dies_per_channel, cfg_i.blocks_per_plane,
                        cfg_i.pages_per_block, cfg_i.map_base, cfg_i.bitmap_base, cfg_i.bbt_base,
                        cfg_i.gc_buf_base, cfg_i.gc_buf_count, cfg_i.wm_start_on, cfg_i.wm_start_off,
                        cfg_i.wm_urgent_on, cfg_i.wm_urgent_off, cfg_i.wm_reserve, cfg_i.victim_cost_benefit,
                        map_rsp_i.id[MapReqIdWidth-1:SlotWidth], map_rsp_i.landed, map_rsp_i.new_ppa,
                        hrd_cpl_i.spare, lk_miss};

  `HSW_ASSERT(AcceptIntoFreeSlot, accept |-> state_q[free_idx_q] == StFree)
  `HSW_ASSERT(MapRspForMapWait, map_rsp_valid_i |-> state_q[rsp_idx] == StMapWait)
  `HSW_ASSERT(LookupRspTimed, lookup_rsp_valid_i == lookup_pipe_valid_q[1])
  `HSW_ASSERT(LookupRspForLookup, lookup_rsp_valid_i |-> state_q[lk_idx] == StLookup)
  `HSW_ASSERT(HrdCplForSentRead, hrd_cpl_valid_i |-> state_q[hrd_idx] == StHrdSent)
  `HSW_ASSERT(TrimDoneForTrim, trim_done_valid_i |-> state_q[trim_done_cmd_i] == StTrimWait)
  `HSW_ASSERT(CopyDoneMatchesOne, copy_match_valid_q |-> $onehot(copy_match_q))
  `HSW_ASSERT(ExchangeLanded, rsp_write |-> map_rsp_i.landed)
  `HSW_ASSERT_HANDSHAKE(HcplHandshake, hcpl_valid_o, hcpl_ready_i, hcpl_o)
  // A READ stays on the map port until taken; a waiting EXCHANGE may give the port to a READ
  `HSW_ASSERT(
      MapReadHeld,
      map_req_valid_o && !map_req_ready_i && (map_req_o.op == MapRead) |=> map_req_valid_o && $stable
      (map_req_o))
  `HSW_ASSERT_HANDSHAKE(TrimReqHandshake, trim_req_valid_o, trim_req_ready_i, trim_req_o)
  `HSW_ASSERT_HANDSHAKE(HrdHandshake, hrd_valid_o, hrd_ready_i, hrd_o)
  `HSW_ASSERT_HANDSHAKE(RelHandshake, rel_valid_i, rel_ready_o, rel_handle_i)
  `HSW_ASSERT_KNOWN(HcmdValidKnown, hcmd_valid_i)
  `HSW_ASSERT_KNOWN(MapRspValidKnown, map_rsp_valid_i)
  `HSW_ASSERT_KNOWN(HcplReadyKnown, hcpl_ready_i)

endmodule
