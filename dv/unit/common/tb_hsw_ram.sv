// Testbench of the RAM wrappers against an associative-array model
module tb_hsw_ram_sp_lane #(
    parameter int Depth = 16,
    parameter int Width = 32
) (
    input  logic clk,
    input  int   cycle,
    input  bit   run,
    output int   errors,
    output int   checked
);

  localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic req;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  hsw_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [Width-1:0] model[int];
  bit expect_valid;
  logic [Width-1:0] expect_data;

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] word;
    for (int k = 0; k < Width; k += 32) word[k+:32] = $urandom;
    return word[Width-1:0];
  endfunction

  // Mostly a small window of addresses so reads find earlier writes, sometimes anywhere
  function automatic int random_addr();
    if ($urandom_range(3, 0) == 0) return $urandom_range(Depth - 1, 0);
    return (Depth - 8 + $urandom_range(15, 0)) % Depth;
  endfunction

  initial begin
    errors = 0;
    checked = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (expect_valid) begin
      checked++;
      if (rdata !== expect_data) begin
        errors++;
        $error("%m cycle %0d: read %0h, expected %0h", cycle, rdata, expect_data);
      end
    end
    expect_valid = 1'b0;
    if (req && we) model[int'(addr)] = wdata;
    if (req && !we && model.exists(int'(addr))) begin
      expect_valid = 1'b1;
      expect_data  = model[int'(addr)];
    end

    req   <= run && ($urandom_range(9, 0) < 8);
    we    <= $urandom_range(1, 0) == 1;
    addr  <= AddrWidth'(random_addr());
    wdata <= random_word();
  end

endmodule

module tb_hsw_ram_1r1w_lane #(
    parameter int Depth = 16,
    parameter int Width = 32
) (
    input  logic clk,
    input  int   cycle,
    input  bit   run,
    output int   errors,
    output int   checked,
    output int   collisions
);

  localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic rd_req;
  logic [AddrWidth-1:0] rd_addr;
  logic [Width-1:0] rd_data;
  logic wr_req;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0] wr_data;

  hsw_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i    (clk),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_req_i (wr_req),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  logic [Width-1:0] model[int];
  bit expect_valid;
  logic [Width-1:0] expect_data;

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] word;
    for (int k = 0; k < Width; k += 32) word[k+:32] = $urandom;
    return word[Width-1:0];
  endfunction

  function automatic int random_addr();
    if ($urandom_range(3, 0) == 0) return $urandom_range(Depth - 1, 0);
    return (Depth - 4 + $urandom_range(7, 0)) % Depth;
  endfunction

  initial begin
    errors = 0;
    checked = 0;
    collisions = 0;
    rd_req = 1'b0;
    wr_req = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    expect_valid = 1'b0;
  end

  always @(posedge clk) begin
    int next_read;
    int next_write;

    if (expect_valid) begin
      checked++;
      if (rd_data !== expect_data) begin
        errors++;
        $error("%m cycle %0d: read %0h, expected %0h", cycle, rd_data, expect_data);
      end
    end

    // A read sees the contents from before this cycle's write
    expect_valid = 1'b0;
    if (rd_req && model.exists(int'(rd_addr))) begin
      expect_valid = 1'b1;
      expect_data  = model[int'(rd_addr)];
      if (wr_req && wr_addr == rd_addr) collisions++;
    end
    if (wr_req) model[int'(wr_addr)] = wr_data;

    next_read  = random_addr();
    next_write = ($urandom_range(3, 0) == 0) ? next_read : random_addr();
    rd_req  <= run && ($urandom_range(9, 0) < 7);
    wr_req  <= run && ($urandom_range(9, 0) < 6);
    rd_addr <= AddrWidth'(next_read);
    wr_addr <= AddrWidth'(next_write);
    wr_data <= random_word();
  end

endmodule

module tb_hsw_ram;

  localparam int NumSp = 4;
  localparam int NumTwoPort = 4;
  localparam int Cycles = 20000;

  logic clk;
  int cycle = 0;
  bit run;
  int sp_errors[NumSp];
  int sp_checked[NumSp];
  int tp_errors[NumTwoPort];
  int tp_checked[NumTwoPort];
  int tp_collisions[NumTwoPort];
  int failures = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Single port: flops, 256x256 tiles, 2048x39 tiles, 128x64 tiles over a depth that is no power of two
  tb_hsw_ram_sp_lane #(
      .Depth(16),
      .Width(32)
  ) u_sp0 (
      .clk    (clk),
      .cycle  (cycle),
      .run    (run),
      .errors (sp_errors[0]),
      .checked(sp_checked[0])
  );

  tb_hsw_ram_sp_lane #(
      .Depth(1024),
      .Width(512)
  ) u_sp1 (
      .clk    (clk),
      .cycle  (cycle),
      .run    (run),
      .errors (sp_errors[1]),
      .checked(sp_checked[1])
  );

  tb_hsw_ram_sp_lane #(
      .Depth(4096),
      .Width(20)
  ) u_sp2 (
      .clk    (clk),
      .cycle  (cycle),
      .run    (run),
      .errors (sp_errors[2]),
      .checked(sp_checked[2])
  );

  tb_hsw_ram_sp_lane #(
      .Depth(100),
      .Width(100)
  ) u_sp3 (
      .clk    (clk),
      .cycle  (cycle),
      .run    (run),
      .errors (sp_errors[3]),
      .checked(sp_checked[3])
  );

  // Read and write port: flops, 64x64 tiles, 128x64 tiles, and a depth that is no power of two
  tb_hsw_ram_1r1w_lane #(
      .Depth(32),
      .Width(8)
  ) u_tp0 (
      .clk       (clk),
      .cycle     (cycle),
      .run       (run),
      .errors    (tp_errors[0]),
      .checked   (tp_checked[0]),
      .collisions(tp_collisions[0])
  );

  tb_hsw_ram_1r1w_lane #(
      .Depth(64),
      .Width(300)
  ) u_tp1 (
      .clk       (clk),
      .cycle     (cycle),
      .run       (run),
      .errors    (tp_errors[1]),
      .checked   (tp_checked[1]),
      .collisions(tp_collisions[1])
  );

  tb_hsw_ram_1r1w_lane #(
      .Depth(4096),
      .Width(20)
  ) u_tp2 (
      .clk       (clk),
      .cycle     (cycle),
      .run       (run),
      .errors    (tp_errors[2]),
      .checked   (tp_checked[2]),
      .collisions(tp_collisions[2])
  );

  tb_hsw_ram_1r1w_lane #(
      .Depth(100),
      .Width(70)
  ) u_tp3 (
      .clk       (clk),
      .cycle     (cycle),
      .run       (run),
      .errors    (tp_errors[3]),
      .checked   (tp_checked[3]),
      .collisions(tp_collisions[3])
  );

