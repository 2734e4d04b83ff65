  // ---------------------------------------------------------------------------
  // Reserve soak under urgent GC pressure

  // Small drives with the reset watermark policy and CKPT_SB from its rule are filled and then driven into urgent
  // mode again and again: bursts of random overwrites at full rate with FUA writes, flushes and reads, a large trim
  // once urgent mode is seen, checkpoint requests, and idle gaps of random length in which GC and the system stream
  // work alone. A poller reads STATUS, FREE_COUNT and the exception queue throughout.
  //
  // With no failure injected the free count must never fall below WM_RESERVE, neither polled nor as its lowest
  // value since format, and no exception may be queued. With +prog_fail_rate the reserve may be used, and we check
  // only that every exception 5 comes after an injected failure. Every run ends with the read-back of every LBA
  // against the reference model.

  bit soak_poll_stop = 0;
  bit soak_poll_running = 0;
  bit soak_urgent = 0;
  string soak_phase = "fill";
  longint unsigned soak_polls = 0;
  int unsigned soak_urgent_entries = 0;
  longint unsigned soak_urgent_cycles = 0;
  int unsigned soak_free_min = '1;
  longint unsigned soak_free_min_at = 0;
  string soak_free_min_phase = "";
  int unsigned soak_phase_min[string];
  int unsigned soak_below_polls = 0;
  int unsigned soak_lowest = '1;
  logic [31:0] soak_exc[$];
  longint unsigned soak_exc_at[$];
  int unsigned soak_exc_fails[$];
  bit soak_exc_overflow = 0;
  int unsigned soak_exc_dropped = 0;
  longint unsigned soak_progress_limit = 100000;
  bit soak_injected = 0;
  bit soak_below_reported = 0;
  bit soak_order_reported = 0;
  bit soak_code_reported[int unsigned];

  function automatic int unsigned soak_failures();
    return prog_fail_log.size() + erase_fail_log.size();
  endfunction

  // Pop one exception if the queue holds any. The failure count is taken before the status read, so an entry is
  // only ever credited to failures that the dies reported ahead of it.
  task automatic soak_pop_exception(output bit popped);
    logic [31:0] st, data;
    int unsigned fails = soak_failures();
    popped = 0;
    reg_read(RegExcStatus, st);
    if (st[31]) soak_exc_overflow = 1;
    soak_exc_dropped += st[23:16];
    if (st[7:0] == 0) return;
    reg_read(RegExcData, data);
    reg_write(RegExcPop, 32'h1);
    soak_exc.push_back(data);
    soak_exc_at.push_back(cycle);
    soak_exc_fails.push_back(fails);
    popped = 1;
    if (!soak_injected && !soak_code_reported.exists(data[31:28])) begin
      tb_error($sformatf("reserve_soak: exception 0x%h (code %0d) queued with no failure injected, free count %0d lowest %0d since format",
                         data, data[31:28], soak_free_min, soak_lowest));
      soak_code_reported[data[31:28]] = 1;
    end
    if (data[31:28] == ExcReserveUsed && soak_injected && fails == 0)
      tb_error("reserve_soak: exception 5 (reserve used) came before any injected failure");
  endtask

  task automatic soak_poll();
    logic [31:0] st, fc;
    bit popped;
    longint unsigned last = cycle;
    longint unsigned done_seen = u_host.done_count.sum();
    longint unsigned done_at = cycle;
    soak_poll_running = 1;
    while (!soak_poll_stop && !hung) begin
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      soak_polls++;

      // urgent periods
      if (st[3] && !soak_urgent) soak_urgent_entries++;
      if (soak_urgent) soak_urgent_cycles += cycle - last;
      soak_urgent = st[3];
      last = cycle;

      // free count
      if (fc[12:0] < soak_free_min) begin
        soak_free_min = fc[12:0];
        soak_free_min_at = cycle;
        soak_free_min_phase = soak_phase;
      end
      if (!soak_phase_min.exists(soak_phase) || fc[12:0] < soak_phase_min[soak_phase])
        soak_phase_min[soak_phase] = fc[12:0];
      soak_lowest = fc[28:16];
      if (fc[28:16] > fc[12:0] && !soak_order_reported) begin
        tb_error($sformatf("reserve_soak: FREE_COUNT reads %0d free superblocks with a lowest value since format of %0d",
                           fc[12:0], fc[28:16]));
        soak_order_reported = 1;
      end
      if (fc[12:0] < wm_reserve) soak_below_polls++;
      if (!soak_injected && !soak_below_reported && (fc[12:0] < wm_reserve || fc[28:16] < wm_reserve)) begin
        tb_error($sformatf("reserve_soak: free count fell below WM_RESERVE %0d with no failure injected: polled %0d, lowest %0d since format, in the %s phase with urgent mode %0b",
                           wm_reserve, fc[12:0], fc[28:16], soak_phase, st[3]));
        soak_below_reported = 1;
      end

      soak_pop_exception(popped);

      // Host commands queued or open must keep completing. The port watchdog cannot see a stall here, because the
      // polling itself keeps the APB port busy.
      if (u_host.busy_count() == 0 || u_host.done_count.sum() != done_seen) begin
        done_seen = u_host.done_count.sum();
        done_at = cycle;
      end else if (cycle - done_at > soak_progress_limit) begin
        tb_error($sformatf("reserve_soak: no host command completed for %0d cycles with %0d open and %0d queued (STATUS 0x%h, free %0d, lowest %0d since format, %0d write credits held, %s phase, %0d plane failures injected)",
                           cycle - done_at, u_host.outstanding.num(), u_host.stim_q.size(), st, fc[12:0],
                           fc[28:16], u_host.credits, soak_phase, soak_failures()));
        foreach (soak_exc[k]) $display("reserve_soak: exception 0x%h popped at cycle %0d", soak_exc[k], soak_exc_at[k]);
        hung = 1;
      end
    end
    soak_poll_running = 0;
  endtask

  task automatic soak_ckpt_request(ref int unsigned requests);
    reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b1});
    requests++;
  endtask

  task automatic soak_wait_commands();
    while (u_host.busy_count() != 0) @(posedge clk_i);
  endtask

  task automatic test_reserve_soak();
    int unsigned rounds = 8;
    int unsigned gap_max = 40000;
    int unsigned unit_total, superblock_units;
    int unsigned bursts_urgent = 0;
    int unsigned trims = 0;
    int unsigned trimmed_lbas = 0;
    int unsigned requests = 0;
    int unsigned fua_writes = 0;
    int unsigned flushes = 0;
    longint unsigned gap_cycles = 0;
    longint unsigned started;
    int unsigned codes[int unsigned];
    string code_list = "";
    string phase_list = "";
    logic [31:0] fc, ck;
    bit popped;

    void'($value$plusargs("soak_rounds=%d", rounds));
    void'($value$plusargs("soak_gap=%d", gap_max));
    void'($value$plusargs("progress_limit=%d", soak_progress_limit));

    // WM_SPAN, WM_GAIN and the shifts of WM_METER at their reset values, CKPT_SB by its rule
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
    soak_injected = u_flash.prog_fail_rate != 0 || u_flash.erase_fail_rate != 0;
    $display("reserve_soak: S %0d, CKPT_SB %0d, LBA_COUNT %0d, WM_RESERVE %0d, CKPT_INTERVAL %0d, %0d rounds, gaps up to %0d cycles, failures %s",
             superblock_units, wm_ckpt_sb, geo_lba_count, wm_reserve, ckpt_interval, rounds, gap_max,
             soak_injected ? "injected" : "none");

    // a trim must be able to pass the writes that wait for credit in urgent mode
    u_host.write_bypass = 1;
    started = cycle;
    fork
      soak_poll();
    join_none

    // every LBA once
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    soak_wait_commands();
    wm_show("reserve_soak fill");

    for (int round = 0; round < int'(rounds); round++) begin
      int unsigned burst = geo_lba_count / 8 + $urandom_range(geo_lba_count / 4);
      int unsigned gap = $urandom_range(gap_max);
      bit trimmed = 0;
      bit urgent_seen = 0;

      // overwrites at full rate
      soak_phase = "burst";
      if ($urandom_range(2) == 0) soak_ckpt_request(requests);
      for (int i = 0; i < int'(burst); i++) begin
        int unsigned x = $urandom_range(99);
        logic [31:0] lba = $urandom_range(geo_lba_count - 1);
        if (x < 4) begin
          u_host.push_write(lba, 1);
          fua_writes++;
        end else if (x < 5) begin
          u_host.push_flush();
          flushes++;
        end else if (x < 15) begin
          u_host.push_read(lba);
        end else begin
          u_host.push_write(lba);
        end
        if (soak_urgent) urgent_seen = 1;

        // one large trim per burst, at the first sign of urgent mode or not at all. The first burst that sees urgent
        // mode always trims, so a run with few urgent bursts still sends one, and the coin is drawn as before.
        if (soak_urgent && !trimmed && ($urandom_range(1) == 0 || trims == 0)) begin
          int unsigned count = geo_lba_count / 8 + $urandom_range(geo_lba_count * 3 / 8);
          int unsigned first = $urandom_range(geo_lba_count - count);
          u_host.push_trim(first, count);
          trims++;
          trimmed_lbas += count;
          $display("[%0d] reserve_soak: round %0d, trim of %0d LBAs from 0x%h in urgent mode", cycle, round, count,
                   first);
        end
        if (soak_urgent) trimmed = 1;
        if ($urandom_range(geo_lba_count) == 0) soak_ckpt_request(requests);
        feed(32);
      end
      if (urgent_seen) bursts_urgent++;

      // GC and the system stream alone
      soak_wait_commands();
      soak_phase = "gap";
      if ($urandom_range(2) == 0) soak_ckpt_request(requests);
      wait_cycles(gap);
      gap_cycles += gap;
    end

    // last flush, then one more gap before the free count is read for the last time
    soak_phase = "end";
    u_host.push_flush();
    soak_wait_commands();
    wait_cycles(gap_max);
    soak_poll_stop = 1;
    while (soak_poll_running) @(posedge clk_i);
    do soak_pop_exception(popped); while (popped);
    u_host.write_bypass = 0;

    reg_read(RegFreeCount, fc);
    reg_read(RegCkptStatus, ck);
    wm_show("reserve_soak end");
    foreach (soak_phase_min[p]) phase_list = {phase_list, $sformatf(" %s %0d", p, soak_phase_min[p])};
    foreach (soak_exc[k]) codes[soak_exc[k][31:28]] = codes.exists(soak_exc[k][31:28]) ? codes[soak_exc[k][31:28]] + 1 : 1;
    foreach (codes[c]) code_list = {code_list, $sformatf(" code %0d x%0d", c, codes[c])};
    $display("reserve_soak: %0d cycles, %0d rounds (%0d with urgent mode seen in the burst), %0d urgent entries over about %0d cycles, %0d gap cycles",
             cycle - started, rounds, bursts_urgent, soak_urgent_entries, soak_urgent_cycles, gap_cycles);
    $display("reserve_soak: %0d large trims of %0d LBAs in urgent mode, %0d FUA writes, %0d flushes, %0d checkpoint requests, %0d checkpoints completed",
             trims, trimmed_lbas, fua_writes, flushes, requests, ck[31:16]);
    $display("reserve_soak: free count polled %0d times, lowest %0d at cycle %0d (%s), lowest by phase:%s; lowest since format %0d, reserve %0d",
             soak_polls, soak_free_min, soak_free_min_at, soak_free_min_phase, phase_list, fc[28:16], wm_reserve);
    $display("reserve_soak: %0d plane program failures and %0d plane erase failures injected, %0d exceptions popped:%s%s",
             prog_fail_log.size(), erase_fail_log.size(), soak_exc.size(), code_list,
             soak_exc_overflow ? $sformatf(", queue overflowed with %0d dropped", soak_exc_dropped) : "");
    foreach (soak_exc[k])
      if (soak_exc[k][31:28] == ExcReserveUsed)
        $display("reserve_soak: exception 5 (reserve used, free count %0d) popped at cycle %0d after %0d failures",
                 soak_exc[k][27:0], soak_exc_at[k], soak_exc_fails[k]);

    // data against the reference model, counters and statistics
    final_checks();
    skip_final = 1;

    // test conditions
    if (soak_urgent_entries == 0) tb_error("reserve_soak: conditions unmet, the block never entered urgent mode");
    else if (trims == 0) tb_error("reserve_soak: conditions unmet, no large trim was sent in urgent mode");
    if (soak_injected && soak_failures() == 0) tb_error("reserve_soak: conditions unmet, no failure was injected");

    // a fall below the reserve raises exception 5 with the free count it fell to
    if (fc[28:16] < wm_reserve && !codes.exists(ExcReserveUsed) && !soak_exc_overflow)
      tb_error($sformatf("reserve_soak: free count fell to %0d since format, below WM_RESERVE %0d, and no exception 5 was raised",
                         fc[28:16], wm_reserve));
    foreach (soak_exc[k])
      if (soak_exc[k][31:28] == ExcReserveUsed && soak_exc[k][27:0] >= wm_reserve)
        tb_error($sformatf("reserve_soak: exception 5 names free count %0d, not below WM_RESERVE %0d", soak_exc[k][27:0],
                           wm_reserve));
  endtask
