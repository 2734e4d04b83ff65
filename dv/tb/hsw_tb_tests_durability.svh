// Power-cut tests of erase counts, anchor switches, factory-bad blocks and anchor cuts, included in hsw_tb_top

  // ---------------------------------------------------------------------------
  // Anchor programs and erases seen at the flash ports (blocks 0 and 1)
  int unsigned dura_anchor_block = 2;
  int unsigned dura_anchor_page = 0;
  longint unsigned dura_switches = 0;
  int unsigned dura_switch_to = 2;
  longint unsigned dura_anchor_erases[2] = '{0, 0};
  longint unsigned dura_anchor_erase_at[2] = '{0, 0};
  longint unsigned dura_data_erases = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid[c] && fop_req_ready[c] && !fop_mid_q[c]) begin
          fop_hdr_t h;
          h = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
          if (h.opcode == FopProgram && h.block < 2) begin
            if (h.page == '0 && dura_anchor_block < 2 && int'(h.block) != dura_anchor_block) begin
              dura_switches++;
              dura_switch_to = h.block;
            end
            dura_anchor_block = h.block;
            dura_anchor_page = h.page;
          end
          if (h.opcode == FopErase && h.block < 2) begin
            dura_anchor_erases[h.block]++;
            dura_anchor_erase_at[h.block] = cycle;
          end
          if (h.block < 2 && $test$plusargs("dura_debug"))
            $display("[%0d] anchor monitor: %s", cycle, u_flash.hdr_str(h));
          if (h.opcode == FopErase && h.block >= 2) dura_data_erases++;
        end
      end
    end
  end

  // Superblocks 0 and 1: planes marked bad in DRAM that neither a factory-bad block nor a failure reported by the
  // dies explains. Each plane is reported once, with one error per call that finds new ones.
  bit dura_unexplained[int unsigned];

  function automatic int unsigned anchor_rows_unexplained(input string when);
    int unsigned fresh = 0;
    string list = "";
    for (int unsigned sb = 0; sb < 2; sb++) begin
      logic [AxiDataWidth-1:0] row = dram_peek(BbtBase + 64'(sb) * 32);
      for (int unsigned d = 0; d < NumDies; d++) begin
        if (!u_flash.die_in_use(d)) continue;
        for (int unsigned p = 0; p < NumPlanes; p++) begin
          bit reported = 0;
          if (!row[d*4+p] || bad_block.exists(block_key(sb, d, p))) continue;
          foreach (prog_fail_log[i])
            if (prog_fail_log[i][21:10] == sb && prog_fail_log[i][27:22] == d && prog_fail_log[i][29:28] == p)
              reported = 1;
          foreach (erase_fail_log[i])
            if (erase_fail_log[i][21:10] == sb && erase_fail_log[i][27:22] == d && erase_fail_log[i][29:28] == p)
              reported = 1;
          if (reported || dura_unexplained.exists(block_key(sb, d, p))) continue;
          dura_unexplained[block_key(sb, d, p)] = 1;
          fresh++;
          list = {list, $sformatf(" %0d/%0d/%0d", sb, d, p)};
        end
      end
    end
    if (fresh != 0)
      tb_error($sformatf("%s: %0d more anchor planes marked bad with no program or erase failure of theirs (superblock/die/plane%s), %0d in all",
                         when, fresh, list, dura_unexplained.num()));
    return fresh;
  endfunction

  // After a rebuild failure with info 2: the newest anchor that reads back at the dies, and how many units of each
  // part of its checkpoint are on flash and how many of those the dies return UNCORRECTABLE
  function automatic void ckpt_parts_at_dies(input string when);
    int unsigned best = '1;
    int unsigned found[4] = '{0, 0, 0, 0};
    int unsigned unreadable[4] = '{0, 0, 0, 0};
    logic [63:0] c;
    foreach (u_flash.cell_spare[ppa]) begin
      spare_t sp = u_flash.cell_spare[ppa].spare;
      if (sp.stype != SpareAnchor || u_flash.cell_uncorrectable.exists(ppa)) continue;
      if (best == '1 || sp.lba > u_flash.cell_spare[best].spare.lba) best = ppa;
    end
    if (best == '1) begin
      $display("%s: no anchor reads back at the dies", when);
      return;
    end
    c = u_flash.cell_spare[best].spare.seq;
    foreach (u_flash.cell_spare[ppa]) begin
      spare_t sp = u_flash.cell_spare[ppa].spare;
      if (sp.stype != SpareCheckpoint || sp.seq != c) continue;
      found[sp.flags[1:0]]++;
      if (u_flash.cell_uncorrectable.exists(ppa)) begin
        unreadable[sp.flags[1:0]]++;
        $display("%s: checkpoint unit %0d of part %0d at PPA 0x%h (superblock %0d) reads UNCORRECTABLE", when, sp.lba,
                 sp.flags, ppa, ppa >> 20);
      end
    end
    $display("%s: newest anchor at the dies: generation %0d, C 0x%h at PPA 0x%h; units of its checkpoint on flash (unreadable): map %0d (%0d), superblock table %0d (%0d), bad-block table %0d (%0d), record %0d (%0d)",
             when, u_flash.cell_spare[best].spare.lba, c, best, found[0], unreadable[0], found[1], unreadable[1],
             found[2], unreadable[2], found[3], unreadable[3]);

    // the record's superblock list against the superblocks that hold readable part units
    begin
      logic [AxiDataWidth-1:0] anchor_word;
      int unsigned record;
      bit listed[int unsigned];
      bit holds[int unsigned];
      string missing = "", extra = "", list = "";
      if (!u_flash.cell_dram.exists(best)) return;
      anchor_word = u_flash.cell_beats[u_flash.beat_key(best, 0)];
      record = anchor_word[95:64];
      if (!u_flash.cell_dram.exists(record)) begin
        $display("%s: the anchor names record PPA 0x%h, which holds no programmed unit", when, record);
        return;
      end
      begin
        logic [AxiDataWidth-1:0] word1 = u_flash.cell_beats[u_flash.beat_key(record, 1)];
        for (int k = 0; k < 48 && k < int'(word1[31:0]); k++) begin
          logic [AxiDataWidth-1:0] w = u_flash.cell_beats[u_flash.beat_key(record, 2 + k / 16)];
          listed[int'(w[(k%16)*16+:16])] = 1;
          list = {list, $sformatf(" %0d", w[(k%16)*16+:16])};
        end
      end
      foreach (u_flash.cell_spare[ppa]) begin
        spare_t sp = u_flash.cell_spare[ppa].spare;
        if (sp.stype == SpareCheckpoint && sp.seq == c && sp.flags != 3'(CkptPartRecord) &&
            !u_flash.cell_uncorrectable.exists(ppa))
          holds[ppa >> 20] = 1;
      end
      foreach (holds[b]) if (!listed.exists(b)) missing = {missing, $sformatf(" %0d", b)};
      foreach (listed[b]) if (!holds.exists(b)) extra = {extra, $sformatf(" %0d", b)};
      $display("%s: record at PPA 0x%h lists superblocks%s; part units also in%s; listed without a part unit:%s", when,
               record, list, missing == "" ? " none else" : missing, extra == "" ? " none" : extra);
    end

    // presence bytes left by rebuild in its scratch: map units, then superblock-table units, then bad-block units
    begin
      int unsigned map_units = (geo_lba_count * 4 + 4095) / 4096;
      int unsigned total = map_units + 64;
      int unsigned absent = 0;
      string names = "";
      for (int unsigned i = 0; i < total; i++) begin
        longint unsigned a = RebuildBase + 64'h80_0000 + 64'(i);
        logic [AxiDataWidth-1:0] beat = dram_peek(a);
        if (beat[(a%32)*8+:8] != 8'd0) continue;
        absent++;
        if (absent <= 8) begin
          int unsigned part = i < map_units ? 0 : (i < map_units + 32 ? 1 : 2);
          int unsigned index = i < map_units ? i : (i < map_units + 32 ? i - map_units : i - map_units - 32);
          string where = "";
          foreach (u_flash.cell_spare[ppa]) begin
            spare_t sp = u_flash.cell_spare[ppa].spare;
            if (sp.stype == SpareCheckpoint && sp.seq == c && sp.flags == 3'(part) && sp.lba == index)
              where = {where, $sformatf(" 0x%h", ppa)};
          end
          names = {names, $sformatf(" part %0d unit %0d (on flash at%s)", part, index, where == "" ? " none" : where)};
        end
      end
      $display("%s: %0d of %0d presence bytes zero in rebuild's scratch:%s", when, absent, total, names);
    end
  endfunction

  // REBUILD_STATUS once DONE or FAILED, with the block not left hanging
  task automatic dura_wait_rebuild(input string when, input longint unsigned started, output logic [31:0] st);
    longint unsigned limit = 4 * longint'(watchdog_cycles) + 64'(geo_blocks) * 40000;
    logic [31:0] cycles_reg;
    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegRebuildStatus, st);
      if (cycle - started > limit) begin
        tb_error($sformatf("%s: rebuild not finished after %0d cycles, REBUILD_STATUS 0x%h", when, cycle - started, st));
        finish_test();
      end
    end while (!st[1] && !st[2]);
    reg_read(RegRebuildCycles, cycles_reg);
    if (st[1] && !st[2]) rebuild_cycles.push_back(cycles_reg);
    if (st[2] && st[11:8] == 4'd2) ckpt_parts_at_dies(when);
    $display("%s: REBUILD_STATUS 0x%h after %0d cycles", when, st, cycle - started);
  endtask

  // ---------------------------------------------------------------------------
  // Erase counts after a rebuild, exact. After a checkpoint, host writes over a hot range about half a superblock
  // wide keep GC erasing the same few superblocks, until some of them have been erased twice since the checkpoint
  // completed and are free (erased, no page-0 header since). After a flush and a cut with no die busy, every count in
  // the table image of rebuild's checkpoint and ERASE_COUNT must equal the erases the dies counted since format.
  task automatic test_power_erase_counts_exact();
    int unsigned base[int unsigned];
    int unsigned snap[int unsigned];
    int unsigned hot, count0, count, generation, twice_free = 0, lo = '1, hi = 0;
    int unsigned checked = 0, skipped = 0, wrong = 0, above = 0, below = 0, twice_checked = 0;
    longint unsigned start, started, last_c;
    logic [31:0] rd, st;
    bit busy;
    mix_t m;
    bring_up();
    for (int unsigned b = 2; b < geo_blocks; b++) base[b] = dies_erase_count(b);
    fill_all();
    wait_ckpt_done("power_erase_counts_exact");
    read_ckpt(count0, busy, last_c, generation);
    for (int unsigned b = 2; b < geo_blocks; b++) snap[b] = dies_erase_count(b);
    hot = u_flash.row_units_of(2) * geo_pages / 2;
    if (hot > geo_lba_count) hot = geo_lba_count;
    m = mix(hot, 90, 10, 0, 0, 0, 1);

    // a checkpoint that completes later moves the baseline (taken after completion, so it can only undercount)
    start = cycle;
    do begin
      for (int i = 0; i < 200; i++) begin
        if (u_host.stim_q.size() < 32) push_one(m);
        else @(posedge clk_i);
      end
      read_ckpt(count, busy, last_c, generation);
      if (count != count0 && !busy) begin
        count0 = count;
        for (int unsigned b = 2; b < geo_blocks; b++) snap[b] = dies_erase_count(b);
      end
      twice_free = 0;
      for (int unsigned b = 2; b < geo_blocks; b++)
        if (dies_erase_count(b) >= snap[b] + 2 && !u_flash.sb_header.exists(b)) twice_free++;
      if (cycle - start > 4000000) begin
        tb_error("power_erase_counts_exact: no free superblock erased twice since the last checkpoint in 4M cycles");
        finish_test();
      end
    end while (twice_free < 2);
    wait_idle("hot writes");
    flush_and_wait();
    start = cycle;
    u_flash.torn_blocks.delete();
    while (dies_busy() && cycle - start < 100000) @(negedge clk_i);
    read_ckpt(count, busy, last_c, generation);
    if (count != count0 || busy)
      $display("power_erase_counts_exact: a checkpoint ran during the flush, so superblocks erased twice since it are not counted below");
    twice_free = 0;
    for (int unsigned b = 2; b < geo_blocks; b++)
      if (count == count0 && !busy && dies_erase_count(b) >= snap[b] + 2 && !u_flash.sb_header.exists(b)) twice_free++;
    $display("power_erase_counts_exact: %0d free superblocks erased twice or more since the last checkpoint at the cut",
             twice_free);
    power_cut("free superblocks erased twice since the checkpoint");

    start_rebuild(started);
    dura_wait_rebuild("rebuild with erase counts", started, st);
    if (!st[1] || st[2]) begin
      tb_error($sformatf("power_erase_counts_exact: rebuild failed with info %0d", st[11:8]));
      finish_test();
    end
    check_map_table("rebuild with erase counts");
    for (int unsigned b = 2; b < geo_blocks; b++) begin
      logic [AxiDataWidth-1:0] entry = dram_peek(CkptBase + 64'(b) * 32);
      sb_state_e state = sb_state_e'(entry[2:0]);
      int unsigned dies = dies_erase_count(b) - base[b];
      int unsigned imaged = entry[31:16];
      if (dies < lo) lo = dies;
      if (dies > hi) hi = dies;
      if (u_flash.torn_blocks.exists(b) || !(state inside {SbFree, SbOpen, SbClosed, SbVictim})) begin
        skipped++;
        continue;
      end
      checked++;
      if (dies_erase_count(b) >= snap[b] + 2) twice_checked++;
      if (imaged == dies) continue;
      wrong++;
      if (imaged > dies) above++;
      else below++;
      if (wrong <= 8)
        tb_error($sformatf("power_erase_counts_exact: superblock %0d (%s) has erase count %0d in the rebuild's table image, the dies erased it %0d times since format (%0d since the checkpoint)",
                           b, state.name(), imaged, dies, dies_erase_count(b) - snap[b]));
    end
    reg_read(RegEraseCountLoHi, rd);
    $display("power_erase_counts_exact: %0d superblocks compared (%0d erased twice or more since the checkpoint), %0d skipped (torn or erasing), %0d wrong (%0d above, %0d below the dies); ERASE_COUNT %0d to %0d, dies %0d to %0d",
             checked, twice_checked, skipped, wrong, above, below, rd[15:0], rd[31:16], lo, hi);
    if (twice_checked == 0)
      tb_error("power_erase_counts_exact: no superblock erased twice since the checkpoint was compared, so the case was not produced");
    if (WearLevelEn && u_flash.torn_blocks.num() == 0 && (rd[15:0] != lo || rd[31:16] != hi))
      tb_error($sformatf("power_erase_counts_exact: ERASE_COUNT reads %0d to %0d, the dies' counts run from %0d to %0d",
                         rd[15:0], rd[31:16], lo, hi));
    reg_expect(RegStatus, 32'h1, 32'h1);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    readback_after_cut("rebuild with erase counts");
    report_power();
  endtask

  // ---------------------------------------------------------------------------
  // FORMAT written in the anchor step of a checkpoint that has just switched anchor superblocks: after the first
  // anchor in the new superblock and while the one it left is erased die by die. A cut then comes during that format,
  // at a drawn anchor erase of the format or at its first data erase. Rebuild must give the old map exactly (it
  // loads the newest anchor), fail with info 1 (no anchor), or find the formatted drive (format's own anchor). It must
  // never load an older checkpoint.
  task automatic test_power_format_anchor();
    int unsigned dies = geo_channels * geo_dies_per_channel;
    int unsigned outcome_old = 0, outcome_none = 0, outcome_formatted = 0;
    bring_up();
    for (int round = 0; round < int'(power_cuts); round++) begin
      int unsigned count0, count, generation, newest = 0, wait_erases, cut_erases;
      longint unsigned switches0, left_erases0, anchors0, data0, format_at = 0, start, started, last_c;
      int unsigned left;
      logic [31:0] st, gen, status;
      bit busy;
      string when = $sformatf("power_format_anchor round %0d", round);

      random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
      wait_idle(when);
      flush_and_wait();

      // checkpoints back to back until one switches anchor superblocks, then FORMAT after a drawn number of erases
      // of the superblock it left
      // odd rounds let one switch pass, so that both directions (to superblock 1 and back to 0) are written over
      switches0 = dura_switches + 64'(round % 2);
      wait_erases = $urandom_range(dies - 1);
      start = cycle;
      while (format_at == 0) begin
        request_checkpoint();
        read_ckpt(count0, busy, last_c, generation);
        count = count0;
        do begin
          @(posedge clk_i);
          if (dura_switches > switches0 && newest == 0) begin
            // the switching program is the anchor after the last completed one
            reg_read(RegAnchorGen, gen);
            newest = gen + 1;
            left = 1 - dura_switch_to;
            left_erases0 = dura_anchor_erases[left];
            anchors0 = u_flash.event_count("anchor_done");
            $display("[%0d] %s: switch to anchor superblock %0d seen at its page-0 program, generation %0d, waiting for %0d erases of superblock %0d",
                     cycle, when, dura_switch_to, newest, wait_erases, left);
          end
          if (newest != 0 && u_flash.event_count("anchor_done") > anchors0 &&
              dura_anchor_erases[left] - left_erases0 >= wait_erases) begin
            wait_cycles($urandom_range(0, u_flash.t_erase / 2));
            // still in the step while an erase of the superblock left is to come or on its die
            if (dura_anchor_erases[left] - left_erases0 >= dies &&
                cycle - dura_anchor_erase_at[left] > 64'(u_flash.t_erase)) begin
              tb_error($sformatf("%s: every erase of superblock %0d had ended before the FORMAT could be written", when,
                                 left));
              finish_test();
            end
            read_ckpt(count, busy, last_c, generation);
            reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
            format_at = cycle;
            $display("%s: FORMAT at %0d with %0d of the %0d erases of superblock %0d sent; CKPT_STATUS just before showed busy %0b and %0d completed (%0d before the request)",
                     when, format_at, dura_anchor_erases[left] - left_erases0, dies, left, busy, count, count0);
          end
          if (cycle - start > 64'(watchdog_cycles) * 20) begin
            tb_error($sformatf("%s: no anchor switch in %0d cycles", when, cycle - start));
            finish_test();
          end
          if (newest == 0 && (cycle & 255) == 0) read_ckpt(count, busy, last_c, generation);
        end while (format_at == 0 && (newest != 0 || count == count0 || busy));
      end
      $display("%s: FORMAT written %0d erases of superblock %0d into the switch to superblock %0d, newest anchor generation %0d",
               when, dura_anchor_erases[left] - left_erases0, left, dura_switch_to, newest);

      // cut at the drawn anchor erase of the format, or at its first data erase
      cut_erases = 1 + $urandom_range(2 * dies);
      anchors0 = dura_anchor_erases[0] + dura_anchor_erases[1];
      data0 = dura_data_erases;
      start = cycle;
      do begin
        @(posedge clk_i);
        if (cycle - start > 64'(watchdog_cycles) * 4) begin
          tb_error($sformatf("%s: the format erased nothing in %0d cycles", when, cycle - start));
          finish_test();
        end
      end while (dura_anchor_erases[0] + dura_anchor_erases[1] - anchors0 < cut_erases && dura_data_erases == data0);
      wait_cycles($urandom_range(0, u_flash.t_erase / 2));
      $display("%s: cut %0d cycles after FORMAT, %0d anchor and %0d data block erases sent since", when,
               cycle - format_at, dura_anchor_erases[0] + dura_anchor_erases[1] - anchors0, dura_data_erases - data0);
      power_cut("format in the anchor step of a switch");

      start_rebuild(started);
      dura_wait_rebuild(when, started, st);
      if (st[2]) begin
        if (st[11:8] != 4'd1)
          tb_error($sformatf("%s: rebuild failed with info %0d, expected the old map, info 1 or the formatted drive",
                             when, st[11:8]));
        outcome_none++;
        void'(ref_cut_finish());
        format_after_failure();
        continue;
      end
      reg_read(RegAnchorGen, gen);
      reg_read(RegStatus, status);
      // ANCHOR_GEN shows rebuild's own checkpoint, one above the anchor it loaded
      if (gen == newest + 1) begin
        outcome_old++;
        $display("%s: rebuild loaded the newest anchor (generation %0d)", when, newest);
        check_map_table(when);
        reg_expect(RegStatus, 32'h1, 32'h1);
        reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
        readback_after_cut(when);
      end else if (gen == 2) begin
        int unsigned mapped = 0;
        outcome_formatted++;
        $display("%s: rebuild loaded format's own checkpoint", when);
        check_map_table(when);
        foreach (map_snap[l]) if (map_snap[l] != PpaUnmapped) mapped++;
        if (mapped != 0) tb_error($sformatf("%s: %0d LBAs mapped on the formatted drive", when, mapped));
        // the model leaves its cut mode and starts over from an empty drive
        void'(ref_cut_finish());
        ref_reset(geo_lba_count);
        reg_expect(RegStatus, 32'h1, 32'h1);
        reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
        for (int unsigned l = 0; l < geo_lba_count; l++) begin
          u_host.push_read(l);
          feed(256);
        end
        wait_idle("read-back of the formatted drive");
      end else begin
        tb_error($sformatf("%s: rebuild loaded anchor generation %0d, neither the newest (%0d) nor format's (1)", when,
                           gen - 1, newest));
        finish_test();
      end
    end
    $display("power_format_anchor: %0d rounds, old map %0d, no anchor %0d, formatted drive %0d", power_cuts, outcome_old,
             outcome_none, outcome_formatted);
    report_power();
  endtask

  // ---------------------------------------------------------------------------
  // Power cuts on a drive with factory-bad blocks. The die model fails the test on any operation on a factory-bad
  // block (checked here first with a deliberate header), so every rebuild must leave those planes alone, and each
  // must give the exact map.
  task automatic test_power_bad_blocks();
    int unsigned hits0, bad_in_use = 0, bad_used = 0, key = '1;
    fop_hdr_t h;
    foreach (bad_block[k]) if ((k >> 8) >= 2 && key == '1) key = k;
    if (key == '1) begin
      tb_error("power_bad_blocks: no factory-bad block outside the anchor superblocks (+bad_blocks)");
      finish_test();
    end

    // a read of one unit of the bad plane must trip the die model's check
    h = '0;
    h.opcode = FopRead;
    h.die = die_t'((key >> 2) & 8'h3F);
    h.op_id = FlashOpIdWidth'(SysOpBase + ((key >> 2) & 8'h3F));
    h.block = BlockWidth'(key >> 8);
    h.plane_mask = NumPlanes'(1) << (key & 3);
    h.unit_mask = DiePageUnits'(1) << (4 * (key & 3));
    hits0 = expected_hits;
    errors_expected = 1;
    u_flash.check_header(h.die[2:0], h);
    errors_expected = 0;
    $display("power_bad_blocks: a read of factory-bad block %0d die %0d plane %0d tripped %0d die-model checks",
             key >> 8, (key >> 2) & 8'h3F, key & 3, expected_hits - hits0);
    if (expected_hits - hits0 != 1) tb_error("power_bad_blocks: the die model does not flag a read of a factory-bad block");

    bring_up();
    fill_all();
    for (int round = 0; round < int'(power_cuts); round++) begin
      longint unsigned at = cycle + $urandom_range(cut_min, cut_max);
      traffic_until_cut(mix(geo_lba_count, 70, 20, 2, 3, 5, 16), CutAtCycle, "", at, 64'(cut_max) * 4);
      if (round == 0) begin
        foreach (bad_block[k]) begin
          if ((k >> 8) < 2 || !u_flash.die_in_use((k >> 2) & 8'h3F)) continue;
          bad_in_use++;
          if (u_flash.sb_header.exists(k >> 8)) bad_used++;
        end
        $display("power_bad_blocks: %0d factory-bad planes outside the anchors, %0d of them in superblocks with a header at the first cut",
                 bad_in_use, bad_used);
        if (bad_used == 0) tb_error("power_bad_blocks: no superblock with a factory-bad plane was in use at the cut");
      end
      power_cut($sformatf("drawn cycle with factory-bad blocks, round %0d", round));
      rebuild_and_check($sformatf("rebuild %0d with factory-bad blocks", round));
    end
    report_power();
  endtask

  // ---------------------------------------------------------------------------
  // A long series of cuts, each while an anchor program is on its die. Every rebuild must give the exact map, and
  // no plane of an anchor superblock may be marked bad without a program or erase failure reported by the dies.
  task automatic test_power_anchor_series();
    int unsigned unexplained = 0, switches = 0;
    longint unsigned switches0;
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 70, 20, 2, 4, 4, 16);
    switches0 = dura_switches;
    for (int round = 0; round < int'(power_cuts); round++) begin
      string when = $sformatf("power_anchor_series cut %0d", round);
      int on_die = -1;
      random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
      request_checkpoint();
      traffic_until_cut(m, CutAtEvent, "anchor_accept", u_flash.event_count("anchor_accept") + 1, 2000000);
      wait_cycles($urandom_range(0, u_flash.t_prog / 2));
      for (int d = 0; d < NumDies; d++)
        if (u_flash.main_op[d].active && u_flash.main_op[d].hdr.opcode == FopProgram && u_flash.main_op[d].hdr.block < 2)
          on_die = d;
      if (on_die < 0) tb_error($sformatf("%s: no anchor program on a die at the cut", when));
      power_cut($sformatf("anchor program on die %0d, superblock %0d page %0d", on_die, dura_anchor_block,
                          dura_anchor_page));
      rebuild_and_check(when);
      unexplained += anchor_rows_unexplained(when);
    end
    switches = dura_switches - switches0;
    $display("power_anchor_series: %0d cuts during anchor programs, %0d anchor superblock switches, %0d anchor planes marked bad without a reported failure",
             power_cuts, switches, unexplained);
    if (power_cuts < 12) tb_error("power_anchor_series: fewer than 12 cuts (+cuts)");
    report_power();
  endtask

  task automatic run_durability_test(input string name);
    case (name)
      "power_erase_counts_exact": test_power_erase_counts_exact();
      "power_format_anchor": test_power_format_anchor();
      "power_bad_blocks": test_power_bad_blocks();
      "power_anchor_series": test_power_anchor_series();
      default: tb_error($sformatf("unknown durability test %s", name));
    endcase
  endtask
