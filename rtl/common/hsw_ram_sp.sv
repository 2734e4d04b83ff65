// Single-port RAM wrapper
//
// Read data appears on rdata_o in the cycle after a read request and is only defined in that cycle. Arrays of up to
// 4,096 bits are built from flops. With HSW_ASAP7_MACROS defined, larger arrays are tiled from the platform's
// single-port fakeram macros, choosing the macro that needs the least area including its placement halo. Without
// the define, every array is a plain behavioural memory. Contents are never reset.
module hsw_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef HSW_ASAP7_MACROS
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacros = (Depth * Width) > FlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Macro kinds in order: 256x256, 64x256, 256x32, 256x34, 128x64, 2048x39
  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 256;
      3: return 256;
      4: return 128;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 32;
      3: return 34;
      4: return 64;
      default: return 39;
    endcase
  endfunction

  // Area including a 2 um placement halo on each side, in um^2
  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      0: return 3278;
      1: return 1892;
      2: return 569;
      3: return 595;
      4: return 530;
      default: return 4151;
    endcase
  endfunction

  function automatic int unsigned tile_cost(int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (Depth + kind_depth(kind) - 1) / kind_depth(kind);
    cols = (Width + kind_width(kind) - 1) / kind_width(kind);
    return rows * cols * kind_area(kind);
  endfunction

  function automatic int unsigned pick_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < 6; kind++) begin
      if (tile_cost(kind) < tile_cost(best)) best = kind;
    end
    return best;
  endfunction

  if (!UseMacros) begin : g_array

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroDepth = kind_depth(Kind);
    localparam int unsigned MacroWidth = kind_width(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Cols * MacroWidth;

    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_q;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[1<<RowWidth];
    logic [PaddedWidth-1:0] rdata_padded;

    if (Rows > 1) begin : g_row_select
      assign row = addr_i[MacroAddrWidth+:RowWidth];
    end else begin : g_one_row
      assign row = '0;
    end

    // Widths can match exactly, so extend or cut by hand rather than by a cast
    if (AddrWidth >= MacroAddrWidth) begin : g_addr_cut
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
    end else begin : g_addr_extend
      assign macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, addr_i};
    end

    if (PaddedWidth > Width) begin : g_wdata_extend
      assign wdata_padded = {{(PaddedWidth - Width) {1'b0}}, wdata_i};
    end else begin : g_wdata_fit
      assign wdata_padded = wdata_i;
    end

    // Bank of the last read, for the output mux
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) row_q <= row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;
      assign ce = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_padded[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        case (Kind)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    // Rows past the last bank read as zero, so the mux index never passes the end of the array
    for (genvar r = Rows; r < (1 << RowWidth); r++) begin : g_no_row
      assign row_rdata[r] = '0;
    end

    assign rdata_padded = row_rdata[row_q];
    assign rdata_o = rdata_padded[Width-1:0];

    if (PaddedWidth > Width) begin : g_unused_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[PaddedWidth-1:Width];
    end

  end

`ifndef SYNTHESIS
  // No reset reaches a RAM, so these checks run from time zero and skip unknown requests
  AddrInRange :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
  else $error("%m: address %0d beyond depth %0d", addr_i, Depth);

  RequestKnown :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("%m: request with unknown write enable or address");
`endif

endmodule
