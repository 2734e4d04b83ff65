// Cases of the block after a reset: the journal ring, copy-dones owed across a reset, and checkpoint copies

  // Trims of two units, each followed by a flush, each waited for
  task automatic trim_flush_rounds(input int unsigned rounds, input int unsigned span, input string when);
    for (int unsigned i = 0; i < rounds; i++) begin
      u_host.push_trim($urandom_range(span - 2), 2);
      u_host.push_flush();
      wait_idle($sformatf("trim and flush %0d %s", i, when));
    end
  endtask

  // JOURNAL_UNITS (+journal_units) of 1 or 2: every journal unit goes out early on a flush, so the ring wraps at
  // once. The DRAM model's area check (+dram_regions) takes every journal write against the ring before and after a
  // power cut and rebuild.
  task automatic test_journal_ring();
    longint unsigned ring0, ring1;
    bring_up();
    if (!u_dram.region_check) tb_error("journal_ring: run without +dram_regions, so the ring is not checked");
    for (int unsigned l = 0; l < 400; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    wait_idle("400 writes");
    ring0 = u_dram.region_bursts.exists("journal ring") ? u_dram.region_bursts["journal ring"] : 0;
    trim_flush_rounds(5, 400, "before the cut");
    ring1 = u_dram.region_bursts.exists("journal ring") ? u_dram.region_bursts["journal ring"] : 0;
    $display("journal_ring: %0d journal write bursts in the ring of %0d units before the cut", ring1 - ring0,
             journal_units);
    if (ring1 == ring0) tb_error("journal_ring: no journal write before the cut");
    power_cut("after trims and flushes");
    rebuild_and_check("rebuild");
    trim_flush_rounds(5, 400, "after the rebuild");
    ring0 = ring1;
    ring1 = u_dram.region_bursts.exists("journal ring") ? u_dram.region_bursts["journal ring"] : 0;
    $display("journal_ring: %0d journal write bursts in the ring since the cut, %0d writes outside every area",
             ring1 - ring0, u_dram.region_misses);
    if (ring1 == ring0) tb_error("journal_ring: no journal write in the ring since the cut");
    report_power();
  endtask

  // Copy-dones owed across a reset (+copies_owed, 1 unless given). Pairs of a write and a read of one LBA run until
  // that many reads completed BUFFER_HIT while the front end takes 3,000 cycles to copy, and rst_ni is pulsed for 4
  // cycles with DRAM and flash kept. The front end sends the owed copy-dones after the release, as the copy-done
  // port asks of it with no exception for a reset. After the rebuild, random traffic and eight reads are in flight
  // when a FORMAT with ENABLE is written, and every command accepted must complete before the format does.
  task automatic test_copy_done_across_reset();
    int unsigned owed = 1;
    int unsigned pairs = 0, open_cmds, taken_back = 0;
    longint unsigned start, format_cycle;
    longint unsigned units_at_format[4];
    longint unsigned units_now[4];
    logic [31:0] st;
    void'($value$plusargs("copies_owed=%d", owed));
    bring_up();
    for (int unsigned l = 0; l < 400; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    flush_and_wait();
    wait_idle("400 writes and a flush");

    u_host.copy_time = 3000;
    u_host.copy_owed = 1;
    start = cycle;
    while (u_host.copy_q.size() + u_host.copydone_q.size() < owed) begin
      int unsigned l = 400 + pairs;
      pairs++;
      u_host.push_write(l);
      u_host.push_read(l);
      while (u_host.stim_q.size() != 0 || u_host.outstanding.num() != 0 || u_host.hcmd_valid_o) @(posedge clk_i);
      if (pairs > 200 || cycle - start > 200000) begin
        tb_error($sformatf("copy_done_across_reset: %0d copies running after %0d pairs, %0d needed", u_host.copy_q.size(),
                           pairs, owed));
        finish_test();
      end
    end
    $display("copy_done_across_reset: %0d copies running after %0d write and read pairs", u_host.copy_q.size(), pairs);
    power_cut($sformatf("%0d copy-dones owed", u_host.copy_q.size() + u_host.copydone_q.size()), 1, 4);

    // the owed copy-dones are offered from 1 to 40 cycles after the release, and the port may take them any time
    rebuild_and_check("rebuild after a reset with copy-dones owed");
    u_host.copy_owed = 0;
    if (u_host.owed_q.size() != 0 || u_host.owed_sent != owed)
      tb_error($sformatf("copy_done_across_reset: %0d of the %0d copy-dones owed from before the reset taken by the end of the read-back",
                         u_host.owed_sent, owed));

    // random traffic, eight reads, and a FORMAT with ENABLE while they are in flight
    random_traffic(300, geo_lba_count, 45, 40, 5, 5, 5, 8);
    for (int i = 0; i < 8; i++) u_host.push_read($urandom_range(399));
    while (u_host.stim_q.size() != 0) @(posedge clk_i);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b1});
    format_cycle = cycle;
    open_cmds = u_host.outstanding.num();
    units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    $display("copy_done_across_reset: FORMAT written at cycle %0d with %0d host commands open", format_cycle, open_cmds);
    if (open_cmds == 0) tb_error("copy_done_across_reset: no host command was in flight at the FORMAT write");

    // every command accepted completes against the old drive, its copies included
    while (u_host.outstanding.num() != 0 || u_host.copy_q.size() != 0 || u_host.copydone_q.size() != 0) begin
      @(posedge clk_i);
      if (cycle - format_cycle > 50000) begin
        reg_read(RegStatus, st);
        tb_error($sformatf("copy_done_across_reset: %0d of the %0d host commands open at the FORMAT write got no CMD_DONE in 50,000 cycles, STATUS 0x%h",
                           u_host.outstanding.num(), open_cmds, st));
        finish_test();
      end
    end
    $display("copy_done_across_reset: the %0d open commands completed %0d cycles after the FORMAT write", open_cmds,
             cycle - format_cycle);
    u_host.copy_time = 0;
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
        tb_error($sformatf("copy_done_across_reset: not ready %0d cycles after the FORMAT write, STATUS 0x%h",
                           cycle - format_cycle, st));
        finish_test();
      end
    end while (!st[0]);
    $display("copy_done_across_reset: ready %0d cycles after the FORMAT write", cycle - format_cycle);
    if (st[1]) tb_error($sformatf("copy_done_across_reset: STATUS reads 0x%h, FORMAT_BUSY still set with READY", st));
    formatted = 1;

    // firmware takes back the write buffers whose release never left, and the new drive takes traffic
    foreach (host_buf[h])
      if (is_write_handle(h) && !(u_host.hcmd_valid_o && u_host.cur.op == HostWrite && u_host.cur.handle == h)) begin
        host_buf.delete(h);
        host_released[h] = 1;
        taken_back++;
      end
    u_host.trims_unjournaled.delete();
    $display("copy_done_across_reset: %0d write buffers taken back without a release", taken_back);
    for (int i = 0; i < 64; i++) begin
      int unsigned l = $urandom_range(geo_lba_count - 1);
      u_host.push_write(l);
      u_host.push_read(l);
      u_host.push_read($urandom_range(geo_lba_count - 1));
    end
    wait_idle("writes and reads after the format");
    flush_and_wait();
    start = cycle;
    while (u_host.unreleased() != 0 && cycle - start < 50000) @(posedge clk_i);
    if (u_host.unreleased() != 0)
      tb_error($sformatf("copy_done_across_reset: %0d write buffers of the new drive not released 50,000 cycles after a flush",
                         u_host.unreleased()));
    report_power();
  endtask

  // One copy of one part unit of the newest checkpoint reads UNCORRECTABLE in its data while its spare reads OK and
  // the other copy is good. The die model picks the unit by +ckpt_bad_part and forces the order of the two copies'
  // data reads with +ckpt_bad_delay or +ckpt_good_delay. Rebuild must load the good copy, and every LBA must read as
  // the power-loss rule allows.
  task automatic test_rebuild_ckpt_copy_bad_data();
    int unsigned span = 1500;
    int unsigned index, count, generation;
    bit busy;
    longint unsigned last_c;
    int unsigned anchor_gen;
    logic [63:0] anchor_c;
    bring_up();
    if (geo_lba_count < span) begin
      tb_error($sformatf("rebuild_ckpt_copy_bad_data: %0d LBAs, fewer than the %0d the traffic spans", geo_lba_count, span));
      finish_test();
    end
    random_traffic(1200, span, 55, 30, 5, 5, 5, 16);
    flush_and_wait();
    wait_ckpt_done("rebuild_ckpt_copy_bad_data");
    random_traffic(200, span, 55, 30, 5, 5, 5, 16);
    flush_and_wait();
    wait_idle("traffic after the checkpoint");

    // quiet: no checkpoint running and the dies idle, then the newest readable anchor on flash names the checkpoint
    do begin
      wait_cycles(256);
      read_ckpt(count, busy, last_c, generation);
    end while (busy || dies_busy());
    power_cut("after a checkpoint, 200 commands and a flush");
    anchor_gen = 0;
    foreach (u_flash.cell_spare[ppa]) begin
      spare_t sp = u_flash.cell_spare[ppa].spare;
      if (sp.stype == SpareAnchor && !u_flash.cell_uncorrectable.exists(ppa) && sp.lba > anchor_gen) begin
        anchor_gen = sp.lba;
        anchor_c = sp.seq;
      end
    end
    $display("rebuild_ckpt_copy_bad_data: newest anchor on flash has generation %0d and C 0x%h, LAST_C 0x%h and ANCHOR_GEN %0d before the cut",
             anchor_gen, anchor_c, last_c, generation);
    if (!u_flash.spoil_ckpt_copy(anchor_c, anchor_gen[9:0], index)) begin
      tb_error($sformatf("rebuild_ckpt_copy_bad_data: no %s unit of the checkpoint with C 0x%h and generation %0d has two copies on flash",
                         u_flash.ckpt_bad_part, anchor_c, anchor_gen));
      finish_test();
    end
    $display("rebuild_ckpt_copy_bad_data: %s unit %0d of the checkpoint with C 0x%h (generation %0d) reads UNCORRECTABLE in its data at PPA 0x%h, its other copy at PPA 0x%h is good; data reads of the %s copy finish %0d cycles late",
             u_flash.ckpt_bad_part, index, anchor_c, anchor_gen, u_flash.ckpt_bad_ppa, u_flash.ckpt_good_ppa,
             u_flash.ckpt_bad_delay != 0 ? "bad" : "good",
             u_flash.ckpt_bad_delay != 0 ? u_flash.ckpt_bad_delay : u_flash.ckpt_good_delay);
    rebuild_and_check("rebuild with one checkpoint copy unreadable in its data");
    if (!u_flash.ckpt_read_at.exists(u_flash.ckpt_bad_ppa) || !u_flash.ckpt_read_at.exists(u_flash.ckpt_good_ppa))
      $display("rebuild_ckpt_copy_bad_data: rebuild read the data of the %s copy only, so no order arose",
               u_flash.ckpt_read_at.exists(u_flash.ckpt_bad_ppa) ? "bad" : "good");
    $display("rebuild_ckpt_copy_bad_data: %0d delayed reads of the two copies, %0d data reads met the bad copy",
             u_flash.event_count("ckpt_read_delayed"), u_flash.event_count("data_uncorrectable_read"));
    report_power();
  endtask
