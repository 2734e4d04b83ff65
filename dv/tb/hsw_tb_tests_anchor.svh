// Directed checkpoint and anchor tests, included in hsw_tb_top after the checkpoint tests

  // Superblocks opened (page-0 programs outside the anchor superblocks) and the order of format's erases, seen at
  // the flash ports
  longint unsigned page0_programs = 0;
  bit [NumChannels-1:0] fop_mid_q = '0;
  bit [NumChannels-1:0] sts_mid_q = '0;
  bit format_watch = 0;
  bit anchor_erase_open[int unsigned];
  longint unsigned anchor_erases_sent = 0;
  longint unsigned early_data_erases = 0;
  int anchor_last_block = -1;
  int anchor_last_page = -1;
  longint unsigned anchor_sb0_first = 0;
  int anchor_sb0_die = 0;
  bit switch_watch = 0;
  int switch_sb0_erase = -1;
  bit switch_cut_due = 0;
  int unsigned switch_old_erases = 0;

  always @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (fop_req_valid[c] && fop_req_ready[c]) begin
        if (!fop_mid_q[c]) begin
          fop_hdr_t h;
          h = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
          if (h.opcode == FopProgram && h.page == '0 && h.block >= 2) page0_programs++;
          if (h.opcode == FopProgram && h.block < 2) begin
            anchor_last_block = int'(h.block);
            anchor_last_page = int'(h.page);
            if (h.block == '0 && h.page == '0) begin
              anchor_sb0_first++;
              anchor_sb0_die = int'(h.die);
            end
          end
          if (switch_watch && h.opcode == FopErase && int'(h.die) == anchor_sb0_die) begin
            if (h.block == '0) switch_sb0_erase = (c << 16) | int'(h.op_id);
            else if (h.block == 1 && switch_sb0_erase < 0) switch_old_erases++;
          end
          if (h.opcode == FopErase && h.block < 2) begin
            anchor_erase_open[(c << 16) | int'(h.op_id)] = 1;
            anchor_erases_sent++;
          end else if (h.opcode == FopErase && format_watch && (anchor_erase_open.num() != 0 || anchor_erases_sent == 0)) begin
            early_data_erases++;
          end
        end
        fop_mid_q[c] <= !fop_req[c].last;
      end
      if (fop_sts_valid[c] && fop_sts_ready[c]) begin
        if (!sts_mid_q[c]) begin
          fop_sts_hdr_t sh;
          sh = fop_sts_hdr_t'(fop_sts[c].data[FopStsHdrWidth-1:0]);
          anchor_erase_open.delete((c << 16) | int'(sh.op_id));
          if (switch_watch && switch_sb0_erase == ((c << 16) | int'(sh.op_id))) switch_cut_due = 1;
        end
        sts_mid_q[c] <= !fop_sts[c].last;
      end
    end
  end

  // With periodic checkpoints off and no trims, write LBAs in order on one die until 72 superblocks have been opened
  // since format, then flush, cut and rebuild. The engine starts no checkpoint of its own, so rebuild replays
  // everything since format through its reused image areas.
  task automatic test_power_replay_one_die();
    int unsigned count0;
    int unsigned count;
    int unsigned generation;
    int unsigned next_lba = 0;
    bit busy;
    longint unsigned last_c;
    longint unsigned opened0;
    longint unsigned erases0;
    longint unsigned start;
    bring_up();
    read_ckpt(count0, busy, last_c, generation);
    opened0 = page0_programs;
    erases0 = u_flash.event_count("erase_accept");
    start = cycle;
    while (page0_programs - opened0 < 72) begin
      if (u_host.stim_q.size() < 32) begin
        u_host.push_write(next_lba);
        next_lba = (next_lba + 1) % geo_lba_count;
      end else begin
        @(posedge clk_i);
      end
      if (cycle - start > 64'(watchdog_cycles) * 40) begin
        tb_error($sformatf("power_replay_one_die: only %0d superblocks opened in %0d cycles", page0_programs - opened0,
                           cycle - start));
        finish_test();
      end
    end
    wait_idle("before the flush");
    flush_and_wait();
    read_ckpt(count, busy, last_c, generation);
    $display("power_replay_one_die: %0d superblocks opened, %0d erases and %0d checkpoints completed since format",
             page0_programs - opened0, u_flash.event_count("erase_accept") - erases0, count - count0);
    if (count != count0 || busy) tb_error("power_replay_one_die: a checkpoint ran with periodic checkpoints off");
    power_cut("72 superblocks opened since format");
    rebuild_and_check("rebuild after 72 superblocks");
    report_power();
  endtask

  // A second FORMAT cut once its first data-block erase has reached a die. Format erases the anchor superblocks
  // first and waits for them, so rebuild must then find no valid anchor (info 1) rather than load the old checkpoint.
  // A monitor at the flash ports checks the order itself: no data-block erase is sent while an anchor-block erase of
  // the format has no status yet.
  task automatic test_format_cut_anchor();
    longint unsigned erases0;
    longint unsigned started;
    logic [31:0] st;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 80, 10, 0, 5, 5, 16);
    wait_idle("before the second format");
    flush_and_wait();
    request_checkpoint();
    wait_ckpt_idle("before the second format");
    // The reference model starts over with the format, which erases mapped data
    reg_write(RegCtrl, 32'h0);
    wait_cycles(100);
    setup_models();
    erases0 = u_flash.event_count("erase_accept");
    anchor_erases_sent = 0;
    early_data_erases = 0;
    format_watch = 1;
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
    started = cycle;
    while (u_flash.event_count("erase_accept") == erases0) begin
      @(posedge clk_i);
      if (cycle - started > 64'(watchdog_cycles)) begin
        tb_error("format_cut_anchor: the second format erased no data block");
        finish_test();
      end
    end
    $display("format_cut_anchor: first data-block erase of the second format %0d cycles after FORMAT, %0d anchor erases before it",
             cycle - started, u_flash.event_count("anchor_erase_accept"));
    format_watch = 0;
    $display("format_cut_anchor: %0d anchor-block erases sent, %0d data-block erases sent before all of them had their status",
             anchor_erases_sent, early_data_erases);
    if (anchor_erases_sent == 0 || early_data_erases != 0)
      tb_error("format_cut_anchor: a data block was erased before the anchor superblocks");
    power_cut("second format, first data-block erase");
    start_rebuild(started);
    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegRebuildStatus, st);
      if (cycle - started > 64'(watchdog_cycles) * 4) begin
        tb_error($sformatf("format_cut_anchor: rebuild not finished, REBUILD_STATUS 0x%h", st));
        finish_test();
      end
    end while (!st[1] && !st[2]);
    $display("format_cut_anchor: REBUILD_STATUS 0x%h", st);
    if (!st[2] || st[11:8] != 4'd1)
      tb_error($sformatf("format_cut_anchor: REBUILD_STATUS 0x%h after a cut in format, expected FAILED with info 1", st));
    skip_final = 1;
  endtask

  // A FORMAT written while a checkpoint switches its anchor back to superblock 0, in the anchor step whose first
  // anchor program is on the die and before the erase of superblock 1, which still holds the older anchors. The power
  // fails in the cycle the format's erase of superblock 0 on the anchor's die returns its status, before the erase of
  // superblock 1 there can start. Rebuild must not find an older anchor in superblock 1: it fails with info 1, and
  // firmware formats again.
  task automatic test_power_format_anchor_switch();
    longint unsigned start, programs0, done0;
    bit program_done;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    wait_idle("before the checkpoints");
    flush_and_wait();
    for (int i = 0; i < 4 * int'(geo_pages) && !(anchor_last_block == 1 && anchor_last_page == int'(geo_pages) - 1);
         i++) begin
      random_traffic(100, geo_lba_count, 70, 20, 2, 4, 4, 16);
      wait_idle("between checkpoints");
      flush_and_wait();
      wait_ckpt_done("power_format_anchor_switch");
    end
    if (!(anchor_last_block == 1 && anchor_last_page == int'(geo_pages) - 1)) begin
      tb_error($sformatf("power_format_anchor_switch: the anchors never filled superblock 1 (last anchor in superblock %0d page %0d)",
                         anchor_last_block, anchor_last_page));
      return;
    end
    wait_ckpt_idle("power_format_anchor_switch");
    programs0 = anchor_sb0_first;
    request_checkpoint();
    start = cycle;
    while (anchor_sb0_first == programs0) begin
      @(posedge clk_i);
      if (cycle - start > 64'(watchdog_cycles)) begin
        tb_error("power_format_anchor_switch: the checkpoint never programmed page 0 of anchor superblock 0");
        finish_test();
      end
    end
    done0 = u_flash.event_count("anchor_done");
    switch_watch = 1;
    start = cycle;
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
    program_done = u_flash.event_count("anchor_done") != done0;
    $display("power_format_anchor_switch: FORMAT written %0d cycles after the anchor program reached die %0d, %s its status",
             cycle - start, anchor_sb0_die, program_done ? "after" : "before");
    while (!switch_cut_due) begin
      @(posedge clk_i);
      if (cycle - start > 64'(watchdog_cycles) * 4) begin
        tb_error("power_format_anchor_switch: the format never erased anchor superblock 0");
        finish_test();
      end
    end
    switch_watch = 0;
    $display("power_format_anchor_switch: %0d erases of superblock 1 on die %0d before the format's erase of superblock 0",
             switch_old_erases, anchor_sb0_die);
    power_cut("format after an anchor switch, superblock 0 erased on the anchor's die");
    expect_rebuild_failure("rebuild after a cut in a format written at an anchor switch", 1);
    format_after_failure();
  endtask

  // Releases of system superblocks against later table dumps. A superblock that a checkpoint has released stays
  // queued until its erase reaches the die, and a dump in that time must read it as erasing, or the next checkpoint
  // would release it again. Seen at the top's internal release and dump ports, which interface.rst does not name.
  bit release_watch = 0;
  bit release_queued[int unsigned];
  longint unsigned releases_seen = 0;
  longint unsigned dumps_of_queued = 0;
  longint unsigned queued_read_closed = 0;
  longint unsigned double_releases = 0;

`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) begin
    if (release_watch && rst_ni) begin
      if (u_dut.sbt_dump_rsp_valid && release_queued.exists(int'(u_dut.sbt_dump_rsp.sb))) begin
        dumps_of_queued++;
        if (u_dut.sbt_dump_rsp.state == SbClosed) queued_read_closed++;
      end
      if (u_dut.sb_release_valid && u_dut.sb_release_ready) begin
        releases_seen++;
        if (release_queued.exists(int'(u_dut.sb_release_sb))) double_releases++;
        release_queued[int'(u_dut.sb_release_sb)] = 1;
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid[c] && fop_req_ready[c] && !fop_mid_q[c]) begin
          fop_hdr_t h;
          h = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
          if (h.opcode == FopErase) release_queued.delete(int'(h.block));
        end
      end
    end
  end
`endif

  // Back-to-back checkpoints with a trickle of host writes and slow erases, so that a released superblock waits in
  // the erase queue behind the erase of the one released before it while the next checkpoint dumps the table. Erases
  // slow down only after format, which would otherwise take most of the run.
  task automatic test_ckpt_release_queued();
    int unsigned count0;
    int unsigned count;
    int unsigned generation;
    bit busy;
    longint unsigned last_c;
    longint unsigned start;
    bring_up();
    read_ckpt(count0, busy, last_c, generation);
    u_flash.t_erase = 20000;
    release_watch = 1;
    reg_write(RegCkptInterval, 32'd1);
    reg_write(RegCkptCtrl, 32'h2);
    start = cycle;
    do begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      wait_cycles(500);
      read_ckpt(count, busy, last_c, generation);
      if (cycle - start > 64'(watchdog_cycles) * 20) begin
        tb_error($sformatf("ckpt_release_queued: %0d checkpoints in %0d cycles", count - count0, cycle - start));
        finish_test();
      end
    end while (count - count0 < 16);
    reg_write(RegCkptCtrl, 32'h0);
    wait_idle("release traffic");
    wait_ckpt_idle("release traffic");
    release_watch = 0;
    read_ckpt(count, busy, last_c, generation);
    $display("ckpt_release_queued: %0d checkpoints, %0d releases, %0d dumps of a superblock whose release was queued (%0d read closed), %0d released twice",
             count - count0, releases_seen, dumps_of_queued, queued_read_closed, double_releases);
`ifdef HSW_TB_NO_PROBES
    tb_error("ckpt_release_queued: built with HSW_TB_NO_PROBES, so the release and dump ports cannot be seen");
`endif
    if (dumps_of_queued == 0) tb_error("ckpt_release_queued: no dump met a queued release, so the case was not produced");
    if (queued_read_closed != 0 || double_releases != 0)
      tb_error("ckpt_release_queued: a superblock queued for release was dumped as closed or released twice");
  endtask

  // Anchor programs fail at the dies' drawn rate while periodic checkpoints run. Every anchor plane that failed in a
  // round must be marked in its superblock's bad-block row before the cut (a rebuild loads older rows), and each cut
  // after a flush must rebuild the exact map.
  task automatic test_anchor_fail_cut();
    int unsigned marked;
    int unsigned anchor_fails;
    int unsigned total_fails = 0;
    int unsigned first;
    bring_up();
    for (int round = 0; round < int'(power_cuts); round++) begin
      first = prog_fail_log.size();
      random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 3, 5, 16);
      wait_idle($sformatf("anchor failures, round %0d", round));
      flush_and_wait();
      wait_ckpt_idle($sformatf("anchor failures, round %0d", round));
      anchor_fails = 0;
      marked = 0;
      for (int k = int'(first); k < prog_fail_log.size(); k++) begin
        logic [29:0] f;
        int unsigned block;
        int unsigned die;
        int unsigned plane;
        logic [AxiDataWidth-1:0] row;
        f = 30'(prog_fail_log[k]);
        block = f[21:10];
        die = f[27:22];
        plane = f[29:28];
        if (block >= 2) continue;
        anchor_fails++;
        row = dram_peek(BbtBase + 64'(block) * 32);
        if (row[die*4+plane]) marked++;
      end
      total_fails += anchor_fails;
      $display("anchor_fail_cut: round %0d, %0d anchor program failures in the round, %0d of them marked in the rows",
               round, anchor_fails, marked);
      if (marked != anchor_fails) tb_error("anchor_fail_cut: a failed anchor plane is not marked in its bad-block row");
      power_cut($sformatf("anchor failures, round %0d", round));
      rebuild_and_check($sformatf("rebuild after anchor failures, round %0d", round));
    end
    if (total_fails == 0) tb_error("anchor_fail_cut: no anchor program failed");
    report_power();
  endtask
