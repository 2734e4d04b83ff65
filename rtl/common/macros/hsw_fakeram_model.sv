// Simulation model shared by the single-port fakeram macros
//
// The platform gives the macros as a timing view only, so this model fixes what we assume of them: a read
// (ce_in high, we_in low) shows the word on rd_out after the clock edge, and rd_out holds while ce_in is low.
// The read data after a write cycle is not specified, so the model drives X there to catch any use of it.
module hsw_fakeram_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
