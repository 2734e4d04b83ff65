// Sweep walker and clean of the bitmap cache
//
// After the tracker has been quiet for a while, or while a clean runs, the walker steps over the slots one per
// cycle and offers each dirty, complete line to P0 for a write-back. A clean collects every line dirty at the
// request, waits until each was pushed and until every write-back queued up to the last push was acknowledged,
// and then pulses clean_done_o.
module hsw_valid_sweep
  import hsw_pkg::*;
  import hsw_valid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic invalidate_i,
    input logic quiet_i,

    input  logic clean_i,
    output logic clean_done_o,

    // Slot state
    input logic [BmSlots-1:0] tag_valid_i,
    input logic [BmSlots-1:0] dirty_i,
    input logic [BmSlots-1:0] filling_i,

    // Issue into P0
    input  logic                   op_valid_i,
    input  logic                   op_issue_i,
    input  logic                   p0_valid_i,
    input  logic                   p0_advance_i,
    input  logic                   issue_i,
    output logic [BmSlotWidth-1:0] walk_ptr_o,
    output logic                   sweep_base_o,
    output logic                   sweep_force_o,

    // Write-back buffer
    input logic                   push_valid_i,
    input logic [BmSlotWidth-1:0] push_slot_i,
    input logic [  BmWbWidth:0]   wb_free_i,
    input logic                   wb_ack_i
);

  `include "hsw_assert.svh"

  localparam int unsigned WbCountWidth = BmWbWidth + 1;
  localparam int unsigned SweepIdleCycles = 64;
  localparam int unsigned CleanStarveCycles = 16;
  localparam int unsigned CleanGatherCycles = 2;
  localparam int unsigned IdleWidth = $clog2(SweepIdleCycles + 1);
  localparam int unsigned StarveWidth = $clog2(CleanStarveCycles);

  typedef logic [BmSlotWidth-1:0] slot_t;

  // ---------------------------------------------------------------------------
  // Walker, one slot per cycle
  logic [IdleWidth-1:0] idle_count_q;
  logic [StarveWidth-1:0] starve_q;
  logic sweep_force_q;
  slot_t walk_ptr_q;
  logic clean_active_q;
  logic walk_dirty;
  logic sweep_run;

  assign sweep_run = (idle_count_q == IdleWidth'(SweepIdleCycles)) || clean_active_q;
  assign walk_dirty = tag_valid_i[walk_ptr_q] && dirty_i[walk_ptr_q] && !filling_i[walk_ptr_q];
  assign sweep_base_o = sweep_run && walk_dirty;
  assign walk_ptr_o = walk_ptr_q;
  assign sweep_force_o = sweep_force_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q  <= '0;
      walk_ptr_q    <= '0;
      starve_q      <= '0;
      sweep_force_q <= 1'b0;
    end else begin
      if (!quiet_i || op_valid_i) begin
        idle_count_q <= '0;
      end else if (idle_count_q != IdleWidth'(SweepIdleCycles)) begin
        idle_count_q <= idle_count_q + 1'b1;
      end

      // A clean line is passed over, a dirty one waits for its issue
      if (sweep_run && (!walk_dirty || issue_i)) walk_ptr_q <= walk_ptr_q + 1'b1;

      if (!clean_active_q || !walk_dirty || issue_i) begin
        starve_q <= '0;
      end else if (starve_q != StarveWidth'(CleanStarveCycles - 1)) begin
        starve_q <= starve_q + 1'b1;
      end
      sweep_force_q <= clean_active_q && walk_dirty && !issue_i &&
                       (starve_q == StarveWidth'(CleanStarveCycles - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Clean: every line dirty at the request, and every write-back already queued, written and acknowledged
  logic                    clean_gathering;
  logic                    clean_p0_old_q;
  logic [             1:0] clean_gather_q;
  logic [     BmSlots-1:0] clean_pending_q;
  logic [     BmSlots-1:0] clean_pending_d;
  logic [WbCountWidth-1:0] clean_owed_q;
  logic [WbCountWidth-1:0] wb_count_next;

  assign clean_gathering = clean_i || (clean_gather_q != '0);
  assign wb_count_next = WbCountWidth'(BmWbDepth) - wb_free_i + WbCountWidth'(push_valid_i) -
                         WbCountWidth'(wb_ack_i);

  // Lines keep joining the clean until the op taken at the request, or held in P0 then, has marked its line dirty
  always_comb begin
    clean_pending_d = clean_pending_q;
    if (clean_gathering) clean_pending_d = clean_pending_d | (tag_valid_i & dirty_i);
    if (push_valid_i) clean_pending_d[push_slot_i] = 1'b0;
    if (invalidate_i) clean_pending_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_active_q  <= 1'b0;
      clean_p0_old_q  <= 1'b0;
      clean_gather_q  <= '0;
      clean_pending_q <= '0;
      clean_owed_q    <= '0;
      clean_done_o    <= 1'b0;
    end else begin
      clean_pending_q <= clean_pending_d;
      if (clean_i) begin
        clean_p0_old_q <= op_issue_i || (p0_valid_i && !p0_advance_i);
      end else if (p0_advance_i) begin
        clean_p0_old_q <= 1'b0;
      end
      if (clean_i || clean_p0_old_q) begin
        clean_gather_q <= 2'(CleanGatherCycles);
      end else if (clean_gather_q != '0) begin
        clean_gather_q <= clean_gather_q - 1'b1;
      end

      // Writes queued up to the last pending push are owed, and B responses retire them in order
      if (clean_gathering || (clean_pending_d != '0)) begin
        clean_owed_q <= wb_count_next;
      end else if (wb_ack_i && (clean_owed_q != '0)) begin
        clean_owed_q <= clean_owed_q - 1'b1;
      end

      clean_done_o <= 1'b0;
      if (clean_i) begin
        clean_active_q <= 1'b1;
      end else if (clean_active_q && !clean_gathering && (clean_pending_q == '0) && (clean_owed_q == '0)) begin
        clean_active_q <= 1'b0;
        clean_done_o   <= 1'b1;
      end
    end
  end

  `HSW_ASSERT(IssueOnlyDirty, issue_i |-> sweep_base_o)
  `HSW_COVER(CleanDone, clean_done_o)

endmodule
