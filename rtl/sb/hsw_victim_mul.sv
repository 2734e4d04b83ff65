// Pipelined multiplier built from 16x16 partial products
//
// Stage one forms every 16x16 limb product. Stage two adds the products of each multiplier limb, where the even and
// odd multiplicand limbs tile without overlap, so one add per row suffices. Stage three adds the two rows. The
// result appears three cycles after the operands.
module hsw_victim_mul #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    localparam int unsigned ProdWidth = AWidth + BWidth
) (
    input  logic                 clk_i,
    input  logic [   AWidth-1:0] a_i,
    input  logic [   BWidth-1:0] b_i,
    output logic [ProdWidth-1:0] prod_o
);

  localparam int unsigned LimbWidth = 16;
  localparam int unsigned ALimbs = (AWidth + LimbWidth - 1) / LimbWidth;
  localparam int unsigned APairs = (ALimbs + 1) / 2;
  localparam int unsigned APadWidth = 2 * APairs * LimbWidth;
  localparam int unsigned RowWidth = APadWidth + LimbWidth;
  localparam int unsigned SumWidth = RowWidth + LimbWidth;

  if (BWidth > 2 * LimbWidth) begin : g_bad_width
    $error("hsw_victim_mul: BWidth above 32 is not supported");
  end

  logic [  APadWidth-1:0] a_pad;
  logic [2*LimbWidth-1:0] b_pad;

  assign a_pad = APadWidth'(a_i);
  assign b_pad = (2 * LimbWidth)'(b_i);

  // Limb products
  logic [1:0][2*APairs-1:0][2*LimbWidth-1:0] part_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 2 * APairs; i++) begin
        part_q[k][i] <= a_pad[i*LimbWidth+:LimbWidth] * b_pad[k*LimbWidth+:LimbWidth];
      end
    end
  end

  // Rows per multiplier limb
  logic [1:0][APadWidth-1:0] even_tiles;
  logic [1:0][APadWidth-1:0] odd_tiles;
  logic [1:0][ RowWidth-1:0] row_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int m = 0; m < APairs; m++) begin
        even_tiles[k][2*m*LimbWidth+:2*LimbWidth] = part_q[k][2*m];
        odd_tiles[k][2*m*LimbWidth+:2*LimbWidth]  = part_q[k][2*m+1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      row_q[k] <= RowWidth'(even_tiles[k]) + {odd_tiles[k], {LimbWidth{1'b0}}};
    end
  end

  // Final sum
  logic [SumWidth-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    sum_q <= SumWidth'(row_q[0]) + {row_q[1], {LimbWidth{1'b0}}};
  end

  assign prod_o = sum_q[ProdWidth-1:0];

  if (SumWidth > ProdWidth) begin : g_unused_high
    logic unused_high;
    assign unused_high = ^sum_q[SumWidth-1:ProdWidth];
  end

endmodule
