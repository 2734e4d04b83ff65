// Status side of a flash scheduler channel: status FIFO, header decode and the completion lanes
//
// A status header is matched to its die by op_id: host reads and system ops carry their die in the id, and a
// table op is found by its bank index among the busy dies. The header and its unit beats then pass one at a time
// through an output register to their completion lane, and the grant of the last one frees the die.
module hsw_sched_status
  import hsw_pkg::*;
  import hsw_sched_pkg::*;
#(
    parameter int unsigned Channel = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          fop_sts_valid_i,
    output logic          fop_sts_ready_o,
    input  fop_sts_beat_t fop_sts_i,

    // Die state
    input logic      [DiesPerChannel-1:0]                    table_busy_i,
    input op_class_e [DiesPerChannel-1:0]                    table_class_i,
    input logic      [DiesPerChannel-1:0][  BankIdWidth-1:0] table_index_i,
    input logic      [DiesPerChannel-1:0][ DiePageUnits-1:0] table_mask_i,
    input logic      [DiesPerChannel-1:0][ StageIdWidth-1:0] table_tag_i,
    input logic      [DiesPerChannel-1:0][   BlockWidth-1:0] table_block_i,
    input logic      [DiesPerChannel-1:0]                    read_busy_i,
    input logic      [DiesPerChannel-1:0][   CmdIdWidth-1:0] read_cmd_i,
    input logic      [DiesPerChannel-1:0][SysOpTagWidth-1:0] sys_tag_i,

    // Ops finished by this beat
    output logic                 read_done_o,
    output logic                 table_done_o,
    output logic                 sys_done_o,
    output logic [SlotWidth-1:0] done_slot_o,
    output logic [  BankOps-1:0] release_mask_o,

    // Completion lanes
    output logic           [NumLanes-1:0] cpl_req_o,
    input  logic           [NumLanes-1:0] cpl_gnt_i,
    output host_read_cpl_t                hrd_cpl_o,
    output gc_read_beat_t                 gcr_beat_o,
    output prog_cpl_t                     prog_cpl_o,
    output erase_cpl_t                    erase_cpl_o,
    output sysop_beat_t                   sys_beat_o
);

  `include "hsw_assert.svh"

  function automatic logic [UnitIdxWidth-1:0] lowest_unit(logic [DiePageUnits-1:0] mask);
    logic [UnitIdxWidth-1:0] index;
    index = '0;
    for (int i = DiePageUnits - 1; i >= 0; i--) begin
      if (mask[i]) index = UnitIdxWidth'(i);
    end
    return index;
  endfunction

  logic sts_valid;
  logic sts_pop;
  fop_sts_beat_t sts_beat;
  fop_sts_hdr_t sts_hdr;
  fop_sts_unit_t sts_unit;

  // Keep the status port closed while in reset; an empty FIFO would otherwise show ready
  logic sts_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sts_live_q <= 1'b0;
    end else begin
      sts_live_q <= 1'b1;
    end
  end

  hsw_fifo #(
      .Width($bits(fop_sts_beat_t)),
      .Depth(2)
  ) u_sts_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (!sts_live_q),
      .push_valid_i(fop_sts_valid_i),
      .push_ready_o(fop_sts_ready_o),
      .push_data_i (fop_sts_i),
      .pop_valid_o (sts_valid),
      .pop_ready_i (sts_pop),
      .pop_data_o  (sts_beat),
      .count_o     ()
  );

  assign sts_hdr  = fop_sts_hdr_t'(sts_beat.data[FopStsHdrWidth-1:0]);
  assign sts_unit = fop_sts_unit_t'(sts_beat.data);

  logic sts_body_q;
  logic sts_host_q;
  logic sts_sys_q;
  logic [SlotWidth-1:0] sts_slot_q;
  logic [DiePageUnits-1:0] sts_mask_q;

  // Die of a table-op status
  logic [DiesPerChannel-1:0] match;
  logic [SlotWidth-1:0] match_slot;
  logic hdr_host;
  logic hdr_sys;
  logic [SlotWidth-1:0] hdr_slot;

  always_comb begin
    match_slot = '0;
    for (int j = 0; j < DiesPerChannel; j++) begin
      match[j] = table_busy_i[j] && (table_index_i[j] == sts_hdr.op_id[BankIdWidth-1:0]);
      if (match[j]) match_slot = SlotWidth'(j);
    end
  end

  assign hdr_sys  = sts_hdr.op_id >= FlashOpIdWidth'(SysOpBase);
  assign hdr_host = (sts_hdr.op_id >= FlashOpIdWidth'(HostReadOpBase)) && !hdr_sys;
  assign hdr_slot = (hdr_host || hdr_sys) ? sts_hdr.op_id[ChannelWidth+:SlotWidth] : match_slot;

  logic [UnitIdxWidth-1:0] sts_unit_index;
  logic sts_unit_last;

  assign sts_unit_index = lowest_unit(sts_mask_q);
  assign sts_unit_last  = (sts_mask_q & (sts_mask_q - 1'b1)) == '0;

  // Lane requests. A beat that needs a lane moves into the output register when it is free.
  logic [NumLanes-1:0] lane_want;
  logic out_free;
  logic read_done;
  logic table_done;
  logic sys_done;
  logic [SlotWidth-1:0] done_slot;

  always_comb begin
    lane_want = '0;
    sts_pop   = 1'b0;
    if (sts_valid) begin
      if (sts_body_q) begin
        if (sts_host_q) begin
          lane_want[LaneHostRead] = 1'b1;
          sts_pop = out_free;
        end else if (sts_sys_q) begin
          lane_want[LaneSys] = 1'b1;
          sts_pop = out_free;
        end else begin
          lane_want[LaneGcBeat] = 1'b1;
          sts_pop = out_free;
        end
      end else if (hdr_host) begin
        // A read header with no unit beats completes from the header alone
        lane_want[LaneHostRead] = sts_beat.last;
        sts_pop = !sts_beat.last || out_free;
      end else if (hdr_sys) begin
        lane_want[LaneSys] = 1'b1;
        sts_pop = out_free;
      end else begin
        unique case (table_class_i[hdr_slot])
          ClassErase: begin
            lane_want[LaneErase] = 1'b1;
            sts_pop = out_free;
          end
          ClassGcRead: begin
            sts_pop = 1'b1;
          end
          default: begin
            lane_want[LaneProg] = 1'b1;
            sts_pop = out_free;
          end
        endcase
      end
    end
  end

  assign done_slot = sts_body_q ? sts_slot_q : hdr_slot;
  assign read_done = sts_pop && (sts_body_q ? sts_host_q : (hdr_host && sts_beat.last));
  assign table_done = sts_pop && (sts_body_q ? (!sts_host_q && !sts_sys_q && (sts_unit_last || sts_beat.last)) :
                                               (!hdr_host && !hdr_sys && (table_class_i[hdr_slot] != ClassGcRead)));
  assign sys_done = sts_pop && (sts_body_q ? (sts_sys_q && (sts_unit_last || sts_beat.last)) :
                                             (hdr_sys && sts_beat.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sts_body_q <= 1'b0;
      sts_host_q <= 1'b0;
      sts_sys_q  <= 1'b0;
      sts_slot_q <= '0;
      sts_mask_q <= '0;
    end else if (sts_pop) begin
      if (!sts_body_q) begin
        sts_body_q <= !sts_beat.last;
        sts_host_q <= hdr_host;
        sts_sys_q  <= hdr_sys;
        sts_slot_q <= hdr_slot;
        sts_mask_q <= table_mask_i[hdr_slot];
      end else begin
        sts_mask_q[sts_unit_index] <= 1'b0;
        if (sts_beat.last || (!sts_host_q && sts_unit_last)) sts_body_q <= 1'b0;
      end
    end
  end


  host_read_cpl_t hrd_cpl;
  gc_read_beat_t gcr_beat;
  prog_cpl_t prog_cpl;
  erase_cpl_t erase_cpl;
  sysop_beat_t sys_beat;

  // Lane payloads
  always_comb begin
    hrd_cpl.cmd_id = read_cmd_i[done_slot];
    if (sts_body_q) begin
      hrd_cpl.result = sts_unit.result;
      hrd_cpl.spare  = sts_unit.spare;
    end else begin
      hrd_cpl.result = sts_hdr.result;
      hrd_cpl.spare  = '0;
    end
  end

  assign gcr_beat.gc_id         = table_tag_i[sts_slot_q][GcReadIdWidth-1:0];
  assign gcr_beat.unit          = sts_unit_index;
  assign gcr_beat.last          = sts_unit_last;
  assign gcr_beat.result        = sts_unit.result;
  assign gcr_beat.spare         = sts_unit.spare;

  assign prog_cpl.stage_id      = table_tag_i[hdr_slot];
  assign prog_cpl.result        = sts_hdr.result;
  assign prog_cpl.plane_result  = sts_hdr.plane_result;

  assign erase_cpl.die          = {hdr_slot, ChannelWidth'(Channel)};
  assign erase_cpl.block        = table_block_i[hdr_slot];
  assign erase_cpl.result       = sts_hdr.result;
  assign erase_cpl.plane_result = sts_hdr.plane_result;

  always_comb begin
    sys_beat.tag    = sys_tag_i[done_slot];
    sys_beat.die    = {done_slot, ChannelWidth'(Channel)};
    sys_beat.header = !sts_body_q;
    if (sts_body_q) begin
      sys_beat.unit         = sts_unit_index;
      sys_beat.last         = sts_unit_last || sts_beat.last;
      sys_beat.result       = sts_unit.result;
      sys_beat.plane_result = '0;
      sys_beat.spare        = sts_unit.spare;
    end else begin
      sys_beat.unit         = '0;
      sys_beat.last         = sts_beat.last;
      sys_beat.result       = sts_hdr.result;
      sys_beat.plane_result = sts_hdr.plane_result;
      sys_beat.spare        = '0;
    end
  end


  // ---------------------------------------------------------------------------
  // Output register

  // Lane requests and payloads leave from a register, and the beat's effects on the die state follow its grant.
  // This keeps the status decode out of the scheduler's lane arbitration, at one cycle more per completion.
  logic out_valid_q;
  logic [NumLanes-1:0] out_req_q;
  logic out_read_done_q;
  logic out_table_done_q;
  logic out_sys_done_q;
  logic [SlotWidth-1:0] out_slot_q;
  logic [BankIdWidth-1:0] out_index_q;
  logic out_take;
  logic out_load;

  assign out_take = out_valid_q && ((cpl_gnt_i & out_req_q) != '0);
  assign out_free = !out_valid_q || out_take;
  assign out_load = sts_pop && (lane_want != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q      <= 1'b0;
      out_req_q        <= '0;
      out_read_done_q  <= 1'b0;
      out_table_done_q <= 1'b0;
      out_sys_done_q   <= 1'b0;
      out_slot_q       <= '0;
      out_index_q      <= '0;
    end else if (out_free) begin
      out_valid_q <= out_load;
      if (out_load) begin
        out_req_q        <= lane_want;
        out_read_done_q  <= read_done;
        out_table_done_q <= table_done;
        out_sys_done_q   <= sys_done;
        out_slot_q       <= done_slot;
        out_index_q      <= table_index_i[done_slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && out_load) begin
      hrd_cpl_o   <= hrd_cpl;
      gcr_beat_o  <= gcr_beat;
      prog_cpl_o  <= prog_cpl;
      erase_cpl_o <= erase_cpl;
      sys_beat_o  <= sys_beat;
    end
  end

  assign cpl_req_o    = out_valid_q ? out_req_q : '0;
  assign read_done_o  = out_take && out_read_done_q;
  assign table_done_o = out_take && out_table_done_q;
  assign sys_done_o   = out_take && out_sys_done_q;
  assign done_slot_o  = out_slot_q;

  always_comb begin
    release_mask_o = '0;
    if (table_done_o) release_mask_o[out_index_q] = 1'b1;
  end

  `HSW_ASSERT(TableStatusMatchesOneDie, sts_valid && !sts_body_q && !hdr_host && !hdr_sys |-> $onehot(match))
  `HSW_ASSERT(
      SysStatusOnChannel,
      sts_valid && !sts_body_q && hdr_sys |-> sts_hdr.op_id[ChannelWidth-1:0] == ChannelWidth'(Channel))
  `HSW_ASSERT(
      HostStatusOnBusyDie,
      sts_valid && !sts_body_q && hdr_host |-> read_busy_i[hdr_slot] && sts_hdr.op_id[ChannelWidth-1:0] == ChannelWidth'(Channel))
  `HSW_ASSERT(OneLaneAtATime, $onehot0(cpl_req_o))
  `HSW_ASSERT(GrantOnlyRequested, (cpl_gnt_i & ~cpl_req_o) == '0)
  `HSW_ASSERT(OutHeldUntilGranted, out_valid_q && !out_take |=> out_valid_q && $stable(out_req_q))
  `HSW_ASSERT(DoneDieBusy, table_done_o |-> table_busy_i[done_slot_o])
  `HSW_ASSERT_HANDSHAKE(StsHandshake, fop_sts_valid_i, fop_sts_ready_o, fop_sts_i)
  `HSW_ASSERT_KNOWN(StsReadyKnown, fop_sts_ready_o)

endmodule
