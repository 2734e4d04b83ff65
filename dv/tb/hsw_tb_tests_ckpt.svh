// Checkpoint tests of the top-level testbench, included inside hsw_tb_top after the power-cut tests

  task automatic read_ckpt(output int unsigned count, output bit busy, output longint unsigned last_c,
                           output int unsigned generation);
    logic [31:0] st;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] gen;
    reg_read(RegCkptStatus, st);
    reg_read(RegLastCLo, lo);
    reg_read(RegLastCHi, hi);
    reg_read(RegAnchorGen, gen);
    count = st[31:16];
    busy = st[0];
    last_c = {hi, lo};
    generation = gen;
  endtask

  task automatic wait_ckpt_idle(input string what);
    int unsigned count;
    bit busy;
    longint unsigned last_c;
    int unsigned generation;
    longint unsigned start = cycle;
    do begin
      repeat (256) @(posedge clk_i);
      read_ckpt(count, busy, last_c, generation);
      if (cycle - start > 64'(watchdog_cycles) * 8) begin
        tb_error($sformatf("%s: checkpoint still busy after %0d cycles", what, cycle - start));
        return;
      end
    end while (busy);
  endtask

  // Periodic and requested checkpoints while the host keeps writing, then the usual read-back of every LBA
  task automatic test_ckpt_traffic();
    int unsigned count0;
    int unsigned count;
    int unsigned gen0;
    int unsigned generation;
    bit busy;
    longint unsigned last_c0;
    longint unsigned last_c;
    longint unsigned seq;
    logic [31:0] lo;
    logic [31:0] hi;
    longint unsigned host_done;

    bring_up();
    read_ckpt(count0, busy, last_c0, gen0);
    reg_write(RegCkptInterval, 32'd400);
    reg_write(RegCkptCtrl, 32'h2);
    random_traffic(num_cmds / 2, geo_lba_count, 50, 35, 5, 3, 5, 64);

    // A request while traffic runs, which may land on a periodic checkpoint and then runs after it
    reg_write(RegCkptCtrl, 32'h3);
    random_traffic(num_cmds / 2, geo_lba_count, 50, 35, 5, 3, 5, 64);
    wait_idle("checkpoint traffic");
    reg_write(RegCkptCtrl, 32'h0);
    wait_ckpt_idle("checkpoint traffic");

    read_ckpt(count, busy, last_c, generation);
    reg_read(RegSeqLo, lo);
    reg_read(RegSeqHi, hi);
    seq = {hi, lo};
    $display("checkpoints: %0d completed (from %0d), LAST_C %0d, ANCHOR_GEN %0d, SEQ %0d", count, count0, last_c,
             generation, seq);
    if (count - count0 < 2)
      tb_error($sformatf("checkpoints: %0d completed under traffic, expected at least 2", count - count0));
    if (generation != gen0 + (count - count0))
      tb_error($sformatf("checkpoints: ANCHOR_GEN %0d after %0d checkpoints from %0d", generation, count - count0,
                         gen0));
    if (last_c <= last_c0 || last_c > seq)
      tb_error($sformatf("checkpoints: LAST_C %0d outside (%0d, %0d]", last_c, last_c0, seq));
  endtask

  // Map path throughput while checkpoints clean the map cache. Periodic checkpoints with an interval of one write
  // run back to back through the measured window, and we count the commands accepted while the clean sweeps and
  // while a checkpoint runs, beside the whole window.
  bit ckpt_probe_on = 0;
  longint unsigned ckpt_probe_prev = 0;
  longint unsigned clean_cycles = 0;
  longint unsigned clean_accepted = 0;
  longint unsigned ckpt_cycles = 0;
  longint unsigned ckpt_accepted = 0;

  always @(posedge clk_i) begin
    if (ckpt_probe_on) begin
      longint unsigned now;
      now = u_host.accepted;
`ifdef HSW_TB_MAP_PROBE
      if (!u_dut.u_map.u_clean.req_ready_o) begin
        clean_cycles <= clean_cycles + 1;
        clean_accepted <= clean_accepted + (now - ckpt_probe_prev);
      end
      if (u_dut.ckpt_busy) begin
        ckpt_cycles <= ckpt_cycles + 1;
        ckpt_accepted <= ckpt_accepted + (now - ckpt_probe_prev);
      end
`endif
      ckpt_probe_prev <= now;
    end
  end

  task automatic test_map_throughput_ckpt();
    longint unsigned acc0, cyc0, acc1, cyc1, hits0, miss0, hits1, miss1;
    int unsigned hot = 2048;
    int unsigned count0, count1, gen;
    bit busy;
    longint unsigned last_c;
    real per_cycle, clean_rate, ckpt_rate, hit_rate;
    bring_up();
    for (int unsigned l = 0; l < hot; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    wait_idle("hot set");
    for (int i = 0; i < 2000; i++) begin
      int unsigned l = ($urandom_range(1) == 0) ? $urandom_range(hot - 1) : $urandom_range(geo_lba_count - 1);
      if ($urandom_range(1)) u_host.push_write(l);
      else u_host.push_read(l);
      feed(256);
    end
    read_ckpt(count0, busy, last_c, gen);
    read_stat(StatMapHits, hits0);
    read_stat(StatMapMisses, miss0);
    acc0 = u_host.accepted;
    cyc0 = cycle;
    ckpt_probe_prev = acc0;
    ckpt_probe_on = 1;
    probe_on = 1;
    reg_write(RegCkptInterval, 32'd1);
    reg_write(RegCkptCtrl, 32'h3);
    for (int i = 0; i < int'(num_cmds); i++) begin
      int unsigned l = ($urandom_range(1) == 0) ? $urandom_range(hot - 1) : $urandom_range(geo_lba_count - 1);
      if ($urandom_range(1)) u_host.push_write(l);
      else u_host.push_read(l);
      feed(256);
    end
    while (u_host.stim_q.size() != 0) @(posedge clk_i);
    acc1 = u_host.accepted;
    cyc1 = cycle;
    ckpt_probe_on = 0;
    probe_on = 0;
    read_stat(StatMapHits, hits1);
    read_stat(StatMapMisses, miss1);
    reg_write(RegCkptCtrl, 32'h0);
    wait_idle("throughput window");
    wait_ckpt_idle("throughput window");
    read_ckpt(count1, busy, last_c, gen);

    per_cycle = real'(acc1 - acc0) / real'(cyc1 - cyc0);
    clean_rate = clean_cycles == 0 ? 0.0 : real'(clean_accepted) / real'(clean_cycles);
    ckpt_rate = ckpt_cycles == 0 ? 0.0 : real'(ckpt_accepted) / real'(ckpt_cycles);
    hit_rate = (hits1 + miss1 - hits0 - miss0) == 0 ? 0.0 :
               real'(hits1 - hits0) / real'(hits1 + miss1 - hits0 - miss0);
    $display("map throughput with checkpoints: %0d commands in %0d cycles = %0.2f cycles per command, map cache hit rate %0.2f, %0d checkpoints completed",
             acc1 - acc0, cyc1 - cyc0, 1.0 / per_cycle, hit_rate, count1 - count0);
    $display("map throughput with checkpoints: while a checkpoint ran %0d commands in %0d cycles = %0.2f cycles per command",
             ckpt_accepted, ckpt_cycles, ckpt_rate == 0.0 ? 0.0 : 1.0 / ckpt_rate);
    $display("map throughput with checkpoints: while the map clean swept %0d commands in %0d cycles = %0.2f cycles per command (target 8 or fewer)",
             clean_accepted, clean_cycles, clean_rate == 0.0 ? 0.0 : 1.0 / clean_rate);
    $display("map throughput with checkpoints: AXI read beats %0.3f and write beats %0.3f per cycle, MSHR peak %0d",
             real'(probe_r_beats) / real'(cyc1 - cyc0), real'(probe_w_beats) / real'(cyc1 - cyc0), probe_mshr_peak);
`ifndef HSW_TB_MAP_PROBE
    tb_error("map_throughput_ckpt: built without HSW_TB_MAP_PROBE, so the clean and checkpoint windows are not seen");
`endif
    if (count1 == count0) tb_error("map_throughput_ckpt: no checkpoint completed in the window");
    if (clean_cycles == 0) tb_error("map_throughput_ckpt: the map clean never ran in the window");
    if (per_cycle < 0.125 || clean_rate < 0.125 || ckpt_rate < 0.125)
      target_missed = "map_throughput_ckpt: fewer than one command per 8 cycles accepted with checkpoints running";
  endtask

  // CKPT_CTRL.REQUEST while the block is not ready: before the first format, and right after REBUILD_CTRL.START.
  // Neither may start a checkpoint, because the anchor position is not known until format or rebuild has set it.
  task automatic test_ckpt_request_not_ready();
    int unsigned count;
    int unsigned generation;
    int unsigned gen_before;
    bit busy;
    longint unsigned last_c;
    longint unsigned started;
    bit done;
    setup_models();
    configure();
    reg_write(RegCkptCtrl, 32'h1);
    wait_cycles(2000);
    read_ckpt(count, busy, last_c, generation);
    if (busy || count != 0)
      tb_error($sformatf("request before format: CKPT_STATUS busy %0b, %0d checkpoints", busy, count));
    format_and_enable();
    read_ckpt(count, busy, last_c, generation);
    if (count != 1 || generation != 1)
      tb_error($sformatf("after format: %0d checkpoints and ANCHOR_GEN %0d, expected 1 and 1", count, generation));

    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    flush_and_wait();
    wait_ckpt_idle("before the cut");
    read_ckpt(count, busy, last_c, gen_before);
    power_cut("traffic flushed, then a checkpoint request during rebuild");

    start_rebuild(started);
    reg_write(RegCkptCtrl, 32'h1);
    wait_cycles(64);
    read_ckpt(count, busy, last_c, generation);
    if (busy) tb_error("request during rebuild: CKPT_STATUS.BUSY set before rebuild handed over its anchor");
    wait_rebuild(started, done);
    check_map_table("rebuild with a checkpoint request during it");
    read_ckpt(count, busy, last_c, generation);
    $display("request during rebuild: %0d checkpoints after the rebuild, ANCHOR_GEN %0d (%0d before the cut)", count,
             generation, gen_before);
    if (count != 1 || generation != gen_before + 1)
      tb_error($sformatf("request during rebuild: %0d checkpoints and ANCHOR_GEN %0d, expected 1 and %0d", count,
                         generation, gen_before + 1));
    reg_expect(RegStatus, 32'h1, 32'h1);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    readback_after_cut("rebuild with a checkpoint request during it");
  endtask

  // ---------------------------------------------------------------------------
  // Cases of the durability chapter's review: anchor failures, format settings and a START while ready

  // Plane 0 of die 0, where the anchor goes first, fails every program and erase in both anchor superblocks: in
  // superblock 1 from before format, so that format's erase fails, and in superblock 0 from after format, so that
  // the next anchor program there fails. Format and every requested checkpoint must still complete, past at least
  // two anchor superblock switches, and a rebuild after a cut must find the newest anchor.
  task automatic test_ckpt_anchor_plane_dead();
    int unsigned count0, count, generation, gen_before;
    bit busy;
    longint unsigned last_c, switches0, fails0;
    int unsigned rounds = 3 * geo_pages + 2;
    logic [31:0] seen[$];
    bit overflow = 0;
    setup_models();
    u_flash.fail_always[block_key(1, 0, 0)] = 1;
    configure();
    format_and_enable();
    u_flash.fail_always[block_key(0, 0, 0)] = 1;
    read_ckpt(count0, busy, last_c, generation);
    switches0 = u_flash.event_count("anchor_erase_accept");
    fails0 = prog_fail_log.size() + erase_fail_log.size();
    for (int unsigned i = 0; i < rounds; i++) begin
      random_traffic(200, geo_lba_count, 70, 20, 2, 4, 4, 16);
      wait_ckpt_done("ckpt_anchor_plane_dead");
    end
    read_ckpt(count, busy, last_c, gen_before);
    drain_exceptions(seen, overflow);
    $display("ckpt_anchor_plane_dead: %0d of %0d requested checkpoints completed, %0d anchor erases, %0d failed programs and erases at the dies, exceptions: %0d program failures, %0d erase failures, %0d in all",
             count - count0, rounds, u_flash.event_count("anchor_erase_accept") - switches0,
             prog_fail_log.size() + erase_fail_log.size(), count_code(seen, ExcProgramFail),
             count_code(seen, ExcEraseFail), seen.size());
    if (count - count0 != rounds)
      tb_error($sformatf("ckpt_anchor_plane_dead: %0d of %0d requested checkpoints completed", count - count0, rounds));
    if (u_flash.event_count("anchor_erase_accept") - switches0 < 2)
      tb_error("ckpt_anchor_plane_dead: the anchor moved to the other superblock fewer than two times");
    if (prog_fail_log.size() == 0) tb_error("ckpt_anchor_plane_dead: no anchor program reached the failing plane");
    flush_and_wait();
    power_cut("anchor plane that fails every program and erase");
    rebuild_and_check("rebuild with a dead anchor plane");
    read_ckpt(count, busy, last_c, generation);
    if (generation != gen_before + 1)
      tb_error($sformatf("ckpt_anchor_plane_dead: ANCHOR_GEN %0d after the rebuild, expected %0d", generation,
                         gen_before + 1));
  endtask

  // FORMAT must refuse JOURNAL_UNITS 0 with the configuration exception, and the reset value must keep trims
  // durable. First a drive formatted with the reset value: trims, a flush and a cut, and the trimmed LBAs must be
  // unmapped after rebuild. Then, after another cut, a FORMAT with JOURNAL_UNITS 0, which must change nothing, so a
  // rebuild still finds the data.
  task automatic test_format_journal_units();
    logic [31:0] units, status;
    logic [31:0] seen[$];
    bit overflow = 0;
    bit trimmed[int unsigned];
    int unsigned lost = 0;
    longint unsigned erases0;
    setup_models();
    reg_read(RegJournalUnits, units);
    $display("format_journal_units: JOURNAL_UNITS reads %0d after reset", units);
    if (units != 32) tb_error($sformatf("format_journal_units: JOURNAL_UNITS resets to %0d, expected 32", units));
    journal_units_default = 1;
    journal_units = 32;
    configure();
    format_and_enable();
    fill_all();
    flush_and_wait();
    for (int i = 0; i < 24; i++) begin
      int unsigned l = $urandom_range(geo_lba_count - 65);
      u_host.push_trim(l, 1 + $urandom_range(63));
      for (int k = 0; k < 8; k++) u_host.push_write($urandom_range(geo_lba_count - 1));
    end
    wait_idle("trims and writes");
    flush_and_wait();
    for (int unsigned l = 0; l < geo_lba_count; l++) if (!ref_current_mapped(l)) trimmed[l] = 1;
    power_cut("trims flushed with JOURNAL_UNITS at its reset value");
    rebuild_and_check("rebuild of trims journaled with the reset JOURNAL_UNITS");
    foreach (trimmed[l]) if (map_snap[l] != PpaUnmapped) lost++;
    $display("format_journal_units: %0d LBAs trimmed before the flush, %0d of them mapped after rebuild",
             trimmed.num(), lost);
    if (trimmed.num() == 0) tb_error("format_journal_units: no LBA was left trimmed");
    if (lost != 0) tb_error($sformatf("format_journal_units: %0d flushed trims were lost", lost));

    power_cut("before a FORMAT with JOURNAL_UNITS 0");
    journal_units_default = 0;
    journal_units = 0;
    configure();
    drain_exceptions(seen, overflow);
    seen.delete();
    erases0 = st_erases;
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
    wait_cycles(4000);
    reg_read(RegStatus, status);
    drain_exceptions(seen, overflow);
    $display("format_journal_units: FORMAT with JOURNAL_UNITS 0 leaves STATUS 0x%h, %0d configuration exceptions, %0d erases",
             status, count_code(seen, ExcConfig), st_erases - erases0);
    if (status[1:0] != 2'b00) tb_error($sformatf("format_journal_units: STATUS 0x%h after a refused FORMAT", status));
    if (count_code(seen, ExcConfig) != 1)
      tb_error($sformatf("format_journal_units: %0d configuration exceptions after FORMAT with JOURNAL_UNITS 0, expected one",
                         count_code(seen, ExcConfig)));
    if (st_erases != erases0) tb_error("format_journal_units: the refused FORMAT erased flash");
    journal_units = 32;
    // a FORMAT that was taken has wiped the drive, so the rebuild below cannot find the data
    if (status[1:0] != 2'b00) begin
      tb_error("format_journal_units: the FORMAT was taken, so the rebuild after it is not run");
      do begin
        wait_cycles(1000);
        reg_read(RegStatus, status);
      end while (!status[0]);
      skip_final = 1;
      return;
    end
    rebuild_and_check("rebuild after a refused FORMAT");
  endtask

  // REBUILD_CTRL.START while the block is ready must be ignored: once right after format and once after a rebuild,
  // each with host traffic running. REBUILD_STATUS and REBUILD_CYCLES keep their values.
  task automatic test_rebuild_start_ready();
    logic [31:0] held, seen, cycles0, cycles1, status;
    bring_up();
    for (int round = 0; round < 2; round++) begin
      reg_read(RegRebuildStatus, held);
      reg_read(RegRebuildCycles, cycles0);
      for (int i = 0; i < 300; i++) u_host.push_write($urandom_range(geo_lba_count - 1));
      for (int i = 0; i < 100; i++) u_host.push_read($urandom_range(geo_lba_count - 1));
      wait_cycles(200);
      reg_write(RegRebuildCtrl, 32'h1);
      for (int i = 0; i < 8; i++) begin
        wait_cycles(500);
        reg_read(RegRebuildStatus, seen);
        if (seen != held)
          tb_error($sformatf("rebuild_start_ready: REBUILD_STATUS 0x%h after START while ready, 0x%h before", seen,
                             held));
      end
      reg_read(RegRebuildCycles, cycles1);
      reg_read(RegStatus, status);
      $display("rebuild_start_ready: round %0d, REBUILD_STATUS 0x%h, REBUILD_CYCLES %0d then %0d, STATUS 0x%h", round,
               seen, cycles0, cycles1, status);
      if (cycles1 != cycles0) tb_error("rebuild_start_ready: REBUILD_CYCLES changed after START while ready");
      if (!status[0]) tb_error("rebuild_start_ready: STATUS.READY fell after START while ready");
      wait_idle("traffic around START");
      if (round == 0) begin
        flush_and_wait();
        power_cut("before the rebuild whose status must hold");
        rebuild_and_check("rebuild before the second START");
      end
    end
  endtask

  // FORMAT must refuse SEQ_INIT at and above 2^63 with the configuration exception and start nothing. A SEQ_INIT just
  // below 2^63 formats, and its sequence numbers survive a cut.
  task automatic test_format_seq_init_high();
    logic [63:0] refused[2] = '{64'h8000_0000_0000_0000, 64'hFFFF_FFFF_FFFF_FFFF};
    logic [31:0] status, lo, hi;
    logic [31:0] seen[$];
    logic [63:0] on_flash = '0;
    bit overflow = 0;
    longint unsigned erases0;
    setup_models();
    seq_init_set = 1;
    foreach (refused[i]) begin
      seq_init = refused[i];
      configure();
      drain_exceptions(seen, overflow);
      seen.delete();
      erases0 = st_erases;
      reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
      wait_cycles(4000);
      reg_read(RegStatus, status);
      drain_exceptions(seen, overflow);
      $display("format_seq_init_high: FORMAT with SEQ_INIT 0x%h leaves STATUS 0x%h, %0d configuration exceptions, %0d erases",
               seq_init, status, count_code(seen, ExcConfig), st_erases - erases0);
      if (status[1:0] != 2'b00)
        tb_error($sformatf("format_seq_init_high: STATUS 0x%h after FORMAT with SEQ_INIT 0x%h", status, seq_init));
      if (count_code(seen, ExcConfig) != 1)
        tb_error($sformatf("format_seq_init_high: %0d configuration exceptions after FORMAT with SEQ_INIT 0x%h, expected one",
                           count_code(seen, ExcConfig), seq_init));
      if (st_erases != erases0) tb_error("format_seq_init_high: a refused FORMAT erased flash");
      // a FORMAT that was taken runs to its end, and a reset follows so that the next one starts clean
      if (status[1:0] != 2'b00) begin
        do begin
          wait_cycles(1000);
          reg_read(RegStatus, status);
        end while (!status[0]);
        power_cut("after a FORMAT that should have been refused");
      end
    end
    seq_init = 64'h7FFF_FFFF_FFF0_0000;
    ref_reset(geo_lba_count);
    configure();
    format_and_enable();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    flush_and_wait();
    reg_read(RegSeqLo, lo);
    reg_read(RegSeqHi, hi);
    $display("format_seq_init_high: SEQ 0x%h after traffic from SEQ_INIT 0x%h", {hi, lo}, seq_init);
    if ({hi, lo} <= seq_init) tb_error("format_seq_init_high: the sequence did not start from SEQ_INIT");
    power_cut("sequence numbers just below 2^63");
    // the highest data sequence on flash after the cut, since a torn program leaves none
    foreach (u_flash.cell_spare[ppa])
      if (u_flash.cell_spare[ppa].spare.stype == SpareData && u_flash.cell_spare[ppa].spare.seq > on_flash)
        on_flash = u_flash.cell_spare[ppa].spare.seq;
    rebuild_and_check("rebuild with sequence numbers just below 2^63");
    reg_read(RegSeqLo, lo);
    reg_read(RegSeqHi, hi);
    $display("format_seq_init_high: SEQ 0x%h after rebuild, highest data sequence on flash at the cut 0x%h", {hi, lo},
             on_flash);
    if ({hi, lo} < on_flash) tb_error("format_seq_init_high: the sequence after rebuild is below one on flash");
  endtask

  task automatic run_review_test(input string name);
    case (name)
      "ckpt_anchor_plane_dead": test_ckpt_anchor_plane_dead();
      "format_journal_units": test_format_journal_units();
      "rebuild_start_ready": test_rebuild_start_ready();
      "format_seq_init_high": test_format_seq_init_high();
      default: run_power_test(name);
    endcase
  endtask
