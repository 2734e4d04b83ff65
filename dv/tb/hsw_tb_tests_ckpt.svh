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
