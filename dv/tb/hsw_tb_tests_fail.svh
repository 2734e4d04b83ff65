// Program-failure tests, included in hsw_tb_top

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

  function automatic void fail_report(string name);
    $display("%s: %0d plane program failures injected, %0d re-placement CAS sent (%0d not host), %0d landed, %0d discarded",
             name, prog_fail_log.size(), rpl_sent, rpl_gc, rpl_landed, rpl_discarded);
    if (prog_fail_log.size() == 0) tb_error($sformatf("%s: no program failure was injected", name));
    if (rpl_sent == 0) tb_error($sformatf("%s: no unit was re-placed", name));
    if (rpl_sent != rpl_landed + rpl_discarded)
      tb_error($sformatf("%s: %0d re-placement CAS sent but %0d answered", name, rpl_sent,
                         rpl_landed + rpl_discarded));
  endfunction

  // Sequential stripes: every die of the superblock gets several die-pages bound before the first program of the
  // die completes, so a failure finds later die-pages of its die already bound
  task automatic test_fail_later_pages();
    bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      u_host.push_write(i % geo_lba_count);
      feed(64);
    end
    u_host.push_flush();
    wait_idle("stripes with program failures");
    fail_report("fail_later_pages");
  endtask

  // Overwrites over a small span start GC, whose programs fail like the host's
  task automatic test_fail_gc_program();
    bring_up();
    fill_all();
    random_traffic(num_cmds, geo_lba_count, 80, 15, 0, 1, 0, 2);
    wait_idle("GC with program failures");
    fail_report("fail_gc_program");
    if (st_gc_units == 0) tb_error("fail_gc_program: GC relocated nothing");
    if (rpl_gc == 0) tb_error("fail_gc_program: no GC unit was re-placed");
  endtask

  // A flush sent right behind each burst waits on units that a failure moves; the host model checks that no flush
  // completes before every write acknowledged ahead of it is programmed
  task automatic test_fail_flush_waits();
    bring_up();
    for (int unsigned i = 0; i < num_cmds; i++) begin
      u_host.push_write(rand_lba(geo_lba_count));
      if (i % 24 == 23) begin
        u_host.push_flush();
        fork
          begin
            // note whether the flush found a re-placement open
            repeat (4) @(posedge clk_i);
            if (u_dut.u_alloc.rpl_hold) rpl_flush_waits++;
          end
        join_none
      end
      feed(32);
    end
    wait_idle("flushes with program failures");
    fail_report("fail_flush_waits");
    $display("fail_flush_waits: %0d flushes sent while a re-placement was open", rpl_flush_waits);
    if (rpl_flush_waits == 0) tb_error("fail_flush_waits: no flush waited on a re-placement");
  endtask

  // The host overwrites and trims the LBAs it has just written, so some re-placement CAS find the map changed
  task automatic test_fail_overwrite_trim();
    int unsigned span = 64;
    bring_up();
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
    fail_report("fail_overwrite_trim");
    if (rpl_discarded == 0) tb_error("fail_overwrite_trim: no re-placement CAS was discarded");
  endtask

  task automatic run_fail_test(input string name);
    case (name)
      "fail_later_pages": test_fail_later_pages();
      "fail_gc_program": test_fail_gc_program();
      "fail_flush_waits": test_fail_flush_waits();
      "fail_overwrite_trim": test_fail_overwrite_trim();
      default: tb_error($sformatf("unknown program-failure test %s", name));
    endcase
  endtask
