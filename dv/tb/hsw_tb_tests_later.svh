  // ---------------------------------------------------------------------------
  // Settings written for a later format or rebuild, and rebuild's scratch slots

  // Next format's bad-block table, clear of every other DRAM area of the testbench
  localparam longint unsigned LaterBbtBase = 64'h00_0310_0000;

  // Flash-port monitor: read ops per superblock since its last erase, GC reads per die-page, and the DRAM places
  // that journal units are read into
  bit later_req_header[NumChannels];
  fop_hdr_t later_hdr[NumChannels];
  int unsigned later_beat[NumChannels];

  int unsigned later_reads[int unsigned];
  int unsigned later_host_reads[int unsigned];
  bit later_gc_read[int unsigned];
  int unsigned later_gc_diepage[longint unsigned];
  int unsigned later_life[int unsigned];
  longint unsigned later_split_reads = 0;
  longint unsigned later_split_in_target = 0;
  longint unsigned later_host_crossings = 0;
  longint unsigned later_gc_crossings = 0;
  int unsigned later_refresh_level = 0;
  int unsigned later_target = '1;
  longint unsigned later_target_cross_at = 0;
  longint unsigned later_target_erase_at = 0;

  bit later_journal_watch = 0;
  longint unsigned later_journal_dests[$];
  longint unsigned later_scratch_strays = 0;

  // A die-page is named within one life of its superblock, so an erase starts its GC reads afresh
  function automatic longint unsigned later_diepage_key(fop_hdr_t h);
    longint unsigned life = later_life.exists(h.block) ? 64'(later_life[h.block]) : 0;
    return (life << 40) | (64'(h.block) << 24) | (64'(h.page) << 8) | 64'(h.die);
  endfunction

  function automatic void later_request(fop_hdr_t h);
    if (h.opcode == FopErase) begin
      later_reads[h.block] = 0;
      later_host_reads[h.block] = 0;
      later_gc_read.delete(h.block);
      later_life[h.block] = (later_life.exists(h.block) ? later_life[h.block] : 0) + 1;
      if (h.block == later_target && later_target_cross_at != 0 && later_target_erase_at == 0)
        later_target_erase_at = cycle;
    end else if (h.opcode == FopRead) begin
      bit is_gc = h.op_id < HostReadOpBase;
      bit is_host = h.op_id >= HostReadOpBase && h.op_id < SysOpBase;
      later_reads[h.block] = (later_reads.exists(h.block) ? later_reads[h.block] : 0) + 1;

      // a second GC read of one die-page before its erase is a part of a split read
      if (is_gc) begin
        longint unsigned key = later_diepage_key(h);
        later_gc_diepage[key] = (later_gc_diepage.exists(key) ? later_gc_diepage[key] : 0) + 1;
        if (later_gc_diepage[key] == 2) begin
          later_split_reads++;
          if (h.block == later_target) later_split_in_target++;
        end
      end

      // interface.rst, Wear leveling and refresh: the read that brings the count to REFRESH_READS forces a refresh
      // victim, and a request for a superblock that is already a victim is dropped. The block counts a read when it
      // sends it, and a host read can wait in its die's queue while a GC read of the same superblock goes out on an
      // idle die, so the order seen here is not the block's. We count a crossing in each life of a superblock in
      // which host reads alone reach the threshold, and one where GC reads are needed to reach it as a victim's.
      if (is_host) begin
        later_host_reads[h.block] = (later_host_reads.exists(h.block) ? later_host_reads[h.block] : 0) + 1;
        if (later_refresh_level != 0 && later_host_reads[h.block] == later_refresh_level) begin
          later_host_crossings++;
          if (h.block == later_target) later_target_cross_at = cycle;
        end
      end
      if (later_refresh_level != 0 && later_reads[h.block] == later_refresh_level &&
          (!later_host_reads.exists(h.block) || later_host_reads[h.block] < later_refresh_level))
        later_gc_crossings++;
      if (is_gc) later_gc_read[h.block] = 1;
    end
  endfunction

  // Read units with a DRAM destination: journal units must land in the journal slots of rebuild scratch, and
  // nothing else may
  function automatic void later_unit(fop_hdr_t h, int unsigned index, fop_unit_t unit);
    int unsigned u = 0;
    int unsigned n = 0;
    int unsigned ppa;
    longint unsigned dest;
    longint unsigned slots_lo = RebuildBase + 8192;
    longint unsigned slots_hi = RebuildBase + 8192 + 32 * 4096;
    bit journal;
    if (!later_journal_watch || h.opcode != FopRead || unit.data_ref.kind != DataRefDram) return;
    for (int i = 0; i < DiePageUnits; i++) begin
      if (h.unit_mask[i]) begin
        if (n == index) u = i;
        n++;
      end
    end
    ppa = make_ppa(h.block, h.page, h.die, u / 4, u % 4);
    dest = 64'(unit.data_ref.addr);
    journal = u_flash.cell_spare.exists(ppa) && u_flash.cell_spare[ppa].spare.stype == SpareJournal;
    if (journal) later_journal_dests.push_back(dest);
    else if (dest >= slots_lo && dest < slots_hi) later_scratch_strays++;
  endfunction

  always @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!rst_ni) begin
        later_req_header[ch] = 1;
      end else if (fop_req_valid[ch] && fop_req_ready[ch]) begin
        if (later_req_header[ch]) begin
          later_hdr[ch] = fop_hdr_t'(fop_req[ch].data[FopHdrWidth-1:0]);
          later_beat[ch] = 0;
          later_request(later_hdr[ch]);
        end else begin
          later_unit(later_hdr[ch], later_beat[ch], fop_unit_t'(fop_req[ch].data));
          later_beat[ch]++;
        end
        later_req_header[ch] = fop_req[ch].last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FORMAT while an erase of a data superblock has 4,000 cycles left and no status waits at the channels, with
  // today's rows copied to the next format's base
  task automatic later_bbt_drain_format(input mix_t m, output longint unsigned units_at_format[4],
                                        output longint unsigned format_cycle);
    longint unsigned start = cycle;
    forever begin
      bit erasing = 0;
      int unsigned quiet = 0;
      while (u_host.stim_q.size() < 48) push_one(m);
      @(posedge clk_i);
      for (int d = 0; d < NumDies; d++)
        if (u_flash.main_op[d].active && u_flash.main_op[d].hdr.opcode == FopErase && u_flash.main_op[d].hdr.block >= 2 &&
            u_flash.main_op[d].end_cycle >= cycle + 4000)
          erasing = 1;
      while (erasing && quiet < 8 && cycle - start <= 2000000) begin
        bit pending = 0;
        for (int c = 0; c < NumChannels; c++) if (u_flash.sts_q[c].size() != 0 || u_flash.sending[c]) pending = 1;
        quiet = pending ? 0 : quiet + 1;
        if (quiet < 8) @(posedge clk_i);
      end
      if (erasing && quiet == 8) break;
      if (cycle - start > 2000000) begin
        tb_error("later_bbt_drain_fail: no erase of a data superblock started within 2,000,000 cycles");
        finish_test();
      end
    end
    u_host.stim_q.delete();

    for (int unsigned sb = 0; sb < geo_blocks; sb++)
      u_dram.poke(LaterBbtBase + 64'(sb) * 32, dram_peek(BbtBase + 64'(sb) * 32));
    reg_write(RegBbtBaseLo, LaterBbtBase[31:0]);
    reg_write(RegBbtBaseHi, 32'(LaterBbtBase[39:32]));
    units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b1});
    format_cycle = cycle;
  endtask

  // The next program and the next erase that finish on the dies while the ports are held fail on their lowest
  // plane (the hold and the datapath reset are taken from the testbench's probes of the format sequencer)
  task automatic later_bbt_drain_inject(input longint unsigned format_cycle, ref logic [31:0] failures[$],
                                        output longint unsigned reset_cycle);
    int unsigned erase_log0, prog_log0;
    while (!u_dut.u_format_ctrl.hold_q) begin
      @(posedge clk_i);
      if (cycle - format_cycle > 4 * longint'(watchdog_cycles)) begin
        tb_error("later_bbt_drain_fail: the format never reached its drain");
        finish_test();
      end
    end
    erase_log0 = erase_fail_log.size();
    prog_log0 = prog_fail_log.size();
    u_flash.force_erase_fail = 1;
    u_flash.force_fail_kind.push_back("any");
    while (u_dut.core_rst_n) @(posedge clk_i);
    reset_cycle = cycle;
    u_flash.force_erase_fail = 0;
    u_flash.force_fail_kind.delete();
    for (int i = int'(erase_log0); i < erase_fail_log.size(); i++) failures.push_back(erase_fail_log[i]);
    for (int i = int'(prog_log0); i < prog_fail_log.size(); i++) failures.push_back(prog_fail_log[i]);
    $display("later_bbt_drain_fail: FORMAT at cycle %0d with BBT_BASE moved to 0x%h, datapath reset at %0d, %0d erase and %0d program failures in the drain",
             format_cycle, LaterBbtBase, reset_cycle, erase_fail_log.size() - erase_log0,
             prog_fail_log.size() - prog_log0);
    if (erase_fail_log.size() == erase_log0 || prog_fail_log.size() == prog_log0)
      tb_error("later_bbt_drain_fail: a program and an erase did not both fail in the drain, so the case did not arise");
  endtask

  // The next erase of a data superblock fails on its lowest plane. Once the manager has sent that row's write to the
  // old base and DRAM has not answered it, firmware copies the rows to the next format's base, where it also marks
  // the first other plane of that die which the row leaves good. BBT_BASE is written ahead, which is allowed at any
  // time and leaves the running drive alone.
  task automatic bbt_row_in_flight(input mix_t m, ref logic [31:0] failures[$], output int unsigned extra_block,
                                   output int unsigned extra_die, output int extra_plane);
    longint unsigned start;
    int unsigned erase_log0 = erase_fail_log.size();
    int unsigned block, die, plane;
    logic [AxiDataWidth-1:0] row;
    reg_write(RegBbtBaseLo, LaterBbtBase[31:0]);
    reg_write(RegBbtBaseHi, 32'(LaterBbtBase[39:32]));
    u_flash.force_erase_fail = 1;
    start = cycle;
    while (erase_fail_log.size() == erase_log0) begin
      while (u_host.stim_q.size() < 48) push_one(m);
      @(posedge clk_i);
      if (cycle - start > 2000000) begin
        tb_error("later_bbt_drain_fail: no erase of a data superblock finished within 2,000,000 cycles");
        finish_test();
      end
    end
    failures.push_back(erase_fail_log[erase_log0]);
    block = erase_fail_log[erase_log0][21:10];
    die = erase_fail_log[erase_log0][27:22];
    plane = erase_fail_log[erase_log0][29:28];
    while (!(u_dut.u_sbm.u_bbt.reads_blocked_o && !u_dut.u_sbm.u_bbt.row_next_o &&
             u_dut.u_sbm.u_bbt.row_sb_o == sb_id_t'(block))) begin
      while (u_host.stim_q.size() < 48) push_one(m);
      @(posedge clk_i);
      if (cycle - start > 2000000) begin
        tb_error($sformatf("later_bbt_drain_fail: the row of superblock %0d was never written", block));
        finish_test();
      end
    end
    u_host.stim_q.delete();

    for (int unsigned sb = 0; sb < geo_blocks; sb++)
      u_dram.poke(LaterBbtBase + 64'(sb) * 32, dram_peek(BbtBase + 64'(sb) * 32));
    row = dram_peek(LaterBbtBase + 64'(block) * 32);
    extra_block = block;
    extra_die = die;
    extra_plane = -1;
    for (int p = NumPlanes - 1; p >= 0; p--) if (p != int'(plane) && !row[die * 4 + p]) extra_plane = p;
    if (extra_plane >= 0) begin
      row[die * 4 + extra_plane] = 1'b1;
      u_dram.poke(LaterBbtBase + 64'(block) * 32, row);
    end
    $display("later_bbt_drain_fail: erase of superblock %0d failed on die %0d plane %0d, rows copied with its write on the way, plane %0d marked by firmware",
             block, die, plane, extra_plane);
  endtask

  // ---------------------------------------------------------------------------
  // RC2. Firmware moves the bad-block table for the next format, copying the rows to a new base and writing
  // BBT_BASE before the FORMAT. A program and an erase then fail while the old drive drains. The documents say that
  // the format leaves such a plane out of its erases and that the new drive never programs it (interface.rst,
  // Formatting again), so its row must reach the table that the new drive uses.
  //
  // With +bbt_in_flight the erase fails before the FORMAT instead, and firmware copies the rows and writes the
  // FORMAT while that row's write is on its way to the old table, so the copy misses it. Firmware also marks one
  // more plane of that superblock in the new table, which the block must keep.
  task automatic test_later_bbt_drain_fail();
    logic [31:0] st;
    longint unsigned start, format_cycle, reset_cycle;
    longint unsigned units_at_format[4];
    longint unsigned units_now[4];
    int unsigned erased_before[int unsigned];
    logic [31:0] failures[$];
    bit erased_again = 0;
    bit in_flight = $test$plusargs("bbt_in_flight");
    string when = in_flight ? "before the FORMAT" : "in the drain";
    int extra_plane = -1;
    int unsigned extra_block, extra_die;
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 70, 20, 5, 0, 0, 4);
    fill_all();

    // overwrite until GC runs
    start = cycle;
    do begin
      random_traffic(200, geo_lba_count, 70, 20, 5, 0, 0, 4);
      reg_read(RegStatus, st);
      if (cycle - start > 3000000) begin
        tb_error("later_bbt_drain_fail: GC did not start within 3,000,000 cycles");
        finish_test();
      end
    end while (!st[2]);

    if (in_flight) begin
      bbt_row_in_flight(m, failures, extra_block, extra_die, extra_plane);
      units_at_format = '{st_host_units, st_gc_units, st_pad_units, st_other_units};
      reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b1});
      format_cycle = cycle;
      if (!(u_dut.u_sbm.u_bbt.reads_blocked_o && !u_dut.u_sbm.u_bbt.row_next_o))
        tb_error("later_bbt_drain_fail: the row write at the old base was answered before the FORMAT write, so the case did not arise");
      while (u_dut.core_rst_n) begin
        @(posedge clk_i);
        if (cycle - format_cycle > 4 * longint'(watchdog_cycles)) begin
          tb_error("later_bbt_drain_fail: the format never reset the datapath");
          finish_test();
        end
      end
      reset_cycle = cycle;
      $display("later_bbt_drain_fail: FORMAT at cycle %0d with BBT_BASE moved to 0x%h while the row of an erase failure was on its way, datapath reset at %0d",
               format_cycle, LaterBbtBase, reset_cycle);

      // the new drive treats firmware's extra plane as factory-bad, so the dies now do too
      if (extra_plane >= 0) begin
        bad_block[block_key(extra_block, extra_die, extra_plane)] = 1;
        u_flash.layout_forget();
      end
    end else begin
      later_bbt_drain_format(m, units_at_format, format_cycle);
      later_bbt_drain_inject(format_cycle, failures, reset_cycle);
    end
    foreach (failures[i]) begin
      int unsigned key = block_key(failures[i][21:10], failures[i][27:22], failures[i][29:28]);
      erased_before[key] = u_flash.erase_number.exists(key) ? u_flash.erase_number[key] : 0;
    end
    if (extra_plane >= 0) begin
      int unsigned key = block_key(extra_block, extra_die, extra_plane);
      erased_before[key] = u_flash.erase_number.exists(key) ? u_flash.erase_number[key] : 0;
    end

    while (u_host.outstanding.num() != 0 || u_host.copy_q.size() != 0 || u_host.copydone_q.size() != 0) @(posedge clk_i);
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
        tb_error($sformatf("later_bbt_drain_fail: not ready %0d cycles after the FORMAT write, STATUS 0x%h",
                           cycle - format_cycle, st));
        finish_test();
      end
    end while (!st[0]);
    formatted = 1;
    foreach (host_buf[h])
      if (is_write_handle(h)) begin
        host_buf.delete(h);
        host_released[h] = 1;
      end
    u_host.trims_unjournaled.delete();

    // each failed plane: marked in the table at the new base, and left alone by the format
    foreach (failures[i]) begin
      int unsigned block = failures[i][21:10];
      int unsigned die = failures[i][27:22];
      int unsigned plane = failures[i][29:28];
      int unsigned key = block_key(block, die, plane);
      logic [AxiDataWidth-1:0] row_new = dram_peek(LaterBbtBase + 64'(block) * 32);
      logic [AxiDataWidth-1:0] row_old = dram_peek(BbtBase + 64'(block) * 32);
      int unsigned erased_now = u_flash.erase_number.exists(key) ? u_flash.erase_number[key] : 0;
      $display("later_bbt_drain_fail: superblock %0d die %0d plane %0d failed %s, row bit %0d at the old base and %0d at the new, erases %0d before the format and %0d after",
               block, die, plane, when, row_old[die*4+plane], row_new[die*4+plane], erased_before[key], erased_now);
      if (!row_new[die*4+plane])
        tb_error($sformatf("later_bbt_drain_fail: the row of superblock %0d at the new BBT_BASE does not mark die %0d plane %0d, which failed %s",
                           block, die, plane, when));
      if (erased_now != erased_before[key]) begin
        erased_again = 1;
        tb_error($sformatf("later_bbt_drain_fail: the format erased superblock %0d on die %0d plane %0d, which failed %s",
                           block, die, plane, when));
      end
    end

    // the plane that firmware marked in the new table only
    if (extra_plane >= 0) begin
      int unsigned key = block_key(extra_block, extra_die, extra_plane);
      logic [AxiDataWidth-1:0] row_new = dram_peek(LaterBbtBase + 64'(extra_block) * 32);
      int unsigned erased_now = u_flash.erase_number.exists(key) ? u_flash.erase_number[key] : 0;
      if (!row_new[extra_die*4+extra_plane])
        tb_error($sformatf("later_bbt_drain_fail: the row of superblock %0d at the new BBT_BASE lost die %0d plane %0d, which firmware marked there",
                           extra_block, extra_die, extra_plane));
      if (erased_now != erased_before[key])
        tb_error($sformatf("later_bbt_drain_fail: the format erased superblock %0d on die %0d plane %0d, which firmware marked bad in the new table",
                           extra_block, extra_die, extra_plane));
    end

    // A failed plane that the format erased is in the new drive's pool, and every later use of it repeats the case,
    // so the new drive is not run then
    if (erased_again) begin
      skip_final = 1;
      return;
    end
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    fill_all();
    random_traffic(num_cmds, geo_lba_count, 60, 30, 2, 3, 5, 4);
    wait_idle("traffic after the format");
  endtask

  // ---------------------------------------------------------------------------
  // RC3. A drive formatted on one geometry is rebuilt with another (+rebuild_blocks, +rebuild_ch_die) after a cut.
  // The checkpoint record holds no geometry, and the documents do not say what START must do then. We take what a
  // user would expect: the block refuses the START or fails the rebuild, or else the rebuilt drive reads every LBA
  // as the cut allows. Every LBA is written and flushed after the format's checkpoint, so none of it is in a map
  // table image and all of it comes from the replay.
  task automatic test_later_rebuild_geometry();
    int unsigned rebuild_blocks = 0;
    int unsigned rebuild_ch_die = 0;
    logic [31:0] st, seen[$];
    bit overflow = 0;
    longint unsigned started, limit;
    int unsigned errors0;
    string change = "";
    void'($value$plusargs("rebuild_blocks=%d", rebuild_blocks));
    void'($value$plusargs("rebuild_ch_die=%h", rebuild_ch_die));
    if (rebuild_blocks == 0 && rebuild_ch_die == 0) begin
      tb_error("later_rebuild_geometry: neither +rebuild_blocks nor +rebuild_ch_die is given");
      return;
    end

    bring_up();
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    flush_and_wait();
    wait_idle("writes and flush");
    power_cut("before a START with another geometry");

    configure();
    if (rebuild_blocks != 0) begin
      reg_write(RegGeoBlocks, rebuild_blocks);
      change = $sformatf("GEO_BLOCKS %0d (formatted with %0d)", rebuild_blocks, geo_blocks);
    end
    if (rebuild_ch_die != 0) begin
      reg_write(RegGeoChDie, rebuild_ch_die);
      change = {change, change == "" ? "" : ", ",
                $sformatf("GEO_CH_DIE 0x%h (formatted with 0x%h)", 8'(rebuild_ch_die),
                          {4'(geo_dies_per_channel), 4'(geo_channels)})};
    end
    drain_exceptions(seen, overflow);
    seen.delete();
    reg_write(RegRebuildCtrl, 32'h1);
    started = cycle;
    limit = 4 * longint'(watchdog_cycles) + 64'(geo_blocks) * 40000;
    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegRebuildStatus, st);
      drain_exceptions(seen, overflow);
      if (cycle - started > limit) begin
        tb_error($sformatf("later_rebuild_geometry: START with %s neither refused nor ended after %0d cycles, REBUILD_STATUS 0x%h",
                           change, cycle - started, st));
        finish_test();
      end
    end while (!st[1] && !st[2] && count_code(seen, ExcConfig) == 0);

    if (count_code(seen, ExcConfig) != 0) begin
      $display("later_rebuild_geometry: START with %s refused with a configuration error, REBUILD_STATUS 0x%h", change,
               st);
      skip_final = 1;
      return;
    end
    if (st[2]) begin
      $display("later_rebuild_geometry: rebuild with %s failed with info %0d after %0d cycles", change, st[11:8],
               cycle - started);
      skip_final = 1;
      return;
    end

    // DONE: the rebuilt drive must hold every LBA the cut allows. The model names each LBA it refuses, so the test
    // line raises +error_limit to let the read-back finish, and one error closes with the count.
    $display("later_rebuild_geometry: rebuild with %s reported DONE after %0d cycles", change, cycle - started);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    errors0 = error_count;
    readback_after_cut("read-back after a rebuild on another geometry");
    $display("later_rebuild_geometry: %0d errors in the read-back of %0d LBAs after the rebuild", error_count - errors0,
             geo_lba_count);
    if (error_count != errors0)
      tb_error($sformatf("later_rebuild_geometry: rebuild with %s reported DONE, and %0d LBAs then read other than the model allows for flushed data",
                         change, error_count - errors0));
    skip_final = 1;
  endtask

  // ---------------------------------------------------------------------------
  // RC5, first part. Before the first FORMAT or START the block is idle (interface.rst, Power-on sequence, step 1):
  // every setting written and a checkpoint requested, the block must send nothing to DRAM or the dies, leave STATUS
  // at 0, raise no exception and keep the command port closed. Reads return what was written. The FORMAT then runs
  // the drive on the values written last, here a map table at another base.
  localparam longint unsigned LaterMapBase = 64'h00_0080_0000;

  task automatic test_later_idle_before_format();
    logic [31:0] st, ex, rd;
    longint unsigned aw0, ar0, fop0, start;
    int unsigned busy_cycles = 0;
    setup_models();
    configure();
    reg_write(RegMapBaseLo, LaterMapBase[31:0]);
    reg_write(RegCkptCtrl, 32'h3);
    reg_write(RegCkptInterval, 32'd16);

    start = cycle;
    aw0 = 0;
    ar0 = 0;
    fop0 = 0;
    repeat (20000) begin
      @(posedge clk_i);
      if (axi_awvalid) aw0++;
      if (axi_arvalid) ar0++;
      if (|fop_req_valid) fop0++;
      if (hcmd_ready || hcmd_wr_credit) busy_cycles++;
    end
    reg_read(RegStatus, st);
    reg_read(RegExcStatus, ex);
    $display("later_idle_before_format: %0d cycles after the settings, AW valid in %0d, AR valid in %0d, a flash request in %0d, the command port open in %0d, STATUS 0x%h, EXC_STATUS 0x%h",
             cycle - start, aw0, ar0, fop0, busy_cycles, st, ex);
    if (aw0 != 0 || ar0 != 0 || fop0 != 0)
      tb_error($sformatf("later_idle_before_format: before the first FORMAT the block requested DRAM or the dies (AW %0d, AR %0d, flash %0d cycles)",
                         aw0, ar0, fop0));
    if (busy_cycles != 0) tb_error("later_idle_before_format: the command port opened before the first FORMAT");
    if (st != 0) tb_error($sformatf("later_idle_before_format: STATUS reads 0x%h before the first FORMAT", st));
    if (ex[7:0] != 0) tb_error($sformatf("later_idle_before_format: %0d exceptions before the first FORMAT", ex[7:0]));
    reg_read(RegMapBaseLo, rd);
    if (rd != LaterMapBase[31:0])
      tb_error($sformatf("later_idle_before_format: MAP_BASE_LO reads 0x%h, written 0x%h", rd, LaterMapBase[31:0]));
    reg_expect(RegCkptCtrl, 32'h3, 32'h2);
    reg_write(RegCkptCtrl, 32'h0);
    reg_write(RegCkptInterval, 32'd0);

    // the map table follows the base written last: every LBA written, a checkpoint cleans the map cache, and each
    // entry at the new base names a unit of its own LBA
    format_and_enable();
    for (int unsigned l = 0; l < 512; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    flush_and_wait();
    wait_idle("writes at the new map base");
    request_checkpoint();
    wait_ckpt_done("checkpoint after the writes");
    begin
      int unsigned wrong = 0;
      for (int unsigned l = 0; l < 512; l++) begin
        longint unsigned a = LaterMapBase + 64'(l) * 4;
        logic [AxiDataWidth-1:0] beat = dram_peek(a);
        logic [31:0] e = ~beat[(a%32)*8+:32];
        if (!u_flash.cell_spare.exists(e) || u_flash.cell_spare[e].spare.stype != SpareData ||
            u_flash.cell_spare[e].spare.lba != l) begin
          wrong++;
          if (wrong <= 3)
            tb_error($sformatf("later_idle_before_format: map entry of LBA 0x%h at 0x%h is 0x%h, no unit of that LBA",
                               l, a, e));
        end
      end
      $display("later_idle_before_format: 512 map entries at MAP_BASE 0x%h, %0d wrong", LaterMapBase, wrong);
    end
  endtask

  // ---------------------------------------------------------------------------
  // RC5, second part. MAP_BASE is given as 64-byte aligned and FOOTER_BASE must be 4 KiB aligned, but the list of
  // configuration errors does not name either. We take what a user would expect: a FORMAT with either base off its
  // boundary is refused with one configuration error like START with REBUILD_BASE off 4 KiB, or else the drive runs
  // within the AXI and flash-port rules (no burst across 4 KiB, DRAM units 4 KiB aligned) and reads back its data.
  task automatic later_format_with_base(input string name, input logic [11:0] addr, input logic [31:0] value,
                                        input logic [31:0] good);
    logic [31:0] st, seen[$];
    longint unsigned start;
    int unsigned errors0;
    bit overflow = 0;
    drain_exceptions(seen, overflow);
    seen.delete();
    setup_models();
    reg_write(addr, value);
    reg_write(RegCtrl, ctrl_word(1, 0));
    start = cycle;
    wait_cycles(4000);
    reg_read(RegStatus, st);
    drain_exceptions(seen, overflow);
    if (count_code(seen, ExcConfig) == 1 && st[1:0] == 2'b00) begin
      $display("later_format_base_align: FORMAT with %s 0x%h refused with one configuration error", name, value);
      reg_write(addr, good);
      return;
    end

    // taken: the format and a little traffic must keep to the port rules
    errors0 = error_count;
    $display("later_format_base_align: FORMAT with %s 0x%h taken, STATUS 0x%h, %0d configuration errors", name, value,
             st, count_code(seen, ExcConfig));
    await_ready($sformatf("format with %s 0x%h", name, value));
    formatted = 1;
    reg_write(RegCtrl, ctrl_word(0, 1));
    for (int unsigned l = 0; l < 1024 && l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    flush_and_wait();
    for (int unsigned l = 0; l < 1024 && l < geo_lba_count; l++) begin
      u_host.push_read(l);
      feed(64);
    end
    wait_idle($sformatf("traffic with %s 0x%h", name, value));
    wait_releases($sformatf("traffic with %s 0x%h", name, value));
    reg_write(RegCtrl, ctrl_word(0, 0));
    tb_error($sformatf("later_format_base_align: FORMAT with %s 0x%h off its boundary was taken with no configuration error (%0d testbench checks fired in the format and its traffic)",
                       name, value, error_count - errors0));
    reg_write(addr, good);
  endtask

  task automatic test_later_format_base_align();
    setup_models();
    configure();
    later_format_with_base("MAP_BASE", RegMapBaseLo, MapBase[31:0] + 32'h20, MapBase[31:0]);
    later_format_with_base("FOOTER_BASE", RegFooterBaseLo, FooterBase[31:0] + 32'h800, FooterBase[31:0]);

    // aligned bases: the drive formats and carries traffic
    setup_models();
    st_host_units = 0;
    st_gc_units = 0;
    st_pad_units = 0;
    st_other_units = 0;
    format_and_enable();
    for (int unsigned l = 0; l < 1024 && l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    u_host.push_flush();
    wait_idle("traffic with aligned bases");
  endtask

  // ---------------------------------------------------------------------------
  // RC6. WM_RAW_UNITS, WM_RAW_RECIP and WM_METER take effect at once (interface.rst, Power-on sequence), so values
  // written ahead for a drive of twice the blocks change the watermarks of the running drive. WM_STATE and the
  // watermarks in use are compared with our own computation from the registers, before and after.
  typedef struct {
    int unsigned op;
    int unsigned urgent_on;
    int unsigned urgent_off;
    int unsigned start_on;
    int unsigned start_off;
  } later_wm_t;

  function automatic longint unsigned later_sat(longint signed x);
    if (x < 0) return 0;
    return (x > 8191) ? 8191 : 64'(x);
  endfunction

  function automatic longint unsigned later_max(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint unsigned later_min(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  // The table of interface.rst, Garbage collection and throttle, with every value saturated at 8,191
  function automatic later_wm_t later_watermarks(input longint unsigned raw, input logic [31:0] recip_reg,
                                                 input logic [31:0] span_reg, input logic [31:0] gain_reg,
                                                 input logic [31:0] meter_reg, input longint unsigned reserve,
                                                 input logic [31:0] start_reg, input logic [31:0] urgent_reg,
                                                 input longint unsigned valid, input longint unsigned ratio,
                                                 input longint unsigned sb_units, input longint unsigned points);
    later_wm_t w;
    longint unsigned op, k, full, g, room, on_raw, off_raw, total, packed_sbs, limit, span, spare, hold, reach;
    longint unsigned start_raw, stop_raw;
    longint signed left;
    op = raw > valid ? ((raw - valid) * 64'(recip_reg[23:0])) >> recip_reg[29:24] : 0;
    if (op > 64'hFFFF) op = 64'hFFFF;
    k = ($clog2(sb_units) > 5) ? $clog2(sb_units) - 5 : 0;
    full = later_min(31, sb_units >> k) << k;
    g = later_max(span_reg[27:24], 2);
    room = later_sat(longint'(reserve + g + span_reg[31:28] + meter_reg[20:16]));
    on_raw = later_sat(longint'(later_max(urgent_reg[12:0], room + 1)));
    off_raw = later_sat(longint'(later_max(urgent_reg[28:16], on_raw + later_max(span_reg[23:20], 1))));
    total = later_sat(longint'(raw / sb_units));
    packed_sbs = later_sat(longint'(valid / full));
    left = longint'(total) - longint'(packed_sbs) - longint'(2 * points) - longint'(meter_reg[20:16]) - 1;
    limit = later_sat(longint'(later_max(reserve + 2, left < 0 ? 0 : 64'(left))));
    w.urgent_on = int'(later_min(on_raw, limit - 1));
    w.urgent_off = int'(later_min(off_raw, limit));
    span = later_min(span_reg[15:8], later_max(1, span_reg[7:0] + ((op * gain_reg[15:0]) >> 16)));
    spare = (op * meter_reg[12:0]) >> 16;
    hold = 2 + 2 * g + span_reg[31:28];
    reach = spare > hold ? (spare - hold) / 2 : 0;
    start_raw = later_sat(longint'(later_max(start_reg[12:0], w.urgent_off + span)));
    stop_raw = later_sat(longint'(later_max(start_reg[28:16], start_raw + later_max(span_reg[19:16], 1) +
                                            (((64'hFFFF - ratio) * gain_reg[31:16]) >> 16))));
    w.start_off = int'(later_min(stop_raw, later_max(reach, w.urgent_off + 2)));
    w.start_on = int'(later_min(start_raw, w.start_off - 1));
    w.op = int'(op);
    return w;
  endfunction

  // WM_STATE and the watermarks in use from one recompute: read until WM_STATE reads the same on both sides
  task automatic later_wm_read(output logic [31:0] state, output logic [31:0] start, output logic [31:0] urgent);
    logic [31:0] again;
    for (int i = 0; i < 20; i++) begin
      reg_read(RegWmState, state);
      reg_read(RegWmStartCur, start);
      reg_read(RegWmUrgentCur, urgent);
      reg_read(RegWmState, again);
      if (again == state) break;
    end
  endtask

  task automatic later_wm_compare(input string when, input longint unsigned valid, output later_wm_t seen_wm);
    logic [31:0] raw, recip, span, gain, meter, reserve, start_floor, urgent_floor, state, start, urgent, st;
    later_wm_t w;
    int unsigned total = geo_channels * geo_dies_per_channel * NumPlanes * 4 * geo_pages;
    int unsigned sb_units = total - ((total + 255) / 256 + 15) / 16 * 16;
    reg_read(RegWmRawUnits, raw);
    reg_read(RegWmRawRecip, recip);
    reg_read(RegWmSpan, span);
    reg_read(RegWmGain, gain);
    reg_read(RegWmMeter, meter);
    reg_read(RegWmReserve, reserve);
    reg_read(RegWmStart, start_floor);
    reg_read(RegWmUrgent, urgent_floor);
    later_wm_read(state, start, urgent);
    reg_read(RegStatus, st);
    w = later_watermarks(raw, recip, span, gain, meter, reserve[12:0], start_floor, urgent_floor, valid, state[31:16],
                         sb_units, HotColdEn ? 4 : 3);
    $display("later_wm_run_time: %s: R %0d, SB_TOTAL %0d, CKPT_SB %0d, V %0d, v 0x%h; op 0x%h (expected 0x%h), urgent %0d/%0d (expected %0d/%0d), start %0d/%0d (expected %0d/%0d), STATUS 0x%h",
             when, raw, meter[12:0], meter[20:16], valid, state[31:16], state[15:0], 16'(w.op), urgent[12:0],
             urgent[28:16], w.urgent_on, w.urgent_off, start[12:0], start[28:16], w.start_on, w.start_off, st);
    if (state[15:0] != w.op || urgent[12:0] != w.urgent_on || urgent[28:16] != w.urgent_off ||
        start[12:0] != w.start_on || start[28:16] != w.start_off)
      tb_error($sformatf("later_wm_run_time: %s: WM_STATE op 0x%h, urgent %0d/%0d, start %0d/%0d, the registers give 0x%h, %0d/%0d, %0d/%0d",
                         when, state[15:0], urgent[12:0], urgent[28:16], start[12:0], start[28:16], w.op,
                         w.urgent_on, w.urgent_off, w.start_on, w.start_off));
    seen_wm.op = state[15:0];
    seen_wm.urgent_on = urgent[12:0];
    seen_wm.urgent_off = urgent[28:16];
    seen_wm.start_on = start[12:0];
    seen_wm.start_off = start[28:16];
  endtask

  task automatic test_later_wm_run_time();
    later_wm_t example, as_formatted, ahead;
    longint unsigned raw, raw_next, recip_next;
    int unsigned shift_next, written;
    logic [31:0] recip_reg, meter_reg, meter_next;
    bit gc_idle;

    // our computation against the worked example of the specification: 1,000 superblocks of 240 units, 172,800
    // valid, reset policy, CKPT_SB 1, WM_RESERVE 2 and v = 0.7
    example = later_watermarks(240000, {2'b00, 6'd25, 24'(((64'd1 << 41) + 120000) / 240000)}, 32'h1212_1002,
                               32'h0004_0000, {16'h0001, 3'b000, 13'd1000}, 2, 32'h000C_0008, 32'h0006_0004,
                               172800, 45875, 240, 4);
    if (example.op != 16'h47AE || example.urgent_on != 7 || example.urgent_off != 8 || example.start_on != 10 ||
        example.start_off != 13)
      tb_error($sformatf("later_wm_run_time: the testbench's watermark table gives op 0x%h, urgent %0d/%0d, start %0d/%0d for the specification's example (0x47AE, 7/8, 10/13)",
                         example.op, example.urgent_on, example.urgent_off, example.start_on, example.start_off));

    bring_up();
    written = geo_lba_count / 2;
    for (int unsigned l = 0; l < written; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    flush_and_wait();
    wait_idle("half the LBAs written");
    wait_gc_idle(gc_idle, 0);
    wait_cycles(2100);
    later_wm_compare("as formatted", written, as_formatted);

    // next format's figures: twice the blocks, SB_TOTAL to match and CKPT_SB 3
    raw = wa_raw_units();
    raw_next = 2 * raw;
    shift_next = $clog2(raw_next) + 7;
    recip_next = ((64'd1 << (16 + shift_next)) + raw_next / 2) / raw_next;
    reg_read(RegWmRawRecip, recip_reg);
    reg_read(RegWmMeter, meter_reg);
    meter_next = {meter_reg[31:21], 5'd3, 3'b000, 13'(2 * geo_blocks)};
    reg_write(RegWmRawUnits, 32'(raw_next));
    reg_write(RegWmRawRecip, {2'b00, 6'(shift_next), 24'(recip_next)});
    reg_write(RegWmMeter, meter_next);
    wait_cycles(2100);
    later_wm_compare("next format's figures written", written, ahead);
    if (ahead.op == as_formatted.op && ahead.start_off == as_formatted.start_off && ahead.urgent_off == as_formatted.urgent_off)
      tb_error("later_wm_run_time: the watermarks in use did not change when the next format's figures were written");

    // back to the drive's own figures, and the final checks read every LBA back
    reg_write(RegWmRawUnits, 32'(raw));
    reg_write(RegWmRawRecip, recip_reg);
    reg_write(RegWmMeter, meter_reg);
    wait_cycles(2100);
    later_wm_compare("figures restored", written, ahead);
  endtask

  // ---------------------------------------------------------------------------
  // RC8. Refresh counts the read operations sent to a superblock, host and GC reads alike, one per die read
  // (interface.rst, Wear leveling and refresh), so each part of a split GC read counts one. A pool of 16 GC buffers
  // makes GC split its reads under steady overwrite, and host reads then bring the fullest closed superblock to
  // REFRESH_READS. Every GC read goes to a victim, whose request is dropped and whose erase clears its count, so at
  // the ports the refresh victims must equal the superblocks that a host read brought to the threshold before GC
  // read them.
  task automatic test_later_refresh_split_reads();
    longint unsigned refresh_victims, landed, start;
    logic [31:0] lbas[$];
    int unsigned best = 0;
    int reads;
    bit gc_idle;
    bring_up();
    wear_registers(0, 0, refresh_reads);
    later_refresh_level = RefreshEn ? refresh_reads : 0;
    fill_all();
    for (int i = 0; i < int'(num_cmds); i++) begin
      if ($urandom_range(99) < 85) u_host.push_write($urandom_range(geo_lba_count - 1));
      else u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(48);
    end
    flush_and_wait();
    wait_idle("steady overwrite");
    wait_gc_idle(gc_idle);
    $display("later_refresh_split_reads: %0d die-pages read by GC in more than one read during the overwrite",
             later_split_reads);

    for (int unsigned b = 2; b < geo_blocks; b++) begin
      logic [31:0] found[$];
      u_flash.current_lbas(b, found);
      if (found.size() > best && !later_gc_read.exists(b)) begin
        best = found.size();
        later_target = b;
        lbas = found;
      end
    end
    if (best == 0) begin
      tb_error("later_refresh_split_reads: no closed superblock holds data");
      return;
    end
    $display("later_refresh_split_reads: superblock %0d holds %0d current LBAs and has taken %0d reads, threshold %0d",
             later_target, best, later_reads.exists(later_target) ? later_reads[later_target] : 0, refresh_reads);
    reads = int'(refresh_reads) + 40 - (later_reads.exists(later_target) ? int'(later_reads[later_target]) : 0);
    for (int i = 0; i < reads; i++) begin
      u_host.push_read(lbas[$urandom_range(lbas.size() - 1)]);
      feed(8);
    end
    wait_idle("reads of one superblock");
    $display("later_refresh_split_reads: superblock %0d has taken %0d reads at the dies, threshold crossed at cycle %0d",
             later_target, later_reads.exists(later_target) ? later_reads[later_target] : 0, later_target_cross_at);

    // the refresh victim's relocation and erase, with the statistic polled meanwhile
    start = cycle;
    while (later_target_erase_at == 0 && cycle - start < 400000) begin
      wait_cycles(2000);
      read_stat(StatVictimRefresh, refresh_victims);
    end
    wait_gc_idle(gc_idle);
    read_stat(StatVictimRefresh, refresh_victims);
    read_stat(StatRelocLanded, landed);
    $display("later_refresh_split_reads: %0d superblocks brought to the threshold by host reads alone, %0d where GC reads of a victim were needed or came first at the dies, %0d refresh victims; target crossed at %0d and erased at %0d, %0d of its die-pages read by GC in more than one read; %0d split die-pages in all, %0d relocations landed",
             later_host_crossings, later_gc_crossings, refresh_victims, later_target_cross_at, later_target_erase_at,
             later_split_in_target, later_split_reads, landed);
    if (later_split_reads == 0)
      tb_error("later_refresh_split_reads: GC read no die-page in more than one read, so the case did not arise");
    if (RefreshEn) begin
      if (later_target_cross_at == 0)
        tb_error("later_refresh_split_reads: the host reads never brought the target to the threshold");
      else if (later_target_erase_at == 0)
        tb_error($sformatf("later_refresh_split_reads: superblock %0d was not refreshed after %0d reads", later_target,
                           refresh_reads));
      if (refresh_victims != later_host_crossings)
        tb_error($sformatf("later_refresh_split_reads: %0d refresh victims for %0d superblocks that host reads brought to the threshold",
                           refresh_victims, later_host_crossings));
    end else if (refresh_victims != 0) begin
      tb_error("later_refresh_split_reads: a refresh victim in a build without refresh");
    end
    wear_registers(0, 0, 0);
    later_refresh_level = 0;
  endtask

  // ---------------------------------------------------------------------------
  // RC11. durability.rst gives the journal reader one place at REBUILD_BASE + 8 KiB in one section and 32 slots of
  // 4 KiB from there in another. The slots are the rule we check: every journal unit that rebuild reads lands on a
  // 4 KiB slot inside REBUILD_BASE + 8 KiB to + 136 KiB, and since the reader reads up to 32 units ahead, the units
  // of one rebuild, when there are 32 or fewer, each take a slot of their own. With more than 32 the reader fills
  // every slot before it replays one. No other unit is read into the slots. Each round (+rounds) is a trim and a
  // flush, which sends out a journal unit of its own.
  task automatic test_later_journal_slots();
    int unsigned rounds = 12;
    int unsigned distinct, outside = 0;
    bit slot_used[longint unsigned];
    void'($value$plusargs("rounds=%d", rounds));
    bring_up();
    for (int unsigned l = 0; l < 256; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    wait_idle("writes");
    for (int unsigned i = 0; i < rounds; i++) begin
      u_host.push_trim((i * 16) % (geo_lba_count - 3), 3);
      u_host.push_flush();
      wait_idle("trim and flush");
    end
    power_cut("journal units to replay");
    later_journal_dests.delete();
    later_scratch_strays = 0;
    later_journal_watch = 1;
    rebuild_and_check("rebuild with journal units to replay");
    later_journal_watch = 0;

    foreach (later_journal_dests[i]) begin
      longint unsigned d = later_journal_dests[i];
      if (d < RebuildBase + 8192 || d >= RebuildBase + 8192 + 32 * 4096 || d[11:0] != 0) begin
        outside++;
        if (outside <= 3)
          tb_error($sformatf("later_journal_slots: a journal unit was read into DRAM 0x%h, off the 32 slots of 4 KiB from REBUILD_BASE + 8 KiB (0x%h)",
                             d, RebuildBase + 8192));
      end
      slot_used[d] = 1;
    end
    distinct = slot_used.num();
    $display("later_journal_slots: %0d journal units read by the rebuild into %0d places, %0d off the slots, %0d other units read into the slots",
             later_journal_dests.size(), distinct, outside, later_scratch_strays);
    if (later_journal_dests.size() < 2)
      tb_error($sformatf("later_journal_slots: the rebuild read %0d journal units, so the slots were not exercised",
                         later_journal_dests.size()));
    else if (later_journal_dests.size() <= 32 && distinct != later_journal_dests.size())
      tb_error($sformatf("later_journal_slots: %0d journal units of one rebuild share %0d places, where each takes a slot of its own",
                         later_journal_dests.size(), distinct));
    else if (later_journal_dests.size() > 32 && distinct != 32)
      tb_error($sformatf("later_journal_slots: %0d journal units of one rebuild went to %0d places, where the reader fills all 32 slots",
                         later_journal_dests.size(), distinct));
    if (later_scratch_strays != 0)
      tb_error($sformatf("later_journal_slots: %0d units other than journal units were read into the journal slots",
                         later_scratch_strays));
  endtask

  task automatic run_later_test(input string name);
    case (name)
      "later_bbt_drain_fail": test_later_bbt_drain_fail();
      "later_rebuild_geometry": test_later_rebuild_geometry();
      "later_idle_before_format": test_later_idle_before_format();
      "later_format_base_align": test_later_format_base_align();
      "later_wm_run_time": test_later_wm_run_time();
      "later_refresh_split_reads": test_later_refresh_split_reads();
      "later_journal_slots": test_later_journal_slots();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
