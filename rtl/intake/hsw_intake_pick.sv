// Round-robin pick of one request out of a vector, starting after the last one taken
module hsw_intake_pick #(
    parameter int unsigned Count = 64,
    localparam int unsigned IdxWidth = $clog2(Count)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [   Count-1:0] req_i,
    input  logic                take_i,
    output logic                valid_o,
    output logic [IdxWidth-1:0] idx_o
);

  `include "hsw_assert.svh"

  logic [IdxWidth-1:0] ptr_q;
  logic [Count-1:0] at_or_above;
  logic [Count-1:0] req_above;
  logic [IdxWidth-1:0] first_above;
  logic [IdxWidth-1:0] first_any;

  always_comb begin
    for (int i = 0; i < Count; i++) at_or_above[i] = (IdxWidth'(i) >= ptr_q);
    req_above   = req_i & at_or_above;
    first_above = '0;
    first_any   = '0;
    for (int i = Count - 1; i >= 0; i--) begin
      if (req_above[i]) first_above = IdxWidth'(i);
      if (req_i[i]) first_any = IdxWidth'(i);
    end
  end

  assign valid_o = req_i != '0;
  assign idx_o   = (req_above != '0) ? first_above : first_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (take_i) begin
      ptr_q <= idx_o + 1'b1;
    end
  end

  `HSW_ASSERT(TakeOnlyValid, take_i |-> valid_o)

endmodule
