// Cases from the reviews of the format drain and of the redesigned rebuild, included in hsw_tb_top

  // Writes sit in staging and in slow programs when FORMAT is written, with the command port kept busy right up
  // to the write. After the format every LBA reads UNMAPPED (interface.rst, Formatting again), the command taken in
  // the cycle of the FORMAT write completes, and no BUF_RELEASE of the old drive leaves after READY.
  task automatic test_review_format_buffered();
    logic [31:0] st;
    longint unsigned format_cycle, hits0;
    longint unsigned units_at_format[4];
    longint unsigned units_now[4];
    int unsigned open_cmds, taken_back = 0, releases_at_ready;
    bring_up();

    // 40 writes acknowledged, their die-pages not yet programmed
    for (int unsigned l = 0; l < 40; l++) u_host.push_write(100 + l);
    wait_idle("writes acknowledged");
    hits0 = st_host_hits;
    u_host.push_read(139);
    wait_idle("read of a buffered LBA");
    if (st_host_hits == hits0)
      tb_error("review_format_buffered: LBA 139 was not answered from its write buffer before the format");
    $display("review_format_buffered: %0d write buffers not yet released before the format", u_host.unreleased());

    // unmapped reads back to back, so the port takes a command in every cycle
    for (int i = 0; i < 4000; i++) u_host.push_read(1000 + $urandom_range(999));
    wait_cycles(300);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b1});
    u_host.stim_q.delete();
    format_cycle = cycle;
    units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};

    while (u_host.outstanding.num() != 0 || u_host.copy_q.size() != 0 || u_host.copydone_q.size() != 0) begin
      @(posedge clk_i);
      if (cycle - format_cycle > 4 * longint'(watchdog_cycles)) begin
        reg_read(RegStatus, st);
        tb_error($sformatf("review_format_buffered: %0d host commands still open %0d cycles after the FORMAT write, STATUS 0x%h",
                           u_host.outstanding.num(), cycle - format_cycle, st));
        finish_test();
      end
    end
    open_cmds = u_host.accepted;
    units_now = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    setup_models();
    st_host_units = units_now[0] - units_at_format[0];
    st_gc_units = units_now[1] - units_at_format[1];
    st_pad_units = units_now[2] - units_at_format[2];
    st_other_units = units_now[3] - units_at_format[3];

    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegStatus, st);
      if (cycle - format_cycle > 4 * longint'(watchdog_cycles) + 64'(geo_blocks) * 20000) begin
        tb_error($sformatf("review_format_buffered: not ready %0d cycles after the FORMAT write, STATUS 0x%h",
                           cycle - format_cycle, st));
        finish_test();
      end
    end while (!st[0]);
    $display("review_format_buffered: ready %0d cycles after the FORMAT write, %0d commands accepted in all",
             cycle - format_cycle, open_cmds);
    formatted = 1;

    // firmware takes back every write buffer not released by READY, so a later release is caught by the host
    foreach (host_buf[h])
      if (is_write_handle(h) && !(u_host.hcmd_valid_o && u_host.cur.op == HostWrite && u_host.cur.handle == h)) begin
        host_buf.delete(h);
        host_released[h] = 1;
        taken_back++;
      end
    releases_at_ready = u_host.releases;
    u_host.trims_unjournaled.delete();
    $display("review_format_buffered: %0d write buffers taken back without a release", taken_back);

    // the buffered LBAs read UNMAPPED, then the drive runs on
    for (int unsigned l = 0; l < 40; l++) u_host.push_read(100 + l);
    wait_idle("reads of the formerly buffered LBAs");
    for (int unsigned l = 0; l < 40; l++) u_host.push_write(100 + l);
    random_traffic(num_cmds, geo_lba_count, 60, 30, 2, 3, 5, 4);
    wait_idle("traffic after the format");
    if (u_host.releases - releases_at_ready == 0)
      tb_error("review_format_buffered: no buffer release at all after the format");
  endtask

  // A failed anchor program leaves older anchors on a plane that is then marked bad, so format does not erase it.
  // Format's generation starts again at 1, and a rebuild after a later cut must still load the new drive's anchor.
  task automatic test_review_format_anchor();
    int unsigned count, generation, old_anchors = 0, old_best = 0;
    bit busy;
    longint unsigned last_c, failed0;
    logic [31:0] st;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    wait_ckpt_done("review_format_anchor");
    failed0 = u_flash.event_count("anchor_fail");
    u_flash.anchor_fail_next = 1;
    wait_ckpt_done("review_format_anchor");
    if (u_flash.event_count("anchor_fail") == failed0)
      tb_error("review_format_anchor: the anchor program did not fail");
    read_ckpt(count, busy, last_c, generation);
    $display("review_format_anchor: ANCHOR_GEN %0d before the second format", generation);

    // second format with the DRAM bad-block rows as the block left them
    u_host.push_flush();
    wait_idle("first drive");
    while (u_host.unreleased() != 0) @(posedge clk_i);
    reg_write(RegCtrl, 32'h0);
    wait_cycles(100);
    setup_models();
    format_and_enable();
    u_host.trims_unjournaled.delete();
    read_ckpt(count, busy, last_c, generation);
    foreach (u_flash.cell_spare[ppa]) begin
      spare_t sp = u_flash.cell_spare[ppa].spare;
      if (sp.stype != SpareAnchor || u_flash.cell_uncorrectable.exists(ppa)) continue;
      if (sp.lba > generation) begin
        old_anchors++;
        if (sp.lba > old_best) old_best = sp.lba;
      end
    end
    $display("review_format_anchor: ANCHOR_GEN %0d after the format, %0d anchors on flash above it (highest %0d)",
             generation, old_anchors, old_best);

    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    flush_and_wait();
    power_cut("flushed data after a second format");
    rebuild_and_check("rebuild after a second format");
    reg_read(RegAnchorGen, st);
    if (old_anchors != 0 && st <= old_best)
      tb_error($sformatf("review_format_anchor: the rebuild loaded generation %0d, an anchor of the drive before the format",
                         st));
    report_power();
  endtask

  // Cuts with nothing erased between them. A free superblock that was not torn at a cut must come back with exactly
  // the dies' count (durability.rst, rebuild placement).
  task automatic test_review_erase_count_rebuilds();
    int unsigned base[int unsigned];
    longint unsigned started, start;
    bit done;
    bring_up();
    for (int unsigned b = 2; b < geo_blocks; b++) base[b] = dies_erase_count(b);
    random_traffic(num_cmds, geo_lba_count, 80, 15, 0, 5, 0, 1);
    wait_ckpt_done("review_erase_count_rebuilds");
    flush_and_wait();
    for (int round = 1; round <= 3; round++) begin
      int unsigned checked = 0, above = 0, worst = 0;
      start = cycle;
      u_flash.torn_blocks.delete();
      while (dies_busy() && cycle - start < 100000) @(negedge clk_i);
      power_cut($sformatf("round %0d, no erase since the last rebuild", round));
      start_rebuild(started);
      wait_rebuild(started, done);
      for (int unsigned b = 2; b < geo_blocks; b++) begin
        logic [AxiDataWidth-1:0] entry = dram_peek(CkptBase + 64'(b) * 32);
        int unsigned dies = dies_erase_count(b) - base[b];
        int unsigned imaged = entry[31:16];
        if (sb_state_e'(entry[2:0]) != SbFree || u_flash.torn_blocks.exists(b)) continue;
        checked++;
        if (imaged != dies) begin
          above++;
          if (imaged > dies && imaged - dies > worst) worst = imaged - dies;
          if (dies > imaged && dies - imaged > worst) worst = dies - imaged;
          if (above <= 3)
            tb_error($sformatf("review_erase_count_rebuilds: round %0d, free superblock %0d has erase count %0d in the table image, the dies erased it %0d times since format",
                               round, b, imaged, dies));
        end
      end
      $display("review_erase_count_rebuilds: round %0d, %0d free superblocks compared, %0d not equal to the dies (worst by %0d)",
               round, checked, above, worst);
      if (checked == 0) tb_error("review_erase_count_rebuilds: no free superblock to compare");
    end
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    readback_after_cut("after the last rebuild");
    report_power();
  endtask

  // A journal die-page fails on its lowest plane while its later planes program. The failed units go out again
  // behind units with newer records. Each LBA is trimmed and then written, so after a flush and a cut every one of
  // them must read its write, whichever unit its trim record ended up in.
  task automatic test_review_journal_retry();
    int unsigned pairs = 2600;
    longint unsigned fails0, start;
    fail_bring_up();
    fails0 = u_flash.event_count("forced_fail_journal");
    u_flash.force_fail_kind.push_back("journal");
    for (int unsigned l = 0; l < pairs; l++) begin
      u_host.push_trim(l, 1);
      u_host.push_write(l);
      feed(32);
    end
    wait_idle("trims and writes");
    start = cycle;
    while (u_flash.event_count("forced_fail_journal") == fails0 && cycle - start < 200000) begin
      u_host.push_flush();
      wait_idle("flush for the journal");
    end
    if (u_flash.event_count("forced_fail_journal") == fails0) begin
      tb_error("review_journal_retry: no journal program failed");
      finish_test();
    end
    show_forced_failure("review_journal_retry", "journal");
    flush_and_wait();
    expect_prog_exceptions("review_journal_retry");
    fail_cut_rebuild("journal unit programmed again behind newer units, flushed",
                     "rebuild after a journal retry");
    report_power();
  endtask

  // A host program fails after a checkpoint, so the failed plane is marked only by a retirement record. GC empties
  // and erases the superblock, it is granted again without that plane and closes with a footer, and a flush and a
  // cut follow with no checkpoint in between. Rebuild must place the footer's entries on the planes of that life.
  task automatic test_review_footer_retired_plane();
    mix_t m;
    int unsigned count0, count1, generation, sb, erased0;
    int unsigned lbas[$];
    bit footer_die_failed[int unsigned];
    bit busy;
    longint unsigned last_c, fails0, start;
    logic [29:0] f;
    fail_bring_up();
    m = mix(geo_lba_count, 100, 0, 0, 0, 0, 1);
    fill_all();
    wait_ckpt_done("review_footer_retired_plane");
    read_ckpt(count0, busy, last_c, generation);

    // no failed plane of the superblock may be on the last die in placement order, which holds the footer, or the
    // footer read of the next life misses and the superblock is scanned
    start = cycle;
    do begin
      fails0 = u_flash.event_count("forced_fail_host");
      u_flash.force_fail_kind.push_back("host");
      while (u_flash.event_count("forced_fail_host") == fails0) begin
        if (u_host.stim_q.size() < 32) push_one(m);
        else @(posedge clk_i);
        if (cycle - start > 2000000) begin
          tb_error("review_footer_retired_plane: no host program failed off the footer's die");
          finish_test();
        end
      end
      show_forced_failure("review_footer_retired_plane", "host");
      f = prog_fail_log[$];
      if (f[27:22] == 6'((geo_dies_per_channel - 1) * 8 + geo_channels - 1)) begin
        footer_die_failed[f[21:10]] = 1;
        // the next failure goes to the next host superblock
        repeat (300) push_one(m);
        feed(32);
      end
    end while (footer_die_failed.exists(f[21:10]));
    sb = f[21:10];
    erased0 = dies_erase_count(sb);

    // overwrite what the superblock holds, so that GC empties it early, and run on until its next life has a footer
    start = cycle;
    do begin
      lbas.delete();
      foreach (u_flash.cell_spare[ppa])
        if ((ppa >> 20) == sb && u_flash.cell_spare[ppa].spare.stype == SpareData)
          lbas.push_back(u_flash.cell_spare[ppa].spare.lba);
      foreach (lbas[i]) begin
        u_host.push_write(lbas[i]);
        feed(32);
      end
      repeat (200) push_one(m);
      feed(32);
      if (cycle - start > 8000000) begin
        tb_error($sformatf("review_footer_retired_plane: superblock %0d was not erased and closed with a footer again",
                           sb));
        finish_test();
      end
    end while (!(dies_erase_count(sb) > erased0 && u_flash.footer_started.exists(sb)));
    wait_cycles(4 * u_flash.t_prog);
    flush_and_wait();
    read_ckpt(count1, busy, last_c, generation);
    $display("review_footer_retired_plane: superblock %0d closed again with a footer, %0d checkpoints since the failure",
             sb, count1 - count0);
    if (count1 != count0 || busy)
      tb_error($sformatf("review_footer_retired_plane: %0d checkpoints ran between the failure and the cut, so the case did not arise",
                         count1 - count0));
    fail_cut_rebuild("footer of a life without a retired plane, no checkpoint since the failure",
                     "rebuild of a footer after a retirement");
    report_power();
  endtask

  // START with REBUILD_BASE off a 4 KiB boundary raises the configuration error and starts nothing. The same drive
  // then rebuilds from an aligned base.
  task automatic test_review_rebuild_base();
    logic [31:0] seen[$];
    logic [31:0] st;
    bit overflow = 0;
    longint unsigned reads0;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 0, 8);
    flush_and_wait();
    power_cut("before a START with REBUILD_BASE off a 4 KiB boundary");
    configure();
    reg_write(RegRebuildBaseLo, RebuildBase[31:0] + 32'h800);
    drain_exceptions(seen, overflow);
    seen.delete();
    reads0 = st_reads;
    reg_write(RegRebuildCtrl, 32'h1);
    wait_cycles(4000);
    reg_read(RegRebuildStatus, st);
    drain_exceptions(seen, overflow);
    $display("review_rebuild_base: START with REBUILD_BASE 0x%h leaves REBUILD_STATUS 0x%h, %0d configuration exceptions, %0d flash reads",
             RebuildBase[31:0] + 32'h800, st, count_code(seen, ExcConfig), st_reads - reads0);
    if (st[2:0] != 3'b000) tb_error($sformatf("review_rebuild_base: REBUILD_STATUS 0x%h after a refused START", st));
    if (count_code(seen, ExcConfig) != 1)
      tb_error($sformatf("review_rebuild_base: %0d configuration exceptions, expected one", count_code(seen, ExcConfig)));
    if (st_reads != reads0) tb_error("review_rebuild_base: the refused START read flash");
    rebuild_and_check("rebuild from an aligned REBUILD_BASE");
  endtask

  // A large trim walks across two checkpoint starts, so both take the same C. The first completes, a write of an LBA
  // outside the trim commits, and the second programs its first map units, unit 0 with that LBA among them, next to
  // the first one's parts before the cut. Rebuild must load only the anchored checkpoint's parts, so no LBA maps to a unit that was never programmed.
  task automatic test_review_ckpt_same_c();
    int unsigned count0, count, generation;
    int unsigned x = 5;
    bit busy;
    longint unsigned last_c, c_first, trims0, writes0, units0, start;
    bring_up();
    fill_all();
    flush_and_wait();
    wait_idle("filled drive");
    read_ckpt(count0, busy, last_c, generation);
    trims0 = u_host.done_count[HostTrim];
    // LBAs 0 to 1,023 share map unit 0 and stay out of the trim
    u_host.push_trim(1024, geo_lba_count - 1024);
    wait_cycles(300);
    request_checkpoint();
    start = cycle;
    do begin
      wait_cycles(64);
      read_ckpt(count, busy, last_c, generation);
      if (cycle - start > 64'(watchdog_cycles) * 8) begin
        tb_error("review_ckpt_same_c: the first checkpoint did not complete");
        finish_test();
      end
    end while (count == count0 || busy);
    c_first = last_c;
    $display("review_ckpt_same_c: first checkpoint complete after %0d cycles with C 0x%h, trim %s", cycle - start,
             c_first, u_host.done_count[HostTrim] == trims0 ? "still walking" : "done");
    if (u_host.done_count[HostTrim] != trims0) begin
      tb_error("review_ckpt_same_c: the trim completed before the first checkpoint, so the case did not arise");
      finish_test();
    end

    writes0 = u_host.done_count[HostWrite];
    u_host.push_write(x);
    while (u_host.done_count[HostWrite] == writes0) @(posedge clk_i);
    units0 = u_flash.event_count("ckpt_unit_accept");
    request_checkpoint();
    wait_cycles(200);
    $display("review_ckpt_same_c: second checkpoint requested, trim %s",
             u_host.done_count[HostTrim] == trims0 ? "still walking" : "done");
    if (u_host.done_count[HostTrim] != trims0)
      tb_error("review_ckpt_same_c: the trim completed before the second checkpoint started, so the case did not arise");
    start = cycle;
    while (u_flash.event_count("ckpt_unit_accept") < units0 + 8) begin
      @(posedge clk_i);
      if (cycle - start > 64'(watchdog_cycles) * 4) begin
        tb_error("review_ckpt_same_c: the second checkpoint programmed no map unit");
        finish_test();
      end
    end
    wait_cycles(2 * u_flash.t_prog);
    read_ckpt(count, busy, last_c, generation);
    $display("review_ckpt_same_c: %0d checkpoint units programmed since the second request, checkpoint %s",
             u_flash.event_count("ckpt_unit_accept") - units0, busy ? "running" : "done");
    power_cut("second checkpoint with the same C part-programmed");
    rebuild_and_check("rebuild from the first checkpoint");
    report_power();
  endtask

  // As review_footer_retired_plane, with an erase failure: GC's erase of a victim fails on one plane, the
  // retirement record is journaled just before the superblock goes back to the pool, and its next life closes with
  // a footer. The record then lies close to the sequences of that life, which is where the fold can come late.
  task automatic test_review_footer_erase_fail();
    mix_t m;
    int unsigned count0, count1, generation, sb, erased0;
    bit footer_die_failed[int unsigned];
    bit busy;
    longint unsigned last_c, fails0, start;
    int unsigned e;
    fail_bring_up();
    m = mix(geo_lba_count, 100, 0, 0, 0, 0, 1);
    fill_all();
    wait_ckpt_done("review_footer_erase_fail");
    read_ckpt(count0, busy, last_c, generation);

    start = cycle;
    do begin
      fails0 = u_flash.event_count("forced_erase_fail");
      u_flash.force_erase_fail = 1;
      while (u_flash.event_count("forced_erase_fail") == fails0) begin
        if (u_host.stim_q.size() < 32) push_one(m);
        else @(posedge clk_i);
        if (cycle - start > 2000000) begin
          tb_error("review_footer_erase_fail: no erase failed off the footer's die");
          finish_test();
        end
      end
      wait_cycles(u_flash.t_erase + 100);
      e = erase_fail_log[$];
      $display("review_footer_erase_fail: erase failed in superblock %0d, die %0d plane %0d, at cycle %0d", e[21:10],
               e[27:22], e[29:28], cycle);
      if (e[27:22] == 6'((geo_dies_per_channel - 1) * 8 + geo_channels - 1)) footer_die_failed[e[21:10]] = 1;
    end while (footer_die_failed.exists(e[21:10]));
    sb = e[21:10];
    erased0 = u_flash.block_programs.exists(sb) ? u_flash.block_programs[sb] : 0;

    // run on until the superblock is programmed again and has a footer
    start = cycle;
    while (!u_flash.footer_started.exists(sb) || !u_flash.block_programs.exists(sb) ||
           u_flash.block_programs[sb] == erased0) begin
      if (u_host.stim_q.size() < 32) push_one(m);
      else @(posedge clk_i);
      if (cycle - start > 8000000) begin
        tb_error($sformatf("review_footer_erase_fail: superblock %0d was not closed with a footer again", sb));
        finish_test();
      end
    end
    wait_cycles(4 * u_flash.t_prog);
    flush_and_wait();
    read_ckpt(count1, busy, last_c, generation);
    $display("review_footer_erase_fail: superblock %0d closed again with a footer, %0d checkpoints since the failure",
             sb, count1 - count0);
    if (count1 != count0 || busy)
      tb_error($sformatf("review_footer_erase_fail: %0d checkpoints ran between the failure and the cut, so the case did not arise",
                         count1 - count0));
    fail_cut_rebuild("footer of the life after an erase failure, no checkpoint since the failure",
                     "rebuild of a footer after an erase failure");
    report_power();
  endtask

  // The same old anchor on a failed plane, but after a power cut. The rebuild fails (LBA_COUNT differs from the
  // record's), firmware formats with the failed planes marked bad, and the format's anchors must still count on
  // from the highest generation that the failed rebuild read (durability.rst, Anchor).
  task automatic test_review_format_after_failed_rebuild();
    int unsigned count, generation, old_anchors = 0, old_best = 0;
    bit busy;
    longint unsigned last_c, failed0, start;
    logic [31:0] st;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    wait_ckpt_done("review_format_after_failed_rebuild");
    failed0 = u_flash.event_count("anchor_fail");
    u_flash.anchor_fail_next = 1;
    wait_ckpt_done("review_format_after_failed_rebuild");
    if (u_flash.event_count("anchor_fail") == failed0)
      tb_error("review_format_after_failed_rebuild: the anchor program did not fail");
    read_ckpt(count, busy, last_c, generation);
    $display("review_format_after_failed_rebuild: ANCHOR_GEN %0d before the cut", generation);
    flush_and_wait();
    power_cut("old drive with an anchor plane failed");

    // a rebuild that reads the anchors and then fails on the record's LBA_COUNT
    configure();
    reg_write(RegLbaCount, geo_lba_count - 1);
    reg_write(RegRebuildCtrl, 32'h1);
    start = cycle;
    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegRebuildStatus, st);
      if (cycle - start > 4 * longint'(watchdog_cycles)) begin
        tb_error($sformatf("review_format_after_failed_rebuild: rebuild not finished, REBUILD_STATUS 0x%h", st));
        finish_test();
      end
    end while (!st[1] && !st[2]);
    if (!st[2] || st[11:8] != 4'd2)
      tb_error($sformatf("review_format_after_failed_rebuild: REBUILD_STATUS 0x%h, expected a failure with info 2", st));
    reg_read(RegAnchorGen, st);
    $display("review_format_after_failed_rebuild: rebuild failed as set up, ANCHOR_GEN %0d", st);

    // firmware keeps its own list of failed planes and marks them, so format does not erase the failed anchor plane
    reg_write(RegLbaCount, geo_lba_count);
    foreach (u_flash.cell_spare[ppa])
      if (u_flash.cell_spare[ppa].spare.stype == SpareAnchor)
        $display("review_format_after_failed_rebuild: anchor of generation %0d at PPA 0x%h%s before the format",
                 u_flash.cell_spare[ppa].spare.lba, ppa, u_flash.cell_uncorrectable.exists(ppa) ? " (unreadable)" : "");
    foreach (prog_fail_log[i]) begin
      logic [29:0] f = prog_fail_log[i];
      int unsigned k = block_key(f[21:10], f[27:22], f[29:28]);
      logic [255:0] row = u_dram.peek(BbtBase + 64'(k >> 8) * 32);
      row[k & 8'hFF] = 1'b1;
      u_dram.poke(BbtBase + 64'(k >> 8) * 32, row);
    end
    setup_models();
    format_and_enable();
    u_host.trims_unjournaled.delete();
    read_ckpt(count, busy, last_c, generation);
    foreach (u_flash.cell_spare[ppa]) begin
      spare_t sp = u_flash.cell_spare[ppa].spare;
      if (sp.stype != SpareAnchor || u_flash.cell_uncorrectable.exists(ppa)) continue;
      if (sp.lba > generation) old_anchors++;
      if (sp.lba != generation && sp.lba > old_best) old_best = sp.lba;
    end
    $display("review_format_after_failed_rebuild: ANCHOR_GEN %0d after the format, %0d anchors on flash above it, highest old generation left %0d",
             generation, old_anchors, old_best);
    if (old_best == 0) tb_error("review_format_after_failed_rebuild: no old anchor was left on flash, so the case did not arise");
    if (old_anchors != 0)
      tb_error($sformatf("review_format_after_failed_rebuild: an anchor of generation %0d from before the format outranks the format's %0d",
                         old_best, generation));

    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    flush_and_wait();
    power_cut("flushed data after a format that followed a failed rebuild");
    rebuild_and_check("rebuild after a format that followed a failed rebuild");
    report_power();
  endtask

  // FM14: a program or erase failure whose status arrives while the format drains its ports keeps its bad-block row,
  // so the format leaves that block out of its erases and the new drive never writes it
  task automatic test_review_format_drain_fail();
    logic [31:0] st;
    longint unsigned start, format_cycle, drain_cycle, reset_cycle;
    longint unsigned units_at_format[4];
    longint unsigned units_now[4];
    int unsigned erase_log0, prog_log0, erased_before[int unsigned];
    logic [31:0] failures[$];
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 70, 20, 5, 0, 0, 4);
    fill_all();

    // overwrite until GC runs, so programs and erases are on the dies when the drain starts
    start = cycle;
    do begin
      random_traffic(200, geo_lba_count, 70, 20, 5, 0, 0, 4);
      reg_read(RegStatus, st);
      if (cycle - start > 3000000) begin
        tb_error("review_format_drain_fail: GC did not start within 3,000,000 cycles");
        finish_test();
      end
    end while (!st[2]);
    // The FORMAT goes in while an erase of a data superblock has at least 4,000 cycles left, so that its status
    // comes in the drain. No status may wait at the channels then, because the flash model counts units when the
    // die finishes and the statistics from the FORMAT write count them when their status arrives.
    start = cycle;
    forever begin
      bit erasing = 0;
      int unsigned quiet = 0;
      while (u_host.stim_q.size() < 48) push_one(m);
      @(posedge clk_i);
      for (int d = 0; d < NumDies; d++)
        if (u_flash.main_op[d].active && u_flash.main_op[d].hdr.opcode == FopErase && u_flash.main_op[d].hdr.block >= 2 &&
            u_flash.main_op[d].end_cycle >= cycle + 4000)
          erasing = 1;
      while (erasing && quiet < 8 && cycle - start <= 2000000) begin
        bit pending = 0;
        for (int c = 0; c < NumChannels; c++) if (u_flash.sts_q[c].size() != 0 || u_flash.sending[c]) pending = 1;
        quiet = pending ? 0 : quiet + 1;
        if (quiet < 8) @(posedge clk_i);
      end
      if (erasing && quiet == 8) break;
      if (cycle - start > 2000000) begin
        tb_error("review_format_drain_fail: no erase of a data superblock started within 2,000,000 cycles");
        finish_test();
      end
    end

    u_host.stim_q.delete();
    units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b1});
    format_cycle = cycle;

    // step 2: the next program and the next erase that finish on the dies fail on their lowest plane
    while (!u_dut.u_format_ctrl.hold_q) begin
      @(posedge clk_i);
      if (cycle - format_cycle > 4 * longint'(watchdog_cycles)) begin
        tb_error("review_format_drain_fail: the format never reached its drain");
        finish_test();
      end
    end
    drain_cycle = cycle;
    erase_log0 = erase_fail_log.size();
    prog_log0 = prog_fail_log.size();
    u_flash.force_erase_fail = 1;
    u_flash.force_fail_kind.push_back("any");
    while (u_dut.core_rst_n) @(posedge clk_i);
    reset_cycle = cycle;
    u_flash.force_erase_fail = 0;
    u_flash.force_fail_kind.delete();
    for (int i = int'(erase_log0); i < erase_fail_log.size(); i++) failures.push_back(erase_fail_log[i]);
    for (int i = int'(prog_log0); i < prog_fail_log.size(); i++) failures.push_back(prog_fail_log[i]);
    foreach (failures[i]) begin
      int unsigned key = block_key(failures[i][21:10], failures[i][27:22], failures[i][29:28]);
      erased_before[key] = u_flash.erase_number.exists(key) ? u_flash.erase_number[key] : 0;
    end
    $display("review_format_drain_fail: FORMAT at cycle %0d, drain from %0d, datapath reset at %0d, %0d erase and %0d program failures in the drain",
             format_cycle, drain_cycle, reset_cycle, erase_fail_log.size() - erase_log0,
             prog_fail_log.size() - prog_log0);
    if (erase_fail_log.size() == erase_log0 || prog_fail_log.size() == prog_log0)
      tb_error("review_format_drain_fail: a program and an erase did not both fail in the drain, so the case did not arise");

    while (u_host.outstanding.num() != 0 || u_host.copy_q.size() != 0 || u_host.copydone_q.size() != 0) @(posedge clk_i);
    units_now = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    setup_models();
    st_host_units = units_now[0] - units_at_format[0];
    st_gc_units = units_now[1] - units_at_format[1];
    st_pad_units = units_now[2] - units_at_format[2];
    st_other_units = units_now[3] - units_at_format[3];
    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegStatus, st);
      if (cycle - format_cycle > 4 * longint'(watchdog_cycles) + 64'(geo_blocks) * 20000) begin
        tb_error($sformatf("review_format_drain_fail: not ready %0d cycles after the FORMAT write, STATUS 0x%h",
                           cycle - format_cycle, st));
        finish_test();
      end
    end while (!st[0]);
    formatted = 1;
    foreach (host_buf[h])
      if (is_write_handle(h)) begin
        host_buf.delete(h);
        host_released[h] = 1;
      end
    u_host.trims_unjournaled.delete();

    // the row of every failed plane is marked at BBT_BASE and the format did not erase the block there
    foreach (failures[i]) begin
      int unsigned block = failures[i][21:10];
      int unsigned die = failures[i][27:22];
      int unsigned plane = failures[i][29:28];
      int unsigned key = block_key(block, die, plane);
      logic [AxiDataWidth-1:0] row = dram_peek(64'(BbtBase) + 64'(block) * 32);
      int unsigned erased_now = u_flash.erase_number.exists(key) ? u_flash.erase_number[key] : 0;
      $display("review_format_drain_fail: superblock %0d die %0d plane %0d failed in the drain, row bit %0d, erases %0d before the format and %0d after",
               block, die, plane, row[die*4+plane], erased_before[key], erased_now);
      if (!row[die*4+plane])
        tb_error($sformatf("review_format_drain_fail: the bad-block row of superblock %0d does not mark die %0d plane %0d after the format",
                           block, die, plane));
      if (erased_now != erased_before[key])
        tb_error($sformatf("review_format_drain_fail: the format erased superblock %0d on die %0d plane %0d, which failed in the drain",
                           block, die, plane));
    end

    // the new drive writes around the retired planes
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    fill_all();
    random_traffic(num_cmds, geo_lba_count, 60, 30, 2, 3, 5, 4);
    wait_idle("traffic after the format");
  endtask

  task automatic run_review_triage_test(input string name);
    case (name)
      "review_format_buffered": test_review_format_buffered();
      "review_format_anchor": test_review_format_anchor();
      "review_erase_count_rebuilds": test_review_erase_count_rebuilds();
      "review_journal_retry": test_review_journal_retry();
      "review_footer_retired_plane": test_review_footer_retired_plane();
      "review_rebuild_base": test_review_rebuild_base();
      "review_ckpt_same_c": test_review_ckpt_same_c();
      "review_footer_erase_fail": test_review_footer_erase_fail();
      "review_format_after_failed_rebuild": test_review_format_after_failed_rebuild();
      "review_format_drain_fail": test_review_format_drain_fail();
      default: tb_error($sformatf("unknown review test %s", name));
    endcase
  endtask