`ifdef HSW_ASAP7_MACROS
  // The macro build must have picked these tilings; a missing path fails to elaborate
  initial begin
    if (0) begin
      $display(u_sp1.dut.g_macros.g_row[3].g_col[1].g_256x256.u_macro.rd_out);
      $display(u_sp2.dut.g_macros.g_row[1].g_col[0].g_2048x39.u_macro.rd_out);
      $display(u_sp3.dut.g_macros.g_row[0].g_col[1].g_128x64.u_macro.rd_out);
      $display(u_tp1.dut.g_macros.g_row[0].g_col[4].g_64x64.u_macro.rdata_out);
      $display(u_tp2.dut.g_macros.g_row[31].g_col[0].g_128x64.u_macro.rdata_out);
    end
  end
`endif

  initial begin
    run = 1'b0;
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (Cycles) @(posedge clk);
    run = 1'b0;
    repeat (3) @(posedge clk);

    for (int k = 0; k < NumSp; k++) begin
      $display("single port %0d: %0d reads checked", k, sp_checked[k]);
      if (sp_checked[k] < Cycles / 20) begin
        $error("single port %0d checked too few reads", k);
        failures++;
      end
    end
    for (int k = 0; k < NumTwoPort; k++) begin
      $display("read and write port %0d: %0d reads checked, %0d same-address collisions", k,
               tp_checked[k], tp_collisions[k]);
      if (tp_checked[k] < Cycles / 20 || tp_collisions[k] < 100) begin
        $error("read and write port %0d checked too few reads or collisions", k);
        failures++;
      end
    end
    if (sp_errors.sum() + tp_errors.sum() + failures != 0) begin
      $fatal(1, "%0d errors", sp_errors.sum() + tp_errors.sum() + failures);
    end
    $display("PASS");
    $finish;
  end

endmodule
