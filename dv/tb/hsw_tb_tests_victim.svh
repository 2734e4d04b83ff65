  // ---------------------------------------------------------------------------
  // Victim choice and refresh at the ports, taken over from the victim selector's unit bench

  // Two closed superblocks are trimmed to counts in different buckets: the oldest one to 5/8 of S and the newest
  // full one to 5/12 of S. Greedy must take the newest, the lower bucket. Cost-benefit must take the oldest, because
  // its (S - c) x age / c is higher: the newest was closed a few thousand sequence numbers ago and the oldest about
  // S x (superblocks written) ago. GC is then started by overwrites spread one LBA at a time over the other full
  // superblocks, which leaves each of them at 3/4 of S or more, so their score stays below the oldest one's.
  //
  // With +victim_age=N the ages are made wide first: one LBA is trimmed again and again, each trim taking one
  // sequence number, until the oldest superblock is N sequence numbers old. The oldest is then trimmed to 1/2 of S
  // and the newest to 5/8 of S, so both policies must take the oldest. With N just above 2^16 the newest stays below
  // 2^16 and the oldest only just passes it, so a score that lost the age's high half would take the newest.
  //
  // With +seq_init near 2^32 the sequence crosses into its high word during the fill, so the oldest superblock closed
  // below 2^32 and the newest above it.
  //
  // With +victim_third the second newest full superblock is trimmed to 1/2 of S as well, so the oldest sits in the
  // third lowest bucket that holds a superblock and must still be taken first under cost-benefit.
  task automatic test_victim_choice();
    logic [31:0] lbas[$];
    int unsigned full_units = 0;
    int unsigned oldest = 0;
    int unsigned newest = 0;
    logic [31:0] oldest_low = '1;
    logic [31:0] newest_low = '0;
    int unsigned middle[$];
    int unsigned keep_oldest, keep_newest, expected, picked;
    int unsigned rounds = 0;
    int unsigned writes = 0;
    bit gc_idle;
    logic [31:0] low[int unsigned];
    int unsigned held[int unsigned];
    logic [31:0] spread[int unsigned][$];
    logic [31:0] free_count, start_cur;
    logic [31:0] seq_lo, seq_hi;
    logic [31:0] filler[$];
    longint unsigned seq_start, close_oldest, age_oldest;
    int unsigned age_floor = 0;
    int unsigned round_limit;
    int unsigned advance = 0;
    bit third = 0;
    int unsigned second = 0;
    logic [31:0] second_low = '0;
    int unsigned keep_second;

    void'($value$plusargs("victim_age=%d", age_floor));
    third = $test$plusargs("victim_third");
    bring_up();
    reg_read(RegSeqLo, seq_lo);
    reg_read(RegSeqHi, seq_hi);
    seq_start = {seq_hi, seq_lo};
    fill_all();
    u_host.push_flush();
    wait_idle("fill");
    victim_new.delete();
    victim_block.delete();
    gc_read_watch = 1;
    reg_read(RegFreeCount, free_count);
    reg_read(RegWmStartCur, start_cur);
    $display("victim_choice: %0d free superblocks after the fill, start_on %0d", free_count[12:0], start_cur[12:0]);

    // Closed host superblocks with their lowest LBA, which orders them by close
    for (int unsigned b = 2; b < geo_blocks; b++) begin
      logic [31:0] found[$];
      u_flash.current_lbas(b, found);
      if (found.size() == 0) continue;
      held[b] = found.size();
      low[b] = found[0];
      foreach (found[i]) if (found[i] < low[b]) low[b] = found[i];
      if (found.size() > full_units) full_units = found.size();
    end
    foreach (held[b]) begin
      if (held[b] != full_units) continue;
      if (low[b] < oldest_low) begin
        oldest_low = low[b];
        oldest = b;
      end
      if (low[b] >= newest_low) begin
        newest_low = low[b];
        newest = b;
      end
    end
    if (third)
      foreach (held[b])
        if (held[b] == full_units && b != oldest && b != newest && low[b] >= second_low) begin
          second_low = low[b];
          second = b;
        end
    foreach (held[b])
      if (held[b] == full_units && b != oldest && b != newest && !(third && b == second)) middle.push_back(b);
    $display("victim_choice: %0d superblocks hold data, %0d full at %0d units, oldest %0d from LBA %0d, newest %0d from LBA %0d",
             held.num(), middle.size() + 2 + int'(third), full_units, oldest, oldest_low, newest, newest_low);
    if (middle.size() < 8) begin
      tb_error("victim_choice: fewer than ten full superblocks after the fill");
      return;
    end

    // The oldest superblock closed with the write of its highest LBA, since the fill writes LBAs in order
    close_oldest = seq_start + 1;
    u_flash.current_lbas(oldest, lbas);
    foreach (lbas[i]) if (seq_start + lbas[i] + 1 > close_oldest) close_oldest = seq_start + lbas[i] + 1;
    lbas.delete();

    // Wide ages: repeated trims of one LBA of a middle superblock
    if (age_floor != 0) begin
      u_flash.current_lbas(middle[0], filler);
      do begin
        for (int i = 0; i < 256; i++) u_host.push_trim(filler[0], 1);
        advance += 256;
        feed(64);
        reg_read(RegSeqLo, seq_lo);
        reg_read(RegSeqHi, seq_hi);
      end while ({seq_hi, seq_lo} < close_oldest + age_floor);
      wait_idle("trims that age the superblocks");
      reg_read(RegFreeCount, free_count);
      reg_read(RegWmStartCur, start_cur);
      $display("victim_choice: %0d trims of LBA %0d, oldest superblock %0d sequence numbers old, %0d free, start_on %0d",
               advance, filler[0], {seq_hi, seq_lo} - close_oldest, free_count[12:0], start_cur[12:0]);
      if (victim_new.size() != 0) begin
        tb_error($sformatf("victim_choice: GC read superblock %0d while the trims ran", victim_new[0]));
        return;
      end
    end

    // Counts of the two candidates
    keep_oldest = (age_floor != 0) ? full_units / 2 : full_units * 5 / 8;
    keep_newest = (age_floor != 0) ? full_units * 5 / 8 : full_units * 5 / 12;
    round_limit = (age_floor != 0) ? full_units / 3 : full_units / 4;
    u_flash.current_lbas(oldest, lbas);
    for (int i = int'(keep_oldest); i < lbas.size(); i++) u_host.push_trim(lbas[i], 1);
    lbas.delete();
    u_flash.current_lbas(newest, lbas);
    for (int i = int'(keep_newest); i < lbas.size(); i++) u_host.push_trim(lbas[i], 1);
    lbas.delete();
    if (third) begin
      keep_second = full_units / 2;
      u_flash.current_lbas(second, lbas);
      for (int i = int'(keep_second); i < lbas.size(); i++) u_host.push_trim(lbas[i], 1);
      lbas.delete();
      $display("victim_choice: second newest superblock %0d from LBA %0d trimmed to %0d units", second, second_low,
               keep_second);
    end
    wait_idle("trims of the candidates");
    if (victim_new.size() != 0) begin
      tb_error($sformatf("victim_choice: GC read superblock %0d before the overwrites started", victim_new[0]));
      return;
    end

    // Overwrites spread over the other full superblocks until GC reads a victim
    foreach (middle[k]) begin
      u_flash.current_lbas(middle[k], lbas);
      spread[middle[k]] = lbas;
      lbas.delete();
    end
    while (victim_new.size() == 0 && rounds < round_limit) begin
      foreach (middle[k]) begin
        u_host.push_write(spread[middle[k]][rounds]);
        writes++;
      end
      rounds++;
      wait_idle("overwrite round");
      wait_cycles(4 * u_flash.t_prog + 2000);
    end
    gc_read_watch = 0;
    reg_read(RegSeqLo, seq_lo);
    reg_read(RegSeqHi, seq_hi);
    age_oldest = {seq_hi, seq_lo} - close_oldest;
    expected = (cost_benefit || age_floor != 0) ? oldest : newest;
    if (victim_new.size() == 0) begin
      tb_error($sformatf("victim_choice: no GC read after %0d overwrites in %0d rounds", writes, rounds));
      return;
    end
    picked = victim_new[0];
    $display("victim_choice: %s picked superblock %0d after %0d overwrites in %0d rounds (oldest %0d at %0d units and about %0d sequence numbers old, newest %0d at %0d)",
             cost_benefit ? "cost-benefit" : "greedy", picked, writes, rounds, oldest, keep_oldest, age_oldest, newest,
             keep_newest);
    if (picked != expected)
      tb_error($sformatf("victim_choice: first victim %0d, expected %0d (%s)", picked, expected,
                         cost_benefit ? "the oldest superblock" : "the superblock in the lowest bucket"));
    wait_gc_idle(gc_idle);
  endtask

  // A drive that only reads, with FORCE_GAP 1: reads concentrated on one closed superblock after another, each
  // forced out as a refresh victim once REFRESH_READS reads reached it, with GC idle throughout
  task automatic test_refresh_series();
    logic [31:0] lbas[$];
    int unsigned targets[$];
    longint unsigned refresh_victims, start;
    bit gc_idle;
    int unsigned series = 4;
    int unsigned target;
    void'($value$plusargs("refresh_targets=%d", series));
    bring_up();
    fill_all();
    u_host.push_flush();
    wait_idle("fill");
    wait_gc_idle(gc_idle);
    mon_reset_counts();
    wear_registers(0, 1, refresh_reads);
    for (int unsigned b = 2; b < geo_blocks && targets.size() < series; b++) begin
      logic [31:0] found[$];
      u_flash.current_lbas(b, found);
      if (found.size() >= 16) targets.push_back(b);
    end
    if (targets.size() < series) begin
      tb_error($sformatf("refresh_series: only %0d superblocks hold 16 LBAs or more", targets.size()));
      return;
    end
    foreach (targets[k]) begin
      target = targets[k];
      lbas.delete();
      u_flash.current_lbas(target, lbas);
      if (lbas.size() == 0) begin
        tb_error($sformatf("refresh_series: superblock %0d lost its data before its reads", target));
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
      if (!RefreshEn) continue;
      if (!mon_cross_at.exists(target)) tb_error($sformatf("refresh_series: superblock %0d never reached the threshold",
                                                             target));
      else if (!mon_erase_at.exists(target) || mon_erase_at[target] < mon_cross_at[target])
        tb_error($sformatf("refresh_series: superblock %0d, target %0d of %0d, was not refreshed after %0d reads",
                           target, k + 1, targets.size(), refresh_reads));
    end
    wait_gc_idle(gc_idle);
    read_stat(StatVictimRefresh, refresh_victims);
    $display("refresh_series: %0d targets, %0d superblocks reached the threshold, %0d refresh victims",
             targets.size(), mon_crossings, refresh_victims);
    if (RefreshEn && refresh_victims != mon_crossings)
      tb_error($sformatf("refresh_series: %0d refresh victims for %0d superblocks that reached the threshold",
                         refresh_victims, mon_crossings));
    // the read-back that follows would reach the threshold everywhere
    wear_registers(0, 1, 0);
  endtask

  task automatic run_moved_test(input string name);
    case (name)
      "victim_choice": test_victim_choice();
      "refresh_series": test_refresh_series();
      "rebuild_start_ckpt": test_rebuild_start_ckpt();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
