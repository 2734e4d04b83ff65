  // ---------------------------------------------------------------------------
  // Flush storms at the host floor with firmware checkpoint requests

  longint unsigned fs_flushes_accepted = 0;
  int unsigned fs_flush_groups = 0;
  int unsigned fs_requests = 0;
  longint unsigned fs_polls = 0;
  longint unsigned fs_floor_polls = 0;
  int unsigned fs_free_min = '1;
  bit fs_storm = 0;
  bit fs_stop = 0;
  bit fs_running = 0;
  bit fs_stalled = 0;
  string fs_phase = "fill";

  function automatic int unsigned fs_flushes_open();
    longint unsigned done = u_host.done_count[HostFlush];
    return (fs_flushes_accepted > done) ? int'(fs_flushes_accepted - done) : 0;
  endfunction

  task automatic fs_count_flushes();
    while (!fs_stop) begin
      @(posedge clk_i);
      if (hcmd_valid && hcmd_ready && hcmd.opcode == HostFlush) fs_flushes_accepted++;
    end
  endtask

  // Firmware's view every 64 cycles. At the host floor (FREE_COUNT at WM_RESERVE + 2 or below) the host queues two
  // one-LBA trims of unmapped LBAs and a flush, at most one group per flush_gap cycles and only while fewer than
  // flush_depth flushes are open, and firmware requests a checkpoint every request_gap cycles while GC is active as
  // well. The APB polls keep the port watchdog fed, so host completions are checked here.
  task automatic fs_poll(input int unsigned trim_span, input int unsigned flush_gap, input int unsigned flush_depth,
                         input int unsigned request_gap, input longint unsigned progress_limit);
    logic [31:0] status, free_reg, ckpt_status;
    longint unsigned done_seen = u_host.done_count.sum();
    longint unsigned done_at = cycle;
    longint unsigned last_flush_at = 0;
    longint unsigned last_request_at = 0;
    bit floor;
    fs_running = 1;
    while (!fs_stop && !fs_stalled && !hung) begin
      wait_cycles(64);
      reg_read(RegStatus, status);
      reg_read(RegFreeCount, free_reg);
      fs_polls++;
      if (free_reg[12:0] < fs_free_min) fs_free_min = free_reg[12:0];
      floor = free_reg[12:0] <= wm_reserve + 2;
      if (floor) fs_floor_polls++;

      if (fs_storm && floor && fs_flushes_open() < flush_depth && cycle - last_flush_at >= flush_gap) begin
        for (int k = 0; k < 2; k++) u_host.push_trim($urandom_range(trim_span - 1), 1);
        u_host.push_flush();
        fs_flush_groups++;
        last_flush_at = cycle;
      end
      if (fs_storm && floor && status[2] && cycle - last_request_at >= request_gap) begin
        reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b1});
        fs_requests++;
        last_request_at = cycle;
      end

      if (u_host.busy_count() == 0 || u_host.done_count.sum() != done_seen) begin
        done_seen = u_host.done_count.sum();
        done_at = cycle;
      end else if (cycle - done_at > progress_limit) begin
        reg_read(RegCkptStatus, ckpt_status);
        tb_error($sformatf("flushstorm: no host command completed for %0d cycles with %0d open and %0d queued (STATUS 0x%h, free %0d, lowest %0d since format, CKPT_STATUS.BUSY %0d, %0d closed system-stream superblocks, %s phase)",
                           cycle - done_at, u_host.outstanding.num(), u_host.stim_q.size(), status, free_reg[12:0],
                           free_reg[28:16], ckpt_status[0], sysmon_closed, fs_phase));
        $display("flushstorm: closed system-stream superblocks at the stop:%s", sysmon_list());
        $display("flushstorm: %0d flushes open, %0d checkpoints completed, last host completion at cycle %0d",
                 fs_flushes_open(), ckpt_status[31:16], done_at);
        wm_show("flushstorm: at the stop");
        fs_stalled = 1;
      end
    end
    fs_running = 0;
  endtask

  task automatic fs_feed(input int unsigned depth);
    while (u_host.stim_q.size() > depth && !fs_stalled && !hung) @(posedge clk_i);
  endtask

  task automatic fs_wait_idle(input string what);
    longint unsigned start = cycle;
    while (u_host.busy_count() != 0 && !fs_stalled && !hung) @(posedge clk_i);
    $display("%s: %s after %0d cycles", what, fs_stalled ? "stopped" : "idle", cycle - start);
  endtask

  // ---------------------------------------------------------------------------
  // A drive at its LBA_COUNT by the capacity rule, written once, its first tenth trimmed, then overwritten at random
  // at full rate with flush groups and checkpoint requests at the host floor. Every flush pads a system die-page, so
  // the journal closes system superblocks quickly while checkpoints run. Commands must keep completing and the closed
  // system superblocks must stay within the capacity rule (+sys_bound_check).
  task automatic test_flushstorm();
    int unsigned trim_span;
    int unsigned flush_gap = 300;
    int unsigned flush_depth = 2;
    int unsigned request_gap = 2000;
    longint unsigned progress_limit = 150000;
    logic [31:0] free_reg, ckpt_status;

    void'($value$plusargs("fs_flush_gap=%d", flush_gap));
    void'($value$plusargs("fs_flush_depth=%d", flush_depth));
    void'($value$plusargs("fs_request_gap=%d", request_gap));
    void'($value$plusargs("progress_limit=%d", progress_limit));
    if (!sysmon_on) tb_error("flushstorm: run without +sys_bound_check, so the system superblocks are not counted");
    hr_name = "flushstorm";
    hr_bring_up();
    trim_span = geo_lba_count / 10;
    fork
      fs_count_flushes();
      fs_poll(trim_span, flush_gap, flush_depth, request_gap, progress_limit);
    join_none

    // fill, then unmap the first tenth
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      fs_feed(64);
    end
    u_host.push_trim(0, trim_span);
    fs_wait_idle("flushstorm fill");
    wm_show("flushstorm fill");

    fs_phase = "storm";
    fs_storm = 1;
    for (int i = 0; i < int'(num_cmds) && !fs_stalled && !hung; i++) begin
      u_host.push_write(trim_span + $urandom_range(geo_lba_count - trim_span - 1));
      fs_feed(32);
    end
    fs_storm = 0;
    fs_phase = "drain";
    u_host.push_flush();
    fs_wait_idle("flushstorm storm");
    fs_stop = 1;
    while (fs_running) @(posedge clk_i);
    wm_show("flushstorm end");

    reg_read(RegCkptStatus, ckpt_status);
    $display("flushstorm: %0d writes, %0d flush groups, %0d checkpoint requests, %0d checkpoints completed, %0d of %0d polls at the host floor, lowest polled free count %0d, JOURNAL_UNITS %0d",
             num_cmds, fs_flush_groups, fs_requests, ckpt_status[31:16], fs_floor_polls, fs_polls, fs_free_min,
             journal_units);

    // no failure is injected, so the reserve stays whole and no exception comes
    drain_exceptions(fail_seen, fail_overflow);
    exc_handler_on = 0;
    foreach (fail_seen[k]) tb_error($sformatf("flushstorm: exception 0x%h with no failure injected", fail_seen[k]));
    reg_read(RegFreeCount, free_reg);
    if (free_reg[28:16] < wm_reserve)
      tb_error($sformatf("flushstorm: FREE_COUNT fell to %0d, below WM_RESERVE %0d, with no failure injected",
                         free_reg[28:16], wm_reserve));

    if (fs_stalled || hung) begin
      $display("flushstorm: read-back not run, the drive stopped");
    end else begin
      final_checks();
      if (fs_flush_groups == 0 || fs_requests == 0)
        tb_error($sformatf("flushstorm: conditions unmet, %0d flush groups and %0d checkpoint requests at the host floor",
                           fs_flush_groups, fs_requests));
    end
    skip_final = 1;
  endtask
