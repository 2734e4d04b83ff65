// Testbench of hsw_wm_ctrl: watermark hysteresis, reserve exceptions and urgent-mode credit metering
module tb_hsw_wm_ctrl;
  import hsw_pkg::*;

  localparam int MaxCycles = 2000000;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic ready;
  logic [FreeCountWidth-1:0] free_count;
  logic pick_valid;
  victim_t pick;
  logic reloc_landed;
  logic sb_freed;
  logic gc_run;
  logic gc_urgent;
  logic wr_allow;
  logic wr_credit;
  logic exc_valid;
  exc_t exc;

  hsw_wm_ctrl dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .ready_i       (ready),
      .free_count_i  (free_count),
      .pick_valid_i  (pick_valid),
      .pick_i        (pick),
      .reloc_landed_i(reloc_landed),
      .sb_freed_i    (sb_freed),
      .gc_run_o      (gc_run),
      .gc_urgent_o   (gc_urgent),
      .wr_allow_o    (wr_allow),
      .wr_credit_o   (wr_credit),
      .exc_valid_o   (exc_valid),
      .exc_o         (exc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int cycle;
  longint credits;
  bit model_run;
  bit model_urgent;
  bit model_below;
  int exc_expected;
  int exc_seen;

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endtask

  // Reference watermarks, one cycle behind the inputs like the registered outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_run    <= 1'b0;
      model_urgent <= 1'b0;
      model_below  <= 1'b0;
      cycle        <= 0;
    end else begin
      cycle <= cycle + 1;
      if (gc_run !== model_run) fail($sformatf("gc_run %0b, expected %0b", gc_run, model_run));
      if (gc_urgent !== model_urgent)
        fail($sformatf("gc_urgent %0b, expected %0b", gc_urgent, model_urgent));
      if (wr_allow !== !model_urgent) fail("wr_allow is not the inverse of urgent");
      if (wr_credit && !model_urgent) fail("credit outside urgent mode");
      if (wr_credit) credits++;

      // Reserve exception on each fall below the reserve
      if (ready && free_count < cfg.wm_reserve && !model_below) begin
        exc_expected++;
        if (!exc_valid) fail("missing reserve exception");
        else if (exc.code != ExcReserveUsed || exc.info != 28'(free_count))
          fail("reserve exception payload");
      end else if (exc_valid) begin
        fail("unexpected exception");
      end
      if (exc_valid) exc_seen++;
      model_below <= ready && free_count < cfg.wm_reserve;

      if (!ready) begin
        model_run    <= 1'b0;
        model_urgent <= 1'b0;
      end else begin
        if (free_count < cfg.wm_start_on) model_run <= 1'b1;
        else if (free_count >= cfg.wm_start_off) model_run <= 1'b0;
        if (free_count < cfg.wm_urgent_on) model_urgent <= 1'b1;
        else if (free_count >= cfg.wm_urgent_off) model_urgent <= 1'b0;
      end
    end
  end

  function automatic longint sb_units();
    longint dies;
    longint die_pages;
    dies = longint'(cfg.channels) * longint'(cfg.dies_per_channel);
    die_pages = dies * longint'(cfg.pages_per_block);
    return 16 * (die_pages - (die_pages + 255) / 256);
  endfunction

  task automatic set_geometry(int channels, int dies, int pages);
    cfg.channels = 4'(channels);
    cfg.dies_per_channel = 4'(dies);
    cfg.pages_per_block = 11'(pages);
    repeat (6) @(posedge clk);
  endtask

  task automatic do_pick(int count);
    pick_valid <= 1'b1;
    pick.count <= sb_count_t'(count);
    pick.sb <= sb_id_t'($urandom);
    pick.seq <= {$urandom, $urandom};
    pick.stream <= StreamHost;
    @(posedge clk);
    pick_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // One victim in urgent mode: k landed relocations must earn floor(k (S - c) / c) credits
  task automatic meter_victim(int count, int landed, int gap_max);
    longint expected;
    longint start;
    longint s;
    s = sb_units();
    start = credits;
    do_pick(count);
    for (int remaining = landed; remaining > 0;) begin
      logic fire;
      fire = $urandom_range(0, gap_max) == 0;
      reloc_landed <= fire;
      if (fire) remaining--;
      @(posedge clk);
    end
    reloc_landed <= 1'b0;
    expected = (count == 0) ? s : (longint'(landed) * (s - count)) / count;
    repeat (int'(expected) + 20) @(posedge clk);
    if (credits - start != expected)
      fail($sformatf(
           "victim c=%0d landed=%0d S=%0d: %0d credits, expected %0d",
           count,
           landed,
           s,
           credits - start,
           expected
           ));
  endtask

  task automatic random_walk(int cycles);
    for (int i = 0; i < cycles; i++) begin
      int step;
      step = $urandom_range(0, 2) - 1;
      if ($urandom_range(0, 40) == 0) free_count <= FreeCountWidth'($urandom_range(0, 20));
      else if (int'(free_count) + step >= 0 && int'(free_count) + step < 30)
        free_count <= free_count + FreeCountWidth'(step);
      reloc_landed <= $urandom_range(0, 3) == 0;
      sb_freed <= $urandom_range(0, 50) == 0;
      pick_valid <= $urandom_range(0, 100) == 0;
      pick.count <= sb_count_t'($urandom_range(0, 3000));
      @(posedge clk);
    end
    reloc_landed <= 1'b0;
    pick_valid   <= 1'b0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    credits = 0;
    exc_expected = 0;
    exc_seen = 0;
    cfg = '0;
    cfg.channels = 4'd2;
    cfg.dies_per_channel = 4'd2;
    cfg.pages_per_block = 11'd64;
    cfg.wm_start_on = 13'd12;
    cfg.wm_start_off = 13'd16;
    cfg.wm_urgent_on = 13'd6;
    cfg.wm_urgent_off = 13'd8;
    cfg.wm_reserve = 13'd2;
    ready = 1'b0;
    free_count = 13'd0;
    pick_valid = 1'b0;
    pick = '0;
    reloc_landed = 1'b0;
    sb_freed = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Not ready: nothing runs and no exception even at zero free
    random_walk(200);
    if (exc_seen != 0) fail("exception before ready");

    // Hysteresis and reserve over a random walk of the free count
    ready <= 1'b1;
    random_walk(20000);

    // Credit metering at several geometries and valid counts
    free_count <= 13'd3;
    repeat (3) @(posedge clk);
    if (!gc_urgent) fail("not urgent at free count 3");
    for (int g = 0; g < 4; g++) begin
      int s;
      set_geometry($urandom_range(1, 4), $urandom_range(1, 4), $urandom_range(4, 256));
      s = int'(sb_units());
      meter_victim(0, 0, 0);
      for (int v = 0; v < 6; v++) begin
        int c;
        c = $urandom_range(s / 8 + 1, s);
        meter_victim(c, $urandom_range(1, (c < 300) ? c : 300), 3);
      end
      // A whole victim earns exactly S - c
      begin
        int c;
        c = $urandom_range(1, 3);
        meter_victim(c, c, 0);
      end
      meter_victim(s / 2, 40, 0);
    end

    // Leaving urgent drops what was earned
    set_geometry(1, 1, 8);
    do_pick(2);
    free_count <= 13'd20;
    repeat (3) @(posedge clk);
    begin
      longint start;
      start = credits;
      repeat (10) begin
        reloc_landed <= 1'b1;
        @(posedge clk);
      end
      reloc_landed <= 1'b0;
      repeat (200) @(posedge clk);
      if (credits != start) fail("credits granted outside urgent mode");
    end

    // Reset in mid-traffic
    fork
      random_walk(3000);
      begin
        repeat (1500) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    random_walk(3000);

    if (exc_seen != exc_expected)
      fail($sformatf("%0d exceptions, expected %0d", exc_seen, exc_expected));
    $display("credits %0d, reserve exceptions %0d", credits, exc_seen);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(MaxCycles * 10);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
