// Testbench of hsw_format behind hsw_axi_mux, checking every byte the fill writes
module tb_hsw_format;
  import hsw_pkg::*;

  localparam int MaxCycles = 400000;

  logic clk;
  logic rst_n;
  int cycle = 0;

  cfg_t cfg;
  logic start;
  logic done;
  logic busy;

  logic [DramClients-1:0] dram_req_valid;
  logic [DramClients-1:0] dram_req_ready;
  dram_req_t [DramClients-1:0] dram_req;
  logic [DramClients-1:0] dram_w_valid;
  logic [DramClients-1:0] dram_w_ready;
  axi_w_t [DramClients-1:0] dram_w;
  logic [DramClients-1:0] dram_r_valid;
  axi_r_t [DramClients-1:0] dram_r;
  logic [DramClients-1:0] dram_b_valid;
  axi_b_t [DramClients-1:0] dram_b;

  logic axi_awvalid;
  logic axi_awready;
  axi_ax_t axi_aw;
  logic axi_wvalid;
  logic axi_wready;
  axi_w_t axi_w;
  logic axi_bvalid;
  logic axi_bready;
  axi_b_t axi_b;
  logic axi_arvalid;
  logic axi_arready;
  axi_ax_t axi_ar;
  logic axi_rvalid;
  logic axi_rready;
  axi_r_t axi_r;

  hsw_format dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .start_i         (start),
      .done_o          (done),
      .busy_o          (busy),
      .dram_req_valid_o(dram_req_valid[DramClientFill]),
      .dram_req_ready_i(dram_req_ready[DramClientFill]),
      .dram_req_o      (dram_req[DramClientFill]),
      .dram_w_valid_o  (dram_w_valid[DramClientFill]),
      .dram_w_ready_i  (dram_w_ready[DramClientFill]),
      .dram_w_o        (dram_w[DramClientFill]),
      .dram_r_valid_i  (dram_r_valid[DramClientFill]),
      .dram_r_i        (dram_r[DramClientFill]),
      .dram_b_valid_i  (dram_b_valid[DramClientFill]),
      .dram_b_i        (dram_b[DramClientFill])
  );

  for (genvar c = 0; c < DramClients; c++) begin : g_idle
    if (c != DramClientFill) begin : g_tie
      assign dram_req_valid[c] = 1'b0;
      assign dram_req[c] = '0;
      assign dram_w_valid[c] = 1'b0;
      assign dram_w[c] = '0;
    end
  end

  hsw_axi_mux u_mux (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dram_req_valid_i(dram_req_valid),
      .dram_req_ready_o(dram_req_ready),
      .dram_req_i      (dram_req),
      .dram_w_valid_i  (dram_w_valid),
      .dram_w_ready_o  (dram_w_ready),
      .dram_w_i        (dram_w),
      .dram_r_valid_o  (dram_r_valid),
      .dram_r_o        (dram_r),
      .dram_b_valid_o  (dram_b_valid),
      .dram_b_o        (dram_b),
      .axi_awvalid_o   (axi_awvalid),
      .axi_awready_i   (axi_awready),
      .axi_aw_o        (axi_aw),
      .axi_wvalid_o    (axi_wvalid),
      .axi_wready_i    (axi_wready),
      .axi_w_o         (axi_w),
      .axi_bvalid_i    (axi_bvalid),
      .axi_bready_o    (axi_bready),
      .axi_b_i         (axi_b),
      .axi_arvalid_o   (axi_arvalid),
      .axi_arready_i   (axi_arready),
      .axi_ar_o        (axi_ar),
      .axi_rvalid_i    (axi_rvalid),
      .axi_rready_o    (axi_rready),
      .axi_r_i         (axi_r),
      .err_valid_o     (),
      .err_o           ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: format did not finish in %0d cycles", MaxCycles);
  end

  // Slave: records every byte written, answers B in order after a delay
  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    int len;
    logic [AxiIdWidth-1:0] id;
  } aw_t;

  aw_t aw_queue[$];
  axi_w_t w_queue[$];
  int b_due[$];
  logic [AxiIdWidth-1:0] b_id[$];
  bit [7:0] written[logic [AxiAddrWidth-1:0]];
  int write_count[logic [AxiAddrWidth-1:0]];
  int ready_pct;
  bit b_stall;
  int errors = 0;
  int done_total = 0;
  int max_open = 0;
  int bursts_total = 0;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_arready <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_b <= '0;
      axi_rvalid <= 1'b0;
      axi_r <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_due.delete();
      b_id.delete();
      b_stall <= 1'b0;
    end else begin
      if (axi_arvalid) fail("format issued a read");
      if (axi_awvalid && axi_awready) begin
        aw_t aw;
        aw.addr = axi_aw.addr;
        aw.len  = int'(axi_aw.len);
        aw.id   = axi_aw.id;
        if (b_due.size() > max_open) max_open = b_due.size();
        if (aw.len > 15) fail($sformatf("burst of %0d beats", aw.len + 1));
        if ((aw.addr >> 12) != ((aw.addr + AxiAddrWidth'(32'((aw.len + 1) * 32 - 1))) >> 12)) begin
          fail($sformatf("burst at %0h crosses 4 KiB", aw.addr));
        end
        if (aw.addr[4:0] != 0) fail("unaligned burst");
        if (aw.id[AxiIdWidth-1-:DramClientWidth] != DramClientFill)
          fail("AW ID not of the fill client");
        aw_queue.push_back(aw);
        bursts_total++;
      end
      if (axi_wvalid && axi_wready) w_queue.push_back(axi_w);
      while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        aw_t aw;
        aw = aw_queue.pop_front();
        for (int beat = 0; beat <= aw.len; beat++) begin
          axi_w_t w;
          w = w_queue.pop_front();
          if (w.last != (beat == aw.len)) fail("W last flag wrong");
          for (int b = 0; b < AxiStrbWidth; b++) begin
            if (w.strb[b]) begin
              logic [AxiAddrWidth-1:0] byte_addr;
              byte_addr = aw.addr + AxiAddrWidth'(beat * 32 + b);
              written[byte_addr] = w.data[b*8+:8];
              write_count[byte_addr] = write_count.exists(byte_addr) ? write_count[byte_addr] + 1 :
                  1;
            end
          end
        end
        b_due.push_back(cycle + $urandom_range(30, 1));
        b_id.push_back(aw.id);
      end
      axi_bvalid <= 1'b0;
      if (b_due.size() != 0 && b_due[0] <= cycle && $urandom_range(1, 0) == 1 && !b_stall) begin
        axi_bvalid <= 1'b1;
        axi_b.id   <= b_id.pop_front();
        axi_b.resp <= 2'b00;
        void'(b_due.pop_front());
      end
      axi_awready <= b_stall || ($urandom_range(99, 0) < ready_pct);
      axi_wready <= b_stall || ($urandom_range(99, 0) < ready_pct);
      // Every 3,000 cycles hold every B for 600 cycles with AW and W wide open, so the fill runs into its
      // response budget
      b_stall <= (cycle % 3000) < 600;
      if (cycle % 250 == 0)
        ready_pct <= ($urandom_range(3, 0) == 0) ? 5 : 30 + $urandom_range(70, 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && done) begin
      done_total++;
      if (!busy) fail("done without busy");
      if (b_due.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0 || axi_bvalid) begin
        fail("done before every write was answered");
      end
    end
  end

  function automatic bit in_range(logic [AxiAddrWidth-1:0] addr, logic [AxiAddrWidth-1:0] base,
                                  longint bytes);
    return addr >= base && longint'(64'(addr) - 64'(base)) < bytes;
  endfunction

  // Every byte of the map and of the used bitmap rows is written exactly once with zero, and nothing else is
  task automatic check_fill(input int unsigned lba_count, input int blocks, input int pages,
                            input logic [AxiAddrWidth-1:0] map_base,
                            input logic [AxiAddrWidth-1:0] bitmap_base);
    longint expected_bytes;
    expected_bytes = longint'(lba_count) * 4 + longint'(blocks) * pages * 128;
    if (longint'(written.size()) != expected_bytes) begin
      fail($sformatf("%0d bytes written, expected %0d", written.size(), expected_bytes));
    end
    foreach (written[addr]) begin
      bit expected;
      expected = in_range(addr, map_base, longint'(lba_count) * 4);
      for (int sb = 0; sb < blocks; sb++) begin
        expected |=
            in_range(addr, bitmap_base + AxiAddrWidth'(sb) * 40'h2_0000, longint'(pages) * 128);
      end
      if (!expected) fail($sformatf("byte %0h written outside the tables", addr));
      if (written[addr] != 8'h00) fail($sformatf("byte %0h written nonzero", addr));
      if (write_count[addr] != 1)
        fail($sformatf("byte %0h written %0d times", addr, write_count[addr]));
    end
  endtask

  task automatic run_format(input int unsigned lba_count, input int blocks, input int pages,
                            input logic [AxiAddrWidth-1:0] map_base,
                            input logic [AxiAddrWidth-1:0] bitmap_base);
    int done_before;
    int bursts_before;
    written.delete();
    write_count.delete();
    done_before = done_total;
    bursts_before = bursts_total;
    cfg = '0;
    cfg.lba_count = lba_count;
    cfg.blocks_per_plane = (BlockWidth + 1)'(blocks);
    cfg.pages_per_block = (PageWidth + 1)'(pages);
    cfg.map_base = map_base;
    cfg.bitmap_base = bitmap_base;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    if (!busy) fail("busy not raised after start");
    while (busy) @(posedge clk);
    repeat (5) @(posedge clk);
    if (done_total - done_before != 1)
      fail($sformatf("done pulsed %0d times", done_total - done_before));
    check_fill(lba_count, blocks, pages, map_base, bitmap_base);
    $display("format of %0d LBAs, %0d x %0d rows: %0d bursts, done at cycle %0d", lba_count,
             blocks, pages, bursts_total - bursts_before, cycle);
  endtask

  initial begin
    // Reset falls after time zero so that it is an edge also from a random start state
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    start = 1'b0;
    cfg = '0;
    ready_pct = 100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Map base on a 64-byte line but not on 512 bytes, odd LBA count, bitmap base on 32 bytes
    run_format(1003, 5, 7, 40'h01_0000_0140, 40'h02_0000_0060);
    run_format(4096, 3, 4, 40'h00_4000_0000, 40'h00_8000_0000);
    run_format(0, 2, 1024, 40'h00_0000_0000, 40'h00_1000_0000);
    run_format(17, 0, 4, 40'h00_0000_0fc0, 40'h00_1000_0000);

    // Reset in mid-fill, then a full fill from the first cycle after reset
    cfg.lba_count = 5000;
    cfg.blocks_per_plane = 4;
    cfg.pages_per_block = 16;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (300) @(posedge clk);
    #2 rst_n = 1'b0;
    @(posedge clk);
    if (busy || dram_req_valid[DramClientFill] || dram_w_valid[DramClientFill])
      fail("fill active in reset");
    rst_n <= 1'b1;
    run_format(5000, 4, 16, 40'h00_2000_0000, 40'h00_3000_0000);

    $display("most bursts awaiting B: %0d", max_open);
    if (max_open < 20) fail("the response budget was never approached");
    if (max_open > 32) fail("more than 32 bursts awaited their B");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
