// Map cache clean sweeper
//
// Walks the 256 sets once per clean request. At each set it takes the dirty row from the line-state flops and
// sends one clean slot per dirty way into the cache pipeline, which writes the line back if its LBAs meet the
// range. The slots go into idle pipeline cycles, and one is forced in after it has waited MapCleanShareWait cycles.
// Once the last slot has passed the lookup stage, we note every write-back still open and pulse done when all of
// them have been answered, which also covers lines that eviction wrote back during the sweep.
module hsw_map_clean
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  map_clean_req_t req_i,
    output logic           done_o,

    // Cache pipeline
    output logic                               slot_valid_o,
    output logic                               slot_urgent_o,
    output map_set_t                           slot_set_o,
    output map_way_t                           slot_way_o,
    input  logic                               slot_take_i,
    output map_line_addr_t                     first_line_o,
    output map_line_addr_t                     last_line_o,
    input  logic           [MapCacheWays-1:0]  dirty_row_i,
    input  logic                               slot_pass_i,
    input  logic           [MapWbTrackers-1:0] wb_open_i
);

  `include "hsw_assert.svh"

  localparam int unsigned WaitWidth = $clog2(MapCleanShareWait + 1);
  localparam int unsigned InflightWidth = 3;

  typedef enum logic [1:0] {
    CleanIdle,
    CleanSweep,
    CleanDrain,
    CleanWait
  } clean_state_e;

  clean_state_e state_q;
  map_set_t set_q;
  logic row_loaded_q;
  logic [MapCacheWays-1:0] row_q;
  logic [WaitWidth-1:0] wait_q;
  logic [InflightWidth-1:0] inflight_q;
  logic [MapWbTrackers-1:0] open_q;
  map_line_addr_t first_q;
  map_line_addr_t last_q;
  logic done_q;

  // Lowest dirty way of the row
  map_way_t way;
  always_comb begin
    way = '0;
    for (int w = MapCacheWays - 1; w >= 0; w--) begin
      if (row_q[w]) way = map_way_t'(w);
    end
  end

  logic sweeping;
  logic last_set;
  assign sweeping = state_q == CleanSweep;
  assign last_set = set_q == map_set_t'(MapCacheSets - 1);

  assign slot_valid_o = sweeping && row_loaded_q && row_q != '0;
  assign slot_urgent_o = wait_q == WaitWidth'(MapCleanShareWait);
  assign slot_set_o = set_q;
  assign slot_way_o = way;
  assign first_line_o = first_q;
  assign last_line_o = last_q;
  assign req_ready_o = state_q == CleanIdle;
  assign done_o = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CleanIdle;
      set_q        <= '0;
      row_loaded_q <= 1'b0;
      row_q        <= '0;
      wait_q       <= '0;
      inflight_q   <= '0;
      open_q       <= '0;
      first_q      <= '0;
      last_q       <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      inflight_q <= inflight_q + InflightWidth'(slot_take_i) - InflightWidth'(slot_pass_i);

      if (slot_valid_o && !slot_take_i && !slot_urgent_o) wait_q <= wait_q + 1'b1;
      else if (!slot_valid_o || slot_take_i) wait_q <= '0;

      unique case (state_q)
        CleanIdle: begin
          if (req_valid_i) begin
            state_q      <= CleanSweep;
            set_q        <= '0;
            row_loaded_q <= 1'b0;
            first_q      <= lba_line(req_i.first);
            last_q       <= lba_line(req_i.last);
          end
        end

        // One cycle to read the row, then one slot per dirty way
        CleanSweep: begin
          if (!row_loaded_q) begin
            row_q        <= dirty_row_i;
            row_loaded_q <= 1'b1;
          end else if (row_q == '0) begin
            row_loaded_q <= 1'b0;
            set_q        <= set_q + 1'b1;
            if (last_set) state_q <= CleanDrain;
          end else if (slot_take_i) begin
            row_q[way] <= 1'b0;
          end
        end

        // The last slot's write-back is allocated by the time the count reaches zero
        CleanDrain: begin
          if (inflight_q == '0) begin
            open_q  <= wb_open_i;
            state_q <= CleanWait;
          end
        end

        default: begin
          open_q <= open_q & wb_open_i;
          if (open_q == '0) begin
            done_q  <= 1'b1;
            state_q <= CleanIdle;
          end
        end
      endcase
    end
  end

  `HSW_ASSERT(TakeOnlyOffered, slot_take_i |-> slot_valid_o)
  `HSW_ASSERT(InflightBound, !(inflight_q == '1 && slot_take_i && !slot_pass_i))
  `HSW_ASSERT(PassOfTakenSlot, slot_pass_i |-> inflight_q != '0)
  `HSW_ASSERT(RangeOrdered, req_valid_i && req_ready_o |-> req_i.first <= req_i.last)
  `HSW_ASSERT_KNOWN(DoneKnown, done_o)
  `HSW_ASSERT_KNOWN(SlotValidKnown, slot_valid_o)

endmodule
