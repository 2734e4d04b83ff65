// Program- and erase-failure tests, included in hsw_tb_top

  // ---------------------------------------------------------------------------
  // Re-placement events seen at the allocator's CAS port
  int unsigned rpl_sent = 0;
  int unsigned rpl_landed = 0;
  int unsigned rpl_discarded = 0;
  int unsigned rpl_gc = 0;
  int unsigned rpl_flush_waits = 0;
  int unsigned rpl_supersedes = 0;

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

  // Failure tests collect every exception through the handler
  logic [31:0] fail_seen[$];
  bit fail_overflow = 0;
  localparam int unsigned RetireSettleCycles = 20000;

  task automatic fail_bring_up();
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

  // Plane failures outside the anchor superblocks, each of which retires its plane
  function automatic int unsigned fail_retire_count();
    int unsigned n = 0;
    foreach (prog_fail_log[i])
      if (prog_fail_log[i][21:10] >= 2) n++;
    return n;
  endfunction

  // Exceptions and statistics of the failures against the flash model's own record, and re-placements answered
  task automatic fail_check(input string name, input bit need_replace = 1);
    logic [27:0] prog_exc[$];
    logic [27:0] erase_exc[$];
    logic [27:0] retire_exc[$];
    logic [27:0] retire_want[$];
    logic [31:0] fc;
    longint unsigned value;
    int unsigned settle = 0;

    // A retirement raises its exception only after its bad-block row write, which can end some hundred cycles after
    // the last host command. Pads of the erase barrier and the checkpoint can also program, and fail, after the host
    // is idle. We keep popping until every failure the dies have seen so far has its exceptions, or
    // RetireSettleCycles have passed, and take the expected list from the dies' record at that point.
    drain_exceptions(fail_seen, fail_overflow);
    while ((count_code(fail_seen, ExcRetired) < fail_retire_count() ||
            count_code(fail_seen, ExcProgramFail) < u_flash.prog_fail_ops.size()) && settle < RetireSettleCycles) begin
      wait_cycles(100);
      settle += 100;
      drain_exceptions(fail_seen, fail_overflow);
    end

    // exception 9 per plane retired after a program failure: {4'b0, planes, die, 2'b0, block}
    foreach (prog_fail_log[i])
      if (prog_fail_log[i][21:10] >= 2)
        retire_want.push_back({4'b0, 4'(1 << prog_fail_log[i][29:28]), prog_fail_log[i][27:22], 2'b0,
                               prog_fail_log[i][21:10]});
    if (settle != 0) $display("%s: waited %0d cycles after idle for the plane-retired exceptions", name, settle);
    exc_handler_on = 0;
    foreach (fail_seen[k]) begin
      if (fail_seen[k][31:28] == ExcProgramFail) prog_exc.push_back(fail_seen[k][27:0]);
      else if (fail_seen[k][31:28] == ExcEraseFail) erase_exc.push_back(fail_seen[k][27:0]);
      else if (fail_seen[k][31:28] == ExcRetired) retire_exc.push_back(fail_seen[k][27:0]);
      else if (fail_seen[k][31:28] != ExcReserveUsed || prog_fail_log.size() + erase_fail_log.size() == 0)
        tb_error($sformatf("%s: unexpected exception 0x%h", name, fail_seen[k]));
    end
    $display("%s: %0d plane program failures in %0d programs, %0d plane erase failures in %0d erases, %0d exceptions (queue peak %0d)",
             name, prog_fail_log.size(), u_flash.prog_fail_ops.size(), erase_fail_log.size(),
             u_flash.erase_fail_ops.size(), fail_seen.size(), exc_peak);
    $display("%s: %0d re-placement CAS sent (%0d not host), %0d landed, %0d discarded; footer entries %0d void checked, %0d on dropped planes",
             name, rpl_sent, rpl_gc, rpl_landed, rpl_discarded, u_flash.void_checked, u_flash.void_unchecked);

    // exception 2 per failed program and 3 per failed erase (interface.rst, Exceptions)
    if (fail_overflow)
      tb_error($sformatf("%s: the exception queue overflowed and dropped %0d entries although the handler popped it at every interrupt",
                         name, exc_dropped));
    if (!same_infos(prog_exc, u_flash.prog_fail_ops)) begin
      tb_error($sformatf("%s: %0d program-failure exceptions for %0d failed programs, or their die, block and page differ",
                         name, prog_exc.size(), u_flash.prog_fail_ops.size()));
      show_info_diff("program failure", prog_exc, u_flash.prog_fail_ops);
    end
    if (!same_infos(erase_exc, u_flash.erase_fail_ops)) begin
      tb_error($sformatf("%s: %0d erase-failure exceptions for %0d failed erases, or their die and block differ", name,
                         erase_exc.size(), u_flash.erase_fail_ops.size()));
      show_info_diff("erase failure", erase_exc, u_flash.erase_fail_ops);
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
    if (value != u_flash.prog_fail_ops.size())
      tb_error($sformatf("%s: %0d failed programs counted (counter 24), the dies failed %0d", name, value,
                         u_flash.prog_fail_ops.size()));
    read_stat(StatEraseFails, value);
    if (value != u_flash.erase_fail_ops.size())
      tb_error($sformatf("%s: %0d failed erases counted (counter 25), the dies failed %0d", name, value,
                         u_flash.erase_fail_ops.size()));

    // the reserve: below it only with a reserve-used exception
    reg_read(RegFreeCount, fc);
    $display("%s: free superblocks %0d, lowest since format %0d, reserve %0d, %0d reserve-used exceptions", name,
             fc[12:0], fc[28:16], wm_reserve, count_code(fail_seen, ExcReserveUsed));
    if (fc[28:16] < wm_reserve && count_code(fail_seen, ExcReserveUsed) == 0)
      tb_error($sformatf("%s: the free count fell to %0d, below the reserve of %0d, with no reserve-used exception", name,
                         fc[28:16], wm_reserve));

    if (prog_fail_log.size() + erase_fail_log.size() == 0) tb_error($sformatf("%s: no failure was injected", name));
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
            if (u_dut.u_alloc.rpl_hold_host) rpl_flush_waits++;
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

  task automatic run_fail_test(input string name);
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
      default: tb_error($sformatf("unknown failure test %s", name));
    endcase
  endtask
