  // ---------------------------------------------------------------------------
  // Register file, statistics and an idle small drive, checked at the ports

  // Host commands accepted at the command port by opcode, and their counts where the statistics last restarted
  longint unsigned port_taken[4] = '{default: 0};
  longint unsigned stats_base[4] = '{default: 0};

  always @(posedge clk_i)
    if (rst_ni && hcmd_valid && hcmd_ready) port_taken[hcmd.opcode] <= port_taken[hcmd.opcode] + 1;

  function automatic longint unsigned port_taken_total();
    return port_taken[0] + port_taken[1] + port_taken[2] + port_taken[3];
  endfunction

  function automatic void stats_restart();
    stats_base = port_taken;
  endfunction

  function automatic logic [31:0] ctrl_word(input bit format, input bit enable);
    return {27'h0, 1'(cost_benefit), 2'b00, format, enable};
  endfunction

  // Statistics 0 to 3 against the testbench's own count of commands accepted since the restart
  task automatic check_host_stats(input string when);
    host_op_e ops[4] = '{HostWrite, HostRead, HostTrim, HostFlush};
    string names[4] = '{"host writes", "host reads", "trims", "flushes"};
    for (int i = 0; i < 4; i++) begin
      longint unsigned value;
      longint unsigned expected = port_taken[ops[i]] - stats_base[ops[i]];
      read_stat(i, value);
      if (value != expected)
        tb_error($sformatf("%s: statistic %0d (%s) reads %0d, the testbench counted %0d accepted at the port", when, i,
                           names[i], value, expected));
    end
  endtask

  task automatic await_ready(input string what);
    logic [31:0] st;
    longint unsigned start = cycle;
    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegStatus, st);
      if (cycle - start > 4 * watchdog_cycles + 64'(geo_blocks) * 20000) begin
        tb_error($sformatf("%s: not ready after %0d cycles, STATUS 0x%h", what, cycle - start, st));
        finish_test();
      end
    end while (!st[0]);
    $display("%s: ready after %0d cycles", what, cycle - start);
  endtask

  // Pop the exception queue and compare it with the configuration errors expected, waiting a while for the first
  task automatic expect_exceptions(input string when, input int unsigned config_errors);
    logic [31:0] st, data;
    int unsigned found = 0;
    int unsigned waited = 0;
    int unsigned limit = 64;
    do begin
      wait_cycles(16);
      waited += 16;
      reg_read(RegExcStatus, st);
    end while (st[7:0] < config_errors && waited < 4000);
    for (int unsigned n = 0; n < limit; n++) begin
      reg_read(RegExcStatus, st);
      if (st[7:0] == 0) break;
      reg_read(RegExcData, data);
      reg_write(RegExcPop, 32'h1);
      if (data == {4'(ExcConfig), 28'h0}) found++;
      else tb_error($sformatf("%s: unexpected exception 0x%h", when, data));
    end
    if (found != config_errors)
      tb_error($sformatf("%s: %0d configuration errors raised, expected %0d", when, found, config_errors));
  endtask

  // With CTRL.ENABLE 0 a READ is offered, and the port must stay closed and grant no write credit
  task automatic expect_port_held_closed(input string when, input int unsigned cycles);
    longint unsigned credits0 = u_host.credit_pulses;
    longint unsigned taken0 = port_taken_total();
    int unsigned ready_cycles = 0;
    if (u_host.stim_q.size() == 0 && !u_host.hcmd_valid_o) u_host.push_read(0);
    repeat (cycles) begin
      @(posedge clk_i);
      if (hcmd_ready) ready_cycles++;
    end
    if (ready_cycles != 0 || port_taken_total() != taken0 || u_host.credit_pulses != credits0)
      tb_error($sformatf("%s: with CTRL.ENABLE 0 the command port was ready in %0d of %0d cycles, took %0d commands and granted %0d write credits",
                         when, ready_cycles, cycles, port_taken_total() - taken0, u_host.credit_pulses - credits0));
  endtask

  task automatic expect_ctrl(input string when, input logic [31:0] value);
    logic [31:0] rd;
    reg_read(RegCtrl, rd);
    if ((rd & 32'h1F) != value)
      tb_error($sformatf("%s: CTRL reads 0x%h, expected 0x%h", when, rd & 32'h1F, value));
  endtask

  task automatic wait_releases(input string what);
    longint unsigned start = cycle;
    while (u_host.unreleased() != 0 && cycle - start < 200000) @(posedge clk_i);
    if (u_host.unreleased() != 0)
      tb_error($sformatf("%s: %0d write buffers never released", what, u_host.unreleased()));
  endtask

  // ---------------------------------------------------------------------------
  // A FORMAT with ENABLE set, refused for 3 pages a block on a formatted drive, must raise one configuration error
  // and change nothing: CTRL keeps 0, no format starts, the statistics go on and the port stays closed. The drive
  // is then enabled with its geometry written back, and its data must read back.
  task automatic test_format_refused_keeps_ctrl();
    logic [31:0] st;
    bring_up();
    u_host.push_write(0);
    u_host.push_flush();
    wait_idle("one write");
    check_host_stats("before the refused FORMAT");

    reg_write(RegCtrl, ctrl_word(0, 0));
    reg_write(RegGeoPages, 32'd3);
    reg_write(RegCtrl, ctrl_word(1, 1));
    expect_exceptions("refused FORMAT", 1);
    expect_ctrl("refused FORMAT", ctrl_word(0, 0));
    reg_read(RegStatus, st);
    if (!st[0] || st[1]) tb_error($sformatf("refused FORMAT: STATUS reads 0x%h, READY low or FORMAT_BUSY set", st));
    expect_port_held_closed("refused FORMAT", 2000);
    reg_read(RegStatus, st);
    if (!st[0] || st[1]) tb_error($sformatf("refused FORMAT: STATUS reads 0x%h, READY low or FORMAT_BUSY set", st));
    check_host_stats("after the refused FORMAT");

    reg_write(RegGeoPages, geo_pages);
    reg_write(RegCtrl, ctrl_word(0, 1));
    expect_ctrl("enabled again", ctrl_word(0, 1));
    for (int i = 1; i < 64; i++) u_host.push_write(i);
    u_host.push_read(0);
    u_host.push_flush();
    for (int i = 0; i < 64; i++) u_host.push_read(i);
    wait_idle("traffic after the refused FORMAT");
    check_host_stats("after the traffic");
  endtask

  // A FORMAT write with ENABLE set while a format runs, and again while a rebuild runs, is ignored: no exception,
  // CTRL keeps ENABLE 0, and the port stays closed once the block is ready
  task automatic test_format_ignored_keeps_ctrl();
    logic [31:0] st;
    longint unsigned started, programs0;
    bit done;
    bring_up();
    for (int i = 0; i < 64; i++) u_host.push_write(i);
    u_host.push_flush();
    wait_idle("first drive");
    wait_releases("first drive");

    // a FORMAT with ENABLE 0, then one with ENABLE 1 while it runs
    reg_write(RegCtrl, ctrl_word(0, 0));
    wait_cycles(100);
    setup_models();
    reg_write(RegCtrl, ctrl_word(1, 0));
    stats_restart();
    reg_read(RegStatus, st);
    if (!st[1]) tb_error($sformatf("format_ignored_keeps_ctrl: STATUS reads 0x%h after the FORMAT write, no format running", st));
    reg_write(RegCtrl, ctrl_word(1, 1));
    reg_read(RegStatus, st);
    if (!st[1]) tb_error($sformatf("format_ignored_keeps_ctrl: the format ended before the second FORMAT write was checked (STATUS 0x%h)", st));
    expect_ctrl("FORMAT written during a format", ctrl_word(0, 0));
    await_ready("format");
    formatted = 1;
    expect_ctrl("format done", ctrl_word(0, 0));
    expect_exceptions("FORMAT written during a format", 0);
    expect_port_held_closed("format done", 2000);
    check_host_stats("format done");
    reg_write(RegCtrl, ctrl_word(0, 1));
    for (int i = 0; i < 64; i++) u_host.push_write(100 + i);
    u_host.push_flush();
    wait_idle("second drive");

    // a rebuild after a cut, with a FORMAT with ENABLE 1 written while it runs
    power_cut("rebuild with a FORMAT written during it");
    stats_restart();
    start_rebuild(started);
    do begin
      reg_read(RegRebuildStatus, st);
    end while (!st[0] && !st[1] && !st[2] && cycle - started < 10000);
    if (!st[0]) tb_error($sformatf("format_ignored_keeps_ctrl: REBUILD_STATUS reads 0x%h, no rebuild running", st));
    reg_write(RegCtrl, ctrl_word(1, 1));
    reg_read(RegRebuildStatus, st);
    if (!st[0]) tb_error($sformatf("format_ignored_keeps_ctrl: the rebuild ended before the FORMAT write was checked (REBUILD_STATUS 0x%h)", st));
    expect_ctrl("FORMAT written during a rebuild", ctrl_word(0, 0));
    wait_rebuild(started, done);
    check_map_table("rebuild done");
    programs0 = st_programs;
    expect_ctrl("rebuild done", ctrl_word(0, 0));
    reg_read(RegStatus, st);
    if (!st[0] || st[1]) tb_error($sformatf("rebuild done: STATUS reads 0x%h, READY low or FORMAT_BUSY set", st));
    expect_exceptions("FORMAT written during a rebuild", 0);
    expect_port_held_closed("rebuild done", 2000);
    // GC may relocate while the port is held closed, and the map table in DRAM then lags the moves
    if (st_programs != programs0) begin
      $display("rebuild done: %0d programs ran while the port was held closed, so the read-back is not compared with the map table",
               st_programs - programs0);
      map_snap_valid = 0;
    end
    reg_write(RegCtrl, ctrl_word(0, 1));
    readback_after_cut("rebuild done");
  endtask

  // ---------------------------------------------------------------------------
  // Settings written on a formatted drive while it is disabled: GEO_PAGES 300 times between 8 and 4, just after an
  // enable, while the write points open their first superblocks. The drive runs on with the geometry it was formatted
  // with, whenever such a write takes effect.
  task automatic test_settings_while_disabled();
    setup_models();
    configure();
    reg_write(RegCtrl, ctrl_word(1, 0));
    await_ready("format");
    formatted = 1;
    reg_write(RegCtrl, ctrl_word(0, 1));
    reg_write(RegCtrl, ctrl_word(0, 0));
    // a gap of 0 to 3 cycles drawn before each write, so the seeds meet the superblock opens at different steps
    for (int i = 0; i < 300; i++) begin
      repeat ($urandom_range(3)) @(negedge clk_i);
      reg_write(RegGeoPages, (i % 2 == 0) ? 32'd8 : 32'd4);
    end
    reg_write(RegGeoPages, geo_pages);
    reg_expect(RegGeoPages, 32'h7FF, geo_pages);
    reg_write(RegCtrl, ctrl_word(0, 1));
    for (int unsigned l = 0; l < 600; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    u_host.push_flush();
    for (int unsigned l = 0; l < 600; l++) begin
      u_host.push_read(l);
      feed(64);
    end
    wait_idle("600 writes and reads");
    expect_exceptions("settings_while_disabled", 0);
  endtask

  // ---------------------------------------------------------------------------
  // Statistics 0 to 3 count a command at the port's handshake. With completions held the table fills and one more
  // READ waits at the port, and the statistics must count it at once. A command of the old drive accepted before a
  // FORMAT write must not be counted after the restart.

  // Offer READs with completions held until the port has taken none for 2,000 cycles
  task automatic fill_with_reads(input string when, input int unsigned offered, output int unsigned taken);
    longint unsigned taken0 = port_taken_total();
    longint unsigned seen = taken0;
    longint unsigned since = cycle;
    u_host.cpl_hold = 1;
    wait_cycles(4);
    for (int unsigned i = 0; i < offered; i++) u_host.push_read(i);
    while (cycle - since < 2000) begin
      @(posedge clk_i);
      if (port_taken_total() != seen) begin
        seen = port_taken_total();
        since = cycle;
      end
    end
    taken = int'(seen - taken0);
    $display("%s: %0d of %0d READs taken at the port with completions held, %0d open", when, taken, offered,
             u_host.outstanding.num());
    if (taken <= CmdSlots)
      tb_error($sformatf("%s: the port took %0d READs with completions held, so no command waited outside the %0d entries of the table",
                         when, taken, CmdSlots));
  endtask

  task automatic wait_open_done(input string what);
    longint unsigned start = cycle;
    while (u_host.outstanding.num() != 0 || u_host.copy_q.size() != 0 || u_host.copydone_q.size() != 0) begin
      @(posedge clk_i);
      if (cycle - start > 4 * longint'(watchdog_cycles)) begin
        tb_error($sformatf("%s: %0d host commands still open", what, u_host.outstanding.num()));
        finish_test();
      end
    end
  endtask

  task automatic test_stats_count_at_accept();
    int unsigned taken;
    longint unsigned units_at_format[4];
    longint unsigned units_now[4];
    bring_up();
    for (int unsigned l = 0; l < 128; l++) u_host.push_write(l);
    u_host.push_flush();
    wait_idle("writes");
    wait_releases("writes");
    check_host_stats("after the writes");

    fill_with_reads("table full", 70, taken);
    check_host_stats("table full");
    reg_write(RegCtrl, ctrl_word(0, 0));
    check_host_stats("ENABLE cleared");
    u_host.cpl_hold = 0;
    wait_open_done("completions released");
    check_host_stats("completions released");
    reg_write(RegCtrl, ctrl_word(0, 1));
    wait_idle("READs left at the port");
    check_host_stats("enabled again");

    // a FORMAT written with the table full and a READ at the port
    fill_with_reads("table full before the FORMAT", 70, taken);
    check_host_stats("table full before the FORMAT");
    u_host.stim_q.delete();
    units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    taken = int'(port_taken_total());
    reg_write(RegCtrl, ctrl_word(1, 0));
    if (port_taken_total() != taken)
      tb_error("stats_count_at_accept: a command was taken during the FORMAT write, so its count is not defined");
    stats_restart();
    check_host_stats("FORMAT written");
    u_host.cpl_hold = 0;
    wait_open_done("old drive's commands");
    check_host_stats("old drive's commands completed");
    units_now = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    setup_models();
    st_host_units = units_now[0] - units_at_format[0];
    st_gc_units = units_now[1] - units_at_format[1];
    st_pad_units = units_now[2] - units_at_format[2];
    st_other_units = units_now[3] - units_at_format[3];
    await_ready("format");
    formatted = 1;
    check_host_stats("format done");
    reg_write(RegCtrl, ctrl_word(0, 1));
    for (int unsigned l = 0; l < 64; l++) u_host.push_write(l);
    u_host.push_flush();
    for (int unsigned l = 0; l < 64; l++) u_host.push_read(l);
    wait_idle("second drive");
    check_host_stats("second drive");
  endtask

  // ---------------------------------------------------------------------------
  // An idle small drive within the capacity rule must leave urgent GC. One die of 24 blocks of 4 pages (S = 48) with
  // the watermark policy at its reset values, CKPT_SB from its rule and WM_RESERVE 2. The first 60% of the LBAs are
  // written with 100 overwrites among them and a flush, and the host then sends nothing.
  //
  // The specification gives no time for this, so we allow the dies' time to relocate and erase every data
  // superblock four times over. Within it GC must leave urgent mode, and then no program or erase may reach the dies
  // for 100,000 cycles. FREE_COUNT is polled throughout, and neither it nor its lowest value since format may fall
  // below WM_RESERVE.
  bit idle_poll_stop = 0;
  bit idle_poll_running = 0;
  logic [31:0] idle_status = '0;
  longint unsigned idle_urgent_at = 0;
  int unsigned idle_free_min = '1;
  longint unsigned idle_polls = 0;

  task automatic poll_idle_drive();
    logic [31:0] st, fc;
    idle_poll_running = 1;
    while (!idle_poll_stop) begin
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      idle_status = st;
      idle_polls++;
      if (st[3]) idle_urgent_at = cycle;
      if (fc[12:0] < idle_free_min) idle_free_min = fc[12:0];
    end
    idle_poll_running = 0;
  endtask

  // Idle drive: within a bound GC must leave urgent mode and the dies go quiet, and the free count and its lowest
  // value since format must stay at or above WM_RESERVE with no exception queued
  task automatic check_idle_settles(input string name);
    logic [31:0] fc, ex;
    longint unsigned idle_start, exit_bound, quiet, last_write, writes_seen, programs0, erases0, reads0;
    bit settled = 0;

    exit_bound = 4 * 64'(geo_blocks - 2) *
                 (64'(geo_pages) * (u_flash.t_read + u_flash.t_prog) + u_flash.t_erase + 2 * u_flash.t_prog);
    quiet = 100000;
    idle_start = cycle;
    last_write = cycle;
    writes_seen = st_programs + st_erases;
    programs0 = st_programs;
    erases0 = st_erases;
    reads0 = st_reads;
    idle_poll_stop = 0;
    idle_urgent_at = cycle;
    idle_free_min = '1;
    fork
      poll_idle_drive();
    join_none
    while (cycle - idle_start < exit_bound + quiet) begin
      @(posedge clk_i);
      if (st_programs + st_erases != writes_seen) begin
        writes_seen = st_programs + st_erases;
        last_write = cycle;
      end
      if (cycle - last_write >= quiet && cycle - idle_urgent_at >= quiet) begin
        settled = 1;
        break;
      end
    end
    idle_poll_stop = 1;
    while (idle_poll_running) @(posedge clk_i);
    reg_read(RegFreeCount, fc);
    reg_read(RegExcStatus, ex);
    wm_show("idle end");
    $display("%s: %0d idle cycles (bound %0d), %0d programs, %0d erases and %0d reads at the dies, last program or erase at cycle %0d, urgent last seen at cycle %0d, STATUS 0x%h, free count polled %0d times, lowest %0d",
             name, cycle - idle_start, exit_bound + quiet, st_programs - programs0, st_erases - erases0,
             st_reads - reads0, last_write, idle_urgent_at, idle_status, idle_polls, idle_free_min);
    if (!settled)
      tb_error($sformatf("%s: GC did not settle within %0d idle cycles: urgent last seen at cycle %0d, last program or erase at cycle %0d, STATUS 0x%h",
                         name, exit_bound + quiet, idle_urgent_at, last_write, idle_status));
    if (idle_free_min < wm_reserve || fc[28:16] < wm_reserve)
      tb_error($sformatf("%s: free count fell below the reserve of %0d (lowest polled %0d, lowest since format %0d)",
                         name, wm_reserve, idle_free_min, fc[28:16]));
    if (ex[7:0] != 0) begin
      logic [31:0] data;
      int unsigned codes[int unsigned];
      string list = "";
      for (int unsigned n = 0; n < ex[7:0]; n++) begin
        reg_read(RegExcData, data);
        reg_write(RegExcPop, 32'h1);
        codes[data[31:28]] = codes.exists(data[31:28]) ? codes[data[31:28]] + 1 : 1;
      end
      foreach (codes[c]) list = {list, $sformatf(" code %0d x%0d", c, codes[c])};
      tb_error($sformatf("%s: %0d exceptions queued with no failure injected:%s", name, ex[7:0], list));
    end
  endtask

  // WM_SPAN, WM_GAIN and the shifts of WM_METER at their reset values, CKPT_SB by its rule
  function automatic void reset_policy_settings();
    int unsigned unit_total, superblock_units;
    wm_span = 32'h1212_1002;
    wm_start_gain = 0;
    wm_stop_gain = 4;
    wm_ewma_shift = 3;
    wm_kp_shift = 3;
    setup_models();
    unit_total = geo_channels * geo_dies_per_channel * NumPlanes * 4 * geo_pages;
    superblock_units = unit_total - ((unit_total + 255) / 256 + 15) / 16 * 16;
    wm_ckpt_sb = (2 * ((geo_lba_count + 1023) / 1024 + 2 * ((geo_blocks + 127) / 128)) + 64 + superblock_units - 1) /
                 superblock_units;
    $display("policy: S %0d, CKPT_SB %0d, LBA_COUNT %0d", superblock_units, wm_ckpt_sb, geo_lba_count);
  endfunction

  task automatic test_urgent_idle_exit_small();
    int unsigned written;

    reset_policy_settings();
    configure();
    format_and_enable();

    written = geo_lba_count * 60 / 100;
    for (int unsigned l = 0; l < written; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int i = 0; i < 100; i++) begin
      u_host.push_write($urandom_range(written - 1));
      feed(64);
    end
    u_host.push_flush();
    wait_idle("writes and flush");
    wm_show("host idle");
    check_idle_settles("urgent_idle_exit_small");
  endtask

  // ---------------------------------------------------------------------------
  // The smallest geometry that FORMAT and REBUILD_CTRL.START accept. The superblocks that can hold data (all but
  // the anchor superblocks 0 and 1, and 4,095 where the geometry has it) must outnumber 2W + WM_RESERVE + 3 while
  // CKPT_SB is 2 or less, as in these tests, which gives the blocks per plane below on a geometry without
  // superblock 4,095.
  function automatic int unsigned smallest_legal_blocks();
    return 2 + 2 * (HotColdEn ? 4 : 3) + wm_reserve + 3 + 1;
  endfunction

  // A refused FORMAT or START raises exactly one configuration error and starts nothing. A FORMAT that was taken
  // instead is followed until it ends, to tell a slow format from one that never ends.
  task automatic expect_refused(input string when, input logic [31:0] ctrl_before);
    logic [31:0] st, rebuild;
    longint unsigned start = cycle;
    expect_exceptions(when, 1);
    expect_ctrl(when, ctrl_before);
    reg_read(RegStatus, st);
    reg_read(RegRebuildStatus, rebuild);
    if (st[1:0] != 2'b00 || rebuild[0]) begin
      tb_error($sformatf("%s: STATUS reads 0x%h and REBUILD_STATUS 0x%h, READY, FORMAT_BUSY or the rebuild's run bit set",
                         when, st, rebuild));
      while ((st[1] || rebuild[0]) && cycle - start < 4 * watchdog_cycles + 64'(geo_blocks) * 20000) begin
        wait_cycles(1024);
        reg_read(RegStatus, st);
        reg_read(RegRebuildStatus, rebuild);
      end
      tb_error($sformatf("%s: STATUS reads 0x%h and REBUILD_STATUS 0x%h %0d cycles after the write", when, st,
                         rebuild, cycle - start));
      finish_test();
    end
    $display("%s: refused with one configuration error, STATUS 0x%h, REBUILD_STATUS 0x%h", when, st, rebuild);
  endtask

  // One die: FORMAT on 2 and 3 blocks per plane and on the largest number the rule refuses, START on that number,
  // and FORMAT on the smallest legal number with WM_RESERVE one higher, each refused with CTRL left as it was. The
  // drive is then formatted on the smallest legal geometry and carries writes and reads.
  task automatic test_format_geometry_too_small();
    int unsigned smallest = smallest_legal_blocks();
    int unsigned refused[3] = '{2, 3, smallest - 1};
    logic [31:0] st, free;

    geo_blocks = smallest;
    setup_models();
    configure();
    $display("format_geometry_too_small: %0d blocks per plane is the smallest legal with WM_RESERVE %0d", smallest,
             wm_reserve);
    foreach (refused[i]) begin
      bit enabled = i % 2 == 1;
      reg_write(RegCtrl, ctrl_word(0, enabled));
      reg_write(RegGeoBlocks, refused[i]);
      reg_write(RegCtrl, ctrl_word(1, !enabled));
      expect_refused($sformatf("FORMAT on %0d blocks", refused[i]), ctrl_word(0, enabled));
    end

    reg_write(RegCtrl, ctrl_word(0, 0));
    reg_write(RegRebuildCtrl, 32'h1);
    expect_refused($sformatf("START on %0d blocks", smallest - 1), ctrl_word(0, 0));

    reg_write(RegGeoBlocks, smallest);
    reg_write(RegWmReserve, wm_reserve + 1);
    reg_write(RegCtrl, ctrl_word(1, 1));
    expect_refused($sformatf("FORMAT on %0d blocks with WM_RESERVE %0d", smallest, wm_reserve + 1), ctrl_word(0, 0));
    reg_write(RegWmReserve, wm_reserve);
    expect_port_held_closed("refused FORMATs", 200);

    format_and_enable();
    reg_read(RegStatus, st);
    reg_read(RegFreeCount, free);
    $display("format_geometry_too_small: formatted on %0d blocks, STATUS 0x%h, %0d free superblocks", smallest, st,
             free[12:0]);
    for (int unsigned l = 0; l < geo_lba_count; l += 3) begin
      u_host.push_write(l);
      feed(32);
    end
    u_host.push_flush();
    for (int unsigned l = 0; l < geo_lba_count; l++) u_host.push_read(l);
    wait_idle("writes and reads on the smallest geometry");
    expect_exceptions("writes and reads on the smallest geometry", 0);
  endtask

  // The smallest legal geometry on one die with its LBA_COUNT at 28% OP: every LBA written, then overwritten at
  // random twice over, a flush, and no host command after that. GC must settle, and the final read-back compares
  // every LBA with the model.
  // The smallest geometry that FORMAT accepts may have no capacity by the rule, and then no LBA_COUNT is safe to fill,
  // so we take the smallest one above it that has some
  task automatic test_format_geometry_smallest();
    int unsigned total, sb_units;
    geo_blocks = smallest_legal_blocks();
    total = geo_channels * geo_dies_per_channel * NumPlanes * 4 * geo_pages;
    sb_units = total - ((total + 255) / 256 + 15) / 16 * 16;
    while (capacity_units(64'(geo_blocks - 2) * sb_units) == 0) geo_blocks++;
    reset_policy_settings();
    configure();
    format_and_enable();
    $display("format_geometry_smallest: %0d blocks per plane, WM_RESERVE %0d", geo_blocks, wm_reserve);

    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int unsigned i = 0; i < 2 * geo_lba_count; i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    u_host.push_flush();
    wait_idle("writes and flush");
    wm_show("host idle");
    check_idle_settles("format_geometry_smallest");
  endtask

  task automatic run_config_test(input string name);
    case (name)
      "format_refused_keeps_ctrl": test_format_refused_keeps_ctrl();
      "format_ignored_keeps_ctrl": test_format_ignored_keeps_ctrl();
      "settings_while_disabled": test_settings_while_disabled();
      "stats_count_at_accept": test_stats_count_at_accept();
      "urgent_idle_exit_small": test_urgent_idle_exit_small();
      "format_geometry_too_small": test_format_geometry_too_small();
      "format_geometry_smallest": test_format_geometry_smallest();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
