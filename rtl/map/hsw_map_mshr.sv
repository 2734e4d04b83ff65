// MSHR table of the map cache: line address and installed way of each miss, and the first free entry
//
// An entry is allocated by a miss in the lookup stage, learns its way when the fill is installed, and is freed
// when its last waiter has replayed. The 48 entries sit in arrays sized for the whole 6-bit id, so a read by id never
// passes the end. Writes are kept to the first 48 rows, which leaves the rest constant for synthesis to remove.
module hsw_map_mshr
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation by a miss
    input  logic           alloc_i,
    input  map_line_addr_t alloc_line_i,
    output map_mshr_id_t   pick_o,

    // Install and retire of the MSHR of the op in the lookup stage
    input  map_mshr_id_t cur_mshr_i,
    input  logic         cur_valid_i,
    input  logic         install_i,
    input  map_way_t     install_way_i,
    input  logic         retire_i,
    output map_way_t     cur_way_o,

    // Line of a fill about to be installed
    input  logic           fill_valid_i,
    input  map_mshr_id_t   fill_mshr_i,
    output map_line_addr_t fill_line_o,

    // Line compare for the op in the tag stage
    input  map_line_addr_t compare_line_i,
    output logic           [MapMshrs-1:0] match_o,

    output logic [MapMshrs-1:0] alive_o,
    output logic [MapMshrs-1:0] replaying_o
);

  `include "hsw_assert.svh"

  localparam int unsigned MshrRows = 2 ** MapMshrIdWidth;

  logic           [MapMshrs-1:0] alive_q;
  logic           [MapMshrs-1:0] replaying_q;
  map_line_addr_t                line_q      [MshrRows];
  map_way_t                      way_q       [MshrRows];

  logic pick_in_range;
  logic cur_in_range;
  logic fill_in_range;
  assign pick_in_range = 32'(pick_o) < MapMshrs;
  assign cur_in_range  = 32'(cur_mshr_i) < MapMshrs;
  assign fill_in_range = 32'(fill_mshr_i) < MapMshrs;

  assign cur_way_o   = way_q[cur_mshr_i];
  assign fill_line_o = line_q[fill_mshr_i];

  always_comb begin
    for (int i = 0; i < MapMshrs; i++) begin
      match_o[i] = alive_q[i] && line_q[i] == compare_line_i;
    end
  end

  always_comb begin
    pick_o = '0;
    for (int i = MapMshrs - 1; i >= 0; i--) begin
      if (!alive_q[i]) pick_o = map_mshr_id_t'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q     <= '0;
      replaying_q <= '0;
      for (int i = 0; i < MshrRows; i++) begin
        line_q[i] <= '0;
        way_q[i]  <= '0;
      end
    end else begin
      if (alloc_i && pick_in_range) begin
        alive_q[pick_o] <= 1'b1;
        line_q[pick_o]  <= alloc_line_i;
      end
      if (install_i && cur_in_range) begin
        replaying_q[cur_mshr_i] <= 1'b1;
        way_q[cur_mshr_i]       <= install_way_i;
      end
      if (retire_i) begin
        alive_q[cur_mshr_i]     <= 1'b0;
        replaying_q[cur_mshr_i] <= 1'b0;
      end
    end
  end

  assign alive_o     = alive_q;
  assign replaying_o = replaying_q;

  `HSW_ASSERT(PickInRange, alloc_i |-> pick_in_range)
  `HSW_ASSERT(CurMshrInRange, cur_valid_i |-> cur_in_range)
  `HSW_ASSERT(FillMshrInRange, fill_valid_i |-> fill_in_range)
  `HSW_ASSERT(AllocIntoFree, alloc_i |-> !alive_q[pick_o])
  `HSW_ASSERT(InstallOnce, install_i |-> !replaying_q[cur_mshr_i])
  `HSW_ASSERT(RetireAlive, retire_i |-> alive_q[cur_mshr_i])

endmodule
