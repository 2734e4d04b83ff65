// Flash scheduler bank and port driver for one channel
//
// The channel owns 32 op-table entries in a RAM, with one linked list per die and class, and drives its flash-op
// port. Each cycle it picks one ready die round robin: a host read when the die is free or busy with an erase,
// otherwise the highest class, and after 64 reads in a row with an op waiting, the oldest waiting op. A read that has
// waited behind a GC program on its die is tainted (queued while one runs there, or waiting when one starts); while a
// die has a tainted read waiting, that escape releases no GC program, so no read waits behind two. A system op waits
// in its die's own slot and goes ahead of every table op. Beats go out through a small FIFO, and statuses are matched
// to their die by op_id and handed to the completion lanes.
module hsw_sched_channel
  import hsw_pkg::*;
  import hsw_sched_pkg::*;
#(
    parameter int unsigned Channel = 0
) (
    input logic    clk_i,
    input logic    rst_ni,
    input handle_t gc_buf_base_i,

    // New ops for this channel
    input  logic      acc_valid_i,
    input  sched_op_t acc_op_i,
    output logic      full_o,

    // System ops, one per die
    input  logic                      sys_acc_valid_i,
    input  sysop_req_t                sys_acc_i,
    output logic [DiesPerChannel-1:0] sys_used_o,

    // Host-read pool
    input  logic             [DiesPerChannel-1:0] hr_pending_i,
    input  logic             [DiesPerChannel-1:0] hr_push_i,
    output logic                                  hr_pop_o,
    output logic             [     SlotWidth-1:0] hr_pop_slot_o,
    input  host_read_entry_t                      hr_entry_i,

    // Staged program data
    output logic                         stg_rd_valid_o,
    output logic      [StageIdWidth-1:0] stg_rd_id_o,
    output logic      [UnitIdxWidth-1:0] stg_rd_unit_o,
    input  fop_unit_t                    stg_rd_data_i,

    // Flash-op port
    output logic          fop_req_valid_o,
    input  logic          fop_req_ready_i,
    output fop_req_beat_t fop_req_o,
    input  logic          fop_sts_valid_i,
    output logic          fop_sts_ready_o,
    input  fop_sts_beat_t fop_sts_i,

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

  // ---------------------------------------------------------------------------
  // Op bank: free map, RAM and per-die lists

  logic [BankOps-1:0] free_q;
  logic [BankIdWidth-1:0] alloc;
  logic [BankOps-1:0] release_mask;

  bank_link_t [BankOps-1:0] link_q;
  logic [DiesPerChannel-1:0][NumClasses-1:0][BankIdWidth-1:0] head_q;
  logic [DiesPerChannel-1:0][NumClasses-1:0][BankIdWidth-1:0] tail_q;
  logic [DiesPerChannel-1:0][NumClasses-1:0][StampWidth-1:0] head_stamp_q;
  logic [DiesPerChannel-1:0][NumClasses-1:0] nonempty_q;
  logic [DiesPerChannel-1:0][StampWidth-1:0] stamp_q;

  assign full_o = free_q == '0;

  always_comb begin
    alloc = '0;
    for (int i = BankOps - 1; i >= 0; i--) begin
      if (free_q[i]) alloc = BankIdWidth'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q | release_mask) & ~(acc_valid_i ? (BankOps'(1) << alloc) : '0);
    end
  end

  // Pick results used by the list update
  logic pick_table;
  logic pick_read;
  logic pick_sys;
  logic [SlotWidth-1:0] pick_slot;
  op_class_e pick_class;
  logic [BankIdWidth-1:0] pick_head;
  bank_link_t pick_next;

  // Each die's class, head and next link are worked out in parallel from registers, so the picked die only
  // selects among finished values
  op_class_e [DiesPerChannel-1:0] die_class;
  logic [DiesPerChannel-1:0][BankIdWidth-1:0] die_head;
  bank_link_t [DiesPerChannel-1:0] die_next;

  sched_op_t ram_rdata;

  hsw_ram_1r1w #(
      .Depth(BankOps),
      .Width($bits(sched_op_t))
  ) u_op_ram (
      .clk_i    (clk_i),
      .rd_req_i (pick_table),
      .rd_addr_i(pick_head),
      .rd_data_o(ram_rdata),
      .wr_req_i (acc_valid_i),
      .wr_addr_i(alloc),
      .wr_data_i(acc_op_i)
  );

  assign pick_next = die_next[pick_slot];

  always_ff @(posedge clk_i) begin
    if (acc_valid_i && nonempty_q[acc_op_i.slot][acc_op_i.op_class]) begin
      link_q[tail_q[acc_op_i.slot][acc_op_i.op_class]] <= '{
          index: alloc,
          stamp: stamp_q[acc_op_i.slot]
      };
    end
  end

  for (genvar j = 0; j < DiesPerChannel; j++) begin : g_die_lists
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stamp_q[j] <= '0;
      end else if (acc_valid_i && (acc_op_i.slot == SlotWidth'(j))) begin
        stamp_q[j] <= stamp_q[j] + 1'b1;
      end
    end

    for (genvar k = 0; k < NumClasses; k++) begin : g_class
      logic push_here;
      logic pop_here;
      logic single;

      assign push_here = acc_valid_i && (acc_op_i.slot == SlotWidth'(j)) &&
                         (acc_op_i.op_class == op_class_e'(k));
      assign pop_here = pick_table && (pick_slot == SlotWidth'(j)) && (die_class[j] == op_class_e'(k));
      assign single = head_q[j][k] == tail_q[j][k];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_q[j][k]       <= '0;
          tail_q[j][k]       <= '0;
          head_stamp_q[j][k] <= '0;
          nonempty_q[j][k]   <= 1'b0;
        end else if (pop_here) begin
          if (single) begin
            if (push_here) begin
              head_q[j][k]       <= alloc;
              head_stamp_q[j][k] <= stamp_q[j];
              tail_q[j][k]       <= alloc;
            end else begin
              nonempty_q[j][k] <= 1'b0;
            end
          end else begin
            head_q[j][k]       <= pick_next.index;
            head_stamp_q[j][k] <= pick_next.stamp;
            if (push_here) tail_q[j][k] <= alloc;
          end
        end else if (push_here) begin
          tail_q[j][k] <= alloc;
          if (!nonempty_q[j][k]) begin
            head_q[j][k]       <= alloc;
            head_stamp_q[j][k] <= stamp_q[j];
            nonempty_q[j][k]   <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Die state

  logic [DiesPerChannel-1:0] table_busy_q;
  op_class_e [DiesPerChannel-1:0] table_class_q;
  logic [DiesPerChannel-1:0][BankIdWidth-1:0] table_index_q;
  logic [DiesPerChannel-1:0][DiePageUnits-1:0] table_mask_q;
  logic [DiesPerChannel-1:0][StageIdWidth-1:0] table_tag_q;
  logic [DiesPerChannel-1:0][BlockWidth-1:0] table_block_q;
  logic [DiesPerChannel-1:0] read_busy_q;
  logic [DiesPerChannel-1:0][CmdIdWidth-1:0] read_cmd_q;
  logic [DiesPerChannel-1:0][StreakWidth-1:0] streak_q;
  logic [DiesPerChannel-1:0][HostReadIdWidth:0] wait_count_q;
  logic [DiesPerChannel-1:0][HostReadIdWidth:0] taint_count_q;
  logic [DiesPerChannel-1:0] tainted_q;
  logic [DiesPerChannel-1:0] sys_pending_q;
  logic [DiesPerChannel-1:0] sys_busy_q;
  logic [DiesPerChannel-1:0][SysOpTagWidth-1:0] sys_tag_q;

  // Per-die readiness
  logic [DiesPerChannel-1:0] op_waiting;
  logic [DiesPerChannel-1:0] die_idle;
  logic [DiesPerChannel-1:0][NumClasses-1:0] escape_ok;
  logic [DiesPerChannel-1:0] starved;
  logic [DiesPerChannel-1:0] read_ok;
  logic [DiesPerChannel-1:0] op_ok;
  logic [DiesPerChannel-1:0] want;

  for (genvar j = 0; j < DiesPerChannel; j++) begin : g_ready
    assign op_waiting[j] = (|nonempty_q[j]) || sys_pending_q[j];
    assign die_idle[j] = !table_busy_q[j] && !read_busy_q[j] && !sys_busy_q[j];
    // The escape takes no GC program past a read that already waited behind one
    assign escape_ok[j] = nonempty_q[j] & ~(NumClasses'(tainted_q[j]) << ClassGcProg);
    assign starved[j] = (streak_q[j] >= StreakWidth'(StreakLimit)) && ((|escape_ok[j]) || sys_pending_q[j]);
    assign read_ok[j] = hr_pending_i[j] && !read_busy_q[j] &&
                        (die_idle[j] ? !starved[j] : (table_busy_q[j] && (table_class_q[j] == ClassErase)));
    assign op_ok[j] = op_waiting[j] && die_idle[j];
    assign want[j] = read_ok[j] || op_ok[j];
  end

  // ---------------------------------------------------------------------------
  // Pick

  logic [SlotWidth-1:0] rr_q;
  logic can_pick;
  logic pick_any;
  logic [OutCountWidth-1:0] out_count;
  logic load_q;
  logic gen_busy_q;
  logic landing_q;

  assign can_pick = !load_q && !gen_busy_q && ((out_count + OutCountWidth'(landing_q)) < OutCountWidth'(OutDepth - 1));

  // Round robin from the die after the last one served
  always_comb begin
    logic [SlotWidth-1:0] candidate;
    pick_any  = 1'b0;
    pick_slot = '0;
    for (int step = DiesPerChannel; step >= 1; step--) begin
      candidate = rr_q + SlotWidth'(step);
      if (want[candidate]) begin
        pick_any  = 1'b1;
        pick_slot = candidate;
      end
    end
  end

  // Class of a table op: priority order, or the oldest op once the die is starved
  for (genvar j = 0; j < DiesPerChannel; j++) begin : g_die_class
    logic [NumClasses-1:0][StampWidth-1:0] age;
    op_class_e first_class;
    op_class_e escape_first;
    op_class_e oldest_class;

    always_comb begin
      for (int k = 0; k < NumClasses; k++) begin
        age[k] = stamp_q[j] - head_stamp_q[j][k];
      end
      first_class = ClassErase;
      for (int k = NumClasses - 1; k >= 0; k--) begin
        if (nonempty_q[j][k]) first_class = op_class_e'(k);
      end
      // An erase goes ahead of GC reads and programs. Last in line, it starved under steady GC, and a finished
      // victim that is not erased frees nothing, so GC then only finds full victims.
      if (nonempty_q[j][ClassErase] && !nonempty_q[j][ClassHostProg]) first_class = ClassErase;
      // Oldest op the escape may release
      escape_first = ClassErase;
      for (int k = NumClasses - 1; k >= 0; k--) begin
        if (escape_ok[j][k]) escape_first = op_class_e'(k);
      end
      oldest_class = escape_first;
      for (int k = 0; k < NumClasses; k++) begin
        if (escape_ok[j][k] && (age[k] > age[oldest_class])) oldest_class = op_class_e'(k);
      end
    end

    assign die_class[j] = starved[j] ? oldest_class : first_class;
    assign die_head[j]  = head_q[j][die_class[j]];
    assign die_next[j]  = link_q[die_head[j]];
  end

  assign pick_read     = can_pick && pick_any && read_ok[pick_slot];
  assign pick_sys      = can_pick && pick_any && !read_ok[pick_slot] && sys_pending_q[pick_slot];
  assign pick_table    = can_pick && pick_any && !read_ok[pick_slot] && !sys_pending_q[pick_slot];
  assign pick_class    = die_class[pick_slot];
  assign pick_head     = die_head[pick_slot];

  assign hr_pop_o      = pick_read;
  assign hr_pop_slot_o = pick_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (pick_read || pick_table || pick_sys) begin
      rr_q <= pick_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat generation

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
      load_q <= pick_read || pick_table || pick_sys;
      if (pick_read || pick_table || pick_sys) begin
        load_read_q    <= pick_read;
        load_sys_q     <= pick_sys;
        load_suspend_q <= pick_read && table_busy_q[pick_slot];
        load_slot_q    <= pick_slot;
        load_index_q   <= pick_head;
        load_class_q   <= pick_class;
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
      .rd_req_i (pick_sys),
      .rd_addr_i(pick_slot),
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
      load_hdr.block = ram_rdata.block;
      load_hdr.page  = ram_rdata.page;
      unique case (load_class_q)
        ClassGcRead: begin
          load_hdr.opcode     = FopRead;
          load_hdr.unit_mask  = ram_rdata.unit_mask;
          load_hdr.plane_mask = planes_of(ram_rdata.unit_mask);
        end
        ClassErase: begin
          load_hdr.opcode     = FopErase;
          load_hdr.plane_mask = ram_rdata.plane_mask;
        end
        default: begin
          load_hdr.opcode     = FopProgram;
          load_hdr.unit_mask  = ram_rdata.unit_mask;
          load_hdr.plane_mask = ram_rdata.plane_mask;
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
        gen_buf_idx_q <= ram_rdata.buf_idx;
        gen_stage_q   <= ram_rdata.stage_id;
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

  // ---------------------------------------------------------------------------
  // Status parsing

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
      match[j] = table_busy_q[j] && (table_index_q[j] == sts_hdr.op_id[BankIdWidth-1:0]);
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

  // Lane requests
  logic read_done;
  logic table_done;
  logic sys_done;
  logic [SlotWidth-1:0] done_slot;

  always_comb begin
    cpl_req_o = '0;
    sts_pop   = 1'b0;
    if (sts_valid) begin
      if (sts_body_q) begin
        if (sts_host_q) begin
          cpl_req_o[LaneHostRead] = 1'b1;
          sts_pop = cpl_gnt_i[LaneHostRead];
        end else if (sts_sys_q) begin
          cpl_req_o[LaneSys] = 1'b1;
          sts_pop = cpl_gnt_i[LaneSys];
        end else begin
          cpl_req_o[LaneGcBeat] = 1'b1;
          sts_pop = cpl_gnt_i[LaneGcBeat];
        end
      end else if (hdr_host) begin
        // A read header with no unit beats completes from the header alone
        cpl_req_o[LaneHostRead] = sts_beat.last;
        sts_pop = !sts_beat.last || cpl_gnt_i[LaneHostRead];
      end else if (hdr_sys) begin
        cpl_req_o[LaneSys] = 1'b1;
        sts_pop = cpl_gnt_i[LaneSys];
      end else begin
        unique case (table_class_q[hdr_slot])
          ClassErase: begin
            cpl_req_o[LaneErase] = 1'b1;
            sts_pop = cpl_gnt_i[LaneErase];
          end
          ClassGcRead: begin
            sts_pop = 1'b1;
          end
          default: begin
            cpl_req_o[LaneProg] = 1'b1;
            sts_pop = cpl_gnt_i[LaneProg];
          end
        endcase
      end
    end
  end

  assign done_slot = sts_body_q ? sts_slot_q : hdr_slot;
  assign read_done = sts_pop && (sts_body_q ? sts_host_q : (hdr_host && sts_beat.last));
  assign table_done = sts_pop && (sts_body_q ? (!sts_host_q && !sts_sys_q && (sts_unit_last || sts_beat.last)) :
                                               (!hdr_host && !hdr_sys && (table_class_q[hdr_slot] != ClassGcRead)));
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
        sts_mask_q <= table_mask_q[hdr_slot];
      end else begin
        sts_mask_q[sts_unit_index] <= 1'b0;
        if (sts_beat.last || (!sts_host_q && sts_unit_last)) sts_body_q <= 1'b0;
      end
    end
  end

  always_comb begin
    release_mask = '0;
    if (table_done) release_mask[table_index_q[done_slot]] = 1'b1;
  end

  // Lane payloads
  always_comb begin
    hrd_cpl_o.cmd_id = read_cmd_q[done_slot];
    if (sts_body_q) begin
      hrd_cpl_o.result = sts_unit.result;
      hrd_cpl_o.spare  = sts_unit.spare;
    end else begin
      hrd_cpl_o.result = sts_hdr.result;
      hrd_cpl_o.spare  = '0;
    end
  end

  assign gcr_beat_o.gc_id         = table_tag_q[sts_slot_q][GcReadIdWidth-1:0];
  assign gcr_beat_o.unit          = sts_unit_index;
  assign gcr_beat_o.last          = sts_unit_last;
  assign gcr_beat_o.result        = sts_unit.result;
  assign gcr_beat_o.spare         = sts_unit.spare;

  assign prog_cpl_o.stage_id      = table_tag_q[hdr_slot];
  assign prog_cpl_o.result        = sts_hdr.result;
  assign prog_cpl_o.plane_result  = sts_hdr.plane_result;

  assign erase_cpl_o.die          = {hdr_slot, ChannelWidth'(Channel)};
  assign erase_cpl_o.block        = table_block_q[hdr_slot];
  assign erase_cpl_o.result       = sts_hdr.result;
  assign erase_cpl_o.plane_result = sts_hdr.plane_result;

  always_comb begin
    sys_beat_o.tag    = sys_tag_q[done_slot];
    sys_beat_o.header = !sts_body_q;
    if (sts_body_q) begin
      sys_beat_o.unit         = sts_unit_index;
      sys_beat_o.last         = sts_unit_last || sts_beat.last;
      sys_beat_o.result       = sts_unit.result;
      sys_beat_o.plane_result = '0;
      sys_beat_o.spare        = sts_unit.spare;
    end else begin
      sys_beat_o.unit         = '0;
      sys_beat_o.last         = sts_beat.last;
      sys_beat_o.result       = sts_hdr.result;
      sys_beat_o.plane_result = sts_hdr.plane_result;
      sys_beat_o.spare        = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Die state updates

  for (genvar j = 0; j < DiesPerChannel; j++) begin : g_die_state
    logic pick_here;
    logic load_here;

    assign pick_here = (pick_read || pick_table || pick_sys) && (pick_slot == SlotWidth'(j));
    assign load_here = load_q && (load_slot_q == SlotWidth'(j));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_busy_q[j]  <= 1'b0;
        table_class_q[j] <= ClassHostProg;
        table_index_q[j] <= '0;
        read_busy_q[j]   <= 1'b0;
        streak_q[j]      <= '0;
      end else begin
        if (pick_here && pick_table) begin
          table_busy_q[j]  <= 1'b1;
          table_class_q[j] <= die_class[j];
          table_index_q[j] <= die_head[j];
        end else if (table_done && (done_slot == SlotWidth'(j))) begin
          table_busy_q[j] <= 1'b0;
        end

        if (pick_here && pick_read) begin
          read_busy_q[j] <= 1'b1;
        end else if (read_done && (done_slot == SlotWidth'(j))) begin
          read_busy_q[j] <= 1'b0;
        end

        // Reads served while an op waits; any op served or none waiting clears the count
        if ((pick_here && (pick_table || pick_sys)) || !op_waiting[j]) begin
          streak_q[j] <= '0;
        end else if (pick_here && pick_read && !starved[j] && (streak_q[j] < StreakWidth'(StreakLimit))) begin
          streak_q[j] <= streak_q[j] + 1'b1;
        end
      end
    end

    // Waiting reads of the die, and how many of them (the oldest) are tainted
    logic gc_running;
    logic gc_start;
    logic read_pop;
    logic taint_push;
    logic taint_pop;
    logic taint_many;

    assign gc_running = table_busy_q[j] && (table_class_q[j] == ClassGcProg);
    assign gc_start   = pick_here && pick_table && (die_class[j] == ClassGcProg);
    assign read_pop   = pick_here && pick_read;
    assign taint_push = hr_push_i[j] && gc_running;
    assign taint_pop  = read_pop && tainted_q[j];
    assign taint_many = taint_count_q[j] > (HostReadIdWidth + 1)'(1);

    // The pop arrives late from the pick, so both sums are formed ahead and the pop only selects
    logic [HostReadIdWidth:0] wait_kept;
    logic [HostReadIdWidth:0] wait_popped;
    logic [HostReadIdWidth:0] taint_kept;
    logic [HostReadIdWidth:0] taint_popped;

    assign wait_kept    = wait_count_q[j] + (HostReadIdWidth + 1)'(hr_push_i[j]);
    assign wait_popped  = wait_kept - 1'b1;
    assign taint_kept   = taint_count_q[j] + (HostReadIdWidth + 1)'(taint_push);
    assign taint_popped = taint_kept - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_count_q[j]  <= '0;
        taint_count_q[j] <= '0;
        tainted_q[j]     <= 1'b0;
      end else begin
        wait_count_q[j] <= read_pop ? wait_popped : wait_kept;
        if (gc_start) begin
          // Every read waiting now, or taken in this cycle, waits behind this program
          taint_count_q[j] <= wait_kept;
          tainted_q[j]     <= (wait_count_q[j] != '0) || hr_push_i[j];
        end else begin
          taint_count_q[j] <= taint_pop ? taint_popped : taint_kept;
          tainted_q[j] <= taint_push || taint_many || (tainted_q[j] && !read_pop);
        end
      end
    end

    `HSW_ASSERT(WaitCountMatchesPool, (wait_count_q[j] != '0) == hr_pending_i[j])
    `HSW_ASSERT(WaitCountInPool, wait_count_q[j] <= (HostReadIdWidth + 1)'(HostReadSlots))
    `HSW_ASSERT(TaintedAreWaiting, taint_count_q[j] <= wait_count_q[j])
    `HSW_ASSERT(TaintFlagMatchesCount, tainted_q[j] == (taint_count_q[j] != '0))
    `HSW_ASSERT(NoSecondGcProgram, gc_start |-> !tainted_q[j])

    // System op slot
    logic sys_acc_here;

    assign sys_acc_here = sys_acc_valid_i && (sys_acc_i.die[ChannelWidth+:SlotWidth] == SlotWidth'(j));
    assign sys_used_o[j] = sys_pending_q[j] || sys_busy_q[j];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sys_pending_q[j] <= 1'b0;
        sys_busy_q[j]    <= 1'b0;
        sys_tag_q[j]     <= '0;
      end else begin
        if (sys_acc_here) begin
          sys_pending_q[j] <= 1'b1;
          sys_tag_q[j]     <= sys_acc_i.tag;
        end else if (pick_here && pick_sys) begin
          sys_pending_q[j] <= 1'b0;
        end
        if (pick_here && pick_sys) begin
          sys_busy_q[j] <= 1'b1;
        end else if (sys_done && (done_slot == SlotWidth'(j))) begin
          sys_busy_q[j] <= 1'b0;
        end
      end
    end

    `HSW_ASSERT(SysAcceptIntoFreeSlot, sys_acc_here |-> !sys_used_o[j])
    `HSW_ASSERT(SysStatusOnBusyDie, sys_done && (done_slot == SlotWidth'(j)) |-> sys_busy_q[j])

    // Completion details, loaded with the op
    always_ff @(posedge clk_i) begin
      if (load_here) begin
        if (load_read_q) begin
          read_cmd_q[j] <= hr_entry_i.cmd_id;
        end else if (load_sys_q) begin
          table_mask_q[j] <= (sys_rdata.opcode == FopRead) ? sys_rdata.unit_mask : '0;
        end else begin
          table_mask_q[j] <= ram_rdata.unit_mask;
          table_block_q[j] <= ram_rdata.block;
          table_tag_q[j]   <= (load_class_q == ClassGcRead) ? StageIdWidth'(ram_rdata.gc_id) :
                                                             ram_rdata.stage_id;
        end
      end
    end

    `HSW_ASSERT(SetClearExclusive,
                !(pick_here && pick_table && table_done && (done_slot == SlotWidth'(j))))
  end

  // ---------------------------------------------------------------------------
  // Checks

  `HSW_ASSERT(TableOpOnIdleDie, pick_table |-> die_idle[pick_slot])
  `HSW_ASSERT(
      ReadOnlyBesideErase,
      pick_read |-> !read_busy_q[pick_slot] && !sys_busy_q[pick_slot] &&
                    (!table_busy_q[pick_slot] || table_class_q[pick_slot] == ClassErase))
  `HSW_ASSERT(PickedListNonEmpty, pick_table |-> nonempty_q[pick_slot][pick_class])
  `HSW_ASSERT(AcceptOnlyWhenRoom, acc_valid_i |-> !full_o)
  `HSW_ASSERT(OutFifoNeverFull, out_push |-> out_ready)
  `HSW_ASSERT(OneOutPushSource, $onehot0({load_q, landing_q, gen_direct}))
  `HSW_ASSERT(TableStatusMatchesOneDie, sts_valid && !sts_body_q && !hdr_host && !hdr_sys |-> $onehot(match))
  `HSW_ASSERT(SysOpOnIdleDie, pick_sys |-> die_idle[pick_slot])
  `HSW_ASSERT(
      SysStatusOnChannel,
      sts_valid && !sts_body_q && hdr_sys |-> sts_hdr.op_id[ChannelWidth-1:0] == ChannelWidth'(Channel))
  `HSW_ASSERT(
      HostStatusOnBusyDie,
      sts_valid && !sts_body_q && hdr_host |-> read_busy_q[hdr_slot] && sts_hdr.op_id[ChannelWidth-1:0] == ChannelWidth'(Channel))
  `HSW_ASSERT(OneLaneAtATime, $onehot0(cpl_req_o))
  `HSW_ASSERT(GrantOnlyRequested, (cpl_gnt_i & ~cpl_req_o) == '0)
  `HSW_ASSERT(ReleaseWasTaken, (release_mask & free_q) == '0)
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, fop_req_valid_o, fop_req_ready_i, fop_req_o)
  `HSW_ASSERT_HANDSHAKE(StsHandshake, fop_sts_valid_i, fop_sts_ready_o, fop_sts_i)
  `HSW_ASSERT_KNOWN(ReqValidKnown, fop_req_valid_o)
  `HSW_ASSERT_KNOWN(StsReadyKnown, fop_sts_ready_o)

  logic unused_ram;
  assign unused_ram = ^{ram_rdata.slot, ram_rdata.op_class};

endmodule
