  // ---------------------------------------------------------------------------
  // Urgent mode on an idle drive whose data leaves little free space

  // A small drive within the capacity rule, with the reset watermark policy and CKPT_SB from its documented rule, is
  // partly written and overwritten, flushed and then left without host traffic. GC must leave urgent mode and stop,
  // the ports must go quiet and the free pool must stay at or above WM_RESERVE.
  task automatic test_urgent_idle_exit();
    int unsigned written;
    int unsigned sb_units;
    int unsigned ckpt_units;
    longint unsigned since;
    longint unsigned quiet_from;
    longint unsigned programs0;
    longint unsigned erases0;
    longint unsigned reads0;
    longint unsigned victims0;
    longint unsigned victims1;
    logic [31:0] st;
    logic [31:0] free;
    int unsigned settle_limit = 400000;
    int unsigned quiet_length = 100000;
    int unsigned drain_gap = 20000;

    setup_models();
    sb_units = wa_sb_capacity(2);
    ckpt_units = 2 * ((geo_lba_count + 1023) / 1024 + 2 * ((geo_blocks + 127) / 128)) + 64;
    wm_ckpt_sb = (ckpt_units + sb_units - 1) / sb_units;
    configure();
    format_and_enable();

    // 60% of the LBAs in order, 100 overwrites among them, then a flush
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
    wait_idle("fill");
    wm_show("fill");

    // GC must settle with STATUS.GC_ACTIVE, GC_URGENT and THROTTLE low
    since = cycle;
    do begin
      wait_cycles(256);
      reg_read(RegStatus, st);
    end while ((st[2] || st[3] || st[4]) && cycle - since < settle_limit);
    wm_show("idle");
    read_stat(StatVictims, victims0);
    $display("urgent_idle_exit: STATUS 0x%h after %0d idle cycles, %0d victims and %0d erases so far, CKPT_SB %0d",
             st, cycle - since, victims0, st_erases, wm_ckpt_sb);
    if (st[3]) tb_error($sformatf("urgent_idle_exit: still in urgent mode %0d cycles after the host went idle", settle_limit));
    else if (st[2]) tb_error($sformatf("urgent_idle_exit: GC still active %0d cycles after the host went idle", settle_limit));
    else if (st[4]) tb_error("urgent_idle_exit: host writes still throttled with GC idle");

    // the last victim's pads, erase record and erase may still follow, and then the ports must stay quiet
    since = cycle;
    while (cycle - last_gc_op < drain_gap && cycle - since < settle_limit) wait_cycles(256);
    $display("urgent_idle_exit: last flash operation %0d cycles after GC settled", longint'(last_gc_op) - longint'(since));
    quiet_from = cycle;
    programs0 = st_programs;
    erases0 = st_erases;
    reads0 = st_reads;
    // STATUS is read now and then, which also keeps the port watchdog fed
    while (cycle - quiet_from < quiet_length) begin
      wait_cycles(4096);
      reg_read(RegStatus, st);
      if (st[2] || st[3]) break;
    end
    read_stat(StatVictims, victims1);
    $display("urgent_idle_exit: over %0d quiet cycles %0d programs, %0d erases, %0d reads, %0d victims, STATUS 0x%h",
             cycle - quiet_from, st_programs - programs0, st_erases - erases0, st_reads - reads0, victims1 - victims0, st);
    if (st_programs != programs0 || st_erases != erases0 || st_reads != reads0 || victims1 != victims0)
      tb_error("urgent_idle_exit: flash operations went on with GC settled and the host idle");
    if (st[2] || st[3]) tb_error($sformatf("urgent_idle_exit: GC started again while idle, STATUS 0x%h", st));

    reg_read(RegFreeCount, free);
    $display("urgent_idle_exit: free %0d, lowest %0d since format, reserve %0d", free[12:0], free[28:16], wm_reserve);
    if (free[12:0] < wm_reserve || free[28:16] < wm_reserve)
      tb_error($sformatf("urgent_idle_exit: the free pool fell to %0d, below WM_RESERVE %0d", free[28:16], wm_reserve));
  endtask

  // ---------------------------------------------------------------------------
  // Urgent mode under host writes on a small drive whose data leaves little free space

  // The drive of urgent_idle_exit_small takes the first 60% of its LBAs in order and then random overwrites among
  // them, one every +pace cycles. Once GC has packed the data, STATUS.GC_URGENT must be low at the end of the settling
  // writes and stay low for the measured ones, and FREE_COUNT, polled throughout, must not fall below WM_RESERVE.
  // WM_URGENT_CUR must match the reference model on the idle drive.
  import "DPI-C" function int unsigned wa_urgent_cur();

  bit traffic_poll_stop = 0;
  bit traffic_poll_running = 0;
  longint unsigned traffic_urgent_polls = 0;
  longint unsigned traffic_polls = 0;
  longint unsigned traffic_urgent_last = 0;
  int unsigned traffic_free_min = '1;

  task automatic poll_urgent_traffic();
    logic [31:0] st, fc;
    traffic_poll_running = 1;
    while (!traffic_poll_stop) begin
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      traffic_polls++;
      if (st[3]) begin
        traffic_urgent_polls++;
        traffic_urgent_last = cycle;
      end
      if (fc[12:0] < traffic_free_min) traffic_free_min = fc[12:0];
    end
    traffic_poll_running = 0;
  endtask

  task automatic stop_urgent_poll();
    traffic_poll_stop = 1;
    while (traffic_poll_running) @(posedge clk_i);
    traffic_poll_stop = 0;
  endtask

  task automatic urgent_against_model(input string what);
    logic [31:0] urgent;
    int unsigned expected;
    // one full recompute after the last valid-count change
    wait_cycles(2500);
    reg_read(RegWmUrgentCur, urgent);
    expected = wa_urgent_cur();
    $display("%s: WM_URGENT_CUR %0d/%0d, model %0d/%0d", what, urgent[12:0], urgent[28:16], expected[12:0],
             expected[28:16]);
    if ((urgent & 32'h1FFF_1FFF) != expected)
      tb_error($sformatf("%s: WM_URGENT_CUR 0x%h differs from the model's 0x%h", what, urgent & 32'h1FFF_1FFF,
                         expected));
  endtask

  task automatic test_urgent_traffic_exit();
    int unsigned unit_total, superblock_units, written;
    int unsigned pace = 200;
    int unsigned settle_writes;
    longint unsigned start, settle_urgent, settle_polls, measured_start, measured_cycles, done0;
    logic [31:0] st;

    // WM_SPAN, WM_GAIN and the shifts of WM_METER at their reset values, CKPT_SB by its rule
    void'($value$plusargs("pace=%d", pace));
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
    configure();
    format_and_enable();
    written = geo_lba_count * 60 / 100;
    settle_writes = 4 * written;
    void'($value$plusargs("settle_writes=%d", settle_writes));
    $display("urgent_traffic_exit: S %0d, CKPT_SB %0d, LBA_COUNT %0d, %0d written, one overwrite per %0d cycles",
             superblock_units, wm_ckpt_sb, geo_lba_count, written, pace);

    // fill
    for (int unsigned l = 0; l < written; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    u_host.push_flush();
    wait_idle("fill");
    wm_show("fill");
    urgent_against_model("fill");

    // settling overwrites
    fork
      poll_urgent_traffic();
    join_none
    start = cycle;
    for (int unsigned i = 0; i < settle_writes; i++) begin
      u_host.push_write($urandom_range(written - 1));
      wait_cycles(pace);
      feed(8);
    end
    wait_idle("settling writes");
    reg_read(RegStatus, st);
    settle_urgent = traffic_urgent_polls;
    settle_polls = traffic_polls;
    wm_show("settled");
    $display("urgent_traffic_exit: %0d settling writes in %0d cycles, urgent in %0d of %0d polls, last at cycle %0d, STATUS 0x%h, free minimum %0d",
             settle_writes, cycle - start, settle_urgent, settle_polls, traffic_urgent_last, st, traffic_free_min);
    if (st[3]) tb_error("urgent_traffic_exit: still in urgent mode after the settling writes");

    // measured overwrites
    measured_start = cycle;
    done0 = u_host.done_count[1];
    for (int unsigned i = 0; i < num_cmds; i++) begin
      u_host.push_write($urandom_range(written - 1));
      wait_cycles(pace);
      feed(8);
    end
    wait_idle("measured writes");
    measured_cycles = cycle - measured_start;
    stop_urgent_poll();
    wm_show("measured writes");
    $display("urgent_traffic_exit: %0d measured writes completed in %0d cycles (%0.1f cycles each, paced at %0d), urgent in %0d of %0d polls, free minimum %0d",
             u_host.done_count[1] - done0, measured_cycles, real'(measured_cycles) / real'(num_cmds), pace,
             traffic_urgent_polls - settle_urgent, traffic_polls - settle_polls, traffic_free_min);
    $display("urgent_traffic_exit: pad units host %0d, GC %0d, cold %0d, system %0d, footer %0d, journal units %0d, erases %0d",
             st_pad_stream[StreamHost], st_pad_stream[StreamGc], st_pad_stream[StreamCold], st_pad_stream[StreamSys],
             st_footer_pad_units, st_journal_units, st_erases);
    if (traffic_polls == settle_polls) tb_error("urgent_traffic_exit: STATUS was not polled during the measured writes");
    if (traffic_urgent_polls != settle_urgent)
      tb_error($sformatf("urgent_traffic_exit: urgent mode came back during the measured writes, last seen at cycle %0d",
                         traffic_urgent_last));
    if (traffic_free_min < wm_reserve)
      tb_error($sformatf("urgent_traffic_exit: the free count fell to %0d, below the reserve of %0d", traffic_free_min,
                         wm_reserve));
    if (u_host.done_count[1] - done0 != num_cmds)
      tb_error($sformatf("urgent_traffic_exit: %0d of %0d measured writes completed", u_host.done_count[1] - done0,
                         num_cmds));
    urgent_against_model("measured writes");
  endtask
