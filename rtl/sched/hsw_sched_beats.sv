// Request side of a flash scheduler channel: op load, unit beat generation and the request FIFO
//
// A picked op is loaded one cycle after its pick, when the op RAM, the system-op RAM and the host-read pool
// have answered, and its header goes into the request FIFO. Its unit beats follow, from staging for programs
// and generated here for reads and system ops, as long as the FIFO keeps room for the staging reads in flight.
module hsw_sched_beats
  import hsw_pkg::*;
  import hsw_sched_pkg::*;
#(
    parameter int unsigned Channel = 0
) (
    input logic    clk_i,
    input logic    rst_ni,
    input handle_t gc_buf_base_i,

    // Pick
    output logic                         can_pick_o,
    input  logic                         pick_read_i,
    input  logic                         pick_table_i,
    input  logic                         pick_sys_i,
    input  logic                         pick_suspend_i,
    input  logic       [  SlotWidth-1:0] pick_slot_i,
    input  logic       [BankIdWidth-1:0] pick_head_i,
    input  op_class_e                    pick_class_i,

    // Op being loaded, for the die's completion details
    output logic                 load_o,
    output logic                 load_read_o,
    output logic                 load_sys_o,
    output logic [SlotWidth-1:0] load_slot_o,
    output op_class_e            load_class_o,
    output logic      [DiePageUnits-1:0] load_sys_mask_o,

    // Sources of the op
    input sched_op_t        ram_rdata_i,
    input host_read_entry_t hr_entry_i,
    input logic             sys_acc_valid_i,
    input sysop_req_t       sys_acc_i,

    // Staged program data
    output logic                         stg_rd_valid_o,
    output logic      [StageIdWidth-1:0] stg_rd_id_o,
    output logic      [UnitIdxWidth-1:0] stg_rd_unit_o,
    input  fop_unit_t                    stg_rd_data_i,

    output logic          fop_req_valid_o,
    input  logic          fop_req_ready_i,
    output fop_req_beat_t fop_req_o
);

  `include "hsw_assert.svh"

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth) + 1;
  localparam int unsigned DataRefAddrWidth = $bits(dram_addr_t);

  function automatic logic [UnitIdxWidth-1:0] lowest_unit(logic [DiePageUnits-1:0] mask);
    logic [UnitIdxWidth-1:0] index;
    index = '0;
    for (int i = DiePageUnits - 1; i >= 0; i--) begin
      if (mask[i]) index = UnitIdxWidth'(i);
    end
    return index;
  endfunction

  function automatic logic [NumPlanes-1:0] planes_of(logic [DiePageUnits-1:0] mask);
    logic [NumPlanes-1:0] planes;
    for (int p = 0; p < NumPlanes; p++) begin
      planes[p] = |mask[p*UnitsPerPage+:UnitsPerPage];
    end
    return planes;
  endfunction

  logic [OutCountWidth-1:0] out_count;
  logic load_q;
  logic gen_busy_q;
  logic landing_q;

  assign can_pick_o = !load_q && !gen_busy_q && ((out_count + OutCountWidth'(landing_q)) < OutCountWidth'(OutDepth - 1));

  logic load_read_q;
  logic load_sys_q;
  logic load_suspend_q;
  logic [SlotWidth-1:0] load_slot_q;
  logic [BankIdWidth-1:0] load_index_q;
  op_class_e load_class_q;

  logic [DiePageUnits-1:0] gen_mask_q;
  logic gen_read_q;
  logic gen_host_q;
  handle_t gen_handle_q;
  logic [DiePageUnits-1:0][GcBufIdxWidth-1:0] gen_buf_idx_q;
  logic [StageIdWidth-1:0] gen_stage_q;
  logic landing_last_q;
  logic gen_sys_q;
  logic gen_pad_q;
  logic gen_prog_q;
  dram_addr_t gen_addr_q;
  spare_t gen_spare_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q         <= 1'b0;
      load_read_q    <= 1'b0;
      load_sys_q     <= 1'b0;
      load_suspend_q <= 1'b0;
      load_slot_q    <= '0;
      load_index_q   <= '0;
      load_class_q   <= ClassHostProg;
    end else begin
      load_q <= pick_read_i || pick_table_i || pick_sys_i;
      if (pick_read_i || pick_table_i || pick_sys_i) begin
        load_read_q    <= pick_read_i;
        load_sys_q     <= pick_sys_i;
        load_suspend_q <= pick_suspend_i;
        load_slot_q    <= pick_slot_i;
        load_index_q   <= pick_head_i;
        load_class_q   <= pick_class_i;
      end
    end
  end

  // System op payloads, one per die
  sys_entry_t sys_wdata;
  sys_entry_t sys_rdata;

  always_comb begin
    sys_wdata.opcode     = sys_acc_i.opcode;
    sys_wdata.plane_mask = sys_acc_i.plane_mask;
    sys_wdata.block      = sys_acc_i.block;
    sys_wdata.page       = sys_acc_i.page;
    sys_wdata.unit_mask  = sys_acc_i.unit_mask;
    sys_wdata.dram_base  = sys_acc_i.dram_base;
    sys_wdata.spare_only = sys_acc_i.spare_only;
    sys_wdata.spare      = sys_acc_i.spare;
  end

  hsw_ram_1r1w #(
      .Depth(DiesPerChannel),
      .Width($bits(sys_entry_t))
  ) u_sys_ram (
      .clk_i    (clk_i),
      .rd_req_i (pick_sys_i),
      .rd_addr_i(pick_slot_i),
      .rd_data_o(sys_rdata),
      .wr_req_i (sys_acc_valid_i),
      .wr_addr_i(sys_acc_i.die[ChannelWidth+:SlotWidth]),
      .wr_data_i(sys_wdata)
  );

  // Header of the op being loaded
  fop_hdr_t load_hdr;

  always_comb begin
    load_hdr = '0;
    load_hdr.die = {load_slot_q, ChannelWidth'(Channel)};
    if (load_read_q) begin
      load_hdr.op_id = FlashOpIdWidth'(HostReadOpBase) + FlashOpIdWidth'(load_hdr.die);
      load_hdr.opcode = FopRead;
      load_hdr.block = hr_entry_i.block;
      load_hdr.page = hr_entry_i.page;
      load_hdr.plane_mask[hr_entry_i.plane] = 1'b1;
      load_hdr.unit_mask[{hr_entry_i.plane, hr_entry_i.unit}] = 1'b1;
      load_hdr.suspend_ok = load_suspend_q;
    end else if (load_sys_q) begin
      load_hdr.op_id  = FlashOpIdWidth'(SysOpBase) + FlashOpIdWidth'(load_hdr.die);
      load_hdr.opcode = sys_rdata.opcode;
      load_hdr.block  = sys_rdata.block;
      load_hdr.page   = sys_rdata.page;
      if (sys_rdata.opcode == FopErase) begin
        load_hdr.plane_mask = sys_rdata.plane_mask;
      end else begin
        load_hdr.unit_mask  = sys_rdata.unit_mask;
        load_hdr.plane_mask = planes_of(sys_rdata.unit_mask);
      end
    end else begin
      load_hdr.op_id = FlashOpIdWidth'({ChannelWidth'(Channel), load_index_q});
      load_hdr.block = ram_rdata_i.block;
      load_hdr.page  = ram_rdata_i.page;
      unique case (load_class_q)
        ClassGcRead: begin
          load_hdr.opcode     = FopRead;
          load_hdr.unit_mask  = ram_rdata_i.unit_mask;
          load_hdr.plane_mask = planes_of(ram_rdata_i.unit_mask);
        end
        ClassErase: begin
          load_hdr.opcode     = FopErase;
          load_hdr.plane_mask = ram_rdata_i.plane_mask;
        end
        default: begin
          load_hdr.opcode     = FopProgram;
          load_hdr.unit_mask  = ram_rdata_i.unit_mask;
          load_hdr.plane_mask = ram_rdata_i.plane_mask;
        end
      endcase
    end
  end

  // Unit beats
  logic [UnitIdxWidth-1:0] gen_unit;
  logic gen_last;
  logic gen_room;
  logic gen_step;
  logic gen_direct;
  fop_unit_t gen_beat;
  handle_t gc_handle;

  assign gen_unit   = lowest_unit(gen_mask_q);
  assign gen_last   = (gen_mask_q & (gen_mask_q - 1'b1)) == '0;
  assign gen_room   = (out_count + OutCountWidth'(landing_q)) < OutCountWidth'(OutDepth - 1);
  assign gen_step   = gen_busy_q && gen_room;
  assign gen_direct = gen_step && gen_read_q;
  assign gc_handle  = gc_buf_base_i + handle_t'(gen_buf_idx_q[gen_unit]);

  always_comb begin
    gen_beat = '0;
    if (gen_sys_q) begin
      gen_beat.data_ref.kind = gen_pad_q ? DataRefPad : DataRefDram;
      gen_beat.data_ref.addr = gen_pad_q ? '0 : gen_addr_q;
      gen_beat.spare         = gen_prog_q ? gen_spare_q : '0;
    end else if (gen_host_q) begin
      gen_beat.data_ref.kind = DataRefHost;
      gen_beat.data_ref.addr = DataRefAddrWidth'(gen_handle_q);
    end else begin
      gen_beat.data_ref.kind = DataRefGc;
      gen_beat.data_ref.addr = DataRefAddrWidth'(gc_handle);
    end
  end

  assign stg_rd_valid_o = gen_step && !gen_read_q;
  assign stg_rd_id_o    = gen_stage_q;
  assign stg_rd_unit_o  = gen_unit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_busy_q     <= 1'b0;
      gen_mask_q     <= '0;
      gen_read_q     <= 1'b0;
      gen_host_q     <= 1'b0;
      gen_handle_q   <= '0;
      gen_buf_idx_q  <= '0;
      gen_stage_q    <= '0;
      landing_q      <= 1'b0;
      landing_last_q <= 1'b0;
      gen_sys_q      <= 1'b0;
      gen_pad_q      <= 1'b0;
      gen_prog_q     <= 1'b0;
      gen_addr_q     <= '0;
      gen_spare_q    <= '0;
    end else begin
      landing_q      <= stg_rd_valid_o;
      landing_last_q <= gen_last;
      if (load_q) begin
        gen_busy_q    <= load_hdr.unit_mask != '0;
        gen_mask_q    <= load_hdr.unit_mask;
        // System programs take their beats from the payload, not from staging
        gen_read_q    <= load_read_q || load_sys_q || (load_class_q == ClassGcRead);
        gen_host_q    <= load_read_q;
        gen_sys_q     <= load_sys_q;
        gen_pad_q     <= sys_rdata.spare_only && (sys_rdata.opcode == FopRead);
        gen_prog_q    <= sys_rdata.opcode == FopProgram;
        gen_addr_q    <= sys_rdata.dram_base;
        gen_spare_q   <= sys_rdata.spare;
        gen_handle_q  <= hr_entry_i.buf_handle;
        gen_buf_idx_q <= ram_rdata_i.buf_idx;
        gen_stage_q   <= ram_rdata_i.stage_id;
      end else if (gen_step) begin
        gen_mask_q[gen_unit] <= 1'b0;
        if (gen_last) gen_busy_q <= 1'b0;
        gen_addr_q      <= gen_addr_q + dram_addr_t'(SysUnitBytes);
        gen_spare_q.lba <= gen_spare_q.lba + 1'b1;
      end
    end
  end

  // Output FIFO
  logic out_push;
  fop_req_beat_t out_beat;

  always_comb begin
    out_push = 1'b0;
    out_beat = '0;
    if (load_q) begin
      out_push      = 1'b1;
      out_beat.last = load_hdr.unit_mask == '0;
      out_beat.data = FopUnitWidth'(load_hdr);
    end else if (landing_q) begin
      out_push      = 1'b1;
      out_beat.last = landing_last_q;
      out_beat.data = stg_rd_data_i;
    end else if (gen_direct) begin
      out_push      = 1'b1;
      out_beat.last = gen_last;
      out_beat.data = gen_beat;
    end
  end

  logic out_ready;

  hsw_fifo #(
      .Width($bits(fop_req_beat_t)),
      .Depth(OutDepth)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(out_push),
      .push_ready_o(out_ready),
      .push_data_i (out_beat),
      .pop_valid_o (fop_req_valid_o),
      .pop_ready_i (fop_req_ready_i),
      .pop_data_o  (fop_req_o),
      .count_o     (out_count)
  );

  assign load_o       = load_q;
  assign load_read_o  = load_read_q;
  assign load_sys_o   = load_sys_q;
  assign load_slot_o  = load_slot_q;
  assign load_class_o = load_class_q;
  assign load_sys_mask_o = (sys_rdata.opcode == FopRead) ? sys_rdata.unit_mask : '0;

  logic unused_fields;
  assign unused_fields = ^{ram_rdata_i.slot, ram_rdata_i.op_class, ram_rdata_i.gc_id, hr_entry_i.cmd_id, sys_acc_i.tag};

  `HSW_ASSERT(OnePick, $onehot0({pick_read_i, pick_table_i, pick_sys_i}))
  `HSW_ASSERT(PickOnlyWithRoom, pick_read_i || pick_table_i || pick_sys_i |-> can_pick_o)
  `HSW_ASSERT(OutFifoNeverFull, out_push |-> out_ready)
  `HSW_ASSERT(OneOutPushSource, $onehot0({load_q, landing_q, gen_direct}))
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, fop_req_valid_o, fop_req_ready_i, fop_req_o)
  `HSW_ASSERT_KNOWN(ReqValidKnown, fop_req_valid_o)

endmodule
