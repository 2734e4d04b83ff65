// Cases of the block after a reset: the journal ring, copy-dones owed across a reset, and checkpoint copies

  // Trims of two units, each followed by a flush, each waited for
  task automatic trim_flush_rounds(input int unsigned rounds, input int unsigned span, input string when);
    for (int unsigned i = 0; i < rounds; i++) begin
      u_host.push_trim($urandom_range(span - 2), 2);
      u_host.push_flush();
      wait_idle($sformatf("trim and flush %0d %s", i, when));
    end
  endtask

  // JOURNAL_UNITS (+journal_units) of 1 or 2: every journal unit goes out early on a flush, so the ring wraps at
  // once. The DRAM model's area check (+dram_regions) takes every journal write against the ring before and after a
  // power cut and rebuild.
  task automatic test_journal_ring();
    longint unsigned ring0, ring1;
    bring_up();
    if (!u_dram.region_check) tb_error("journal_ring: run without +dram_regions, so the ring is not checked");
    for (int unsigned l = 0; l < 400; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    wait_idle("400 writes");
    ring0 = u_dram.region_bursts.exists("journal ring") ? u_dram.region_bursts["journal ring"] : 0;
    trim_flush_rounds(5, 400, "before the cut");
    ring1 = u_dram.region_bursts.exists("journal ring") ? u_dram.region_bursts["journal ring"] : 0;
    $display("journal_ring: %0d journal write bursts in the ring of %0d units before the cut", ring1 - ring0,
             journal_units);
    if (ring1 == ring0) tb_error("journal_ring: no journal write before the cut");
    power_cut("after trims and flushes");
    rebuild_and_check("rebuild");
    trim_flush_rounds(5, 400, "after the rebuild");
    ring0 = ring1;
    ring1 = u_dram.region_bursts.exists("journal ring") ? u_dram.region_bursts["journal ring"] : 0;
    $display("journal_ring: %0d journal write bursts in the ring after the rebuild, %0d writes outside every area",
             ring1 - ring0, u_dram.region_misses);
    if (ring1 == ring0) tb_error("journal_ring: no journal write in the ring after the rebuild");
    report_power();
  endtask
