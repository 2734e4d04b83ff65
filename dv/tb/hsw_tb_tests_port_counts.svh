// Counts kept at the host command and copy-done ports, included in hsw_tb_top

  // FORMAT and ENABLE written with host commands open. The front end stops sending and takes completions again, the
  // open commands complete against the old drive, then the models start over and the block must come back ready.
  // The datapath reset must not come while a command is open, since its state is then lost.
  task automatic format_with_commands_open(input string name, output longint unsigned accepted_at_format);
    logic [31:0] st;
    longint unsigned format_cycle;
    longint unsigned units_at_format[4];
    longint unsigned units_now[4];
    int unsigned open_cmds, taken_back = 0;
    u_host.stim_q.delete();
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b1});
    u_host.cpl_hold = 0;
    accepted_at_format = u_host.accepted;
    format_cycle = cycle;
    open_cmds = u_host.outstanding.num();
    units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    $display("%s: FORMAT written at cycle %0d with %0d host commands open", name, format_cycle, open_cmds);

    while (u_host.outstanding.num() != 0 || u_host.copy_q.size() != 0 || u_host.copydone_q.size() != 0) begin
      @(posedge clk_i);
      if (!u_dut.u_format_ctrl.core_rst_no) begin
        tb_error($sformatf("%s: datapath reset %0d cycles after the FORMAT write with %0d host commands open", name,
                           cycle - format_cycle, u_host.outstanding.num()));
        finish_test();
      end
      if (cycle - format_cycle > 4 * longint'(watchdog_cycles)) begin
        reg_read(RegStatus, st);
        tb_error($sformatf("%s: %0d host commands still open %0d cycles after the FORMAT write, STATUS 0x%h", name,
                           u_host.outstanding.num(), cycle - format_cycle, st));
        finish_test();
      end
    end
    $display("%s: the %0d open commands completed %0d cycles after the FORMAT write", name, open_cmds,
             cycle - format_cycle);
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
        tb_error($sformatf("%s: not ready %0d cycles after the FORMAT write, STATUS 0x%h", name,
                           cycle - format_cycle, st));
        finish_test();
      end
    end while (!st[0]);
    $display("%s: ready %0d cycles after the FORMAT write", name, cycle - format_cycle);
    formatted = 1;

    // releases that had not left by the datapath reset never come, so firmware takes those buffers back
    foreach (host_buf[h])
      if (is_write_handle(h) && !(u_host.hcmd_valid_o && u_host.cur.op == HostWrite && u_host.cur.handle == h)) begin
        host_buf.delete(h);
        host_released[h] = 1;
        taken_back++;
      end
    u_host.trims_unjournaled.delete();
    $display("%s: %0d write buffers taken back without a release", name, taken_back);
  endtask

  // ---------------------------------------------------------------------------
  // A copy-done owed across a reset in mid-traffic reaches the block after rst_ni is released. It matches no read
  // waiting for one, so it must change nothing, and a later FORMAT written with commands open must drain exactly
  // those commands and come back ready.
  task automatic test_copy_done_stray_after_reset();
    tag_t owed[$];
    longint unsigned start, released, accepted_at_format;
    int unsigned pairs = 0;
    bring_up();
    for (int unsigned l = 0; l < 400; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    flush_and_wait();
    wait_idle("first writes");

    // a write and a read of the same LBA until four reads answered from the buffer are still being copied
    u_host.copy_delay_max = 3000;
    start = cycle;
    while (owed.size() < 4) begin
      if (u_host.stim_q.size() < 8) begin
        logic [31:0] l = $urandom_range(399);
        u_host.push_write(l);
        u_host.push_read(l);
        pairs++;
      end
      @(posedge clk_i);
      owed.delete();
      foreach (u_host.copy_q[i]) if (u_host.copy_q[i].due > cycle + 10) owed.push_back(u_host.copy_q[i].tag);
      if (cycle - start > 200000) begin
        tb_error("copy_done_stray_after_reset: no four BUFFER_HIT copies were running at once in 200000 cycles");
        finish_test();
      end
    end
    u_host.stim_q.delete();
    $display("copy_done_stray_after_reset: %0d write and read pairs, copy-dones owed for tags %p", pairs, owed);

    // the copy-dones owed from before the reset arrive 1 to 40 cycles after its release
    power_cut("reset with a copy-done owed", 1);
    released = cycle;
    u_host.copy_delay_max = 40;
    wait_cycles($urandom_range(1, 40));
    foreach (owed[i]) u_host.send_owed_copy_done(owed[i]);
    start = cycle;
    while (u_host.owed_copies_sent != owed.size() && cycle - start < 1000) @(posedge clk_i);
    if (u_host.owed_copies_sent != owed.size())
      tb_error($sformatf("copy_done_stray_after_reset: %0d of %0d owed copy-dones taken after the reset",
                         u_host.owed_copies_sent, owed.size()));
    else
      $display("copy_done_stray_after_reset: %0d owed copy-dones taken %0d cycles after the reset", owed.size(),
               cycle - released);

    rebuild_and_check("rebuild after the reset");

    // random commands, then eight slow READs of flushed data, so that some wait for their die when FORMAT is written
    random_traffic(300, geo_lba_count, 50, 40, 4, 3, 3, 32);
    wait_idle("random commands after the rebuild");
    u_flash.t_host_read = 3000;
    for (int i = 0; i < 8; i++) u_host.push_read($urandom_range(399));
    while (u_host.stim_q.size() != 0) @(posedge clk_i);
    if (u_host.outstanding.num() == 0)
      tb_error("copy_done_stray_after_reset: no host command was open at the FORMAT write");
    format_with_commands_open("copy_done_stray_after_reset", accepted_at_format);
    u_flash.t_host_read = 0;

    for (int unsigned l = 0; l < geo_lba_count; l += 2) begin
      u_host.push_write(l);
      feed(64);
    end
    random_traffic(num_cmds, geo_lba_count / 2, 60, 30, 2, 3, 5, 4);
    wait_idle("traffic after the format");
  endtask

  // ---------------------------------------------------------------------------
  // Statistics 0 to 3 count a command at the port handshake (interface.rst, Statistics counters). With completions
  // held the table fills and one more READ waits in the port register. It must be counted when the port takes it,
  // not when it enters the table, so a FORMAT written while it waits restarts the counter after it.
  task automatic fill_table_with_reads(input string what, output longint unsigned taken);
    longint unsigned acc0 = u_host.accepted;
    longint unsigned seen;
    int unsigned quiet = 0;
    u_host.cpl_hold = 1;
    wait_cycles(4);
    for (int i = 0; i < 70; i++) u_host.push_read(geo_lba_count - 1 - $urandom_range(63));
    seen = acc0;
    while (quiet < 2000) begin
      @(posedge clk_i);
      if (u_host.accepted != seen) begin
        seen = u_host.accepted;
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    taken = u_host.accepted - acc0;
    $display("stats_accept_table_full: %s: the port took %0d of 70 READs with completions held", what, taken);
    if (taken <= CmdSlots)
      tb_error($sformatf("stats_accept_table_full: %s: the port took %0d READs, none beyond the %0d table entries",
                         what, taken, CmdSlots));
  endtask

  task automatic test_stats_accept_table_full();
    longint unsigned taken, reads0, start;
    bring_up();
    reads0 = u_host.accepted;

    // table full, then the port closed by ENABLE and the completions let go
    fill_table_with_reads("enabled", taken);
    expect_stat(StatHostReads, taken, "host reads accepted with the table full");
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b0});
    u_host.cpl_hold = 0;
    start = cycle;
    while (u_host.outstanding.num() != 0 && cycle - start < 100000) @(posedge clk_i);
    if (u_host.outstanding.num() != 0)
      tb_error($sformatf("stats_accept_table_full: %0d READs still open with ENABLE clear", u_host.outstanding.num()));
    expect_stat(StatHostReads, taken, "host reads after the port closed");
    u_host.stim_q.delete();

    // table full again, then a FORMAT written while the last READ waits at the port
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    fill_table_with_reads("before the FORMAT", taken);
    expect_stat(StatHostReads, u_host.accepted - reads0, "host reads before the FORMAT");
    format_with_commands_open("stats_accept_table_full", reads0);
    wait_cycles(8);
    expect_stat(StatHostReads, u_host.accepted - reads0, "host reads after a FORMAT written while a READ waited");
    expect_stat(StatHostWrites, 0, "host writes after the FORMAT");

    // counted on from the FORMAT
    for (int i = 0; i < 200; i++) u_host.push_read($urandom_range(geo_lba_count - 1));
    wait_idle("reads after the FORMAT");
    expect_stat(StatHostReads, u_host.accepted - reads0, "host reads after the FORMAT");
  endtask

  task automatic run_port_counts_test(input string name);
    case (name)
      "copy_done_stray_after_reset": test_copy_done_stray_after_reset();
      "stats_accept_table_full": test_stats_accept_table_full();
      default: tb_error($sformatf("unknown port-count test %s", name));
    endcase
  endtask
