// Simulation model shared by the 1R1W fakeregfile macros
//
// Both ports are clocked. A read shows the word on rdata_out after the read clock edge and rdata_out holds while
// ren_in is low. A read and a write of one address in the same cycle give X, because the macro does not specify
// the result and the RAM wrapper never relies on it. Only bits set in wmask_in are written.
module hsw_fakeregfile_model #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 rclk,
    input  logic                 wclk,
    input  logic                 ren_in,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in,
    output logic [    Width-1:0] rdata_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? 'x : mem[raddr_in];
    end
  end

endmodule
