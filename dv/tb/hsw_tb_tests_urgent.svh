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
