// Top-level tests of wear leveling, refresh, statistics, exceptions and a second format, included in hsw_tb_top

  localparam logic [11:0] RegWearCtrl = 12'h0E0;
  localparam logic [11:0] RegRefreshReads = 12'h0E4;
  localparam logic [11:0] RegEraseCount = 12'h0E8;

  // Settings

  // ---------------------------------------------------------------------------
  // Flash-port monitor: superblock erases counted on die 0, reads per block since its last erase, failed statuses
  bit mon_req_header[NumChannels];
  bit mon_sts_header[NumChannels];
  int unsigned mon_rounds[int unsigned];
  int unsigned mon_reads[int unsigned];
  longint unsigned mon_cross_at[int unsigned];
  longint unsigned mon_erase_at[int unsigned];
  longint unsigned mon_crossings = 0;
  longint unsigned mon_rounds_total = 0;
  longint unsigned mon_sys_releases = 0;
  longint unsigned mon_anchor_erases = 0;
  longint unsigned mon_prog_fails = 0;
  longint unsigned mon_erase_fails = 0;
  int unsigned mon_spread_max = 0;
  int unsigned mon_min = 0;
  int unsigned mon_max = 0;

  function automatic void mon_reset_counts();
    mon_rounds.delete();
    mon_reads.delete();
    mon_cross_at.delete();
    mon_erase_at.delete();
    mon_crossings = 0;
    mon_rounds_total = 0;
    mon_sys_releases = 0;
    mon_anchor_erases = 0;
    mon_spread_max = 0;
    mon_min = 0;
    mon_max = 0;
  endfunction

  // The anchor superblocks 0 and 1 are not in use for data, so ERASE_COUNT leaves them out
  function automatic void mon_update_spread();
    int unsigned lo = '1;
    int unsigned hi = 0;
    for (int unsigned b = 2; b < geo_blocks; b++) begin
      int unsigned n = mon_rounds.exists(b) ? mon_rounds[b] : 0;
      if (n < lo) lo = n;
      if (n > hi) hi = n;
    end
    mon_min = lo;
    mon_max = hi;
    if (hi - lo > mon_spread_max) mon_spread_max = hi - lo;
  endfunction

  // A superblock erase is counted at its first die in use that still has an erasable plane of the block, since a
  // die whose block failed is no longer erased
  function automatic bit mon_counting_die(int unsigned block, int unsigned die);
    for (int d = 0; d < NumDies; d++) begin
      if (!u_flash.die_in_use(d)) continue;
      for (int p = 0; p < NumPlanes; p++) begin
        int unsigned key = block_key(block, d, p);
        if (!bad_block.exists(key) && !u_flash.erase_bad.exists(key) && !u_flash.retired.exists(key)) return d == die;
      end
    end
    return 0;
  endfunction

  function automatic void mon_request(fop_hdr_t h);
    if (h.opcode == FopErase) begin
      mon_reads[h.block] = 0;
      mon_erase_at[h.block] = cycle;
      // an anchor switch erases one block of an anchor superblock, and a checkpoint releases closed system
      // superblocks by erase without a victim pick (durability.rst, Checkpoints, step 9)
      if (h.block < 2) begin
        if (mon_counting_die(h.block, h.die)) mon_anchor_erases++;
      end else if (mon_counting_die(h.block, h.die)) begin
        mon_rounds[h.block] = (mon_rounds.exists(h.block) ? mon_rounds[h.block] : 0) + 1;
        mon_rounds_total++;
        if (u_flash.block_stream.exists(h.block) && u_flash.block_stream[h.block] == StreamSys) mon_sys_releases++;
        mon_update_spread();
      end
    end else if (h.opcode == FopRead) begin
      mon_reads[h.block] = (mon_reads.exists(h.block) ? mon_reads[h.block] : 0) + 1;
      if (refresh_reads != 0 && mon_reads[h.block] == refresh_reads) begin
        mon_crossings++;
        mon_cross_at[h.block] = cycle;
      end
    end
  endfunction

  always @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!rst_ni) begin
        mon_req_header[ch] = 1;
        mon_sts_header[ch] = 1;
      end else begin
        if (fop_req_valid[ch] && fop_req_ready[ch]) begin
          if (mon_req_header[ch]) mon_request(fop_hdr_t'(fop_req[ch].data[FopHdrWidth-1:0]));
          mon_req_header[ch] = fop_req[ch].last;
        end
        if (fop_sts_valid[ch] && fop_sts_ready[ch]) begin
          if (mon_sts_header[ch]) begin
            fop_sts_hdr_t s;
            s = fop_sts_hdr_t'(fop_sts[ch].data[FopStsHdrWidth-1:0]);
            if (s.result == FopProgramFail) mon_prog_fails++;
            if (s.result == FopEraseFail) mon_erase_fails++;
          end
          mon_sts_header[ch] = fop_sts[ch].last;
        end
      end
    end
  end

  // Throttle monitor: cycles in which the block is enabled, the front end holds no write credit by the block's
  // count (granted less writes accepted) and none is granted (interface.rst, Statistics counters)
  bit thr_enabled = 0;
  longint unsigned thr_granted = 0;
  longint unsigned thr_writes = 0;
  longint unsigned thr_cycles = 0;
  longint unsigned thr_enables = 0;
  longint unsigned thr_below_cap = 0;
  // counted cycles right after a write was accepted, which stats_throttle finds the block leaves out
  longint unsigned thr_after_write = 0;
  bit thr_write_seen = 0;

  // Statistic 15 read back to back in stats_throttle: the testbench's count in the cycle of each read, and a trace
  // per cycle of {counted, no credit held, credit granted, write accepted, command ready}
  localparam logic [11:0] RegStatThrottle = RegStatBase + 12'(8 * StatThrottleCycles);
  longint unsigned thr_sample_tb[$];
  longint unsigned thr_sample_cycle[$];
  bit thr_tracing = 0;
  logic [4:0] thr_trace[longint unsigned];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      thr_enabled = 0;
      thr_granted = 0;
      thr_writes = 0;
      thr_write_seen = 0;
    end else begin
      if (psel && penable && pready && !pwrite && paddr == RegStatThrottle) begin
        thr_sample_tb.push_back(thr_cycles);
        thr_sample_cycle.push_back(cycle);
      end
      if (thr_tracing)
        thr_trace[cycle] = {thr_enabled && thr_granted == thr_writes && !hcmd_wr_credit, thr_granted == thr_writes,
                            hcmd_wr_credit, hcmd_valid && hcmd_ready && hcmd.opcode == HostWrite, hcmd_ready};
      if (thr_enabled && thr_granted == thr_writes && !hcmd_wr_credit) begin
        thr_cycles++;
        if (thr_granted - u_host.done_count[HostWrite] < WriteCreditLimit) thr_below_cap++;
        if (thr_write_seen) thr_after_write++;
      end
      if (hcmd_wr_credit) thr_granted++;
      thr_write_seen = hcmd_valid && hcmd_ready && hcmd.opcode == HostWrite;
      if (thr_write_seen) thr_writes++;
      if (psel && penable && pready && pwrite && paddr == RegCtrl) begin
        if (pwdata[0] && !thr_enabled) thr_enables++;
        thr_enabled = pwdata[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  task automatic wear_registers(input int unsigned spread, input int unsigned gap, input int unsigned reads);
    logic [31:0] ctrl = {16'h0, 8'(gap), 2'b0, 6'(spread)};
    reg_write(RegWearCtrl, ctrl);
    reg_write(RegRefreshReads, reads);
    // fields of a feature left out of the build read 0
    reg_expect(RegWearCtrl, 32'hFF3F, {16'h0, 8'(gap), 2'b0, WearLevelEn ? 6'(spread) : 6'h0});
    reg_expect(RegRefreshReads, 32'hFF_FFFF, RefreshEn ? reads : 0);
  endtask

  task automatic expect_stat(input int unsigned index, input longint unsigned expected, input string what);
    longint unsigned value;
    read_stat(index, value);
    if (value != expected)
      tb_error($sformatf("stats: %s (counter %0d) reads %0d, testbench counts %0d", what, index, value, expected));
  endtask

  task automatic check_erase_counts();
    logic [31:0] rd;
    reg_read(RegEraseCount, rd);
    mon_update_spread();
    if (!WearLevelEn) begin
      if (rd != 0) tb_error($sformatf("wear: ERASE_COUNT reads 0x%h in a build without wear leveling", rd));
    end else if (rd[15:0] != mon_min || rd[31:16] != mon_max) begin
      tb_error($sformatf("wear: ERASE_COUNT gives minimum %0d and maximum %0d, the dies saw %0d and %0d",
                         rd[15:0], rd[31:16], mon_min, mon_max));
    end
  endtask

  function automatic int unsigned dies_in_use();
    return geo_channels * geo_dies_per_channel;
  endfunction

  // ---------------------------------------------------------------------------
  // Skewed overwrite with a static region: every LBA is written once, then only the first hot_percent of them (25 by
  // default) are overwritten, so the rest is never written again. The erase-count spread stays within WEAR_SPREAD + 2.
  task automatic test_wear_level();
    longint unsigned wear_victims, victims, cold0;
    bit gc_idle;
    int unsigned hot;
    int unsigned hot_percent = 25;
    void'($value$plusargs("hot_percent=%d", hot_percent));
    bring_up();
    mon_reset_counts();
    wear_registers(wear_spread, force_gap, 0);
    hot = geo_lba_count * hot_percent / 100;
    $display("wear_level: LBAs 0 to %0d overwritten, %0d LBAs written once", hot - 1, geo_lba_count - hot);
    fill_all();
    cold0 = st_cold_units;
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(hot - 1));
      if (i % 16 == 0) u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(48);
    end
    u_host.push_flush();
    wait_idle("skewed overwrite");
    wait_gc_idle(gc_idle, 0);
    check_erase_counts();
    read_stat(StatVictimWear, wear_victims);
    read_stat(StatVictims, victims);
    $display("wear_level: spread limit %0d, largest spread seen %0d, erase counts %0d to %0d, %0d superblock erases, %0d victims (%0d for wear), %0d cold-stream units",
             wear_spread, mon_spread_max, mon_min, mon_max, mon_rounds_total, victims, wear_victims,
             st_cold_units - cold0);
    if (mon_rounds_total < 4 * geo_blocks) tb_error("wear_level: too few erases to judge the spread");
    if (WearLevelEn && wear_spread != 0) begin
      if (wear_victims == 0) tb_error("wear_level: no victim was forced for wear");
      // a missed limit fails the test after the read-back, so the data of the forced victims is still checked
      if (mon_spread_max > wear_spread + 2)
        target_missed = $sformatf("wear_level: the erase-count spread reached %0d, over the limit of %0d + 2",
                                  mon_spread_max, wear_spread);
      if (HotColdEn && st_cold_units == cold0) tb_error("wear_level: no wear victim was relocated to the cold stream");
    end else if (wear_victims != 0) begin
      tb_error($sformatf("wear_level: %0d victims forced for wear with wear leveling off", wear_victims));
    end
  endtask

  // Reads concentrated on one closed superblock force it out once REFRESH_READS reads have reached it
  task automatic test_refresh();
    longint unsigned refresh_victims;
    logic [31:0] lbas[$];
    int unsigned target = 0;
    int unsigned best = 0;
    bit gc_idle;
    longint unsigned start;
    bring_up();
    fill_all();
    u_host.push_flush();
    wait_idle("fill");
    wait_gc_idle(gc_idle);
    mon_reset_counts();
    wear_registers(0, 0, refresh_reads);
    for (int unsigned b = 0; b < geo_blocks; b++) begin
      logic [31:0] found[$];
      u_flash.current_lbas(b, found);
      if (found.size() > best) begin
        best = found.size();
        target = b;
        lbas = found;
      end
    end
    $display("refresh: superblock %0d holds %0d current LBAs, threshold %0d reads", target, best, refresh_reads);
    if (best == 0) begin
      tb_error("refresh: no superblock holds data");
      return;
    end
    for (int i = 0; i < int'(refresh_reads) + 40; i++) begin
      u_host.push_read(lbas[$urandom_range(lbas.size() - 1)]);
      feed(8);
    end
    wait_idle("reads of one superblock");
    start = cycle;
    while ((!mon_erase_at.exists(target) || !mon_cross_at.exists(target) ||
            mon_erase_at[target] < mon_cross_at[target]) && cycle - start < 400000)
      @(posedge clk_i);
    wait_gc_idle(gc_idle);
    read_stat(StatVictimRefresh, refresh_victims);
    $display("refresh: %0d superblocks reached the threshold, %0d refresh victims, target crossed at %0d and erased at %0d",
             mon_crossings, refresh_victims, mon_cross_at.exists(target) ? mon_cross_at[target] : 0,
             mon_erase_at.exists(target) ? mon_erase_at[target] : 0);
    if (RefreshEn) begin
      if (!mon_cross_at.exists(target)) tb_error("refresh: the reads never brought the target to the threshold");
      else if (!mon_erase_at.exists(target) || mon_erase_at[target] < mon_cross_at[target])
        tb_error($sformatf("refresh: superblock %0d was not refreshed after %0d reads", target, refresh_reads));
      if (refresh_victims != mon_crossings)
        tb_error($sformatf("refresh: %0d refresh victims for %0d superblocks that reached the threshold",
                           refresh_victims, mon_crossings));
    end else if (refresh_victims != 0) begin
      tb_error("refresh: a refresh victim in a build without refresh");
    end
    // the read-back that follows would reach the threshold everywhere
    wear_registers(0, 0, 0);
  endtask

  // Every statistic and exception against the testbench's own counts, with DRAM errors injected
  task automatic test_stats_exceptions();
    logic [31:0] seen[$];
    bit overflow = 0;
    bit gc_idle;
    longint unsigned value, hits, misses, victims, reasons;
    longint unsigned expected_victims, thr_before;
    logic [10:0] dram_log[$];
    logic [10:0] dram_exc[$];
    bring_up();
    exc_handler_on = 1;
    mon_reset_counts();
    wear_registers(wear_spread, force_gap, refresh_reads);
    drain_exceptions(seen, overflow);
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
      if (l % 256 == 255) drain_exceptions(seen, overflow);
    end
    for (int i = 0; i < int'(num_cmds); i++) begin
      int unsigned x = $urandom_range(99);
      if (x < 55) u_host.push_write($urandom_range(geo_lba_count - 1), $urandom_range(19) == 0);
      else if (x < 90) u_host.push_read($urandom_range(geo_lba_count - 1));
      else if (x < 96) u_host.push_trim($urandom_range(geo_lba_count - 5), 1 + $urandom_range(3));
      else u_host.push_flush();
      feed(32);
      if (i % 64 == 63) drain_exceptions(seen, overflow);
    end
    u_host.push_flush();
    wait_idle("traffic");
    wait_gc_idle(gc_idle);
    drain_exceptions(seen, overflow);
    exc_handler_on = 0;
    if (overflow)
      tb_error($sformatf("stats: the exception queue overflowed although the handler popped it at every interrupt (peak %0d)",
                         exc_peak));

    // host commands by kind and completion status
    expect_stat(StatHostWrites, u_host.done_count[HostWrite], "host writes");
    expect_stat(StatHostReads, u_host.done_count[HostRead], "host reads");
    expect_stat(StatHostTrims, u_host.done_count[HostTrim], "host trims");
    expect_stat(StatHostFlushes, u_host.done_count[HostFlush], "host flushes");
    expect_stat(StatBufferHits, u_host.status_count[StatusBufferHit], "buffer hits");
    expect_stat(StatUncorrectable, u_host.status_count[StatusUncorrectable], "uncorrectable reads");

    // flash work
    expect_stat(StatHostUnitsProg, st_host_units, "host units programmed");
    expect_stat(StatGcUnitsProg, st_gc_units, "GC and cold units programmed");
    expect_stat(StatPadUnitsProg, st_pad_units, "pad units programmed");
    expect_stat(StatErases, mon_rounds_total + geo_blocks, "superblock erases with the format");
    expect_stat(StatProgramFails, mon_prog_fails, "program failures");
    expect_stat(StatEraseFails, mon_erase_fails, "erase failures");
    expect_stat(StatDramErrors, u_dram.err_reads + u_dram.err_writes, "DRAM error responses");
    expect_stat(StatGcUncorrect, count_code(seen, ExcGcUncorrect), "uncorrectable GC reads");
    if (gc_uncorr_tag.num() == 0) begin
      longint unsigned landed, discarded;
      read_stat(StatRelocLanded, landed);
      read_stat(StatRelocDiscarded, discarded);
      if (landed + discarded != gc_units_read)
        tb_error($sformatf("stats: %0d relocations landed and %0d discarded for %0d units read by GC", landed,
                           discarded, gc_units_read));
    end else begin
      $display("stats: GC met uncorrectable units, so relocations are not matched against GC units read");
    end

    // victims by reason: every victim of the run has been erased once GC is idle, and the other erases after format
    // are checkpoint releases of system superblocks
    expected_victims = mon_rounds_total - mon_sys_releases;
    read_stat(StatVictims, victims);
    if (victims != expected_victims)
      tb_error($sformatf("stats: %0d victims, the dies erased %0d superblocks after format, %0d of them released system superblocks",
                         victims, mon_rounds_total, mon_sys_releases));
    reasons = 0;
    for (int r = int'(StatVictimGreedy); r <= int'(StatVictimRefresh); r++) begin
      read_stat(r, value);
      reasons += value;
    end
    if (reasons != victims) tb_error($sformatf("stats: victims by reason add up to %0d, not %0d", reasons, victims));
    if (wear_spread == 0 || !WearLevelEn) expect_stat(StatVictimWear, 0, "wear victims with wear leveling off");
    if (refresh_reads == 0 || !RefreshEn) expect_stat(StatVictimRefresh, 0, "refresh victims with refresh off");
    expect_stat(StatVictimCostBen, 0, "cost-benefit victims with greedy choice");

    // lanes of units that are not built read zero
    expect_stat(StatColdUnitsProg, 0, "cold units (counted with GC units)");
    expect_stat(StatSysUnitsProg, 0, "system units (not built)");
    expect_stat(StatFooterUnits, 0, "footer units (not built)");
    expect_stat(StatRetirements, 0, "retirements with no program failure");

    // throttle: the write of CTRL.ENABLE lands within a few cycles of the block's own view
    thr_before = thr_cycles;
    read_stat(StatThrottleCycles, value);
    $display("stats: throttle counter %0d, testbench counts %0d to %0d cycles without a credit over %0d enables (%0d of them below the credit limit, %0d right after a write was accepted)",
             value, thr_before, thr_cycles, thr_enables, thr_below_cap, thr_after_write);
    if (value + 4 * thr_enables < thr_before || value > thr_cycles + 4 * thr_enables)
      tb_error($sformatf("stats: throttle cycles (counter 15) read %0d, testbench counts %0d", value, thr_cycles));

    // map hits and misses: at least one map op per host read and write that completed other than INVALID
    read_stat(StatMapHits, hits);
    read_stat(StatMapMisses, misses);
    if (hits + misses < u_host.done_count[HostRead] + u_host.done_count[HostWrite] - u_host.status_count[StatusInvalid])
      tb_error($sformatf("stats: %0d map hits and %0d misses for %0d host reads and writes", hits, misses,
                         u_host.done_count[HostRead] + u_host.done_count[HostWrite]));
    check_erase_counts();

    // exceptions by code
    if (count_code(seen, ExcUncorrectable) != u_host.status_count[StatusUncorrectable])
      tb_error($sformatf("exceptions: %0d uncorrectable-read exceptions for %0d UNCORRECTABLE completions",
                         count_code(seen, ExcUncorrectable), u_host.status_count[StatusUncorrectable]));
    if (count_code(seen, ExcEraseFail) != mon_erase_fails)
      tb_error($sformatf("exceptions: %0d erase-failure exceptions for %0d failed erases",
                         count_code(seen, ExcEraseFail), mon_erase_fails));
    if (count_code(seen, ExcProgramFail) != mon_prog_fails)
      tb_error($sformatf("exceptions: %0d program-failure exceptions for %0d failed programs",
                         count_code(seen, ExcProgramFail), mon_prog_fails));
    dram_log = u_dram.err_log;
    foreach (seen[k]) if (seen[k][31:28] == ExcDramError) dram_exc.push_back(seen[k][10:0]);
    dram_log.sort();
    dram_exc.sort();
    if (dram_log != dram_exc) begin
      tb_error($sformatf("exceptions: %0d DRAM-error exceptions, the DRAM model returned %0d error responses, or their IDs differ",
                         dram_exc.size(), dram_log.size()));
      begin
        int model_n[logic [10:0]];
        int exc_n[logic [10:0]];
        foreach (dram_log[i]) model_n[dram_log[i]] = (model_n.exists(dram_log[i]) ? model_n[dram_log[i]] : 0) + 1;
        foreach (dram_exc[i]) exc_n[dram_exc[i]] = (exc_n.exists(dram_exc[i]) ? exc_n[dram_exc[i]] : 0) + 1;
        foreach (model_n[v])
          if (!exc_n.exists(v) || exc_n[v] != model_n[v])
            $display("exceptions: {write, resp, id} 0x%h returned %0d times by the DRAM model, named by %0d exceptions", v,
                     model_n[v], exc_n.exists(v) ? exc_n[v] : 0);
        foreach (exc_n[v])
          if (!model_n.exists(v))
            $display("exceptions: {write, resp, id} 0x%h named by %0d exceptions, never returned by the DRAM model", v,
                     exc_n[v]);
      end
    end
    foreach (seen[k])
      if (!(seen[k][31:28] inside {ExcUncorrectable, ExcEraseFail, ExcProgramFail, ExcDramError, ExcGcUncorrect}))
        tb_error($sformatf("exceptions: unexpected exception 0x%h", seen[k]));
    $display("stats_exceptions: %0d exceptions (%0d DRAM errors, %0d uncorrectable reads, %0d erase failures), %0d victims, map hits %0d misses %0d",
             seen.size(), dram_exc.size(), count_code(seen, ExcUncorrectable), mon_erase_fails, victims, hits, misses);
    if (u_dram.err_reads == 0 || u_dram.err_writes == 0)
      tb_error("stats: the DRAM model returned no read error or no write error, so DRAM errors were not tested");
  endtask

  // A second FORMAT without a reset: nothing of the first drive may survive, the victim lists included
  task automatic test_format_twice();
    logic [31:0] rd;
    bit gc_idle;
    longint unsigned victims;
    bring_up();
    wear_registers(wear_spread, force_gap, 0);
    fill_all();
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(32);
    end
    u_host.push_flush();
    wait_idle("first drive");
    wait_gc_idle(gc_idle);
    read_stat(StatVictims, victims);
    $display("format_twice: %0d victims before the second format", victims);
    reg_write(RegCtrl, 32'h0);
    wait_cycles(100);

    // models start over with the same geometry
    // the front end keeps the write credits it holds, since no reset took them back, and the statistics restart at the
    // FORMAT write (interface.rst, Statistics counters), so the unit counts start over with the models
    setup_models();
    format_and_enable();
    mon_reset_counts();
    check_erase_counts();
    if (WearLevelEn) begin
      reg_read(RegEraseCount, rd);
      if (rd != 0) tb_error($sformatf("format_twice: ERASE_COUNT reads 0x%h after the second format", rd));
    end
    for (int unsigned l = 0; l < geo_lba_count; l += 2) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      if (i % 4 == 0) u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(32);
    end
    wait_idle("second drive");
  endtask

  // A FORMAT written while host commands, GC and a checkpoint run (interface.rst, Formatting again): the commands
  // accepted before it complete, the block comes back ready without a reset, and every LBA reads UNMAPPED until it is
  // written again
  task automatic test_format_in_flight();
    logic [31:0] st, ck, rd;
    longint unsigned start, format_cycle;
    longint unsigned units_at_format[4];
    longint unsigned units_now[4];
    int unsigned open_cmds, taken_back = 0;
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 60, 25, 5, 5, 0, 4);
    fill_all();

    // overwrite until GC runs, ask for a checkpoint, and keep commands flowing until it is busy
    start = cycle;
    do begin
      random_traffic(200, geo_lba_count, 60, 25, 5, 5, 0, 4);
      reg_read(RegStatus, st);
      if (cycle - start > 3000000) begin
        tb_error("format_in_flight: GC did not start within 3,000,000 cycles");
        finish_test();
      end
    end while (!st[2]);
    request_checkpoint();
    start = cycle;
    do begin
      while (u_host.stim_q.size() < 48) push_one(m);
      reg_read(RegCkptStatus, ck);
      reg_read(RegStatus, st);
      @(posedge clk_i);
    end while (!(ck[0] && st[2] && u_host.outstanding.num() != 0) && cycle - start < 200000);

    // the front end stops sending with the FORMAT write and keeps only the command it has on the port
    u_host.stim_q.delete();
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b1});
    format_cycle = cycle;
    open_cmds = u_host.outstanding.num();
    units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    $display("format_in_flight: FORMAT written at cycle %0d with %0d host commands open, GC %s, checkpoint %s",
             format_cycle, open_cmds, st[2] ? "active" : "idle", ck[0] ? "busy" : "idle");
    if (open_cmds == 0 || !st[2] || !ck[0])
      tb_error("format_in_flight: host commands, GC and a checkpoint were not all in flight at the FORMAT write");
    reg_read(RegStatus, rd);
    if (rd[0] || !rd[1])
      tb_error($sformatf("format_in_flight: STATUS reads 0x%h after the FORMAT write, READY set or FORMAT_BUSY clear", rd));

    // commands accepted before the FORMAT complete against the old drive, then the models start over
    while (u_host.outstanding.num() != 0 || u_host.copy_q.size() != 0 || u_host.copydone_q.size() != 0) begin
      @(posedge clk_i);
      if (cycle - format_cycle > 4 * longint'(watchdog_cycles)) begin
        tb_error($sformatf("format_in_flight: %0d host commands still open %0d cycles after the FORMAT write",
                           u_host.outstanding.num(), 4 * watchdog_cycles));
        finish_test();
      end
    end
    $display("format_in_flight: the %0d open commands completed %0d cycles after the FORMAT write", open_cmds,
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
        tb_error($sformatf("format_in_flight: not ready %0d cycles after the FORMAT write, STATUS 0x%h",
                           cycle - format_cycle, st));
        finish_test();
      end
    end while (!st[0]);
    $display("format_in_flight: ready %0d cycles after the FORMAT write", cycle - format_cycle);
    if (st[1]) tb_error($sformatf("format_in_flight: STATUS reads 0x%h, FORMAT_BUSY still set with READY", st));
    formatted = 1;

    // write buffers whose release had not left by the datapath reset never come back, so firmware takes them back
    foreach (host_buf[h])
      if (is_write_handle(h) && !(u_host.hcmd_valid_o && u_host.cur.op == HostWrite && u_host.cur.handle == h)) begin
        host_buf.delete(h);
        host_released[h] = 1;
        taken_back++;
      end
    $display("format_in_flight: %0d write buffers taken back without a release", taken_back);

    // the format dropped the journal, so trims from before it need no record on flash
    u_host.trims_unjournaled.delete();
    if (WearLevelEn) begin
      reg_read(RegEraseCount, rd);
      if (rd != 0) tb_error($sformatf("format_in_flight: ERASE_COUNT reads 0x%h after the format", rd));
    end

    // half the LBAs written again, the rest must read UNMAPPED in the final read-back
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    for (int unsigned l = 0; l < geo_lba_count; l += 2) begin
      u_host.push_write(l);
      feed(64);
    end
    random_traffic(num_cmds, geo_lba_count / 2, 60, 30, 2, 3, 5, 4);
    wait_idle("traffic after the format");
  endtask

  // Cycles counted by the testbench in [from, to)
  function automatic longint unsigned trace_count(input longint unsigned from, input longint unsigned to);
    longint unsigned n = 0;
    for (longint unsigned c = from; c < to; c++) if (thr_trace.exists(c) && thr_trace[c][4]) n++;
    return n;
  endfunction

  // Counted cycles whose previous cycle accepted a write, that is the write that took the front end's last credit
  function automatic longint unsigned first_cycles_after_write();
    longint unsigned n = 0;
    foreach (thr_trace[c]) if (thr_trace[c][4] && thr_trace.exists(c - 1) && thr_trace[c-1][1]) n++;
    return n;
  endfunction

  // Throttle counter against the rule of interface.rst (Statistics counters) over write bursts of growing length.
  // Each burst starts and ends idle with credits held, so neither side counts at the window's edges.
  task automatic test_stats_throttle();
    int unsigned bursts[$] = '{1, 8, 56, 57, 58, 59, 60, 62, 64, 128, 256};
    int unsigned lba = 0;
    int unsigned bad_bursts = 0;
    bring_up();
    wait_cycles(2000);
    foreach (bursts[b]) begin
      logic [31:0] value;
      logic [31:0] values[$];
      longint unsigned block_delta, tb_delta;
      thr_sample_tb.delete();
      thr_sample_cycle.delete();
      thr_trace.delete();
      thr_tracing = 1;

      // statistic 15 read back to back while the burst runs
      reg_read(RegStatThrottle, value);
      values.push_back(value);
      for (int unsigned i = 0; i < bursts[b]; i++) begin
        u_host.push_write(lba % geo_lba_count);
        lba++;
      end
      while (u_host.busy_count() != 0) begin
        reg_read(RegStatThrottle, value);
        values.push_back(value);
      end
      wait_cycles(200);
      reg_read(RegStatThrottle, value);
      values.push_back(value);
      thr_tracing = 0;

      if (values.size() != thr_sample_tb.size()) begin
        tb_error($sformatf("stats_throttle: %0d reads of statistic 15 but %0d seen at the APB port", values.size(),
                           thr_sample_tb.size()));
        return;
      end
      block_delta = 64'(values[$] - values[0]);
      tb_delta = thr_sample_tb[$] - thr_sample_tb[0];
      $display("stats_throttle: burst of %0d writes, counter 15 advanced %0d, testbench counts %0d (%0d reads), %0d of them the first cycle after the write that took the last credit",
               bursts[b], block_delta, tb_delta, values.size(), first_cycles_after_write());
      if (block_delta == tb_delta) continue;
      bad_bursts++;
      tb_error($sformatf("stats_throttle: after a burst of %0d writes counter 15 advanced %0d cycles, the testbench counts %0d",
                         bursts[b], block_delta, tb_delta));

      // The register may show the count of a cycle or two before the read, so we take the lag that fits the
      // trace best and list the first read intervals that still disagree, with their cycles
      begin
        int unsigned best_lag = 0;
        int unsigned best_bad = '1;
        for (int unsigned lag = 0; lag < 4; lag++) begin
          int unsigned bad = 0;
          for (int i = 1; i < values.size(); i++)
            if (64'(values[i] - values[i-1]) != trace_count(thr_sample_cycle[i-1] - lag, thr_sample_cycle[i] - lag))
              bad++;
          if (bad < best_bad) begin
            best_bad = bad;
            best_lag = lag;
          end
        end
        $display("stats_throttle: with the register %0d cycles behind its read, %0d of %0d read intervals disagree",
                 best_lag, best_bad, values.size() - 1);
        for (int i = 1, shown = 0; i < values.size() && shown < 6; i++) begin
          longint unsigned from = thr_sample_cycle[i-1] - best_lag;
          longint unsigned to = thr_sample_cycle[i] - best_lag;
          longint unsigned d_block = 64'(values[i] - values[i-1]);
          if (d_block == trace_count(from, to)) continue;
          shown++;
          $display("stats_throttle: cycles %0d to %0d, counter 15 +%0d, testbench +%0d", from, to - 1, d_block,
                   trace_count(from, to));
          for (longint unsigned c = from - 2; c < to + 2; c++)
            if (thr_trace.exists(c))
              $display("stats_throttle:   cycle %0d counted %b no-credit %b grant %b write %b ready %b", c,
                       thr_trace[c][4], thr_trace[c][3], thr_trace[c][2], thr_trace[c][1], thr_trace[c][0]);
        end
      end
    end
    $display("stats_throttle: %0d of %0d bursts disagree", bad_bursts, bursts.size());
  endtask

  // ---------------------------------------------------------------------------
  // Processes of the exception handler and the reserve check, last in the module so that the random streams of the
  // processes above stay as they were

  initial forever begin
    @(posedge clk_i);
    if (exc_handler_on && rst_ni && irq) exc_pop_all();
  end

  always @(negedge rst_ni) formatted = 0;
