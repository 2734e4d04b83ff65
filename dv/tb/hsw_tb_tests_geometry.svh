  // ---------------------------------------------------------------------------
  // FORMAT at the bounds of the geometry registers

  int unsigned geo_format_cycles = 0;
  int unsigned geo_refusals = 0;

  function automatic int unsigned geo_writers();
    return HotColdEn ? 4 : 3;
  endfunction

  function automatic int unsigned geo_superblock_units();
    int unsigned total = geo_channels * geo_dies_per_channel * NumPlanes * 4 * geo_pages;
    return total - ((total + 255) / 256 + 15) / 16 * 16;
  endfunction

  function automatic int unsigned geo_data_superblocks(input int unsigned blocks);
    return blocks - 2 - ((blocks == 4096) ? 1 : 0);
  endfunction

  function automatic int unsigned geo_ckpt_sb(input int unsigned lbas, input int unsigned blocks,
                                              input int unsigned sb_units);
    return (2 * ((lbas + 1023) / 1024 + 2 * ((blocks + 127) / 128)) + 64 + sb_units - 1) / sb_units;
  endfunction

  // Superblocks held back from host data besides the anchors and the reserve: the write points, the two above the
  // reserve and the closed ones of the first checkpoint, max(CKPT_SB - 1, 1). FORMAT is legal when the superblocks
  // that can hold data outnumber these and the reserve.
  function automatic int unsigned geo_held(input int unsigned ckpt_sb);
    return 2 * geo_writers() + 2 + ((ckpt_sb > 2) ? ckpt_sb - 1 : 1);
  endfunction

  // LBA_COUNT as the test takes it: the line's own, 28% of the capacity, or half a superblock where there is none
  function automatic int unsigned geo_test_lbas(input int unsigned given);
    int unsigned sb_units = geo_superblock_units();
    longint unsigned capacity = capacity_units(64'(geo_data_superblocks(geo_blocks)) * sb_units);
    if (given != 0) return given;
    return (capacity == 0) ? sb_units / 2 : 32'(capacity * (100 - op_pct) / 100);
  endfunction

  // One illegal value in one register: FORMAT with ENABLE set and then REBUILD_CTRL.START must each raise one
  // configuration error and start nothing, with CTRL left at 0. The legal value is written back afterwards.
  task automatic geo_refuse(input string what, input logic [11:0] addr, input logic [31:0] bad,
                            input logic [31:0] good);
    reg_write(addr, bad);
    reg_write(RegCtrl, ctrl_word(1, 1));
    expect_refused($sformatf("geo_bound: FORMAT with %s", what), ctrl_word(0, 0));
    reg_write(RegRebuildCtrl, 32'h1);
    expect_refused($sformatf("geo_bound: START with %s", what), ctrl_word(0, 0));
    reg_write(addr, good);
    geo_refusals++;
  endtask

  task automatic geo_exceptions(input string phase);
    logic [31:0] ex, data;
    int unsigned popped = 0;
    string list = "";
    reg_read(RegExcStatus, ex);
    while (ex[7:0] != 0 && popped < 64) begin
      reg_read(RegExcData, data);
      reg_write(RegExcPop, 32'h1);
      list = {list, $sformatf(" 0x%h", data)};
      popped++;
      reg_read(RegExcStatus, ex);
    end
    if (popped != 0)
      tb_error($sformatf("geo_bound: %s: %0d exceptions queued with no failure injected:%s", phase, popped, list));
  endtask

  task automatic geo_format();
    logic [31:0] st;
    longint unsigned start = cycle;
    longint unsigned limit = 4 * 64'(geo_blocks) * (u_flash.t_erase + u_flash.t_prog) + 100000;
    reg_write(RegCtrl, ctrl_word(1, 0));
    do begin
      wait_cycles(64);
      reg_read(RegStatus, st);
    end while (!st[0] && cycle - start < limit);
    if (!st[0] || st[1]) begin
      logic [31:0] ex;
      reg_read(RegExcStatus, ex);
      tb_error($sformatf("geo_bound: FORMAT did not finish within %0d cycles, STATUS 0x%h, %0d exceptions queued",
                         limit, st, ex[7:0]));
      finish_test();
    end
    geo_format_cycles = 32'(cycle - start);
    $display("geo_bound: format finished in %0d cycles (bound %0d)", cycle - start, limit);
    formatted = 1;
    geo_exceptions("format");
    reg_write(RegCtrl, ctrl_word(0, 1));
    expect_ctrl("geo_bound: enabled", ctrl_word(0, 1));
  endtask

  // Host commands must complete within the bound, or the test stops with the block's view
  task automatic geo_wait_host(input string phase, input longint unsigned bound);
    longint unsigned start = cycle;
    while (u_host.busy_count() != 0 && cycle - start < bound) @(posedge clk_i);
    if (u_host.busy_count() != 0) begin
      logic [31:0] st, fc;
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      tb_error($sformatf("geo_bound: %s: %0d host commands still open after %0d cycles, STATUS 0x%h, free %0d",
                         phase, u_host.busy_count(), bound, st, fc[12:0]));
      finish_test();
    end
    $display("geo_bound: %s: done in %0d cycles", phase, cycle - start);
  endtask

  // GC with no victim for 1,024 cycles and no ordinary victim stops, so an idle drive must reach GC_ACTIVE and
  // GC_URGENT 0 within the bound and then keep both 0, with no flash operation and no AXI burst, for settle_quiet
  // cycles.
  task automatic geo_settle(input longint unsigned bound);
    longint unsigned start = cycle;
    longint unsigned last_op = cycle;
    longint unsigned ops_seen = st_programs + st_erases + st_reads + u_dram.reads_done + u_dram.writes_done;
    longint unsigned busy_at;
    bit settled = 0;

    settle_poll_stop = 0;
    settle_free_min = '1;
    settle_active_at = cycle;
    settle_urgent_at = cycle;
    fork
      settle_poll();
    join_none
    while (cycle - start < bound + settle_quiet) begin
      longint unsigned ops = st_programs + st_erases + st_reads + u_dram.reads_done + u_dram.writes_done;
      @(posedge clk_i);
      if (ops != ops_seen) begin
        ops_seen = ops;
        last_op = cycle;
      end
      busy_at = (settle_active_at > settle_urgent_at) ? settle_active_at : settle_urgent_at;
      if (cycle - last_op >= settle_quiet && cycle - busy_at >= settle_quiet) begin
        settled = 1;
        break;
      end
    end
    settle_poll_stop = 1;
    while (settle_poll_running) @(posedge clk_i);
    wm_show("geo_bound: idle end");
    $display("geo_bound: idle: %0d cycles (bound %0d + %0d quiet), last flash operation or AXI burst at idle cycle %0d, GC_ACTIVE last at %0d, GC_URGENT last at %0d, STATUS 0x%h, lowest free polled %0d",
             cycle - start, bound, settle_quiet, last_op - start, settle_active_at - start,
             settle_urgent_at - start, settle_status, settle_free_min);
    if (!settled) begin
      if (cycle - settle_urgent_at < settle_quiet)
        tb_error($sformatf("geo_bound: idle: still in urgent mode after %0d idle cycles (bound %0d), STATUS 0x%h",
                           cycle - start, bound, settle_status));
      else if (cycle - settle_active_at < settle_quiet)
        tb_error($sformatf("geo_bound: idle: GC still active after %0d idle cycles (bound %0d), STATUS 0x%h",
                           cycle - start, bound, settle_status));
      else
        tb_error($sformatf("geo_bound: idle: flash operations or AXI bursts went on with GC idle, the last at idle cycle %0d (bound %0d)",
                           last_op - start, bound));
    end
    if (settle_free_min < wm_reserve)
      tb_error($sformatf("geo_bound: idle: free count polled at %0d, below WM_RESERVE %0d", settle_free_min,
                         wm_reserve));
  endtask

  // The geometry comes from the plusargs. +geo_smallest takes the smallest blocks per plane that the rule accepts at
  // WM_RESERVE (2W + WM_RESERVE + 6 while CKPT_SB is 2 or less), and +geo_reserve_max the largest WM_RESERVE that it
  // accepts at the blocks given. CKPT_SB follows its rule, which depends on the blocks and LBA_COUNT, and LBA_COUNT on
  // the reserve, so we repeat until the three agree. The +geo_refuse_* options name the neighbours that must be
  // refused first. LBA_COUNT follows the capacity rule, and where the rule gives none it is half a superblock, which
  // the limit's one superblock of host data holds. +geo_burst sets the writes of the burst after the idle phase.
  task automatic test_geo_bound();
    int unsigned writers = geo_writers();
    int unsigned sb_units, data_sbs, ckpt_expect, burst, lbas;
    int unsigned ckpt_guess = 0;
    int unsigned ckpt_rule = 0;
    int unsigned rounds = 0;
    longint unsigned capacity, bound, per_sb;
    logic [31:0] fc;
    bit smallest = $test$plusargs("geo_smallest");
    bit reserve_max = $test$plusargs("geo_reserve_max");

    sb_units = geo_superblock_units();
    do begin
      ckpt_guess = ckpt_rule;
      if (smallest) geo_blocks = 2 + geo_held(ckpt_guess) + wm_reserve + 1;
      if (reserve_max) wm_reserve = geo_data_superblocks(geo_blocks) - geo_held(ckpt_guess) - 1;
      lbas = geo_test_lbas(geo_lba_count);
      ckpt_rule = geo_ckpt_sb(lbas, geo_blocks, sb_units);
      rounds++;
    end while (ckpt_rule != ckpt_guess && rounds < 8);
    data_sbs = geo_data_superblocks(geo_blocks);
    capacity = capacity_units(64'(data_sbs) * sb_units);
    geo_lba_count = lbas;
    reset_policy_settings();
    if (data_sbs <= geo_held(wm_ckpt_sb) + wm_reserve) begin
      tb_error($sformatf("geo_bound: conditions unmet, %0d data superblocks do not exceed %0d held back and WM_RESERVE %0d (CKPT_SB %0d)",
                         data_sbs, geo_held(wm_ckpt_sb), wm_reserve, wm_ckpt_sb));
      finish_test();
    end
    $display("geo_bound: %0d x %0d dies, %0d blocks, %0d pages, W %0d, WM_RESERVE %0d, S %0d, %0d data superblocks against a limit of %0d, capacity %0d units, LBA_COUNT %0d, CKPT_SB %0d",
             geo_channels, geo_dies_per_channel, geo_blocks, geo_pages, writers, wm_reserve, sb_units, data_sbs,
             geo_held(wm_ckpt_sb) + wm_reserve, capacity, geo_lba_count, wm_ckpt_sb);

    // One die of 4 pages has S = 64 - 16 = 48. With 24 or 48 LBAs, 897 blocks per plane give CKPT_SB
    // ceil((2 x (ceil(24 / 1024) + 2 x ceil(897 / 128)) + 64) / 48) = ceil(98 / 48) = 3, where 896 blocks give
    // ceil(94 / 48) = 2. The first checkpoint then leaves two closed superblocks, so the largest WM_RESERVE at 897
    // blocks is 897 - 2 - 2W - 2 - 2 - 1, that is 882 with W = 4 and 884 with W = 3.
    if ($value$plusargs("geo_ckpt_sb=%d", ckpt_expect) && wm_ckpt_sb != ckpt_expect) begin
      tb_error($sformatf("geo_bound: conditions unmet, CKPT_SB is %0d by the rule, the line names %0d", wm_ckpt_sb,
                         ckpt_expect));
      finish_test();
    end

    configure();

    // neighbours outside the bounds
    if ($test$plusargs("geo_refuse_blocks")) begin
      geo_refuse($sformatf("%0d blocks", geo_blocks - 1), RegGeoBlocks, geo_blocks - 1, geo_blocks);
      geo_refuse("4097 blocks", RegGeoBlocks, 32'd4097, geo_blocks);
    end
    if ($test$plusargs("geo_refuse_reserve"))
      geo_refuse($sformatf("WM_RESERVE %0d", wm_reserve + 1), RegWmReserve, wm_reserve + 1, wm_reserve);
    if ($test$plusargs("geo_refuse_pages")) begin
      geo_refuse("3 pages", RegGeoPages, 32'd3, geo_pages);
      geo_refuse("1025 pages", RegGeoPages, 32'd1025, geo_pages);
    end
    if ($test$plusargs("geo_refuse_width")) begin
      logic [31:0] good = {24'h0, 4'(geo_dies_per_channel), 4'(geo_channels)};
      geo_refuse("9 channels", RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'd9}, good);
      geo_refuse("9 dies per channel", RegGeoChDie, {24'h0, 4'd9, 4'(geo_channels)}, good);
      geo_refuse("0 channels", RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'd0}, good);
      geo_refuse("0 dies per channel", RegGeoChDie, {24'h0, 4'd0, 4'(geo_channels)}, good);
    end
    expect_port_held_closed("geo_bound: refused FORMATs", 200);
    $display("geo_bound: %0d illegal settings refused by FORMAT and START", geo_refusals);

    geo_format();

    // every LBA once, half as many overwrites, a flush, then every LBA read against the model
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int unsigned i = 0; i < geo_lba_count / 2; i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    u_host.push_flush();
    geo_wait_host("writes and flush", 400000 + 2000 * 64'(geo_lba_count));
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_read(l);
      feed(256);
    end
    geo_wait_host("read-back", 400000 + 500 * 64'(geo_lba_count));

    wait_ckpt_done("geo_bound: checkpoint");
    geo_exceptions("writes and checkpoint");

    // time to relocate and erase each superblock not free four times over
    reg_read(RegFreeCount, fc);
    per_sb = 64'(geo_pages) * (u_flash.t_read + u_flash.t_prog) + u_flash.t_erase + 2 * u_flash.t_prog;
    bound = 4 * 64'(data_sbs - ((fc[12:0] < data_sbs) ? fc[12:0] : data_sbs) + 1) * per_sb;
    wm_show("geo_bound: host idle");
    geo_settle(bound);
    geo_exceptions("idle");
    check_reserve("geo_bound: idle");

    // a second burst after the idle phase, flushed, then a cut and a rebuild
    burst = (geo_lba_count / 4 > 16) ? geo_lba_count / 4 : 16;
    void'($value$plusargs("geo_burst=%d", burst));
    for (int unsigned i = 0; i < burst; i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    u_host.push_flush();
    geo_wait_host("second burst and flush", 400000 + 2000 * 64'(burst));
    power_cut("geo_bound: after a flushed burst");
    rebuild_and_check("geo_bound: rebuild");
    geo_exceptions("rebuild");
    report_power();
  endtask
