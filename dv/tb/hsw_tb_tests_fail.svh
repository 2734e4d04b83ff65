// Program- and erase-failure tests, included in hsw_tb_top

  // ---------------------------------------------------------------------------
  // Re-placement events seen at the allocator's CAS port
  int unsigned rpl_sent = 0;
  int unsigned rpl_landed = 0;
  int unsigned rpl_discarded = 0;
  int unsigned rpl_gc = 0;
  int unsigned rpl_flush_waits = 0;
  int unsigned rpl_supersedes = 0;

`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.rpl_req_valid && u_dut.rpl_req_ready) begin
      rpl_sent++;
      if (u_dut.rpl_req.stream != StreamHost) rpl_gc++;
    end
    if (rst_ni && u_dut.rpl_rsp_valid) begin
      if (u_dut.rpl_rsp.landed) rpl_landed++;
      else rpl_discarded++;
    end
  end
`endif

  // Failure tests collect every exception through the handler
  logic [31:0] fail_seen[$];
  bit fail_overflow = 0;
  localparam int unsigned RetireSettleCycles = 20000;

  task automatic fail_bring_up();
    fail_mark_now();
    bring_up();
    fail_seen.delete();
    fail_overflow = 0;
    exc_peak = 0;
    exc_dropped = 0;
    exc_handler_on = 1;
  endtask

  // Two lists of exception infos hold the same entries
  function automatic bit same_infos(input logic [27:0] a[$], input logic [27:0] b[$]);
    a.sort();
    b.sort();
    return a == b;
  endfunction

  // The infos one list holds more often than the other
  function automatic void show_info_diff(input string what, input logic [27:0] got[$], input logic [27:0] want[$]);
    int got_n[logic [27:0]];
    int want_n[logic [27:0]];
    foreach (got[i]) got_n[got[i]] = (got_n.exists(got[i]) ? got_n[got[i]] : 0) + 1;
    foreach (want[i]) want_n[want[i]] = (want_n.exists(want[i]) ? want_n[want[i]] : 0) + 1;
    foreach (want_n[v])
      if (!got_n.exists(v) || got_n[v] != want_n[v])
        $display("%s: info 0x%h expected %0d times, seen %0d times", what, v, want_n[v], got_n.exists(v) ? got_n[v] : 0);
    foreach (got_n[v])
      if (!want_n.exists(v)) $display("%s: info 0x%h seen %0d times, never expected", what, v, got_n[v]);
  endfunction

  // Failures seen at the dies up to a point, so that the checks after a cut take only those since the reset
  typedef struct {
    int unsigned prog_planes;
    int unsigned prog_ops;
    int unsigned erase_planes;
    int unsigned erase_ops;
  } fail_mark_t;

  fail_mark_t fail_since;

  // Statistics restart at the reset and re-placements in flight are lost, so both start over at a cut
  function automatic void fail_mark_now();
    fail_since.prog_planes = prog_fail_log.size();
    fail_since.prog_ops = u_flash.prog_fail_ops.size();
    fail_since.erase_planes = erase_fail_log.size();
    fail_since.erase_ops = u_flash.erase_fail_ops.size();
    rpl_sent = 0;
    rpl_landed = 0;
    rpl_discarded = 0;
    rpl_gc = 0;
  endfunction

  // Plane failures outside the anchor superblocks since the mark, each of which retires its plane
  function automatic int unsigned fail_retire_count();
    int unsigned n = 0;
    for (int i = int'(fail_since.prog_planes); i < prog_fail_log.size(); i++)
      if (prog_fail_log[i][21:10] >= 2) n++;
    return n;
  endfunction

  // Exceptions and statistics of the failures against the flash model's own record, and re-placements answered
  task automatic fail_check(input string name, input bit need_replace = 1);
    logic [27:0] prog_exc[$];
    logic [27:0] erase_exc[$];
    logic [27:0] retire_exc[$];
    logic [27:0] retire_want[$];
    logic [27:0] prog_ops[$];
    logic [27:0] erase_ops[$];
    logic [31:0] fc;
    longint unsigned value;
    int unsigned settle = 0;
    int unsigned prog_planes;
    int unsigned erase_planes;

    // A retirement raises its exception only after its bad-block row write, which can end some hundred cycles after
    // the last host command. Pads of the erase barrier and the checkpoint can also program, and fail, after the host
    // is idle. We keep popping until every failure the dies have seen so far has its exceptions, or
    // RetireSettleCycles have passed, and take the expected list from the dies' record at that point.
    drain_exceptions(fail_seen, fail_overflow);
    while ((count_code(fail_seen, ExcRetired) < fail_retire_count() ||
            count_code(fail_seen, ExcProgramFail) < u_flash.prog_fail_ops.size() - fail_since.prog_ops) &&
           settle < RetireSettleCycles) begin
      wait_cycles(100);
      settle += 100;
      drain_exceptions(fail_seen, fail_overflow);
    end
    prog_planes = prog_fail_log.size() - fail_since.prog_planes;
    erase_planes = erase_fail_log.size() - fail_since.erase_planes;
    for (int i = int'(fail_since.prog_ops); i < u_flash.prog_fail_ops.size(); i++)
      prog_ops.push_back(u_flash.prog_fail_ops[i]);
    for (int i = int'(fail_since.erase_ops); i < u_flash.erase_fail_ops.size(); i++)
      erase_ops.push_back(u_flash.erase_fail_ops[i]);

    // exception 9 per plane retired after a program failure: {4'b0, planes, die, 2'b0, block}
    for (int i = int'(fail_since.prog_planes); i < prog_fail_log.size(); i++)
      if (prog_fail_log[i][21:10] >= 2)
        retire_want.push_back({4'b0, 4'(1 << prog_fail_log[i][29:28]), prog_fail_log[i][27:22], 2'b0,
                               prog_fail_log[i][21:10]});
    if (settle != 0) $display("%s: waited %0d cycles after idle for the plane-retired exceptions", name, settle);
    exc_handler_on = 0;
    foreach (fail_seen[k]) begin
      if (fail_seen[k][31:28] == ExcProgramFail) prog_exc.push_back(fail_seen[k][27:0]);
      else if (fail_seen[k][31:28] == ExcEraseFail) erase_exc.push_back(fail_seen[k][27:0]);
      else if (fail_seen[k][31:28] == ExcRetired) retire_exc.push_back(fail_seen[k][27:0]);
      else if (fail_seen[k][31:28] != ExcReserveUsed || prog_planes + erase_planes == 0)
        tb_error($sformatf("%s: unexpected exception 0x%h", name, fail_seen[k]));
    end
    $display("%s: %0d plane program failures in %0d programs, %0d plane erase failures in %0d erases, %0d exceptions (queue peak %0d)",
             name, prog_planes, prog_ops.size(), erase_planes, erase_ops.size(), fail_seen.size(), exc_peak);
    $display("%s: %0d re-placement CAS sent (%0d not host), %0d landed, %0d discarded; footer entries %0d void checked, %0d on dropped planes",
             name, rpl_sent, rpl_gc, rpl_landed, rpl_discarded, u_flash.void_checked, u_flash.void_unchecked);

    // exception 2 per failed program and 3 per failed erase (interface.rst, Exceptions)
    if (fail_overflow)
      tb_error($sformatf("%s: the exception queue overflowed and dropped %0d entries although the handler popped it at every interrupt",
                         name, exc_dropped));
    if (!same_infos(prog_exc, prog_ops)) begin
      tb_error($sformatf("%s: %0d program-failure exceptions for %0d failed programs, or their die, block and page differ",
                         name, prog_exc.size(), prog_ops.size()));
      show_info_diff("program failure", prog_exc, prog_ops);
    end
    if (!same_infos(erase_exc, erase_ops)) begin
      tb_error($sformatf("%s: %0d erase-failure exceptions for %0d failed erases, or their die and block differ", name,
                         erase_exc.size(), erase_ops.size()));
      show_info_diff("erase failure", erase_exc, erase_ops);
    end

    if (!same_infos(retire_exc, retire_want)) begin
      tb_error($sformatf("%s: %0d plane-retired exceptions for %0d planes retired, or their plane, die and block differ",
                         name, retire_exc.size(), retire_want.size()));
      show_info_diff("plane retired", retire_exc, retire_want);
    end

    // statistics 23 to 25
    read_stat(StatRetirements, value);
    if (value != retire_want.size())
      tb_error($sformatf("%s: %0d planes retired after a program failure (counter 23), %0d planes failed", name, value,
                         retire_want.size()));
    read_stat(StatProgramFails, value);
    if (value != prog_ops.size())
      tb_error($sformatf("%s: %0d failed programs counted (counter 24), the dies failed %0d", name, value,
                         prog_ops.size()));
    read_stat(StatEraseFails, value);
    if (value != erase_ops.size())
      tb_error($sformatf("%s: %0d failed erases counted (counter 25), the dies failed %0d", name, value,
                         erase_ops.size()));

    // the reserve: below it only with a reserve-used exception
    reg_read(RegFreeCount, fc);
    $display("%s: free superblocks %0d, lowest since format %0d, reserve %0d, %0d reserve-used exceptions", name,
             fc[12:0], fc[28:16], wm_reserve, count_code(fail_seen, ExcReserveUsed));
    // the lowest free count is kept since format, and a rebuild refills the pool from zero
    if (!formatted)
      $display("%s: lowest free count not checked, the block was rebuilt since its last format", name);
    else if (fc[28:16] < wm_reserve && count_code(fail_seen, ExcReserveUsed) == 0)
      tb_error($sformatf("%s: the free count fell to %0d, below the reserve of %0d, with no reserve-used exception", name,
                         fc[28:16], wm_reserve));

    if (prog_planes + erase_planes == 0) tb_error($sformatf("%s: no failure was injected", name));
    if (need_replace && rpl_sent == 0) tb_error($sformatf("%s: no unit was re-placed", name));
    if (rpl_sent != rpl_landed + rpl_discarded)
      tb_error($sformatf("%s: %0d re-placement CAS sent but %0d answered", name, rpl_sent, rpl_landed + rpl_discarded));
  endtask

  // Sequential stripes: every die of the superblock gets several die-pages bound before the first program of the
  // die completes, so a failure finds later die-pages of its die already bound
  task automatic test_fail_later_pages();
    fail_bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      u_host.push_write(i % geo_lba_count);
      feed(64);
    end
    u_host.push_flush();
    wait_idle("stripes with program failures");
    fail_check("fail_later_pages");
  endtask

  // Overwrites over a small span start GC, and only GC programs fail
  task automatic test_fail_gc_program();
    fail_bring_up();
    fill_all();
    random_traffic(num_cmds, geo_lba_count, 80, 15, 0, 1, 0, 2);
    wait_idle("GC with program failures");
    fail_check("fail_gc_program");
    if (st_gc_units == 0) tb_error("fail_gc_program: GC relocated nothing");
    if (rpl_gc == 0) tb_error("fail_gc_program: no GC unit was re-placed");
  endtask

  // A flush sent right behind each burst waits on units that a failure moves; the host model checks that no flush
  // completes before every write acknowledged ahead of it is programmed
  task automatic test_fail_flush_waits();
    fail_bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      u_host.push_write(rand_lba(geo_lba_count));
      if (i % 24 == 23) begin
        u_host.push_flush();
        fork
          begin
            // note whether the flush found a re-placement open
            repeat (4) @(posedge clk_i);
`ifndef HSW_TB_NO_PROBES
            if (u_dut.u_alloc.rpl_hold_host) rpl_flush_waits++;
`endif
          end
        join_none
      end
      feed(32);
    end
    wait_idle("flushes with program failures");
    fail_check("fail_flush_waits");
    $display("fail_flush_waits: %0d flushes sent while a re-placement was open", rpl_flush_waits);
    if (rpl_flush_waits == 0) tb_error("fail_flush_waits: no flush waited on a re-placement");
  endtask

  // The host overwrites and trims the LBAs it has just written, so some re-placement CAS find the map changed
  task automatic test_fail_overwrite_trim();
    int unsigned span = 64;
    fail_bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      int unsigned l = rand_lba(span);
      int unsigned x = $urandom_range(99);
      if (x < 70) u_host.push_write(l);
      else if (x < 85) u_host.push_trim(l, 1 + $urandom_range(3));
      else if (x < 95) u_host.push_read(l);
      else u_host.push_flush();
      feed(32);
    end
    u_host.push_flush();
    wait_idle("overwrites and trims with program failures");
    fail_check("fail_overwrite_trim");
    if (rpl_discarded == 0) tb_error("fail_overwrite_trim: no re-placement CAS was discarded");
  endtask

  // Footer programs fail: the superblock still closes, and its data reads back
  task automatic test_fail_footer();
    fail_bring_up();
    fill_all();
    random_traffic(num_cmds, geo_lba_count, 70, 25, 0, 2, 0, 2);
    wait_idle("traffic with footer failures");
    fail_check("fail_footer", 0);
    if (u_flash.event_count("footer_done") == 0) tb_error("fail_footer: no footer was programmed");
  endtask

  // Die-pages that carry pads fail: flushes and FUA writes pad partly filled die-pages
  task automatic test_fail_pad();
    fail_bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      u_host.push_write(rand_lba(geo_lba_count), $urandom_range(15) == 0);
      if ($urandom_range(9) == 0) u_host.push_flush();
      if ($urandom_range(3) == 0) u_host.push_read(rand_lba(geo_lba_count));
      feed(16);
      if (i % 50 == 49) wait_idle("pad round");
    end
    u_host.push_flush();
    wait_idle("traffic with pad failures");
    fail_check("fail_pad", 0);
    if (st_pad_units == 0) tb_error("fail_pad: no pad unit was programmed");
  endtask

  // Journal and checkpoint programs fail: trims fill the journal and checkpoints run every few hundred writes
  task automatic test_fail_system();
    logic [31:0] ck;
    fail_bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      int unsigned x = $urandom_range(99);
      if (x < 60) u_host.push_write(rand_lba(geo_lba_count));
      else if (x < 80) u_host.push_trim(rand_lba(geo_lba_count - 8), 1 + $urandom_range(7));
      else if (x < 95) u_host.push_read(rand_lba(geo_lba_count));
      else u_host.push_flush();
      feed(32);
    end
    u_host.push_flush();
    wait_idle("traffic with system-stream failures");
    reg_read(RegCkptStatus, ck);
    $display("fail_system: %0d checkpoints completed, %0d journal units and %0d anchors checked at the dies", ck[31:16],
             u_flash.journals_checked, u_flash.anchors_checked);
    fail_check("fail_system", 0);
    if (ck[31:16] < 2) tb_error("fail_system: fewer than two checkpoints completed");
  endtask

  // Every plane of a die fails at once, so that die loses its block in the open superblock
  task automatic test_fail_die_block();
    fail_bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      u_host.push_write(rand_lba(geo_lba_count));
      if (i % 5 == 0) u_host.push_read(rand_lba(geo_lba_count));
      feed(48);
    end
    u_host.push_flush();
    wait_idle("traffic with whole-die failures");
    fail_check("fail_die_block");
  endtask

  // Random traffic with program and erase failures from the seed and every checker on
  task automatic test_fail_soak();
    rdlat_check = 1;
    fail_bring_up();
    fill_all();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      int unsigned x = $urandom_range(99);
      if (x < 55) u_host.push_write(rand_lba(geo_lba_count), $urandom_range(19) == 0);
      else if (x < 85) u_host.push_read(rand_lba(geo_lba_count));
      else if (x < 93) u_host.push_trim(rand_lba(geo_lba_count - 4), 1 + $urandom_range(3));
      else u_host.push_flush();
      feed(32);
    end
    u_host.push_flush();
    wait_idle("soak with program and erase failures");
    fail_check("fail_soak", 0);
    if (u_flash.prog_fail_ops.size() == 0 || u_flash.erase_fail_ops.size() == 0)
      tb_error("fail_soak: the seed gave no program failure or no erase failure");
  endtask

  // ---------------------------------------------------------------------------
  // Failures followed by power cuts

  // Cycle of every plane program failure and of the last completed flush, for the listing before a cut
  longint unsigned prog_fail_cycle[$];
  longint unsigned erase_fail_cycle[$];
  longint unsigned flush_done_cycle = 0;
  longint unsigned flushes_seen = 0;

  always @(posedge clk_i) begin
    while (prog_fail_cycle.size() < prog_fail_log.size()) prog_fail_cycle.push_back(cycle);
    while (erase_fail_cycle.size() < erase_fail_log.size()) erase_fail_cycle.push_back(cycle);
    if (u_host.done_count[HostFlush] != flushes_seen) begin
      flushes_seen = u_host.done_count[HostFlush];
      flush_done_cycle = cycle;
    end
  end

  // The failures the dies saw since the last mark, with the stream that last wrote each block
  function automatic void show_failures(input string when);
    $display("%s: last flush completed at cycle %0d", when, flush_done_cycle);
    for (int i = int'(fail_since.prog_planes); i < prog_fail_log.size(); i++)
      $display("%s: program failure in block %0d (%s), die %0d plane %0d, page %0d, cycle %0d", when,
               prog_fail_log[i][21:10],
               u_flash.block_stream.exists(prog_fail_log[i][21:10]) ? u_flash.block_stream[prog_fail_log[i][21:10]].name()
                                                                    : "no stream", prog_fail_log[i][27:22],
               prog_fail_log[i][29:28], prog_fail_log[i][9:0], prog_fail_cycle[i]);
    for (int i = int'(fail_since.erase_planes); i < erase_fail_log.size(); i++)
      $display("%s: erase failure in block %0d, die %0d plane %0d, cycle %0d", when, erase_fail_log[i][21:10],
               erase_fail_log[i][27:22], erase_fail_log[i][29:28], erase_fail_cycle[i]);
  endfunction

  // Cut, then rebuild, with the failure record and the exception handler starting over at the reset
  task automatic fail_cut_rebuild(input string why, input string when);
    show_failures($sformatf("before the cut of %s", when));
    power_cut(why);
    fail_mark_now();
    fail_seen.delete();
    fail_overflow = 0;
    exc_log.delete();
    exc_overflow = 0;
    exc_handler_on = 1;
    rebuild_and_check(when);
  endtask

  // One program-failure exception per failed program since the mark (interface.rst, Exceptions)
  task automatic expect_prog_exceptions(input string name);
    logic [27:0] want[$];
    logic [27:0] got[$];
    int unsigned settle = 0;
    for (int i = int'(fail_since.prog_ops); i < u_flash.prog_fail_ops.size(); i++)
      want.push_back(u_flash.prog_fail_ops[i]);
    drain_exceptions(fail_seen, fail_overflow);
    while (count_code(fail_seen, ExcProgramFail) < want.size() && settle < RetireSettleCycles) begin
      wait_cycles(100);
      settle += 100;
      drain_exceptions(fail_seen, fail_overflow);
    end
    foreach (fail_seen[k]) if (fail_seen[k][31:28] == ExcProgramFail) got.push_back(fail_seen[k][27:0]);
    if (!same_infos(got, want)) begin
      tb_error($sformatf("%s: %0d program-failure exceptions for %0d failed programs since the last reset", name,
                         got.size(), want.size()));
      show_info_diff("program failure", got, want);
    end
  endtask

  // No failure is injected after the rebuild, so the failure counters read 0 and no failure exception comes
  task automatic expect_no_new_failures(input string name);
    longint unsigned value;
    drain_exceptions(fail_seen, fail_overflow);
    foreach (fail_seen[k])
      if (fail_seen[k][31:28] inside {ExcProgramFail, ExcEraseFail, ExcRetired})
        tb_error($sformatf("%s: exception 0x%h with no failure injected since the cut", name, fail_seen[k]));
    for (int i = int'(StatRetirements); i <= int'(StatEraseFails); i++) begin
      read_stat(i, value);
      if (value != 0)
        tb_error($sformatf("%s: counter %0d reads %0d, but nothing failed since the cut, and counters start over at reset",
                           name, i, value));
    end
  endtask

  function automatic void show_forced_failure(input string name, input string kind);
    logic [29:0] f = prog_fail_log[$];
    $display("%s: %s die-page failed in superblock %0d, die %0d plane %0d, page %0d, at cycle %0d", name, kind,
             f[21:10], f[27:22], f[29:28], f[9:0], cycle);
  endfunction

  // An erase failure, a flush and a cut. The failed plane's block must stay out of use after the rebuild: the
  // bad-block row keeps its bit, and the die model rejects any program or erase of that block.
  task automatic test_power_erase_fail();
    int unsigned die, plane, blk;
    longint unsigned used0, start;
    logic [255:0] row;
    mix_t m;
    fail_bring_up();
    m = mix(geo_lba_count, 90, 10, 0, 0, 0, 1);
    fill_all();
    flush_and_wait();

    u_flash.force_erase_fail = 1;
    traffic_until_cut(m, CutAtEvent, "forced_erase_fail", 1, 3000000);
    die = erase_fail_log[$][27:22];
    plane = erase_fail_log[$][29:28];
    blk = erase_fail_log[$][21:10];
    $display("power_erase_fail: erase of block %0d failed on die %0d plane %0d at cycle %0d", blk, die, plane, cycle);

    // writes and a flush behind the failure
    for (int i = 0; i < 32; i++) u_host.push_write(rand_lba(geo_lba_count));
    flush_and_wait();
    wait_idle("writes and a flush behind the erase failure");
    fail_check("power_erase_fail", 0);
    row = u_dram.peek(BbtBase + 64'(blk) * 32);
    if (!row[die*4+plane])
      tb_error($sformatf("power_erase_fail: bad-block row %0d has no bit for die %0d plane %0d before the cut", blk, die,
                         plane));

    fail_cut_rebuild("erase failure, flushed", "rebuild after an erase failure");
    row = u_dram.peek(BbtBase + 64'(blk) * 32);
    if (!row[die*4+plane])
      tb_error($sformatf("power_erase_fail: after the rebuild bad-block row %0d has no bit for die %0d plane %0d, whose erase failed",
                         blk, die, plane));
    expect_no_new_failures("power_erase_fail after the rebuild");

    // overwrite until the superblock has been used again for a few pages
    used0 = u_flash.block_programs.exists(blk) ? u_flash.block_programs[blk] : 0;
    start = cycle;
    while ((u_flash.block_programs.exists(blk) ? u_flash.block_programs[blk] : 0) < used0 + geo_pages) begin
      if (u_host.stim_q.size() < 32) push_one(m);
      else @(posedge clk_i);
      if (cycle - start > 3000000) begin
        tb_error($sformatf("power_erase_fail: superblock %0d was not used again within 3,000,000 cycles of the rebuild",
                           blk));
        break;
      end
    end
    wait_idle("overwrite after the rebuild");
    $display("power_erase_fail: superblock %0d took %0d programs after the rebuild", blk,
             u_flash.block_programs[blk] - used0);
    expect_no_new_failures("power_erase_fail at the end");
    report_power();
  endtask

  // A footer die-page fails, the next superblock gets data, a flush and a cut
  task automatic test_power_fail_footer();
    logic [29:0] fail;
    mix_t m;
    fail_bring_up();
    m = mix(geo_lba_count, 95, 0, 0, 5, 0, 1, 1);
    // footers of system superblocks can fail first, so we go on until one of host data has failed
    for (int i = 0; i < 4; i++) begin
      u_flash.force_fail_kind.push_back("footer");
      traffic_until_cut(m, CutAtEvent, "forced_fail_footer", i + 1, 3000000);
      fail = prog_fail_log[$];
      $display("power_fail_footer: footer die-page of superblock %0d (stream %s) failed on die %0d plane %0d at page %0d",
               fail[21:10], u_flash.block_stream[fail[21:10]].name(), fail[27:22], fail[29:28], fail[9:0]);
      if (u_flash.block_stream[fail[21:10]] == StreamHost) break;
    end
    if (u_flash.block_stream[fail[21:10]] != StreamHost)
      tb_error("power_fail_footer: four footer failures and none in a superblock of host data");
    for (int i = 0; i < 64; i++) push_one(m);
    flush_and_wait();
    wait_idle("writes and a flush behind the footer failure");
    fail_check("power_fail_footer", 0);
    fail_cut_rebuild("footer die-page failed, flushed", "rebuild after a failed footer");
    report_power();
  endtask

  // A journal die-page and a checkpoint die-page fail. The first cut comes once the checkpoint record is
  // programmed and before its anchor, the second right after the next anchor.
  task automatic test_power_fail_system();
    mix_t m;
    fail_bring_up();
    m = mix(geo_lba_count, 55, 15, 20, 10, 0, 8);
    fill_all();
    for (int round = 0; round < 2; round++) begin
      string cut_event = (round == 0) ? "ckpt_record_done" : "anchor_done";
      u_flash.force_fail_kind.push_back("journal");
      traffic_until_cut(m, CutAtEvent, "forced_fail_journal", u_flash.event_count("forced_fail_journal") + 1, 3000000);
      show_forced_failure("power_fail_system", "journal");
      flush_and_wait();
      expect_prog_exceptions($sformatf("power_fail_system round %0d", round));

      u_flash.force_fail_kind.push_back("ckpt");
      request_checkpoint();
      traffic_until_cut(m, CutAtEvent, cut_event, u_flash.event_count(cut_event) + 1, 3000000);
      if (u_flash.event_count("forced_fail_ckpt") != round + 1)
        tb_error($sformatf("power_fail_system: no checkpoint die-page failed before the %s cut of round %0d", cut_event,
                           round));
      else
        show_forced_failure("power_fail_system", "checkpoint");
      fail_cut_rebuild(round == 0 ? "journal and checkpoint pages failed, record programmed, anchor not yet"
                                  : "journal and checkpoint pages failed, anchor just programmed",
                       $sformatf("rebuild %0d after system-stream failures", round));
    end
    report_power();
  endtask

  // A write whose program fails while a flush waits on it, and a trim of its LBA sent at the failure, while the unit
  // waits for its re-placement. The flush must complete, and after a cut each LBA reads UNMAPPED.
  task automatic test_power_fail_flush_trim();
    int unsigned targets[$];
    int unsigned flush_open = 0;
    int unsigned discard_rounds = 0;
    fail_bring_up();
    random_traffic(num_cmds, geo_lba_count, 80, 10, 0, 5, 0, 1);
    flush_and_wait();
    wait_idle("traffic before the failures");
    for (int round = 0; round < 8; round++) begin
      int unsigned target = rand_lba(geo_lba_count);
      longint unsigned flushes0 = u_host.done_count[HostFlush];
      longint unsigned fails0 = u_flash.event_count("forced_program_fail");
      longint unsigned start = cycle;
      longint unsigned writes0 = u_host.done_count[HostWrite];
      int unsigned discarded0 = rpl_discarded;
      bit journaled_at_flush;
      foreach (targets[i]) if (targets[i] == target) target = (target + 1) % geo_lba_count;
      u_flash.force_fail_lba[target] = 1;
      u_host.push_write(target);
      // the flush must arrive after the write is acknowledged, or it need not wait for the unit
      while (u_host.done_count[HostWrite] == writes0) @(posedge clk_i);
      u_host.push_flush();
      while (u_flash.event_count("forced_program_fail") == fails0) begin
        @(posedge clk_i);
        if (cycle - start > 200000) begin
          tb_error($sformatf("power_fail_flush_trim: the program of LBA 0x%h did not fail within 200,000 cycles", target));
          finish_test();
        end
      end
      u_host.push_trim(target, 1);
      if (u_host.done_count[HostFlush] == flushes0) flush_open++;
      targets.push_back(target);

      // a flush whose unit's re-placement was discarded waits for the trim instead (interface.rst, Program
      // failures), so the trim's journal record must be on flash when the flush completes
      while (u_host.done_count[HostFlush] == flushes0) @(posedge clk_i);
      journaled_at_flush = trim_journaled.exists({target, 32'd1});
      wait_idle($sformatf("round %0d", round));
      if (rpl_discarded > discarded0) begin
        discard_rounds++;
        if (!journaled_at_flush)
          tb_error($sformatf("power_fail_flush_trim: the flush completed with the re-placement of LBA 0x%h discarded and its trim's journal record not programmed",
                             target));
      end
    end
    flush_and_wait();
    expect_prog_exceptions("power_fail_flush_trim");
    fail_check("power_fail_flush_trim");
    $display("power_fail_flush_trim: %0d of %0d flushes still open when the trim was sent, %0d re-placements discarded, in %0d rounds",
             flush_open, targets.size(), rpl_discarded, discard_rounds);
    if (flush_open == 0) tb_error("power_fail_flush_trim: no flush was still waiting when its write's program failed");
    if (rpl_discarded == 0) tb_error("power_fail_flush_trim: no trim reached the map before its unit's re-placement landed");

    fail_cut_rebuild("trims of failed writes, flushed", "rebuild after trims of failed writes");
    foreach (targets[i])
      if (map_snap[targets[i]] != PpaUnmapped)
        tb_error($sformatf("power_fail_flush_trim: LBA 0x%h maps to 0x%h after the rebuild, its flushed trim asks for UNMAPPED",
                           targets[i], map_snap[targets[i]]));
    report_power();
  endtask

  // Random traffic with program and erase failures from the seed, cuts at drawn cycles and every checker on
  task automatic test_power_fail_soak();
    mix_t m;
    rdlat_check = 1;
    fail_bring_up();
    m = mix(geo_lba_count, 55, 25, 8, 5, 5, 4);
    fill_all();
    for (int round = 0; round < int'(power_cuts); round++) begin
      traffic_until_cut(m, CutAtCycle, "", cycle + $urandom_range(cut_min, cut_max), 64'(cut_max) * 4);
      fail_cut_rebuild($sformatf("drawn cycle, round %0d", round), $sformatf("rebuild %0d", round));
    end
    random_traffic(num_cmds, geo_lba_count, 55, 25, 8, 5, 5, 4);
    u_host.push_flush();
    wait_idle("soak after the last rebuild");
    if (prog_fail_log.size() + erase_fail_log.size() > fail_since.prog_planes + fail_since.erase_planes)
      fail_check("power_fail_soak", 0);
    else
      $display("power_fail_soak: no failure since the last cut, so exceptions and counters were not matched after it");
    $display("power_fail_soak: %0d plane program failures and %0d plane erase failures over the run", prog_fail_log.size(),
             erase_fail_log.size());
    $display("power_fail_soak: %0d failed planes had no durable record at a cut and were left failing at the dies",
             u_flash.failures_forgotten);
    if (u_flash.prog_fail_ops.size() == 0 || u_flash.erase_fail_ops.size() == 0)
      tb_error("power_fail_soak: the seed gave no program failure or no erase failure");
    report_power();
  endtask

  task automatic run_fail_test(input string name);
`ifdef HSW_TB_NO_PROBES
    tb_error($sformatf("%s: built with HSW_TB_NO_PROBES, so the re-placement port cannot be seen", name));
    return;
`endif
    case (name)
      "fail_later_pages": test_fail_later_pages();
      "fail_gc_program": test_fail_gc_program();
      "fail_flush_waits": test_fail_flush_waits();
      "fail_overwrite_trim": test_fail_overwrite_trim();
      "fail_footer": test_fail_footer();
      "fail_pad": test_fail_pad();
      "fail_system": test_fail_system();
      "fail_die_block": test_fail_die_block();
      "fail_soak": test_fail_soak();
      "power_erase_fail": test_power_erase_fail();
      "power_fail_footer": test_power_fail_footer();
      "power_fail_system": test_power_fail_system();
      "power_fail_flush_trim": test_power_fail_flush_trim();
      "power_fail_soak": test_power_fail_soak();
      "format_in_flight": test_format_in_flight();
      default: tb_error($sformatf("unknown failure test %s", name));
    endcase
  endtask
