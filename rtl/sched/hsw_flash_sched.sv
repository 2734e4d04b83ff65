// Flash scheduler
//
// GC reads, programs and erases enter the op table, split into one 32-entry bank per channel, and wait on per-die
// lists by class. Host reads wait in a separate 64-entry pool, so a full table never holds a read back. System ops
// from rebuild and the checkpoint take a slot of their own per die and rank just below host reads. Each channel picks
// its next die and op on its own and drives its flash-op port; statuses come back as completions on five shared
// lanes, one channel per lane and cycle, round robin.
module hsw_flash_sched
  import hsw_pkg::*;
  import hsw_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    input  logic           hrd_valid_i,
    output logic           hrd_ready_o,
    input  host_read_req_t hrd_i,
    output logic           hrd_cpl_valid_o,
    output host_read_cpl_t hrd_cpl_o,

    input  logic          gcr_valid_i,
    output logic          gcr_ready_o,
    input  gc_read_req_t  gcr_i,
    output logic          gcr_beat_valid_o,
    output gc_read_beat_t gcr_beat_o,

    input  logic      prog_valid_i,
    output logic      prog_ready_o,
    input  prog_req_t prog_i,
    output logic      prog_cpl_valid_o,
    output prog_cpl_t prog_cpl_o,

    input  logic       erase_valid_i,
    output logic       erase_ready_o,
    input  erase_req_t erase_i,
    output logic       erase_cpl_valid_o,
    output erase_cpl_t erase_cpl_o,

    input  logic        sysop_valid_i,
    output logic        sysop_ready_o,
    input  sysop_req_t  sysop_i,
    output logic        sysop_beat_valid_o,
    input  logic        sysop_beat_ready_i,
    output sysop_beat_t sysop_beat_o,

    output logic      [NumChannels-1:0]                   stg_rd_valid_o,
    output logic      [NumChannels-1:0][StageIdWidth-1:0] stg_rd_id_o,
    output logic      [NumChannels-1:0][UnitIdxWidth-1:0] stg_rd_unit_o,
    input  fop_unit_t [NumChannels-1:0]                   stg_rd_data_i,

    output logic          [NumChannels-1:0] fop_req_valid_o,
    input  logic          [NumChannels-1:0] fop_req_ready_i,
    output fop_req_beat_t [NumChannels-1:0] fop_req_o,
    input  logic          [NumChannels-1:0] fop_sts_valid_i,
    output logic          [NumChannels-1:0] fop_sts_ready_o,
    input  fop_sts_beat_t [NumChannels-1:0] fop_sts_i
);

  `include "hsw_assert.svh"

  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceGcRead = 0;
  localparam int unsigned SourceProg = 1;
  localparam int unsigned SourceErase = 2;
  // The source arrays are padded to the reach of the 2-bit source index, and the spare entry is never valid
  localparam int unsigned SourceSlots = 4;

  // ---------------------------------------------------------------------------
  // Input registers

  logic gcr_head_valid;
  logic gcr_head_pop;
  gc_read_req_t gcr_head;
  logic prog_head_valid;
  logic prog_head_pop;
  prog_req_t prog_head;
  logic erase_head_valid;
  logic erase_head_pop;
  erase_req_t erase_head;

  hsw_fifo #(
      .Width($bits(gc_read_req_t)),
      .Depth(2)
  ) u_gcr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(gcr_valid_i),
      .push_ready_o(gcr_ready_o),
      .push_data_i (gcr_i),
      .pop_valid_o (gcr_head_valid),
      .pop_ready_i (gcr_head_pop),
      .pop_data_o  (gcr_head),
      .count_o     ()
  );

  hsw_fifo #(
      .Width($bits(prog_req_t)),
      .Depth(2)
  ) u_prog_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(prog_valid_i),
      .push_ready_o(prog_ready_o),
      .push_data_i (prog_i),
      .pop_valid_o (prog_head_valid),
      .pop_ready_i (prog_head_pop),
      .pop_data_o  (prog_head),
      .count_o     ()
  );

  hsw_fifo #(
      .Width($bits(erase_req_t)),
      .Depth(2)
  ) u_erase_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(erase_valid_i),
      .push_ready_o(erase_ready_o),
      .push_data_i (erase_i),
      .pop_valid_o (erase_head_valid),
      .pop_ready_i (erase_head_pop),
      .pop_data_o  (erase_head),
      .count_o     ()
  );

  // ---------------------------------------------------------------------------
  // Table entry of each source

  sched_op_t [SourceSlots-1:0] source_op;
  logic [SourceSlots-1:0][ChannelWidth-1:0] source_channel;
  logic [SourceSlots-1:0] source_valid;

  always_comb begin
    source_op = '0;

    source_op[SourceGcRead].op_class = ClassGcRead;
    source_op[SourceGcRead].slot = gcr_head.die[ChannelWidth+:SlotWidth];
    source_op[SourceGcRead].block = gcr_head.block;
    source_op[SourceGcRead].page = gcr_head.page;
    source_op[SourceGcRead].unit_mask = gcr_head.unit_mask;
    source_op[SourceGcRead].buf_idx = gcr_head.buf_idx;
    source_op[SourceGcRead].gc_id = gcr_head.gc_id;

    // System-stream programs share the host class
    source_op[SourceProg].op_class   = (prog_head.stream == StreamGc || prog_head.stream == StreamCold) ?
                                       ClassGcProg : ClassHostProg;
    source_op[SourceProg].slot = prog_head.die[ChannelWidth+:SlotWidth];
    source_op[SourceProg].block = prog_head.block;
    source_op[SourceProg].page = prog_head.page;
    source_op[SourceProg].plane_mask = prog_head.plane_mask;
    source_op[SourceProg].unit_mask = prog_head.unit_mask;
    source_op[SourceProg].stage_id = prog_head.stage_id;

    source_op[SourceErase].op_class = ClassErase;
    source_op[SourceErase].slot = erase_head.die[ChannelWidth+:SlotWidth];
    source_op[SourceErase].block = erase_head.block;
    source_op[SourceErase].plane_mask = erase_head.plane_mask;
  end

  assign source_channel[SourceGcRead] = gcr_head.die[ChannelWidth-1:0];
  assign source_channel[SourceProg]   = prog_head.die[ChannelWidth-1:0];
  assign source_channel[SourceErase]  = erase_head.die[ChannelWidth-1:0];
  assign source_channel[SourceSlots-1:NumSources] = '0;

  // ---------------------------------------------------------------------------
  // Accept one op per cycle, round robin over the sources

  logic [NumChannels-1:0] bank_full;
  logic [1:0] source_rr_q;
  logic accept;
  logic [1:0] accept_source;
  logic [NumSources-1:0][1:0] step_source;
  logic [NumSources-1:0] step_valid;

  assign source_valid[SourceGcRead] = gcr_head_valid && !bank_full[source_channel[SourceGcRead]];
  assign source_valid[SourceProg]   = prog_head_valid && !bank_full[source_channel[SourceProg]];
  assign source_valid[SourceErase]  = erase_head_valid && !bank_full[source_channel[SourceErase]];
  assign source_valid[SourceSlots-1:NumSources] = '0;

  // Source of each step after the last accepted one
  for (genvar step = 1; step <= NumSources; step++) begin : g_step
    logic [2:0] sum;
    logic [1:0] candidate;

    always_comb begin
      sum = 3'(source_rr_q) + 3'(step);
      candidate = (sum >= 3'(NumSources)) ? 2'(sum - 3'(NumSources)) : 2'(sum);
    end

    assign step_source[step-1] = candidate;
    assign step_valid[step-1]  = source_valid[candidate];

    `HSW_ASSERT(CandidateInRange, candidate < 2'(NumSources))
  end

  always_comb begin
    accept        = 1'b0;
    accept_source = '0;
    for (int step = NumSources; step >= 1; step--) begin
      if (step_valid[step-1]) begin
        accept        = 1'b1;
        accept_source = step_source[step-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_rr_q <= 2'(NumSources - 1);
    end else if (accept) begin
      source_rr_q <= accept_source;
    end
  end

  assign gcr_head_pop   = accept && (accept_source == 2'(SourceGcRead));
  assign prog_head_pop  = accept && (accept_source == 2'(SourceProg));
  assign erase_head_pop = accept && (accept_source == 2'(SourceErase));

  // ---------------------------------------------------------------------------
  // Host-read pool

  logic [NumDies-1:0] read_pending;
  logic [NumDies-1:0] read_pushed;
  logic [NumChannels-1:0] read_pop;
  logic [NumChannels-1:0][SlotWidth-1:0] read_pop_slot;
  host_read_entry_t [NumChannels-1:0] read_entry;

  hsw_sched_read_pool u_read_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hrd_valid_i),
      .push_ready_o(hrd_ready_o),
      .push_i      (hrd_i),
      .pending_o   (read_pending),
      .pushed_o    (read_pushed),
      .pop_valid_i (read_pop),
      .pop_slot_i  (read_pop_slot),
      .entry_o     (read_entry)
  );

  // ---------------------------------------------------------------------------
  // System ops go straight to their die's slot, which holds one op until its status has left

  logic [NumDies-1:0] sys_used;
  logic [NumChannels-1:0][DiesPerChannel-1:0] chan_sys_used;
  logic sys_live_q;
  logic sys_accept;

  for (genvar d = 0; d < NumDies; d++) begin : g_sys_used
    assign sys_used[d] = chan_sys_used[d%NumChannels][d/NumChannels];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_live_q <= 1'b0;
    end else begin
      sys_live_q <= 1'b1;
    end
  end

  assign sysop_ready_o = sys_live_q && !sys_used[sysop_i.die];
  assign sys_accept    = sysop_valid_i && sysop_ready_o;

  // ---------------------------------------------------------------------------
  // Channels

  logic [NumChannels-1:0][NumLanes-1:0] lane_req;
  logic [NumChannels-1:0][NumLanes-1:0] lane_gnt;
  host_read_cpl_t [NumChannels-1:0] chan_hrd_cpl;
  gc_read_beat_t [NumChannels-1:0] chan_gcr_beat;
  prog_cpl_t [NumChannels-1:0] chan_prog_cpl;
  erase_cpl_t [NumChannels-1:0] chan_erase_cpl;
  sysop_beat_t [NumChannels-1:0] chan_sys_beat;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    logic [DiesPerChannel-1:0] pending;
    logic [DiesPerChannel-1:0] pushed;

    for (genvar j = 0; j < DiesPerChannel; j++) begin : g_pending
      assign pending[j] = read_pending[j*NumChannels+c];
      assign pushed[j]  = read_pushed[j*NumChannels+c];
    end

    hsw_sched_channel #(
        .Channel(c)
    ) u_channel (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .gc_buf_base_i  (cfg_i.gc_buf_base),
        .acc_valid_i    (accept && (source_channel[accept_source] == ChannelWidth'(c))),
        .acc_op_i       (source_op[accept_source]),
        .full_o         (bank_full[c]),
        .sys_acc_valid_i(sys_accept && (sysop_i.die[ChannelWidth-1:0] == ChannelWidth'(c))),
        .sys_acc_i      (sysop_i),
        .sys_used_o     (chan_sys_used[c]),
        .hr_pending_i   (pending),
        .hr_push_i      (pushed),
        .hr_pop_o       (read_pop[c]),
        .hr_pop_slot_o  (read_pop_slot[c]),
        .hr_entry_i     (read_entry[c]),
        .stg_rd_valid_o (stg_rd_valid_o[c]),
        .stg_rd_id_o    (stg_rd_id_o[c]),
        .stg_rd_unit_o  (stg_rd_unit_o[c]),
        .stg_rd_data_i  (stg_rd_data_i[c]),
        .fop_req_valid_o(fop_req_valid_o[c]),
        .fop_req_ready_i(fop_req_ready_i[c]),
        .fop_req_o      (fop_req_o[c]),
        .fop_sts_valid_i(fop_sts_valid_i[c]),
        .fop_sts_ready_o(fop_sts_ready_o[c]),
        .fop_sts_i      (fop_sts_i[c]),
        .cpl_req_o      (lane_req[c]),
        .cpl_gnt_i      (lane_gnt[c]),
        .hrd_cpl_o      (chan_hrd_cpl[c]),
        .gcr_beat_o     (chan_gcr_beat[c]),
        .prog_cpl_o     (chan_prog_cpl[c]),
        .erase_cpl_o    (chan_erase_cpl[c]),
        .sys_beat_o     (chan_sys_beat[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Completion lanes, round robin over the channels

  logic [NumLanes-1:0][ChannelWidth-1:0] lane_rr_q;
  logic [NumLanes-1:0] lane_any;
  logic [NumLanes-1:0][ChannelWidth-1:0] lane_winner;

  always_comb begin
    lane_gnt    = '0;
    lane_any    = '0;
    lane_winner = '0;
    for (int l = 0; l < NumLanes; l++) begin
      for (int step = NumChannels; step >= 1; step--) begin
        logic [ChannelWidth-1:0] candidate;
        candidate = lane_rr_q[l] + ChannelWidth'(step);
        if (lane_req[candidate][l]) begin
          lane_any[l]    = 1'b1;
          lane_winner[l] = candidate;
        end
      end
      if (lane_any[l]) lane_gnt[lane_winner[l]][l] = 1'b1;
    end
    // A system-op beat is granted only while the issuer can take one more in the next cycle
    if (!sysop_beat_ready_i) begin
      lane_any[LaneSys] = 1'b0;
      for (int c = 0; c < NumChannels; c++) lane_gnt[c][LaneSys] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rr_q         <= '1;
      hrd_cpl_valid_o   <= 1'b0;
      gcr_beat_valid_o  <= 1'b0;
      prog_cpl_valid_o  <= 1'b0;
      erase_cpl_valid_o <= 1'b0;
      sysop_beat_valid_o <= 1'b0;
      sysop_beat_o      <= '0;
      hrd_cpl_o         <= '0;
      gcr_beat_o        <= '0;
      prog_cpl_o        <= '0;
      erase_cpl_o       <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_any[l]) lane_rr_q[l] <= lane_winner[l];
      end
      hrd_cpl_valid_o   <= lane_any[LaneHostRead];
      gcr_beat_valid_o  <= lane_any[LaneGcBeat];
      prog_cpl_valid_o  <= lane_any[LaneProg];
      erase_cpl_valid_o <= lane_any[LaneErase];
      sysop_beat_valid_o <= lane_any[LaneSys];
      if (lane_any[LaneSys]) sysop_beat_o <= chan_sys_beat[lane_winner[LaneSys]];
      if (lane_any[LaneHostRead]) hrd_cpl_o <= chan_hrd_cpl[lane_winner[LaneHostRead]];
      if (lane_any[LaneGcBeat]) gcr_beat_o <= chan_gcr_beat[lane_winner[LaneGcBeat]];
      if (lane_any[LaneProg]) prog_cpl_o <= chan_prog_cpl[lane_winner[LaneProg]];
      if (lane_any[LaneErase]) erase_cpl_o <= chan_erase_cpl[lane_winner[LaneErase]];
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // Checks
  `HSW_ASSERT(AcceptIntoRoom, accept |-> !bank_full[source_channel[accept_source]])
  `HSW_ASSERT(AcceptSourceInRange, accept_source < 2'(NumSources))
  `HSW_ASSERT_HANDSHAKE(HrdHandshake, hrd_valid_i, hrd_ready_o, hrd_i)
  `HSW_ASSERT_HANDSHAKE(GcrHandshake, gcr_valid_i, gcr_ready_o, gcr_i)
  `HSW_ASSERT_HANDSHAKE(ProgHandshake, prog_valid_i, prog_ready_o, prog_i)
  `HSW_ASSERT_HANDSHAKE(EraseHandshake, erase_valid_i, erase_ready_o, erase_i)
  `HSW_ASSERT(GcReadHasUnits, gcr_valid_i |-> gcr_i.unit_mask != '0)
  `HSW_ASSERT(ProgHasUnits, prog_valid_i |-> prog_i.unit_mask != '0)
  `HSW_ASSERT_HANDSHAKE(SysopHandshake, sysop_valid_i, sysop_ready_o, sysop_i)
  `HSW_ASSERT(SysopReadHasUnits, sysop_valid_i && (sysop_i.opcode == FopRead) |-> sysop_i.unit_mask != '0)
  `HSW_ASSERT(SysopProgramHasUnits, sysop_valid_i && (sysop_i.opcode == FopProgram) |-> sysop_i.unit_mask != '0)
  `HSW_ASSERT_KNOWN(CplValidKnown, {hrd_cpl_valid_o, gcr_beat_valid_o, prog_cpl_valid_o,
                                    erase_cpl_valid_o, sysop_beat_valid_o})

endmodule
