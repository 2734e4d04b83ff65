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
  // Op load, beats and the request FIFO

  logic load;
  logic load_read;
  logic load_sys;
  logic [SlotWidth-1:0] load_slot;
  op_class_e load_class;
  logic [DiePageUnits-1:0] load_sys_mask;

  hsw_sched_beats #(
      .Channel(Channel)
  ) u_beats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .gc_buf_base_i  (gc_buf_base_i),
      .can_pick_o     (can_pick),
      .pick_read_i    (pick_read),
      .pick_table_i   (pick_table),
      .pick_sys_i     (pick_sys),
      .pick_suspend_i (pick_read && table_busy_q[pick_slot]),
      .pick_slot_i    (pick_slot),
      .pick_head_i    (pick_head),
      .pick_class_i   (pick_class),
      .load_o         (load),
      .load_read_o    (load_read),
      .load_sys_o     (load_sys),
      .load_slot_o    (load_slot),
      .load_class_o   (load_class),
      .load_sys_mask_o(load_sys_mask),
      .ram_rdata_i    (ram_rdata),
      .hr_entry_i     (hr_entry_i),
      .sys_acc_valid_i(sys_acc_valid_i),
      .sys_acc_i      (sys_acc_i),
      .stg_rd_valid_o (stg_rd_valid_o),
      .stg_rd_id_o    (stg_rd_id_o),
      .stg_rd_unit_o  (stg_rd_unit_o),
      .stg_rd_data_i  (stg_rd_data_i),
      .fop_req_valid_o(fop_req_valid_o),
      .fop_req_ready_i(fop_req_ready_i),
      .fop_req_o      (fop_req_o)
  );

  // ---------------------------------------------------------------------------
  // Statuses and completion lanes

  logic read_done;
  logic table_done;
  logic sys_done;
  logic [SlotWidth-1:0] done_slot;

  hsw_sched_status #(
      .Channel(Channel)
  ) u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fop_sts_valid_i(fop_sts_valid_i),
      .fop_sts_ready_o(fop_sts_ready_o),
      .fop_sts_i      (fop_sts_i),
      .table_busy_i   (table_busy_q),
      .table_class_i  (table_class_q),
      .table_index_i  (table_index_q),
      .table_mask_i   (table_mask_q),
      .table_tag_i    (table_tag_q),
      .table_block_i  (table_block_q),
      .read_busy_i    (read_busy_q),
      .read_cmd_i     (read_cmd_q),
      .sys_tag_i      (sys_tag_q),
      .read_done_o    (read_done),
      .table_done_o   (table_done),
      .sys_done_o     (sys_done),
      .done_slot_o    (done_slot),
      .release_mask_o (release_mask),
      .cpl_req_o      (cpl_req_o),
      .cpl_gnt_i      (cpl_gnt_i),
      .hrd_cpl_o      (hrd_cpl_o),
      .gcr_beat_o     (gcr_beat_o),
      .prog_cpl_o     (prog_cpl_o),
      .erase_cpl_o    (erase_cpl_o),
      .sys_beat_o     (sys_beat_o)
  );


  // ---------------------------------------------------------------------------
  // Die state updates

  for (genvar j = 0; j < DiesPerChannel; j++) begin : g_die_state
    logic pick_here;
    logic load_here;

    assign pick_here = (pick_read || pick_table || pick_sys) && (pick_slot == SlotWidth'(j));
    assign load_here = load && (load_slot == SlotWidth'(j));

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
        if (load_read) begin
          read_cmd_q[j] <= hr_entry_i.cmd_id;
        end else if (load_sys) begin
          table_mask_q[j] <= load_sys_mask;
        end else begin
          table_mask_q[j] <= ram_rdata.unit_mask;
          table_block_q[j] <= ram_rdata.block;
          table_tag_q[j]   <= (load_class == ClassGcRead) ? StageIdWidth'(ram_rdata.gc_id) :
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
  `HSW_ASSERT(SysOpOnIdleDie, pick_sys |-> die_idle[pick_slot])
  `HSW_ASSERT(ReleaseWasTaken, (release_mask & free_q) == '0)

endmodule
