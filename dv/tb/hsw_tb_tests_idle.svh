  // ---------------------------------------------------------------------------
  // Idle-drive settle on the small geometries

  int unsigned settle_quiet = 100000;
  bit settle_poll_stop = 0;
  bit settle_poll_running = 0;
  logic [31:0] settle_status = '0;
  longint unsigned settle_active_at = 0;
  longint unsigned settle_urgent_at = 0;
  int unsigned settle_free_min = '1;
  longint unsigned settle_polls = 0;
  int unsigned settle_lowest = '1;

  // STATUS and FREE_COUNT every 16 cycles while the test runs. A dip of the free count between two polls still
  // shows in the lowest value since format.
  task automatic settle_poll();
    logic [31:0] st, fc;
    settle_poll_running = 1;
    while (!settle_poll_stop) begin
      wait_cycles(16);
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      settle_status = st;
      settle_polls++;
      if (st[2]) settle_active_at = cycle;
      if (st[3]) settle_urgent_at = cycle;
      if (fc[12:0] < settle_free_min) settle_free_min = fc[12:0];
    end
    settle_poll_running = 0;
  endtask

  // LBA_COUNT by the capacity rule, with no bad planes. CKPT_SB is taken at the capacity without its own term.
  function automatic int unsigned settle_lba_count(output int unsigned sb_units);
    int unsigned total = geo_channels * geo_dies_per_channel * NumPlanes * 4 * geo_pages;
    int unsigned footer = ((total + 255) / 256 + 15) / 16 * 16;
    int unsigned data_sbs = geo_blocks - 2 - ((geo_blocks == 4096) ? 1 : 0);
    int unsigned held = 2 * (HotColdEn ? 4 : 3) + wm_reserve + 2;
    longint unsigned bound, ckpt_sb;
    longint unsigned capacity;
    sb_units = total - footer;
    bound = (data_sbs > held) ? 64'(data_sbs - held) * sb_units : 0;
    ckpt_sb = (2 * ((bound + 1023) / 1024 + 2 * ((geo_blocks + 127) / 128)) + 64 + sb_units - 1) / sb_units;
    held += 32'(ckpt_sb) + 1;
    capacity = (data_sbs > held) ? 64'(data_sbs - held) * sb_units : 0;
    return 32'(capacity * (100 - op_pct) / 100);
  endfunction

  // A FORMAT that refuses the geometry or never ends stops the test here
  task automatic settle_format();
    logic [31:0] st, ex, data;
    longint unsigned start = cycle;
    longint unsigned limit = 4 * 64'(geo_blocks) * (u_flash.t_erase + u_flash.t_prog) + 100000;
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
    do begin
      wait_cycles(64);
      reg_read(RegStatus, st);
    end while (!st[0] && cycle - start < limit);
    if (!st[0]) begin
      reg_read(RegExcStatus, ex);
      data = '0;
      if (ex[7:0] != 0) reg_read(RegExcData, data);
      if (ex[7:0] != 0 && data[31:28] == ExcConfig)
        tb_error($sformatf("idle_settle: FORMAT refused with a configuration error, STATUS 0x%h", st));
      else
        tb_error($sformatf("idle_settle: FORMAT did not finish within %0d cycles, STATUS 0x%h, %0d exceptions queued",
                           limit, st, ex[7:0]));
      finish_test();
    end
    $display("idle_settle: format finished in %0d cycles", cycle - start);
    formatted = 1;
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    reg_expect(RegCtrl, 32'h1F, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
  endtask

  // Pop every queued exception and fail on any, since no failure is injected
  task automatic settle_exceptions(input string phase);
    logic [31:0] ex, data;
    int unsigned codes[int unsigned];
    int unsigned popped = 0;
    string list = "";
    reg_read(RegExcStatus, ex);
    while (ex[7:0] != 0 && popped < 64) begin
      reg_read(RegExcData, data);
      reg_write(RegExcPop, 32'h1);
      codes[data[31:28]] = codes.exists(data[31:28]) ? codes[data[31:28]] + 1 : 1;
      popped++;
      reg_read(RegExcStatus, ex);
    end
    foreach (codes[c]) list = {list, $sformatf(" code %0d x%0d", c, codes[c])};
    if (popped != 0)
      tb_error($sformatf("idle_settle: %s: %0d exceptions queued with no failure injected:%s", phase, popped, list));
  endtask

  // Each phase is checked on its own polls and on any new low of the lowest value since format
  task automatic settle_reserve(input string phase);
    logic [31:0] fc;
    reg_read(RegFreeCount, fc);
    $display("idle_settle: %s: free %0d, lowest polled %0d, lowest since format %0d, reserve %0d", phase, fc[12:0],
             settle_free_min, fc[28:16], wm_reserve);
    if (settle_free_min < wm_reserve || (fc[28:16] < wm_reserve && fc[28:16] < settle_lowest))
      tb_error($sformatf("idle_settle: %s: free count fell below WM_RESERVE %0d (lowest polled %0d, lowest since format %0d)",
                         phase, wm_reserve, settle_free_min, fc[28:16]));
    settle_lowest = fc[28:16];
    settle_free_min = '1;
  endtask

  // GC must leave urgent mode and stop within the bound, and then the dies must see no program or erase and STATUS
  // no GC_ACTIVE or GC_URGENT for settle_quiet cycles
  task automatic settle_phase(input string phase, input longint unsigned bound);
    longint unsigned start = cycle;
    longint unsigned last_op = cycle;
    longint unsigned ops_seen = st_programs + st_erases;
    longint unsigned programs0 = st_programs;
    longint unsigned erases0 = st_erases;
    longint unsigned reads0 = st_reads;
    longint unsigned victims0, victims1, busy_at;
    bit settled = 0;

    read_stat(StatVictims, victims0);
    settle_active_at = cycle;
    settle_urgent_at = cycle;
    while (cycle - start < bound + settle_quiet) begin
      @(posedge clk_i);
      if (st_programs + st_erases != ops_seen) begin
        ops_seen = st_programs + st_erases;
        last_op = cycle;
      end
      busy_at = (settle_active_at > settle_urgent_at) ? settle_active_at : settle_urgent_at;
      if (cycle - last_op >= settle_quiet && cycle - busy_at >= settle_quiet) begin
        settled = 1;
        break;
      end
    end
    read_stat(StatVictims, victims1);
    wm_show($sformatf("idle_settle: %s end", phase));
    $display("idle_settle: %s: %0d idle cycles (bound %0d + %0d quiet), %0d victims, %0d programs, %0d erases, %0d reads at the dies, last program or erase at idle cycle %0d, GC_ACTIVE last at %0d, GC_URGENT last at %0d, STATUS 0x%h, %0d polls",
             phase, cycle - start, bound, settle_quiet, victims1 - victims0, st_programs - programs0,
             st_erases - erases0, st_reads - reads0, last_op - start, settle_active_at - start,
             settle_urgent_at - start, settle_status, settle_polls);
    if (!settled) begin
      if (cycle - settle_urgent_at < settle_quiet)
        tb_error($sformatf("idle_settle: %s: still in urgent mode after %0d idle cycles (bound %0d), STATUS 0x%h, %0d victims",
                           phase, cycle - start, bound, settle_status, victims1 - victims0));
      else if (cycle - settle_active_at < settle_quiet)
        tb_error($sformatf("idle_settle: %s: GC still active after %0d idle cycles (bound %0d), STATUS 0x%h, %0d victims",
                           phase, cycle - start, bound, settle_status, victims1 - victims0));
      else
        tb_error($sformatf("idle_settle: %s: programs or erases reached the dies with GC idle, the last at idle cycle %0d (bound %0d)",
                           phase, last_op - start, bound));
    end
  endtask

  task automatic test_idle_settle();
    int unsigned sb_units, written, burst;
    int unsigned fill_pct = 60;
    int unsigned overwrites = 100;
    int unsigned trims = 8;
    longint unsigned per_sb, bound, start;
    bit wear_set;

    void'($value$plusargs("fill=%d", fill_pct));
    void'($value$plusargs("overwrites=%d", overwrites));
    void'($value$plusargs("trims=%d", trims));
    wear_set = $test$plusargs("wear_spread=") || $test$plusargs("force_gap=");

    // watermark policy at its reset values, CKPT_SB by its rule
    wm_span = 32'h1212_1002;
    wm_start_gain = 0;
    wm_stop_gain = 4;
    wm_ewma_shift = 3;
    wm_kp_shift = 3;

    geo_lba_count = settle_lba_count(sb_units);
    setup_models();
    if (geo_lba_count != 32'(capacity_units(wa_raw_units()) * (100 - op_pct) / 100))
      tb_error($sformatf("idle_settle: LBA_COUNT %0d by the capacity rule, the testbench helper gives %0d", geo_lba_count,
                         capacity_units(wa_raw_units()) * (100 - op_pct) / 100));
    wm_ckpt_sb = (2 * ((geo_lba_count + 1023) / 1024 + 2 * ((geo_blocks + 127) / 128)) + 64 + sb_units - 1) /
                 sb_units;
    configure();
    settle_format();
    if (wear_set) wear_registers(wear_spread, force_gap, 0);
    $display("idle_settle: S %0d, LBA_COUNT %0d, CKPT_SB %0d, WM_RESERVE %0d, cost-benefit %0d, WEAR_SPREAD %0d, FORCE_GAP %0d, fill %0d%%",
             sb_units, geo_lba_count, wm_ckpt_sb, wm_reserve, cost_benefit, wear_set ? wear_spread : 0,
             wear_set ? force_gap : 4, fill_pct);

    settle_poll_stop = 0;
    settle_free_min = '1;
    fork
      settle_poll();
    join_none

    if (geo_lba_count == 0)
      $display("idle_settle: the geometry has no capacity by the rule at WM_RESERVE %0d, so every write completes INVALID and the idle phases check an empty drive",
               wm_reserve);

    // fill in order, overwrite with a few trims among the overwrites, flush
    written = geo_lba_count * fill_pct / 100;
    if (written == 0) written = 1;
    for (int unsigned l = 0; l < written; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int unsigned i = 0; i < overwrites; i++) begin
      u_host.push_write($urandom_range(written - 1));
      if (trims != 0 && i % (overwrites / trims + 1) == 0) begin
        int unsigned l = $urandom_range(written - 1);
        int unsigned count = 1 + $urandom_range(3);
        if (l + count > written) count = written - l;
        u_host.push_trim(l, count);
      end
      feed(64);
    end
    u_host.push_flush();
    wait_idle("idle_settle: fill");
    wm_show("idle_settle: host idle");
    settle_reserve("fill");
    settle_exceptions("fill");

    // time to relocate and erase every data superblock four times over, with the pads of a GC die-page and of the
    // journal die-page of each erase record; the dies of a superblock work in parallel
    per_sb = 64'(geo_pages) * (u_flash.t_read + u_flash.t_prog) + u_flash.t_erase + 2 * u_flash.t_prog;
    bound = 4 * 64'(geo_blocks - 2) * per_sb;
    settle_phase("first idle", bound);
    settle_reserve("first idle");
    settle_exceptions("first idle");

    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_read(l);
      feed(256);
    end
    wait_idle("idle_settle: read-back after the first idle");

    // a second burst must complete, and the drive must settle again
    burst = (geo_lba_count / 10 > 16) ? geo_lba_count / 10 : 16;
    start = cycle;
    for (int unsigned i = 0; i < burst; i++) begin
      u_host.push_write($urandom_range(written - 1));
      feed(64);
    end
    u_host.push_flush();
    while (u_host.busy_count() != 0 && cycle - start < bound) @(posedge clk_i);
    if (u_host.busy_count() != 0) begin
      logic [31:0] st, fc;
      longint unsigned victims;
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      read_stat(StatVictims, victims);
      tb_error($sformatf("idle_settle: second burst: %0d of %0d commands still open after %0d cycles, STATUS 0x%h, free %0d, %0d victims since format",
                         u_host.busy_count(), burst + 1, bound, st, fc[12:0], victims));
      finish_test();
    end
    $display("idle_settle: second burst of %0d writes done in %0d cycles", burst, cycle - start);
    settle_reserve("second burst");
    settle_phase("second idle", bound);
    settle_reserve("second idle");
    settle_exceptions("second idle");

    settle_poll_stop = 1;
    while (settle_poll_running) @(posedge clk_i);
  endtask
