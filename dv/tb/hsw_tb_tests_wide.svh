  // ---------------------------------------------------------------------------
  // Host traffic on the specification's 8 channels of 8 dies

  // Every LBA is written once, then random writes, reads, small trims, flushes and FUA writes run over the whole
  // range until GC has collected victims. The end-of-test checks run inside the task, because the read-back they
  // make is held against the valid counters afterwards: each superblock's counter must equal the number of LBAs
  // read back from it, so every valid unit has exactly one LBA. The test fails unless every die took host reads,
  // host programs and GC programs.
  task automatic test_wide_traffic();
    longint unsigned victims, relocated;
    int unsigned per_sb[int unsigned];
    int unsigned mapped = 0, bad = 0;
    longint unsigned total = 0;
    int unsigned no_read = 0, no_program = 0, no_gc = 0;
    string missing = "";
    longint unsigned reads_min = '1, programs_min = '1, gc_min = '1;
    bring_up();
    if (geo_channels != 8 || geo_dies_per_channel != 8)
      tb_error($sformatf("wide_traffic: conditions unmet, %0d channels x %0d dies (8 x 8 expected)", geo_channels,
                         geo_dies_per_channel));

    fill_all();
    u_host.push_flush();
    random_traffic(num_cmds, geo_lba_count, 45, 40, 6, 3, 5, 16);
    u_host.push_flush();
    wait_idle("wide traffic");

    read_stat(StatVictims, victims);
    relocated = st_gc_units;
    if (victims == 0 || relocated == 0)
      tb_error($sformatf("wide_traffic: GC took %0d victims and relocated %0d units, so it never ran", victims,
                         relocated));

    // every die, channels 2 to 7 and die bits 5:3 among them
    for (int d = 0; d < NumDies; d++) begin
      if (!u_flash.die_in_use(d)) continue;
      if (u_flash.die_host_reads[d] == 0) no_read++;
      if (u_flash.die_host_programs[d] == 0) no_program++;
      if (u_flash.die_gc_programs[d] == 0) no_gc++;
      if (u_flash.die_host_reads[d] == 0 || u_flash.die_host_programs[d] == 0 || u_flash.die_gc_programs[d] == 0)
        missing = {missing, $sformatf(" %0d", d)};
      if (u_flash.die_host_reads[d] < reads_min) reads_min = u_flash.die_host_reads[d];
      if (u_flash.die_host_programs[d] < programs_min) programs_min = u_flash.die_host_programs[d];
      if (u_flash.die_gc_programs[d] < gc_min) gc_min = u_flash.die_gc_programs[d];
    end
    $display("wide_traffic: %0d victims, %0d GC units; per die at least %0d host reads, %0d host programs and %0d GC programs",
             victims, relocated, reads_min, programs_min, gc_min);
    if (missing != "")
      tb_error($sformatf("wide_traffic: dies%s missed host reads (%0d dies), host programs (%0d) or GC programs (%0d)",
                         missing, no_read, no_program, no_gc));

    if (error_count != 0) return;
    final_checks();
    // run once, here
    skip_final = 1;

    for (int unsigned l = 0; l < geo_lba_count; l++) if (ref_current_mapped(l)) mapped++;
    if (u_host.lba_ppa.num() != mapped) begin
      tb_error($sformatf("wide_traffic: %0d of %0d mapped LBAs read back from flash (%0d buffer hits), so the valid counters cannot be held against the read-back",
                         u_host.lba_ppa.num(), mapped, u_host.readback_hits));
      return;
    end
    foreach (u_host.lba_ppa[l]) begin
      ppa_fields_t f = u_host.lba_ppa[l];
      if (!per_sb.exists(f.block)) per_sb[f.block] = 0;
      per_sb[f.block]++;
    end
    for (int unsigned sb = 0; sb < geo_blocks; sb++) begin
      bit is_open;
      int unsigned count = valid_counter(sb, is_open);
      int unsigned lbas = per_sb.exists(sb) ? per_sb[sb] : 0;
      total += count;
      if (count != lbas) begin
        bad++;
        if (bad <= 5)
          tb_error($sformatf("wide_traffic: superblock %0d (%s) counts %0d valid units, %0d LBAs read back from it", sb,
                             is_open ? "open" : "not open", count, lbas));
      end
    end
    $display("wide_traffic: valid counters of %0d superblocks against the LBAs read back from each, %0d units for %0d LBAs, %0d mismatches",
             geo_blocks, total, mapped, bad);
  endtask
