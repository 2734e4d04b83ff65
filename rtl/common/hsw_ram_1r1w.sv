// RAM wrapper with one read port and one write port
//
// Read data appears on rd_data_o in the cycle after a read request and is only defined in that cycle. A read and a
// write of the same address in one cycle return the OLD data. Arrays of up to 4,096 bits are built from flops. With
// HSW_ASAP7_MACROS defined, larger arrays are tiled from the platform's fakeregfile macros, which have a true read
// port and write port. Without the define, every array is a plain behavioural memory. Contents are never reset.
module hsw_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

`ifdef HSW_ASAP7_MACROS
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacros = (Depth * Width) > FlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Macro kinds in order: 128x64, 64x64, 32x46
  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Area including a 2 um placement halo on each side, in um^2
  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      0: return 465;
      1: return 396;
      default: return 210;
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
    for (int unsigned kind = 1; kind < 3; kind++) begin
      if (tile_cost(kind) < tile_cost(best)) best = kind;
    end
    return best;
  endfunction

  if (!UseMacros) begin : g_array

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    // Nonblocking read and write on one edge give the old word on a collision
    always_ff @(posedge clk_i) begin
      if (wr_req_i) mem_q[wr_addr_i] <= wr_data_i;
      if (rd_req_i) rd_data_q <= mem_q[rd_addr_i];
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroDepth = kind_depth(Kind);
    localparam int unsigned MacroWidth = kind_width(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Cols * MacroWidth;

    // The macro leaves a read and a write of one address in one cycle undefined. We therefore hold each write for
    // a cycle before it reaches the macro, so the current write is not yet visible, and a read of the held address
    // takes the held word. The hold register has no reset: it follows wr_req_i, which is itself reset upstream.
    logic hold_valid_q;
    logic [AddrWidth-1:0] hold_addr_q;
    logic [Width-1:0] hold_data_q;
    logic bypass_q;
    logic [Width-1:0] bypass_data_q;

    always_ff @(posedge clk_i) begin
      hold_valid_q <= wr_req_i;
      if (wr_req_i) begin
        hold_addr_q <= wr_addr_i;
        hold_data_q <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        bypass_q      <= hold_valid_q && (hold_addr_q == rd_addr_i);
        bypass_data_q <= hold_data_q;
      end
    end

    // Bank selects
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [RowWidth-1:0] write_row;
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[1<<RowWidth];
    logic [PaddedWidth-1:0] rdata_padded;

    if (Rows > 1) begin : g_row_select
      assign read_row  = rd_addr_i[MacroAddrWidth+:RowWidth];
      assign write_row = hold_addr_q[MacroAddrWidth+:RowWidth];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Widths can match exactly, so extend or cut by hand rather than by a cast
    if (AddrWidth >= MacroAddrWidth) begin : g_addr_cut
      assign macro_raddr = rd_addr_i[MacroAddrWidth-1:0];
      assign macro_waddr = hold_addr_q[MacroAddrWidth-1:0];
    end else begin : g_addr_extend
      assign macro_raddr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, rd_addr_i};
      assign macro_waddr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, hold_addr_q};
    end

    if (PaddedWidth > Width) begin : g_wdata_extend
      assign wdata_padded = {{(PaddedWidth - Width) {1'b0}}, hold_data_q};
    end else begin : g_wdata_fit
      assign wdata_padded = hold_data_q;
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_i) read_row_q <= read_row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ren;
      logic wen;
      assign ren = rd_req_i && (read_row == RowWidth'(r));
      assign wen = hold_valid_q && (write_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_padded[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        case (Kind)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (ren),
                .wen_in   (wen),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (ren),
                .wen_in   (wen),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (ren),
                .wen_in   (wen),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

    // Rows past the last bank read as zero, so the mux index never passes the end of the array
    for (genvar r = Rows; r < (1 << RowWidth); r++) begin : g_no_row
      assign row_rdata[r] = '0;
    end

    assign rdata_padded = row_rdata[read_row_q];
    assign rd_data_o = bypass_q ? bypass_data_q : rdata_padded[Width-1:0];

    if (PaddedWidth > Width) begin : g_unused_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[PaddedWidth-1:Width];
    end

  end

`ifndef SYNTHESIS
  // No reset reaches a RAM, so these checks run from time zero and skip unknown requests
  ReadAddrInRange :
  assert property (@(posedge clk_i) rd_req_i |-> 32'(rd_addr_i) < Depth)
  else $error("%m: read address %0d beyond depth %0d", rd_addr_i, Depth);

  WriteAddrInRange :
  assert property (@(posedge clk_i) wr_req_i |-> 32'(wr_addr_i) < Depth)
  else $error("%m: write address %0d beyond depth %0d", wr_addr_i, Depth);

  ReadKnown :
  assert property (@(posedge clk_i) rd_req_i |-> !$isunknown(rd_addr_i))
  else $error("%m: read with unknown address");

  WriteKnown :
  assert property (@(posedge clk_i) wr_req_i |-> !$isunknown(wr_addr_i))
  else $error("%m: write with unknown address");
`endif

endmodule
