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
    output logic throttled_o,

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

  // A command lands in a register at the port and enters the table a cycle later. The port is far from most of
  // the 64 entries, so the table never takes it straight from the port. The credit check, the flush's
  // sequence and the host statistics are taken at the port. A command taken in the cycle that READY falls still enters the table, since
  // the format drain counts it from the port handshake and waits for its completion.
  logic      port_take;
  logic      cmd_valid_q;
  host_cmd_t cmd_q;
  logic      cmd_credited_q;
  seq_t      cmd_seq_q;
  logic      free_avail_q;
  slot_t     free_idx_q;
  logic      accept;
  logic      is_write_in;
  logic      write_credited;

  assign accept = cmd_valid_q && free_avail_q;
  assign hcmd_ready_o = ready_i && (!cmd_valid_q || accept);
  assign port_take = hcmd_valid_i && hcmd_ready_o;
  assign is_write_in = cmd_q.opcode == HostWrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (port_take) begin
      cmd_valid_q <= 1'b1;
    end else if (accept) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_take) begin
      cmd_q          <= hcmd_i;
      cmd_credited_q <= write_credited;
      cmd_seq_q      <= seq_cur_i;
    end
  end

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
      .write_accept_i  (port_take && (hcmd_i.opcode == HostWrite)),
      .write_credited_o(write_credited),
      .write_done_i    (write_done),
      .credit_o        (hcmd_wr_credit_o),
      .throttle_o      (throttle)
  );

  assign throttled_o = throttle;

  // ---------------------------------------------------------------------------
  // Insertion pipeline
  logic      last_valid;
  slot_t     last_slot;
  lba_t      last_lba;
  logic      ins_valid;
  slot_t     ins_slot;
  logic      ins_ok;
  slot_vec_t ins_match;

  hsw_intake_insert u_insert (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lba_count_i (cfg_i.lba_count),
      .accept_i    (accept),
      .slot_i      (free_idx_q),
      .op_in_i     (cmd_q.opcode),
      .lba_in_i    (cmd_q.lba),
      .count_in_i  (cmd_q.count),
      .credit_ok_i (!is_write_in || cmd_credited_q),
      .in_use_i    (in_use),
      .pending_i   (pending_q),
      .op_i        (op_q),
      .lba_i       (lba_q),
      .last_i      (last_q),
      .last_valid_o(last_valid),
      .last_slot_o (last_slot),
      .last_o      (last_lba),
      .done_valid_o(ins_valid),
      .done_slot_o (ins_slot),
      .done_ok_o   (ins_ok),
      .done_match_o(ins_match)
  );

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

  slot_vec_t read_elig;
  slot_vec_t write_elig;
  slot_vec_t map_pick_oh;
  slot_vec_t trim_pick_oh;
  slot_vec_t hrd_pick_oh;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      read_elig[i]  = map_elig[i] && (op_q[i] == HostRead);
      write_elig[i] = map_elig[i] && (op_q[i] == HostWrite);
    end
  end

  hsw_intake_map_issue u_map_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_elig_i    (read_elig),
      .write_elig_i   (write_elig),
      .lba_i          (lba_q),
      .handle_i       (handle_q),
      .fua_i          (fua_q),
      .trim_win_i     (trim_win_i),
      .map_req_valid_o(map_req_valid_o),
      .map_req_ready_i(map_req_ready_i),
      .map_req_o      (map_req_o),
      .taken_o        (map_pick_oh)
  );

  // Issue: trims
  hsw_intake_trim_issue u_trim_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .elig_i          (trim_elig),
      .lba_i           (lba_q),
      .last_i          (last_q),
      .trim_req_valid_o(trim_req_valid_o),
      .trim_req_ready_i(trim_req_ready_i),
      .trim_req_o      (trim_req_o),
      .taken_o         (trim_pick_oh)
  );

  // Issue: host reads that missed staging
  hsw_intake_read_issue u_read_issue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .elig_i     (hrd_elig),
      .ppa_i      (ppa_q),
      .handle_i   (handle_q),
      .hrd_valid_o(hrd_valid_o),
      .hrd_ready_i(hrd_ready_i),
      .hrd_o      (hrd_o),
      .taken_o    (hrd_pick_oh)
  );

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
  slot_vec_t cpl_pick_oh;
  logic      cmd_left;
  slot_t     out_idx;

  hsw_intake_cpl u_cpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .elig_i      (cpl_elig),
      .tag_i       (tag_q),
      .status_i    (status_q),
      .handle_i    (handle_q),
      .rel_valid_i (rel_valid_i),
      .rel_ready_o (rel_ready_o),
      .rel_handle_i(rel_handle_i),
      .hcpl_valid_o(hcpl_valid_o),
      .hcpl_ready_i(hcpl_ready_i),
      .hcpl_o      (hcpl_o),
      .taken_o     (cpl_pick_oh),
      .cmd_left_o  (cmd_left),
      .left_idx_o  (out_idx)
  );

  assign write_done = cmd_left && credited_q[out_idx];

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
  slot_vec_t ins_oh;
  slot_vec_t rsp_oh;
  slot_vec_t lk_oh;
  slot_vec_t hrd_cpl_oh;
  slot_vec_t trim_done_oh;
  slot_vec_t dur_oh;
  slot_vec_t left_oh;
  slot_vec_t pending_d;

  assign accept_oh = slot_onehot(accept, free_idx_q);
  assign ins_oh = slot_onehot(ins_valid, ins_slot);
  assign rsp_oh = slot_onehot(map_rsp_valid_i, rsp_idx);
  assign lk_oh = slot_onehot(lookup_rsp_valid_i, lk_idx);
  assign hrd_cpl_oh = slot_onehot(hrd_cpl_valid_i, hrd_idx);
  assign trim_done_oh = slot_onehot(trim_done_valid_i, trim_done_cmd_i);
  assign dur_oh = slot_onehot(dur_done, scan_idx_q);
  assign left_oh = slot_onehot(cmd_left, out_idx);

  always_comb begin
    pending_d = pending_q;
    pending_d &= ~rsp_oh;
    pending_d &= ~trim_done_oh;
    if (ins_valid && !ins_ok) pending_d &= ~ins_oh;
    if (accept) pending_d[free_idx_q] = cmd_q.opcode != HostFlush;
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
        if (ins_oh[i]) dep_q[i] <= ins_match & pending_d;

        if (accept_oh[i]) begin
          state_q[i]    <= (cmd_q.opcode == HostFlush) ? StDurable : StNew;
          credited_q[i] <= is_write_in && cmd_credited_q;
          hold_q[i]     <= 1'b0;
        end
        if (ins_oh[i]) state_q[i] <= ins_ok ? StWait : StCplReady;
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
          if (hcpl_o.status == StatusBufferHit) begin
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
        op_q[i]     <= cmd_q.opcode;
        fua_q[i]    <= cmd_q.fua;
        tag_q[i]    <= cmd_q.tag;
        lba_q[i]    <= cmd_q.lba;
        last_q[i]   <= cmd_q.lba;
        handle_q[i] <= cmd_q.buf_handle;
        seq_q[i]    <= cmd_seq_q;
        status_q[i] <= StatusOk;
      end
      if (last_valid && (last_slot == slot_t'(i))) last_q[i] <= last_lba;
      if (ins_oh[i] && !ins_ok) status_q[i] <= StatusInvalid;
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
      stat_o[StatHostWrites] <= StatIncWidth'(port_take && (hcmd_i.opcode == HostWrite));
      stat_o[StatHostReads] <= StatIncWidth'(port_take && (hcmd_i.opcode == HostRead));
      stat_o[StatHostTrims] <= StatIncWidth'(port_take && (hcmd_i.opcode == HostTrim));
      stat_o[StatHostFlushes] <= StatIncWidth'(port_take && (hcmd_i.opcode == HostFlush));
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
  `HSW_ASSERT(CmdHeldUntilAccepted, cmd_valid_q && !accept |=> cmd_valid_q && $stable(cmd_q))
  `HSW_ASSERT(MapRspForMapWait, map_rsp_valid_i |-> state_q[rsp_idx] == StMapWait)
  `HSW_ASSERT(LookupRspTimed, lookup_rsp_valid_i == lookup_pipe_valid_q[1])
  `HSW_ASSERT(LookupRspForLookup, lookup_rsp_valid_i |-> state_q[lk_idx] == StLookup)
  `HSW_ASSERT(HrdCplForSentRead, hrd_cpl_valid_i |-> state_q[hrd_idx] == StHrdSent)
  `HSW_ASSERT(TrimDoneForTrim, trim_done_valid_i |-> state_q[trim_done_cmd_i] == StTrimWait)
  // A copy-done owed from before a reset matches no entry and is dropped
  `HSW_ASSERT(CopyDoneMatchesAtMostOne, copy_match_valid_q |-> $onehot0(copy_match_q))
  `HSW_ASSERT(ExchangeLanded, rsp_write |-> map_rsp_i.landed)
  `HSW_ASSERT_KNOWN(HcmdValidKnown, hcmd_valid_i)
  `HSW_ASSERT_KNOWN(MapRspValidKnown, map_rsp_valid_i)
  `HSW_ASSERT_KNOWN(HcplReadyKnown, hcpl_ready_i)

endmodule
