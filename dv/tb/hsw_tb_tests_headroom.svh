  // ---------------------------------------------------------------------------
  // Headroom above the reserve: full forced victims, retirement records at the host floor, the reserve's limit

  bit hr_on = 0;
  int unsigned hr_free_min = '1;
  longint unsigned hr_cycles = 0;
  longint unsigned hr_gc_floor_cycles = 0;
  longint unsigned hr_host_floor_cycles = 0;
  longint unsigned hr_below_cycles = 0;
  longint unsigned hr_floor_full_cycles = 0;
  int unsigned hr_free_prev = '1;
  int unsigned hr_falls[$];
  longint unsigned hr_fall_at[$];
  longint unsigned hr_progress_limit = 200000;
  string hr_phase = "fill";
  string hr_name = "headroom";

  // Victim picks: superblock, valid count, data units at its open, bad planes, free count, current LBAs
  typedef struct {
    int unsigned     sb;
    int unsigned     count;
    int unsigned     units;
    int unsigned     bad;
    int unsigned     free_at_pick;
    int unsigned     lbas;
    longint unsigned at;
  } hr_pick_t;

  hr_pick_t hr_picks[$];
  int unsigned hr_lba_victim[int unsigned];
  bit hr_victim_dest[int unsigned][int unsigned];
  longint unsigned hr_first_prog[int unsigned];
  longint unsigned hr_dest_units = 0;

  // Flash-port parse: programs of GC and cold data, journal units, erases
  bit hr_in_packet[NumChannels];
  fop_hdr_t hr_hdr[NumChannels];
  longint unsigned hr_trims_accepted = 0;
  longint unsigned hr_trim_records = 0;
  longint unsigned hr_retire_sent_at[int unsigned];
  int unsigned hr_retire_page[int unsigned];
  longint unsigned hr_journal_programs = 0;
  longint unsigned hr_last_op_at[string];

  // Program failures as the dies reported them, with the state at that cycle
  int unsigned hr_fail_seen = 0;
  longint unsigned hr_fail_at[$];
  int unsigned hr_fail_free[$];
  longint unsigned hr_fail_pending[$];
  int unsigned hr_fail_key[$];
  int unsigned hr_journal_units = 16;

  function automatic int unsigned hr_data_units(int unsigned block);
    int unsigned n = 0;
    for (int pg = 0; pg < int'(geo_pages); pg++)
      for (int d = 0; d < NumDies; d++)
        if (u_flash.die_in_use(d) && u_flash.is_data_diepage(block, d, pg)) n += u_flash.diepage_units(block, d);
    return n;
  endfunction

  function automatic int unsigned hr_bad_planes(int unsigned block);
    int unsigned n = 0;
    for (int d = 0; d < NumDies; d++)
      if (u_flash.die_in_use(d))
        for (int p = 0; p < NumPlanes; p++) if (!u_flash.good_plane(block, d, p)) n++;
    return n;
  endfunction

  function automatic longint unsigned hr_journal_pending();
    return (hr_trims_accepted > hr_trim_records) ? hr_trims_accepted - hr_trim_records : 0;
  endfunction

  // Records of the ring's places and the 16-entry FIFO above which a trim can no longer start
  function automatic longint unsigned hr_journal_full_level();
    return 128 * ((hr_journal_units < 32) ? hr_journal_units : 32) + 12;
  endfunction

  function automatic void hr_note_pick();
    hr_pick_t p;
    logic [31:0] lbas[$];
    p.sb = int'(u_dut.pick.sb);
    p.count = int'(u_dut.pick.count);
    p.units = hr_data_units(p.sb);
    p.bad = hr_bad_planes(p.sb);
    p.free_at_pick = int'(u_dut.free_count);
    p.at = cycle;
    u_flash.current_lbas(p.sb, lbas);
    p.lbas = lbas.size();
    foreach (lbas[i]) hr_lba_victim[lbas[i]] = hr_picks.size();
    hr_picks.push_back(p);
  endfunction

  function automatic void hr_journal_unit(longint unsigned addr);
    hr_journal_programs++;
    for (int w = 0; w < int'(UnitBeats); w++) begin
      jrnl_rec_t rec = jrnl_rec_t'(u_dram.peek(addr + 64'(w) * 32));
      if (rec.rtype == JrnlTrim) hr_trim_records++;
      if (rec.rtype == JrnlRetire) begin
        int unsigned key = block_key(rec.a, rec.b[31:2], rec.b[1:0]);
        if (!hr_retire_sent_at.exists(key)) begin
          hr_retire_sent_at[key] = cycle;
          hr_retire_page[key] = rec.c;
        end
      end
    end
  endfunction

  function automatic void hr_unit_beat(int unsigned c, fop_unit_t u);
    fop_hdr_t h = hr_hdr[c];
    if (h.opcode != FopProgram) return;
    case (u.spare.stype)
      SpareData: hr_last_op_at[(u.spare.stream == StreamHost) ? "host program" : "GC or cold program"] = cycle;
      SparePad: hr_last_op_at["pad program"] = cycle;
      SpareJournal: hr_last_op_at["journal program"] = cycle;
      SpareCheckpoint: hr_last_op_at["checkpoint program"] = cycle;
      default: ;
    endcase
    if (u.spare.stype == SpareJournal && u.data_ref.kind == DataRefDram) hr_journal_unit(u.data_ref.addr);
    if (u.spare.stype == SpareData && u.spare.stream inside {StreamGc, StreamCold} &&
        hr_lba_victim.exists(u.spare.lba)) begin
      hr_victim_dest[hr_lba_victim[u.spare.lba]][h.block] = 1;
      hr_lba_victim.delete(u.spare.lba);
      hr_dest_units++;
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) hr_in_packet[c] = 0;
    end else if (hr_on) begin
      int unsigned free;
      logic [29:0] failed;
      free = int'(u_dut.free_count);

      // pool
      hr_cycles++;
      if (free < hr_free_min) hr_free_min = free;
      if (free <= wm_reserve + 1) hr_gc_floor_cycles++;
      if (free <= wm_reserve + 2) hr_host_floor_cycles++;
      if (free < wm_reserve) hr_below_cycles++;
      if (free <= wm_reserve + 2 && hr_journal_pending() >= hr_journal_full_level()) hr_floor_full_cycles++;
      if (free < wm_reserve && hr_free_prev >= wm_reserve) begin
        hr_falls.push_back(free);
        hr_fall_at.push_back(cycle);
      end
      hr_free_prev = free;

      if (u_dut.pick_valid) hr_note_pick();
      if (hcmd_valid && hcmd_ready && hcmd.opcode == HostTrim) hr_trims_accepted++;

      // failures the dies have reported since the last look
      while (hr_fail_seen < prog_fail_log.size()) begin
        failed = prog_fail_log[hr_fail_seen];
        hr_fail_at.push_back(cycle);
        hr_fail_free.push_back(free);
        hr_fail_pending.push_back(hr_journal_pending());
        hr_fail_key.push_back(block_key(failed[21:10], failed[27:22], failed[29:28]));
        hr_fail_seen++;
      end

      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid[c] && fop_req_ready[c]) begin
          if (!hr_in_packet[c]) begin
            hr_hdr[c] = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
            if (hr_hdr[c].opcode == FopErase) begin
              hr_first_prog.delete(hr_hdr[c].block);
              hr_last_op_at["erase"] = cycle;
            end
            if (hr_hdr[c].opcode == FopRead) hr_last_op_at["read"] = cycle;
            if (hr_hdr[c].opcode == FopProgram && !hr_first_prog.exists(hr_hdr[c].block))
              hr_first_prog[hr_hdr[c].block] = cycle;
            hr_in_packet[c] = !fop_req[c].last;
          end else begin
            hr_unit_beat(c, fop_unit_t'(fop_req[c].data));
            if (fop_req[c].last) hr_in_packet[c] = 0;
          end
        end
      end
    end
  end

  // Policy registers at their reset values with CKPT_SB from its rule, as the reserve soak sets them
  task automatic hr_bring_up();
    int unsigned unit_total, superblock_units;
    fail_mark_now();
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
    fail_seen.delete();
    fail_overflow = 0;
    exc_peak = 0;
    exc_dropped = 0;
    exc_handler_on = 1;
    hr_journal_units = journal_units;
    $display("%s: S %0d, CKPT_SB %0d, LBA_COUNT %0d, WM_RESERVE %0d, CKPT_INTERVAL %0d, JOURNAL_UNITS %0d, %0d bad planes",
             hr_name, superblock_units, wm_ckpt_sb, geo_lba_count, wm_reserve, ckpt_interval, journal_units, bad_block.num());
  endtask

  // Host commands must keep completing. The port watchdog cannot see a stall while the test polls over APB.
  bit hr_poll_stop = 0;
  bit hr_poll_running = 0;
  bit hr_stalled = 0;
  bit hr_stall_is_error = 1;
  longint unsigned hr_polls = 0;
  int unsigned hr_poll_free_min = '1;

  task automatic hr_poll();
    logic [31:0] st, fc;
    longint unsigned done_seen = u_host.done_count.sum();
    longint unsigned done_at = cycle;
    hr_poll_running = 1;
    while (!hr_poll_stop && !hung && !hr_stalled) begin
      wait_cycles(64);
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      hr_polls++;
      if (fc[12:0] < hr_poll_free_min) hr_poll_free_min = fc[12:0];
      if (fc[28:16] > fc[12:0])
        tb_error($sformatf("%s: FREE_COUNT reads %0d free with a lowest value since format of %0d", hr_name,
                           fc[12:0], fc[28:16]));
      if (u_host.busy_count() == 0 || u_host.done_count.sum() != done_seen) begin
        done_seen = u_host.done_count.sum();
        done_at = cycle;
      end else if (cycle - done_at > hr_progress_limit) begin
        string msg = $sformatf("no host command completed for %0d cycles with %0d open and %0d queued (STATUS 0x%h, free %0d, lowest %0d since format, %0d write credits held, %s phase, %0d plane program failures, %0d trims accepted and %0d trim records sent to the dies)",
                               cycle - done_at, u_host.outstanding.num(), u_host.stim_q.size(), st, fc[12:0],
                               fc[28:16], u_host.credits, hr_phase, prog_fail_log.size(), hr_trims_accepted,
                               hr_trim_records);
        if (hr_stall_is_error) tb_error({hr_name, ": ", msg});
        else $display("[%0d] %s: %s", cycle, hr_name, msg);
        foreach (hr_last_op_at[k])
          $display("%s: last %s sent to the dies %0d cycles before", hr_name, k, cycle - hr_last_op_at[k]);
        wm_show({hr_name, ": at the stall"});
        hr_stalled = 1;
      end
    end
    hr_poll_running = 0;
  endtask

  task automatic hr_feed(input int unsigned depth);
    while (u_host.stim_q.size() > depth && !hr_stalled && !hung) @(posedge clk_i);
  endtask

  task automatic hr_wait_idle(input string what);
    longint unsigned start = cycle;
    while (u_host.busy_count() != 0 && !hr_stalled && !hung) @(posedge clk_i);
    $display("%s: %s after %0d cycles", what, hr_stalled ? "stalled" : "idle", cycle - start);
  endtask

  task automatic hr_stop_poll();
    hr_poll_stop = 1;
    while (hr_poll_running) @(posedge clk_i);
  endtask

  function automatic void hr_pool_report(string name);
    string falls = "";
    foreach (hr_falls[i]) if (i < 8) falls = {falls, $sformatf(" %0d@%0d", hr_falls[i], hr_fall_at[i])};
    $display("%s: free count sampled over %0d cycles, lowest %0d (polled lowest %0d), at or below the GC floor (WM_RESERVE + 1 = %0d) %0d cycles, at or below the host floor (%0d) %0d cycles, below WM_RESERVE %0d cycles in %0d falls%s",
             name, hr_cycles, hr_free_min, hr_poll_free_min, wm_reserve + 1, hr_gc_floor_cycles, wm_reserve + 2,
             hr_host_floor_cycles, hr_below_cycles, hr_falls.size(), falls);
  endfunction

  // Bad planes of our own: a share of the data superblocks lose one plane, some of them two, never on the anchors
  function automatic void hr_choose_bad_planes(input int unsigned pct, input int unsigned two_pct);
    int unsigned dies[$];
    bad_block.delete();
    for (int d = 0; d < NumDies; d++) if (d[2:0] < geo_channels && d[5:3] < geo_dies_per_channel) dies.push_back(d);
    for (int unsigned b = 2; b < geo_blocks; b++) begin
      int unsigned die;
      int unsigned plane;
      if ($urandom_range(99) >= pct) continue;
      die = dies[$urandom_range(dies.size() - 1)];
      plane = $urandom_range(NumPlanes - 1);
      bad_block[block_key(b, die, plane)] = 1;
      if ($urandom_range(99) < two_pct) bad_block[block_key(b, die, (plane + 1) % NumPlanes)] = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // A full drive with factory-bad planes in many superblocks, a hot half overwritten at full rate and the cold half
  // read so that refresh forces its full superblocks out, with wear leveling forcing the oldest ones too. No failure
  // is injected, so the free count must never fall below WM_RESERVE and no exception may come.
  task automatic test_headroom_full_victim();
    int unsigned bad_pct = 50;
    int unsigned two_pct = 60;
    int unsigned hot_percent = 50;
    int unsigned read_pct = 40;
    int unsigned rounds = 4;
    int unsigned hot;
    int unsigned full = 0, full_at_floor = 0, full_into_bad = 0, full_spill = 0, full_spill_bad = 0;
    int unsigned full_into_bad_at_floor = 0, dest_max = 0, full_whole = 0, full_over = 0, full_over_floor = 0;
    longint unsigned wear_victims, refresh_victims, victims;
    logic [31:0] seen[$];
    bit overflow = 0;
    bit gc_idle;

    void'($value$plusargs("hr_bad_pct=%d", bad_pct));
    void'($value$plusargs("hr_two_pct=%d", two_pct));
    void'($value$plusargs("hot_percent=%d", hot_percent));
    void'($value$plusargs("hr_read_pct=%d", read_pct));
    void'($value$plusargs("hr_rounds=%d", rounds));
    void'($value$plusargs("progress_limit=%d", hr_progress_limit));
    hr_choose_bad_planes(bad_pct, two_pct);
    hr_bring_up();
    wear_registers(wear_spread, force_gap, refresh_reads);
    hot = geo_lba_count * hot_percent / 100;
    u_host.write_bypass = 1;
    hr_on = 1;
    fork
      hr_poll();
    join_none

    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      hr_feed(64);
    end
    hr_wait_idle("headroom_full_victim fill");
    wm_show("headroom_full_victim fill");
    for (int r = 0; r < int'(rounds) && !hr_stalled; r++) begin
      hr_phase = $sformatf("round %0d", r);
      for (int i = 0; i < int'(num_cmds) && !hr_stalled; i++) begin
        u_host.push_write($urandom_range(hot - 1));
        if ($urandom_range(99) < read_pct) u_host.push_read(hot + $urandom_range(geo_lba_count - hot - 1));
        hr_feed(32);
      end
      hr_wait_idle($sformatf("headroom_full_victim round %0d", r));
    end
    hr_phase = "end";
    wear_registers(0, force_gap, 0);
    u_host.push_flush();
    hr_wait_idle("headroom_full_victim flush");
    if (!hr_stalled) wait_gc_idle(gc_idle, 0);
    hr_stop_poll();
    hr_on = 0;
    u_host.write_bypass = 0;
    wm_show("headroom_full_victim end");

    // victims
    foreach (hr_picks[v]) begin
      int unsigned fresh = 0, fresh_bad = 0, dests = 0;
      bit into_bad = 0;
      bit over = 0;
      bit dest[int unsigned];
      hr_pick_t p = hr_picks[v];
      if (p.count == 0 || p.count != p.units) continue;
      full++;
      if (p.bad == 0) full_whole++;
      if (p.free_at_pick <= wm_reserve + 2) full_at_floor++;
      if (hr_victim_dest.exists(v)) begin
        dest = hr_victim_dest[v];
        foreach (dest[b]) begin
          dests++;
          if (hr_bad_planes(b) != 0) into_bad = 1;
          if (hr_first_prog.exists(b) && hr_first_prog[b] > p.at) begin
            fresh++;
            if (hr_bad_planes(b) != 0) fresh_bad++;
            if (p.count > hr_data_units(b)) over = 1;
          end
        end
      end
      if (dests > dest_max) dest_max = dests;
      if (into_bad) begin
        full_into_bad++;
        if (p.free_at_pick <= wm_reserve + 2) full_into_bad_at_floor++;
      end
      if (over) begin
        full_over++;
        if (p.free_at_pick <= wm_reserve + 2) full_over_floor++;
      end
      if (fresh >= 2) full_spill++;
      if (fresh_bad >= 2) full_spill_bad++;
      if (over || fresh_bad >= 2)
        $display("headroom_full_victim: full victim %0d (%0d units, %0d bad planes) picked at cycle %0d with %0d free, relocated into %0d superblocks (%0d opened after the pick, %0d of them with bad planes)",
                 p.sb, p.count, p.bad, p.at, p.free_at_pick, dests, fresh, fresh_bad);
    end
    read_stat(StatVictims, victims);
    read_stat(StatVictimWear, wear_victims);
    read_stat(StatVictimRefresh, refresh_victims);
    $display("headroom_full_victim: %0d picks seen (counter 13 reads %0d, %0d for wear, %0d for refresh), %0d full victims, %0d of them with no bad plane, %0d picked at or below the host floor",
             hr_picks.size(), victims, wear_victims, refresh_victims, full, full_whole, full_at_floor);
    $display("headroom_full_victim: %0d full victims relocated into a superblock with bad planes (%0d of them picked at or below the host floor), %0d opened two or more superblocks after their pick (%0d two or more with bad planes), %0d held more units than a superblock they opened (%0d of them picked at or below the host floor), at most %0d destination superblocks, %0d relocated units traced",
             full_into_bad, full_into_bad_at_floor, full_spill, full_spill_bad, full_over, full_over_floor, dest_max,
             hr_dest_units);
    hr_pool_report("headroom_full_victim");

    drain_exceptions(seen, overflow);
    exc_handler_on = 0;
    foreach (seen[k]) tb_error($sformatf("headroom_full_victim: exception 0x%h with no failure injected", seen[k]));
    if (hr_free_min < wm_reserve)
      tb_error($sformatf("headroom_full_victim: the free count fell to %0d, below WM_RESERVE %0d, with no failure injected",
                         hr_free_min, wm_reserve));

    if (!hr_stalled) begin
      final_checks();
      skip_final = 1;
    end

    // the probe must reach its case
    if (full_over == 0)
      tb_error("headroom_full_victim: conditions unmet, no full victim held more units than a superblock with bad planes that it was relocated into");
    if (hr_gc_floor_cycles == 0)
      tb_error("headroom_full_victim: conditions unmet, the free count never reached WM_RESERVE + 1");
  endtask

  bit hr_force_stop = 0;
  int unsigned hr_forced = 0;
  int unsigned hr_max_forced = 8;

  // ---------------------------------------------------------------------------
  // Program failures of host data sent while the pool is at the host floor and trims of unmapped LBAs keep the
  // journal past its room. Each retirement record must reach a journal unit on flash and every command complete.
  task automatic test_headroom_retire_journal(input bit inject = 1);
    string name = inject ? "headroom_retire_journal" : "headroom_journal_floor";
    int unsigned trim_span;
    int unsigned trim_burst = 300;
    int unsigned max_bursts = 12;
    int unsigned bursts = 0;
    int unsigned settle = 0;
    int unsigned at_floor = 0, at_full = 0, at_both = 0, missing = 0, wrong_page = 0;
    longint unsigned lat_max = 0, lat_both_max = 0, pending_max = 0;

    void'($value$plusargs("hr_max_forced=%d", hr_max_forced));
    if (!inject) hr_max_forced = 0;
    void'($value$plusargs("hr_trim_burst=%d", trim_burst));
    void'($value$plusargs("hr_max_bursts=%d", max_bursts));
    void'($value$plusargs("hr_settle=%d", settle));
    void'($value$plusargs("progress_limit=%d", hr_progress_limit));
    hr_bring_up();
    trim_span = geo_lba_count / 10;
    u_host.write_bypass = 1;
    hr_on = 1;
    fork
      hr_poll();
    join_none

    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      hr_feed(64);
    end
    u_host.push_trim(0, trim_span);
    hr_wait_idle({name, " fill"});
    wm_show({name, " fill"});

    hr_phase = "storm";
    fork
      while (!hr_force_stop) begin
        @(posedge clk_i);
        if (int'(u_dut.free_count) <= wm_reserve + 2 && hr_journal_pending() >= hr_journal_full_level() &&
            hr_forced < hr_max_forced && u_flash.force_fail_kind.size() == 0) begin
          u_flash.force_fail_kind.push_back("host");
          hr_forced++;
        end
      end
    join_none
    for (int i = 0; i < int'(num_cmds) && !hr_stalled; i++) begin
      int unsigned x = $urandom_range(99);
      if (int'(u_dut.free_count) <= wm_reserve + 2 && bursts < max_bursts) begin
        for (int k = 0; k < int'(trim_burst); k++) u_host.push_trim($urandom_range(trim_span - 1), 1);
        bursts++;
      end
      if (x < 90) u_host.push_write(trim_span + $urandom_range(geo_lba_count - trim_span - 1));
      else u_host.push_read($urandom_range(geo_lba_count - 1));
      hr_feed(32);
      if (hr_journal_pending() > pending_max) pending_max = hr_journal_pending();
    end
    hr_force_stop = 1;
    hr_phase = "drain";
    u_host.push_flush();
    hr_wait_idle({name, " storm"});
    u_flash.force_fail_kind.delete();
    wait_cycles(5000);
    u_host.push_flush();
    hr_wait_idle({name, " flush"});
    hr_stop_poll();
    hr_on = 0;
    u_host.write_bypass = 0;
    wm_show({name, " end"});

    // each retirement on flash, with the drop page two above the failed page
    foreach (hr_fail_at[i]) begin
      logic [29:0] f = prog_fail_log[i];
      int unsigned key = hr_fail_key[i];
      bit floor = hr_fail_free[i] <= wm_reserve + 2;
      bit full = hr_fail_pending[i] >= hr_journal_full_level();
      if (f[21:10] < 2) continue;
      if (floor) at_floor++;
      if (full) at_full++;
      if (floor && full) at_both++;
      if (!hr_retire_sent_at.exists(key) || !u_flash.retire_unit.exists(key)) begin
        missing++;
        if (missing <= 3)
          tb_error($sformatf("headroom_retire_journal: no journal unit on flash holds the retirement of block %0d die %0d plane %0d (failed at cycle %0d with %0d free and %0d trim records waiting)",
                             f[21:10], f[27:22], f[29:28], hr_fail_at[i], hr_fail_free[i], hr_fail_pending[i]));
        continue;
      end
      if (hr_retire_page[key] != f[9:0] + 2) begin
        wrong_page++;
        if (wrong_page <= 3)
          tb_error($sformatf("headroom_retire_journal: the retirement of block %0d die %0d plane %0d names page %0d, the failure was at page %0d",
                             f[21:10], f[27:22], f[29:28], hr_retire_page[key], f[9:0]));
      end
      if (hr_retire_sent_at[key] - hr_fail_at[i] > lat_max) lat_max = hr_retire_sent_at[key] - hr_fail_at[i];
      if (floor && full && hr_retire_sent_at[key] - hr_fail_at[i] > lat_both_max)
        lat_both_max = hr_retire_sent_at[key] - hr_fail_at[i];
    end
    $display("%s: %0d trims accepted, %0d trim records sent in %0d journal programs, at most %0d trim records waiting (full at %0d), %0d trim bursts, %0d cycles with the pool at the host floor and the journal full",
             name, hr_trims_accepted, hr_trim_records, hr_journal_programs, pending_max, hr_journal_full_level(), bursts,
             hr_floor_full_cycles);
    $display("%s: %0d plane program failures (%0d forced), %0d at or below the host floor, %0d with the journal full, %0d with both; retirement records on flash after at most %0d cycles, %0d cycles for those with both",
             name, hr_fail_at.size(), hr_forced, at_floor, at_full, at_both, lat_max, lat_both_max);
    hr_pool_report(name);
    if (inject) begin
      fail_check("headroom_retire_journal", 0);
    end else begin
      drain_exceptions(fail_seen, fail_overflow);
      exc_handler_on = 0;
      foreach (fail_seen[k])
        tb_error($sformatf("headroom_journal_floor: exception 0x%h with no failure injected", fail_seen[k]));
      if (hr_free_min < wm_reserve)
        tb_error($sformatf("headroom_journal_floor: the free count fell to %0d, below WM_RESERVE %0d, with no failure injected",
                           hr_free_min, wm_reserve));
    end

    if (!hr_stalled) begin
      // an idle drive shows nothing at its ports, so the wait polls STATUS to keep the port watchdog fed
      for (int unsigned c = 0; c < settle; c += 1000) begin
        logic [31:0] st;
        wait_cycles(1000);
        reg_read(RegStatus, st);
      end
      final_checks();
      skip_final = 1;
    end
    if (inject && at_both == 0)
      tb_error("headroom_retire_journal: conditions unmet, no program failed with the pool at the host floor and the journal full");
    if (!inject && max_bursts != 0 && hr_floor_full_cycles == 0)
      tb_error("headroom_journal_floor: conditions unmet, the journal was never full with the pool at the host floor");
    if (!inject && max_bursts == 0 && hr_host_floor_cycles == 0)
      tb_error("headroom_journal_floor: conditions unmet, the free count never reached the host floor");
  endtask

  // ---------------------------------------------------------------------------
  // Program failures in bursts at the floor until the reserve is used up. Exception 5 must come once per fall below
  // WM_RESERVE and name the count the pool fell to, and FREE_COUNT's lowest value must be the lowest count seen. A
  // stall after the pool has fallen below WM_RESERVE is the limit the reserve sets and is reported, any other stall
  // fails.
  task automatic test_headroom_reserve_limit();
    int unsigned max_forced = 24;
    int unsigned burst = 3;
    int unsigned forced = 0;
    int unsigned exc5[$];
    logic [31:0] fc;

    void'($value$plusargs("hr_max_forced=%d", max_forced));
    void'($value$plusargs("hr_burst=%d", burst));
    void'($value$plusargs("progress_limit=%d", hr_progress_limit));
    hr_bring_up();
    u_host.write_bypass = 1;
    hr_stall_is_error = 0;
    watchdog_on = 0;
    hr_on = 1;
    fork
      hr_poll();
    join_none

    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      hr_feed(64);
    end
    hr_wait_idle("headroom_reserve_limit fill");
    hr_phase = "failures";
    for (int i = 0; i < int'(num_cmds) && !hr_stalled; i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      if ($urandom_range(9) == 0) u_host.push_read($urandom_range(geo_lba_count - 1));
      if (int'(u_dut.free_count) <= wm_reserve + 2 && forced < max_forced && u_flash.force_fail_kind.size() == 0) begin
        for (int k = 0; k < int'(burst) && forced < max_forced; k++) begin
          u_flash.force_fail_kind.push_back("host");
          forced++;
        end
      end
      hr_feed(32);
    end
    if (!hr_stalled) begin
      hr_phase = "flush";
      u_host.push_flush();
      while (u_host.busy_count() != 0 && !hr_stalled) @(posedge clk_i);
    end
    u_flash.force_fail_kind.delete();
    hr_stop_poll();
    hr_on = 0;

    // exception 5 against the falls seen at the free count
    drain_exceptions(fail_seen, fail_overflow);
    foreach (fail_seen[k]) if (fail_seen[k][31:28] == ExcReserveUsed) exc5.push_back(fail_seen[k][27:0]);
    reg_read(RegFreeCount, fc);
    hr_pool_report("headroom_reserve_limit");
    $display("headroom_reserve_limit: %0d failures forced, %0d plane program failures, %0d exceptions 5, FREE_COUNT %0d with lowest %0d since format, %s",
             forced, prog_fail_log.size(), exc5.size(), fc[12:0], fc[28:16],
             hr_stalled ? $sformatf("stalled with the pool at %0d", int'(u_dut.free_count)) : "no stall");
    if (fc[28:16] != hr_free_min)
      tb_error($sformatf("headroom_reserve_limit: FREE_COUNT gives %0d as the lowest since format, the free count went down to %0d",
                         fc[28:16], hr_free_min));
    if (!fail_overflow && exc5.size() != hr_falls.size())
      tb_error($sformatf("headroom_reserve_limit: %0d exceptions 5 for %0d falls of the free count below WM_RESERVE %0d",
                         exc5.size(), hr_falls.size(), wm_reserve));
    foreach (exc5[i]) begin
      if (exc5[i] >= wm_reserve)
        tb_error($sformatf("headroom_reserve_limit: exception 5 names free count %0d, not below WM_RESERVE %0d", exc5[i],
                           wm_reserve));
      else if (i < hr_falls.size() && exc5[i] != hr_falls[i])
        tb_error($sformatf("headroom_reserve_limit: exception 5 number %0d names free count %0d, the pool fell to %0d",
                           i, exc5[i], hr_falls[i]));
    end
    if (hr_stalled && hr_free_min >= wm_reserve)
      tb_error($sformatf("headroom_reserve_limit: the drive stalled with the free count never below WM_RESERVE %0d",
                         wm_reserve));

    if (hr_stalled) begin
      $display("headroom_reserve_limit: read-back and failure accounting not run, the drive stalled below the reserve");
      skip_final = 1;
    end else begin
      wait_idle("headroom_reserve_limit flush");
      fail_check("headroom_reserve_limit", 0);
      watchdog_on = 1;
      u_host.write_bypass = 0;
      final_checks();
      skip_final = 1;
    end
    if (hr_falls.size() == 0)
      tb_error("headroom_reserve_limit: conditions unmet, the free count never fell below WM_RESERVE");
  endtask

  task automatic run_headroom_test(input string name);
`ifdef HSW_TB_NO_PROBES
    tb_error($sformatf("%s: built with HSW_TB_NO_PROBES, so the pick and the free count cannot be seen", name));
    return;
`endif
    case (name)
      "headroom_full_victim": test_headroom_full_victim();
      "headroom_retire_journal": test_headroom_retire_journal(1);
      "headroom_journal_floor": test_headroom_retire_journal(0);
      "headroom_reserve_limit": test_headroom_reserve_limit();
      default: tb_error($sformatf("unknown headroom test %s", name));
    endcase
  endtask
