// Retirement tests of the failure handling, included in hsw_tb_top

  // ---------------------------------------------------------------------------
  // Flash-port monitor: failed programs, footer programs and the journal's retirement records
  bit retire_mon_on = 0;
  bit mon_in_packet[NumChannels];
  fop_hdr_t mon_hdr[NumChannels];
  bit mon_footer[NumChannels];
  bit mon_sts_first[NumChannels] = '{default: 1'b1};
  fop_hdr_t mon_ops[int unsigned];
  bit mon_op_footer[int unsigned];
  bit mon_sb_failed[int unsigned];
  bit mon_sb_footed[int unsigned];
  int unsigned mon_footers_after_fail = 0;
  int unsigned mon_footers = 0;
  int unsigned mon_lives_failed = 0;
  int unsigned mon_lives_failed_footed = 0;
  logic [31:0] mon_retire_recs[$];

  // A superblock life ends at its first erase request
  function automatic void mon_end_life(int unsigned block);
    if (mon_sb_failed.exists(block)) begin
      mon_lives_failed++;
      if (mon_sb_footed.exists(block)) mon_lives_failed_footed++;
    end
    mon_sb_failed.delete(block);
    mon_sb_footed.delete(block);
  endfunction

  // Retirement records of a journal unit, read from DRAM when its program is sent
  function automatic void mon_journal_unit(longint unsigned addr);
    for (int w = 0; w < int'(UnitBeats); w++) begin
      jrnl_rec_t rec = jrnl_rec_t'(u_dram.peek(addr + 64'(w) * 32));
      if (rec.rtype == JrnlRetire) begin
        mon_retire_recs.push_back({rec.a[11:0], rec.b[7:0], rec.c[11:0]});
      end
    end
  endfunction

  function automatic void mon_packet(int unsigned c);
    fop_hdr_t h = mon_hdr[c];
    if (h.opcode == FopErase) begin
      mon_end_life(h.block);
    end else if (h.opcode == FopProgram) begin
      mon_ops[h.op_id] = h;
      mon_op_footer[h.op_id] = mon_footer[c];
      if (mon_footer[c]) begin
        mon_footers++;
        mon_sb_footed[h.block] = 1;
        if (mon_sb_failed.exists(h.block)) begin
          mon_footers_after_fail++;
          if (mon_footers_after_fail <= 3)
            tb_error($sformatf("retire: footer of superblock %0d sent to die %0d page %0d after a program in it failed",
                               h.block, h.die, h.page));
        end
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && retire_mon_on) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid[c] && fop_req_ready[c]) begin
          if (!mon_in_packet[c]) begin
            mon_hdr[c] = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
            mon_footer[c] = 0;
            if (fop_req[c].last) mon_packet(c);
            else mon_in_packet[c] = 1;
          end else begin
            fop_unit_t u;
            u = fop_unit_t'(fop_req[c].data);
            if (mon_hdr[c].opcode == FopProgram && mon_hdr[c].block >= 2) begin
              if (u.spare.stype == SpareFooter) mon_footer[c] = 1;
              if (u.spare.stype == SpareJournal && u.data_ref.kind == DataRefDram) mon_journal_unit(u.data_ref.addr);
            end
            if (fop_req[c].last) begin
              mon_in_packet[c] = 0;
              mon_packet(c);
            end
          end
        end
        if (fop_sts_valid[c] && fop_sts_ready[c]) begin
          if (mon_sts_first[c]) begin
            fop_sts_hdr_t sh;
            sh = fop_sts_hdr_t'(fop_sts[c].data[FopStsHdrWidth-1:0]);
            if (mon_ops.exists(sh.op_id)) begin
              fop_hdr_t h;
              h = mon_ops[sh.op_id];
              if (sh.result == FopProgramFail && h.block >= 2 && !mon_op_footer[sh.op_id]) mon_sb_failed[h.block] = 1;
              mon_ops.delete(sh.op_id);
            end
          end
          mon_sts_first[c] = fop_sts[c].last;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Program failures in open superblocks: no footer follows a failed data, pad or system program of the same
  // superblock life, and the superblocks without failures still get theirs
  task automatic test_retire_no_footer();
    retire_mon_on = 1;
    fail_bring_up();
    fill_all();
    random_traffic(num_cmds, geo_lba_count, 80, 10, 0, 2, 2, 1);
    u_host.push_flush();
    wait_idle("traffic with program failures");
    fail_check("retire_no_footer");
    $display("retire_no_footer: %0d footer programs, %0d superblock lives ended after a failure, %0d of them with a footer, %0d footers after a failure",
             mon_footers, mon_lives_failed, mon_lives_failed_footed, mon_footers_after_fail);
    if (mon_footers == 0) tb_error("retire_no_footer: no footer was programmed");
    if (mon_lives_failed == 0) tb_error("retire_no_footer: no superblock with a failed program was erased again");
  endtask

  // Erase failures outside format are journaled: one retirement record per failed plane with drop page 0, in a
  // journal unit sent to the dies before the end of the test
  task automatic test_retire_erase_journal();
    int unsigned first;
    int unsigned failures = 0;
    int unsigned found = 0;
    retire_mon_on = 1;
    fail_bring_up();
    first = erase_fail_log.size();
    fill_all();
    random_traffic(num_cmds, geo_lba_count, 80, 10, 0, 2, 0, 1);
    u_host.push_flush();
    wait_idle("traffic with erase failures");
    // the last failures may still be on their way through the bad-block row and the journal
    wait_cycles(5000);
    u_host.push_flush();
    wait_idle("flush after the erase failures");
    fail_check("retire_erase_journal", 0);
    for (int i = int'(first); i < erase_fail_log.size(); i++) begin
      logic [31:0] want = {erase_fail_log[i][21:10], erase_fail_log[i][27:22], erase_fail_log[i][29:28], 12'h000};
      int k[$];
      // anchor blocks are erased by the checkpoint engine, not by the superblock manager
      if (erase_fail_log[i][21:10] < 2) continue;
      failures++;
      k = mon_retire_recs.find_first_index(x) with (x == want);
      if (k.size() != 0) found++;
      else if (failures - found <= 3)
        tb_error($sformatf("retire_erase_journal: no retirement record with page 0 for the erase failure of die %0d plane %0d block %0d",
                           erase_fail_log[i][27:22], erase_fail_log[i][29:28], erase_fail_log[i][21:10]));
    end
    $display("retire_erase_journal: %0d plane erase failures after format, %0d with a journaled retirement record, %0d retirement records in journal programs",
             failures, found, mon_retire_recs.size());
    if (failures == 0) tb_error("retire_erase_journal: no erase failure after format");
    if (found != failures)
      tb_error($sformatf("retire_erase_journal: %0d of %0d erase failures journaled", found, failures));
  endtask

  // Footer programs fail, then a flush and cuts: rebuild scans a superblock whose footer does not read whole
  task automatic test_retire_footer_cut();
    retire_mon_on = 1;
    bring_up();
    fill_all();
    for (int cut = 0; cut < int'(power_cuts); cut++) begin
      random_traffic(num_cmds, geo_lba_count, 80, 10, 0, 2, 0, 1);
      flush_and_wait();
      power_cut($sformatf("after footer failures, cut %0d", cut + 1));
      rebuild_and_check($sformatf("rebuild %0d after footer failures", cut + 1));
    end
    $display("retire_footer_cut: %0d footer programs sent, %0d plane program failures", mon_footers,
             prog_fail_log.size());
    if (prog_fail_log.size() == 0) tb_error("retire_footer_cut: no footer program failed");
    report_power();
  endtask

  // ---------------------------------------------------------------------------
  // Cuts during anchor programs, one in every power cycle. A torn anchor unit only moves the next anchor page past
  // it, so the rows of the anchor superblocks must keep exactly their factory-bad planes however many cuts come, and
  // every rebuild must give the exact map.

  // Factory-bad planes of one superblock, from the testbench's own list
  function automatic logic [255:0] factory_row(int unsigned sb);
    logic [255:0] row = '0;
    foreach (bad_block[k]) if ((k >> 8) == sb) row[k & 8'hFF] = 1'b1;
    return row;
  endfunction

  // An anchor program running on a die
  function automatic bit anchor_in_flight();
    for (int d = 0; d < NumDies; d++) begin
      if (u_flash.main_op[d].active && u_flash.main_op[d].hdr.opcode == FopProgram && u_flash.main_op[d].hdr.block < 2)
        return 1;
    end
    return 0;
  endfunction

  task automatic check_anchor_rows(input string when);
    for (int sb = 0; sb < 2; sb++) begin
      logic [255:0] row = dram_peek(BbtBase + 64'(sb) * 32);
      if (row != factory_row(sb))
        tb_error($sformatf("%s: bad-block row of anchor superblock %0d is 0x%h, its factory-bad planes are 0x%h", when,
                           sb, row, factory_row(sb)));
    end
  endtask

  task automatic test_retire_anchor_cuts();
    mix_t m;
    int unsigned torn_anchors = 0;
    int unsigned generation;
    int unsigned count;
    bit busy;
    longint unsigned last_c;
    bring_up();
    m = mix(geo_lba_count, 70, 20, 2, 4, 4, 16);
    for (int cut = 0; cut < int'(power_cuts); cut++) begin
      longint unsigned torn0 = u_flash.torn_programs;
      longint unsigned done0;
      random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
      request_checkpoint();
      traffic_until_cut(m, CutAtEvent, "anchor_accept", u_flash.event_count("anchor_accept") + 1, 500000);
      done0 = u_flash.event_count("anchor_done");
      wait_cycles($urandom_range(1, u_flash.t_prog / 2));
      if (!anchor_in_flight() || u_flash.event_count("anchor_done") != done0) begin
        tb_error($sformatf("retire_anchor_cuts: cut %0d came with no anchor program running on a die", cut + 1));
      end else begin
        torn_anchors++;
      end
      power_cut($sformatf("anchor program on the die, cut %0d", cut + 1));
      if (u_flash.torn_programs == torn0) tb_error($sformatf("retire_anchor_cuts: cut %0d tore no program", cut + 1));
      rebuild_and_check($sformatf("rebuild %0d after a torn anchor", cut + 1));
      check_anchor_rows($sformatf("rebuild %0d after a torn anchor", cut + 1));
    end
    read_ckpt(count, busy, last_c, generation);
    $display("retire_anchor_cuts: %0d cuts, %0d of them during an anchor program, ANCHOR_GEN %0d at the end", power_cuts,
             torn_anchors, generation);
    if (torn_anchors != power_cuts) tb_error("retire_anchor_cuts: not every cut tore an anchor program");
    report_power();
  endtask

  // Power cuts with factory-bad planes, one of them the plane that anchors of superblock 1 would take first. The dies
  // treat any operation on a factory-bad block as an error, so every read of rebuild must leave those planes out.
  task automatic test_retire_bad_cut();
    mix_t m;
    bad_block[block_key(1, 0, 0)] = 1;
    bring_up();
    fill_all();
    m = mix(geo_lba_count, 70, 20, 2, 3, 5, 16);
    for (int cut = 0; cut < int'(power_cuts); cut++) begin
      if (cut % 2 == 0) begin
        traffic_until_cut(m, CutAtCycle, "", cycle + $urandom_range(cut_min, cut_max), 64'(cut_max) * 4);
        power_cut($sformatf("drawn cycle with factory-bad planes, cut %0d", cut + 1));
      end else begin
        request_checkpoint();
        traffic_until_cut(m, CutAtEvent, "anchor_accept", u_flash.event_count("anchor_accept") + 1, 500000);
        wait_cycles($urandom_range(1, u_flash.t_prog / 2));
        power_cut($sformatf("anchor program with factory-bad planes, cut %0d", cut + 1));
      end
      rebuild_and_check($sformatf("rebuild %0d with factory-bad planes", cut + 1));
      check_anchor_rows($sformatf("rebuild %0d with factory-bad planes", cut + 1));
    end
    report_power();
  endtask

  task automatic run_retire_test(input string name);
    case (name)
      "retire_no_footer": test_retire_no_footer();
      "retire_erase_journal": test_retire_erase_journal();
      "retire_footer_cut": test_retire_footer_cut();
      "retire_anchor_cuts": test_retire_anchor_cuts();
      "retire_bad_cut": test_retire_bad_cut();
      default: tb_error($sformatf("unknown retirement test %s", name));
    endcase
  endtask
