// Exception queue of the register file
//
// Every lane that fires in a cycle takes the next free entry, in lane order. A lane that finds no room is dropped,
// which sets the overflow flag and counts in a saturating dropped count, and a pop write clears both. The sources
// are never held back.
module hsw_exc_queue
  import hsw_pkg::*;
#(
    parameter int unsigned Lanes = ExcSources + 1,
    parameter int unsigned Depth = 16,
    parameter int unsigned DroppedWidth = 8,
    localparam int unsigned PtrWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Lanes-1:0] lane_valid_i,
    input exc_t [Lanes-1:0] lane_exc_i,
    input logic             pop_write_i,

    output logic [    PtrWidth:0] count_o,
    output exc_t                  head_o,
    output logic                  overflow_o,
    output logic [DroppedWidth-1:0] dropped_o
);

  `include "hsw_assert.svh"

  typedef logic [PtrWidth:0] count_t;

  exc_t [Depth-1:0] entry_q;
  logic [PtrWidth-1:0] head_q;
  count_t count_q;
  logic overflow_q;
  logic [DroppedWidth-1:0] dropped_q;

  logic pop;
  count_t room;
  logic [Lanes-1:0] lane_take;
  logic [Lanes-1:0][PtrWidth-1:0] lane_slot;
  count_t taken;
  count_t dropped;
  logic [DroppedWidth:0] dropped_sum;

  assign pop  = pop_write_i && (count_q != '0);
  assign room = count_t'(Depth) - count_q + count_t'(pop);

  // Lanes take consecutive free slots in lane order
  always_comb begin
    taken   = '0;
    dropped = '0;
    for (int k = 0; k < Lanes; k++) begin
      lane_slot[k] = head_q + PtrWidth'(count_q) + PtrWidth'(taken);
      lane_take[k] = lane_valid_i[k] && (taken < room);
      if (lane_take[k]) taken = taken + 1'b1;
      if (lane_valid_i[k] && !lane_take[k]) dropped = dropped + 1'b1;
    end
  end

  assign dropped_sum = (pop_write_i ? '0 : {1'b0, dropped_q}) + (DroppedWidth + 1)'(dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
      dropped_q  <= '0;
    end else begin
      if (pop) head_q <= head_q + 1'b1;
      count_q   <= count_q + taken - count_t'(pop);
      dropped_q <= dropped_sum[DroppedWidth] ? '1 : dropped_sum[DroppedWidth-1:0];
      if (dropped != '0) begin
        overflow_q <= 1'b1;
      end else if (pop_write_i) begin
        overflow_q <= 1'b0;
      end
    end
  end

  // Entries are data only
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Lanes; k++) begin
      if (lane_take[k]) entry_q[lane_slot[k]] <= lane_exc_i[k];
    end
  end

  assign count_o    = count_q;
  assign head_o     = (count_q != '0) ? entry_q[head_q] : '0;
  assign overflow_o = overflow_q;
  assign dropped_o  = dropped_q;

  // Checks
  `HSW_ASSERT(CountInRange, count_q <= count_t'(Depth))
  `HSW_ASSERT(DroppedOnlyWhenFull, dropped != '0 |-> count_q + taken - count_t'(pop) == count_t'(Depth))
  `HSW_ASSERT(DroppedSetsOverflow, dropped_q != '0 |-> overflow_q)
  `HSW_ASSERT_KNOWN(LaneValidKnown, lane_valid_i)
  `HSW_ASSERT_KNOWN(PopKnown, pop_write_i)

endmodule
