  // ---------------------------------------------------------------------------
  // Erase records at the host floor behind padded journal units and a running checkpoint

  // Erase records seen in the journal ring, by sequence and superblock, since records of one cycle share a sequence
  typedef logic [95:0] rf_record_key_t;
  longint unsigned rf_record_seen_at[rf_record_key_t];
  bit rf_record_in_case[rf_record_key_t];
  longint unsigned rf_record_wait_max = 0;
  longint unsigned rf_record_case_wait_max = 0;
  longint unsigned rf_records_programmed = 0;

  // Journal programs in flight that hold erase records, and superblocks whose record is on flash
  rf_record_key_t rf_program_records[int unsigned][$];
  bit rf_record_done[int unsigned];
  longint unsigned rf_erase_owed[int unsigned];

  // Records of every type written into the ring and not yet programmed, counted by sequence
  int unsigned rf_pending_seq[longint unsigned];
  logic [7:0] rf_pending_types[longint unsigned];
  longint unsigned rf_program_seqs[int unsigned][$];
  int unsigned rf_early_erases = 0;
  longint unsigned rf_erases = 0;

  // Victims picked and not yet erased
  longint unsigned rf_victim_at[int unsigned];

  // Port parse state
  bit rf_monitor_stop = 0;
  bit rf_monitor_running = 0;
  longint unsigned rf_write_addr[$];
  int unsigned rf_write_beats[$];
  logic [AxiDataWidth-1:0] rf_write_data[$];
  bit rf_in_packet[NumChannels];
  bit rf_status_first[NumChannels];
  fop_hdr_t rf_header[NumChannels];
  int unsigned rf_page_units[NumChannels][5];

  // The last system die-pages sent: journal units, erase records in them, checkpoint units, pads and footer units
  string rf_system_pages[$];

  // The last changes of the free count, erases sent and erase records programmed
  string rf_events[$];
  int unsigned rf_free_prev = 0;
  longint unsigned rf_reserve_since = 0;
  longint unsigned rf_flushes_accepted = 0;

  // What held at once, in cycles
  longint unsigned rf_floor_record_cycles = 0;
  longint unsigned rf_floor_record_ckpt_cycles = 0;
  longint unsigned rf_case_cycles = 0;
  longint unsigned rf_reserve_record_cycles = 0;
  longint unsigned rf_reserve_case_cycles = 0;
  longint unsigned rf_floor_victim_ckpt_cycles = 0;
  longint unsigned rf_ckpt_cycles = 0;
  longint unsigned rf_first_case_at = 0;
  int unsigned rf_case_entries = 0;
  bit rf_case_prev = 0;

  // Stimulus counts
  int unsigned rf_ckpt_requests = 0;
  int unsigned rf_flush_groups = 0;

  function automatic int unsigned rf_flushes_open();
    longint unsigned done = u_host.done_count[HostFlush];
    return (rf_flushes_accepted > done) ? int'(rf_flushes_accepted - done) : 0;
  endfunction

  function automatic bit rf_in_ring(longint unsigned addr);
    longint unsigned places = (journal_units < 32) ? journal_units : 32;
    return addr >= JournalBase && addr - JournalBase < 4096 * places;
  endfunction

  // An erase record written into the ring waits from then until its unit is programmed
  function automatic void rf_ring_beat(longint unsigned addr, logic [AxiDataWidth-1:0] data);
    jrnl_rec_t record = jrnl_rec_t'(data);
    if (!rf_in_ring(addr) || record.rtype == JrnlEmpty) return;
    rf_pending_seq[record.seq] = rf_pending_seq.exists(record.seq) ? rf_pending_seq[record.seq] + 1 : 1;
    rf_pending_types[record.seq] = (rf_pending_types.exists(record.seq) ? rf_pending_types[record.seq] : 8'h0) |
                                   (8'h1 << record.rtype);
    if (record.rtype != JrnlErase) return;
    if (!rf_record_seen_at.exists({record.seq, record.a})) rf_record_seen_at[{record.seq, record.a}] = cycle;
  endfunction

  function automatic void rf_axi_write();
    if (axi_awvalid && axi_awready) begin
      rf_write_addr.push_back(64'(axi_aw.addr));
      rf_write_beats.push_back(int'(axi_aw.len) + 1);
    end
    if (axi_wvalid && axi_wready) rf_write_data.push_back(axi_w.data);
    while (rf_write_addr.size() > 0 && rf_write_data.size() >= rf_write_beats[0]) begin
      longint unsigned addr = rf_write_addr.pop_front();
      int unsigned beats = rf_write_beats.pop_front();
      for (int unsigned i = 0; i < beats; i++) rf_ring_beat(addr + 64'(i) * 32, rf_write_data.pop_front());
    end
  endfunction

  function automatic int unsigned rf_journal_unit(int unsigned key, longint unsigned addr);
    int unsigned n = 0;
    for (int w = 0; w < int'(UnitBeats); w++) begin
      jrnl_rec_t record = jrnl_rec_t'(u_dram.peek(addr + 64'(w) * 32));
      if (record.rtype != JrnlEmpty) rf_program_seqs[key].push_back(record.seq);
      if (record.rtype == JrnlErase) begin
        rf_program_records[key].push_back({record.seq, record.a});
        n++;
      end
    end
    return n;
  endfunction

  function automatic void rf_erase(int unsigned block);
    rf_erases++;
    rf_event($sformatf("erase of superblock %0d sent%s", block, rf_victim_at.exists(block) ? " (victim)" : ""));
    rf_victim_at.delete(block);
    rf_erase_owed.delete(block);
    if (block < 2) return;
    if (!rf_record_done.exists(block)) begin
      rf_early_erases++;
      if (rf_early_erases <= 3)
        tb_error($sformatf("recfill: erase of superblock %0d sent before a journal unit with its erase record was programmed",
                           block));
    end
  endfunction

  function automatic void rf_program_done(int unsigned key, bit ok);
    rf_record_key_t records[$];
    if (ok && rf_program_seqs.exists(key)) begin
      foreach (rf_program_seqs[key][i]) begin
        longint unsigned seq = rf_program_seqs[key][i];
        if (!rf_pending_seq.exists(seq)) continue;
        rf_pending_seq[seq]--;
        if (rf_pending_seq[seq] == 0) begin
          rf_pending_seq.delete(seq);
          rf_pending_types.delete(seq);
        end
      end
    end
    rf_program_seqs.delete(key);
    if (!rf_program_records.exists(key)) return;
    records = rf_program_records[key];
    rf_program_records.delete(key);
    if (!ok) return;
    foreach (records[i]) begin
      rf_record_key_t record = records[i];
      rf_record_done[int'(record[31:0])] = 1;
      rf_erase_owed[int'(record[31:0])] = cycle;
      rf_event($sformatf("erase record of superblock %0d (sequence 0x%h) programmed", record[31:0], record[95:32]));
      rf_records_programmed++;
      if (!rf_record_seen_at.exists(record)) continue;
      if (cycle - rf_record_seen_at[record] > rf_record_wait_max) rf_record_wait_max = cycle - rf_record_seen_at[record];
      if (rf_record_in_case.exists(record) && cycle - rf_record_seen_at[record] > rf_record_case_wait_max)
        rf_record_case_wait_max = cycle - rf_record_seen_at[record];
      rf_record_seen_at.delete(record);
      rf_record_in_case.delete(record);
    end
  endfunction

  function automatic void rf_event(string what);
    rf_events.push_back($sformatf("cycle %0d %s", cycle, what));
    if (rf_events.size() > 24) void'(rf_events.pop_front());
  endfunction

  function automatic void rf_system_page(int c);
    rf_system_pages.push_back($sformatf("cycle %0d superblock %0d page %0d: %0d journal units (%0d erase records), %0d checkpoint units, %0d pads, %0d footer units",
                                        cycle, rf_header[c].block, rf_header[c].page, rf_page_units[c][0],
                                        rf_page_units[c][1], rf_page_units[c][2], rf_page_units[c][3],
                                        rf_page_units[c][4]));
    if (rf_system_pages.size() > 8) void'(rf_system_pages.pop_front());
  endfunction

  function automatic void rf_flash_port();
    for (int c = 0; c < NumChannels; c++) begin
      if (fop_req_valid[c] && fop_req_ready[c]) begin
        if (!rf_in_packet[c]) begin
          rf_header[c] = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
          if (rf_header[c].opcode == FopErase) rf_erase(int'(rf_header[c].block));
          // the first program of a new life ends the old life's record
          if (rf_header[c].opcode == FopProgram) rf_record_done.delete(int'(rf_header[c].block));
          rf_page_units[c] = '{default: 0};
          rf_in_packet[c] = !fop_req[c].last;
        end else begin
          fop_unit_t unit = fop_unit_t'(fop_req[c].data);
          if (rf_header[c].opcode == FopProgram) begin
            if (unit.spare.stype == SpareJournal && unit.data_ref.kind == DataRefDram) begin
              rf_page_units[c][0]++;
              rf_page_units[c][1] += rf_journal_unit(c * 4096 + int'(rf_header[c].op_id), 64'(unit.data_ref.addr));
            end
            if (unit.spare.stype == SpareCheckpoint) rf_page_units[c][2]++;
            if (unit.spare.stype == SparePad) rf_page_units[c][3]++;
            if (unit.spare.stype == SpareFooter) rf_page_units[c][4]++;
          end
          if (fop_req[c].last) begin
            rf_in_packet[c] = 0;
            if (rf_header[c].opcode == FopProgram && rf_page_units[c][0] + rf_page_units[c][2] != 0)
              rf_system_page(c);
          end
        end
      end
      if (fop_sts_valid[c] && fop_sts_ready[c]) begin
        if (rf_status_first[c]) begin
          fop_sts_hdr_t status = fop_sts_hdr_t'(fop_sts[c].data[FopStsHdrWidth-1:0]);
          rf_program_done(c * 4096 + int'(status.op_id), status.result == FopOk);
        end
        rf_status_first[c] = fop_sts[c].last;
      end
    end
  endfunction

  function automatic void rf_sample();
`ifndef HSW_TB_NO_PROBES
    int unsigned free = int'(u_dut.free_count);
    bit floor = free <= wm_reserve + 2;
    bit waiting = rf_record_seen_at.num() != 0;
    bit ckpt = u_dut.ckpt_busy;
    bit padded = rf_flushes_open() != 0 && hr_journal_pending() != 0;
    bit in_case = floor && waiting && ckpt && padded;
    if (u_dut.pick_valid) begin
      rf_victim_at[int'(u_dut.pick.sb)] = cycle;
      rf_event($sformatf("victim %0d picked with %0d valid units", u_dut.pick.sb, u_dut.pick.count));
    end
    if (free != rf_free_prev) rf_event($sformatf("free count %0d", free));
    rf_free_prev = free;
    if (free > wm_reserve) rf_reserve_since = 0;
    else if (rf_reserve_since == 0) rf_reserve_since = cycle;
    if (ckpt) rf_ckpt_cycles++;
    if (floor && waiting) rf_floor_record_cycles++;
    if (floor && waiting && ckpt) rf_floor_record_ckpt_cycles++;
    if (floor && rf_victim_at.num() != 0 && ckpt) rf_floor_victim_ckpt_cycles++;
    if (free <= wm_reserve && waiting) rf_reserve_record_cycles++;
    if (free <= wm_reserve && in_case) rf_reserve_case_cycles++;
    if (in_case) begin
      rf_case_cycles++;
      if (rf_first_case_at == 0) rf_first_case_at = cycle;
      if (!rf_case_prev) rf_case_entries++;
      foreach (rf_record_seen_at[record]) rf_record_in_case[record] = 1;
    end
    rf_case_prev = in_case;
`endif
  endfunction

  task automatic rf_monitor();
    rf_monitor_running = 1;
    for (int c = 0; c < NumChannels; c++) rf_status_first[c] = 1;
    while (!rf_monitor_stop) begin
      @(posedge clk_i);
      if (hcmd_valid && hcmd_ready && hcmd.opcode == HostFlush) rf_flushes_accepted++;
      rf_axi_write();
      rf_flash_port();
      rf_sample();
    end
    rf_monitor_running = 0;
  endtask

  function automatic string rf_record_types(logic [7:0] types);
    string names = "";
    if (types[JrnlTrim]) names = {names, " trim"};
    if (types[JrnlUncorr]) names = {names, " uncorrectable"};
    if (types[JrnlRetire]) names = {names, " retirement"};
    if (types[JrnlErase]) names = {names, " erase"};
    return (names == "") ? "no type" : names.substr(1, names.len() - 1);
  endfunction

  function automatic string rf_waiting_records();
    string list = "";
    int unsigned n = 0;
    foreach (rf_record_seen_at[record]) begin
      if (n < 4)
        list = {list, $sformatf(" superblock %0d (sequence 0x%h) since cycle %0d,", record[31:0], record[95:32],
                                rf_record_seen_at[record])};
      n++;
    end
    return (n == 0) ? "none" : $sformatf("%0d:%s", n, list.substr(0, list.len() - 2));
  endfunction

  // Host commands must keep completing. The APB polls keep the port watchdog fed, so this bound is the stop check.
  bit rf_poll_stop = 0;
  bit rf_poll_running = 0;

  task automatic rf_poll();
    logic [31:0] status, free_reg, ckpt_status;
    longint unsigned done_seen = u_host.done_count.sum();
    longint unsigned done_at = cycle;
    rf_poll_running = 1;
    while (!rf_poll_stop && !hung && !hr_stalled) begin
      wait_cycles(64);
      reg_read(RegStatus, status);
      reg_read(RegFreeCount, free_reg);
      if (free_reg[12:0] < hr_poll_free_min) hr_poll_free_min = free_reg[12:0];
      if (u_host.busy_count() == 0 || u_host.done_count.sum() != done_seen) begin
        done_seen = u_host.done_count.sum();
        done_at = cycle;
      end else if (cycle - done_at > hr_progress_limit) begin
        logic [31:0] seq_low, durable_low;
        longint unsigned oldest = 0;
        string owed = "";
        string oldest_text = "none";
        reg_read(RegCkptStatus, ckpt_status);
        reg_read(RegSeqLo, seq_low);
        reg_read(12'h058, durable_low);
        foreach (rf_erase_owed[b]) owed = {owed, $sformatf(" %0d (record programmed at cycle %0d)", b, rf_erase_owed[b])};
        if (rf_pending_seq.first(oldest))
          oldest_text = $sformatf("0x%h (%s)", oldest, rf_record_types(rf_pending_types[oldest]));
        tb_error($sformatf("recfill: stop, no host command completed for %0d cycles with the free count at %0d (WM_RESERVE %0d), %0d superblocks whose erase record is programmed wait for their erase, oldest journal record not programmed %s with HOST_DURABLE_LO 0x%h, erase records waiting %s, checkpoint busy %0d, %0d flushes open (STATUS 0x%h, %0d commands open, %s phase)",
                           cycle - done_at, free_reg[12:0], wm_reserve, rf_erase_owed.num(), oldest_text, durable_low,
                           rf_waiting_records(), ckpt_status[0], rf_flushes_open(), status, u_host.outstanding.num(),
                           hr_phase));
        foreach (hr_last_op_at[k]) $display("recfill: last %s sent to the dies %0d cycles before", k, cycle - hr_last_op_at[k]);
        $display("recfill: %0d victims picked and not erased, lowest free count since format %0d, at WM_RESERVE since cycle %0d, checkpoints completed %0d, SEQ_LO 0x%h, %0d sequences of records in the ring not programmed, %0d trim records not on flash",
                 rf_victim_at.num(), free_reg[28:16], rf_reserve_since, ckpt_status[31:16], seq_low,
                 rf_pending_seq.num(), hr_journal_pending());
        $display("recfill: superblocks with their erase record programmed and no erase sent:%s", owed == "" ? " none" : owed);
        foreach (rf_system_pages[i]) $display("recfill: system die-page sent at %s", rf_system_pages[i]);
        foreach (rf_events[i]) $display("recfill: %s", rf_events[i]);
        wm_show("recfill: at the stop");
        hr_stalled = 1;
      end
    end
    rf_poll_running = 0;
  endtask

  // ---------------------------------------------------------------------------
  // A full drive overwritten at full rate, so that the pool sits at the host floor. While it does, single-LBA trims
  // of unmapped LBAs with a flush behind them keep early journal units waiting for the system stream, and a
  // checkpoint is requested (or comes every CKPT_INTERVAL writes) while a victim is in flight. The trims stay on
  // unmapped LBAs, so that no relocation waits behind a trim's walk.
  task automatic test_recfill();
    int unsigned trim_span;
    int unsigned flush_gap = 300;
    int unsigned flush_depth = 2;
    int unsigned trims_per_flush = 2;
    int unsigned max_requests = 40;
    int unsigned request_gap = 2000;
    longint unsigned last_flush_at = 0;
    longint unsigned last_request_at = 0;
    bit pressure_stop = 0;
    bit pressure_running = 0;
    logic [31:0] free_reg;

    void'($value$plusargs("rf_flush_gap=%d", flush_gap));
    void'($value$plusargs("rf_flush_depth=%d", flush_depth));
    void'($value$plusargs("rf_trims=%d", trims_per_flush));
    void'($value$plusargs("rf_requests=%d", max_requests));
    void'($value$plusargs("rf_request_gap=%d", request_gap));
    void'($value$plusargs("progress_limit=%d", hr_progress_limit));
    hr_bring_up();
    trim_span = geo_lba_count / 10;
    u_host.write_bypass = 1;
    hr_on = 1;
    fork
      rf_monitor();
      rf_poll();
    join_none

    // fill, then unmap the trim span
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      hr_feed(64);
    end
    u_host.push_trim(0, trim_span);
    hr_wait_idle("recfill fill");
    wm_show("recfill fill");

    // flushes and checkpoint requests at the host floor
    hr_phase = "overwrite";
    fork
      begin
        pressure_running = 1;
        while (!pressure_stop && !hr_stalled) begin
          @(posedge clk_i);
`ifndef HSW_TB_NO_PROBES
          if (int'(u_dut.free_count) > wm_reserve + 2) continue;
          if (rf_flushes_open() < flush_depth && cycle - last_flush_at >= flush_gap) begin
            for (int k = 0; k < int'(trims_per_flush); k++) u_host.push_trim($urandom_range(trim_span - 1), 1);
            u_host.push_flush();
            rf_flush_groups++;
            last_flush_at = cycle;
          end
          if (rf_ckpt_requests < max_requests && !u_dut.ckpt_busy && rf_victim_at.num() != 0 &&
              cycle - last_request_at >= request_gap) begin
            reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b1});
            rf_ckpt_requests++;
            last_request_at = cycle;
          end
`endif
        end
        pressure_running = 0;
      end
    join_none
    for (int i = 0; i < int'(num_cmds) && !hr_stalled; i++) begin
      u_host.push_write(trim_span + $urandom_range(geo_lba_count - trim_span - 1));
      hr_feed(32);
    end
    pressure_stop = 1;
    while (pressure_running) @(posedge clk_i);
    hr_phase = "drain";
    u_host.push_flush();
    hr_wait_idle("recfill overwrite");
    hr_poll_stop = 1;
    rf_poll_stop = 1;
    while (rf_poll_running) @(posedge clk_i);
    rf_monitor_stop = 1;
    while (rf_monitor_running) @(posedge clk_i);
    hr_on = 0;
    u_host.write_bypass = 0;
    wm_show("recfill end");

    $display("recfill: %0d flush groups of %0d trims, %0d checkpoint requests, CKPT_INTERVAL %0d, %0d erases (%0d sent before their record was programmed), %0d erase records programmed, longest wait of a record %0d cycles (%0d for those waiting in the case)",
             rf_flush_groups, trims_per_flush, rf_ckpt_requests, ckpt_interval, rf_erases, rf_early_erases,
             rf_records_programmed, rf_record_wait_max, rf_record_case_wait_max);
    $display("recfill: cycles with a checkpoint running %0d, at the host floor with an erase record waiting %0d, with a checkpoint running too %0d, with a victim in flight and a checkpoint running %0d",
             rf_ckpt_cycles, rf_floor_record_cycles, rf_floor_record_ckpt_cycles, rf_floor_victim_ckpt_cycles);
    $display("recfill: case (host floor, erase record waiting, checkpoint running, flush waiting on trim records) held %0d cycles in %0d stretches from cycle %0d, %0d of them at WM_RESERVE; pool at WM_RESERVE with a record waiting %0d cycles",
             rf_case_cycles, rf_case_entries, rf_first_case_at, rf_reserve_case_cycles, rf_reserve_record_cycles);
    hr_pool_report("recfill");

    // no failure is injected, so the reserve stays whole and no exception comes
    drain_exceptions(fail_seen, fail_overflow);
    exc_handler_on = 0;
    foreach (fail_seen[k]) tb_error($sformatf("recfill: exception 0x%h with no failure injected", fail_seen[k]));
    reg_read(RegFreeCount, free_reg);
    if (hr_free_min < wm_reserve || free_reg[28:16] < wm_reserve)
      tb_error($sformatf("recfill: the free count fell to %0d (FREE_COUNT lowest %0d), below WM_RESERVE %0d, with no failure injected",
                         hr_free_min, free_reg[28:16], wm_reserve));

    if (hr_stalled) begin
      $display("recfill: read-back not run, the drive stopped");
      skip_final = 1;
    end else begin
      final_checks();
      skip_final = 1;
    end
    if (rf_case_cycles == 0)
      tb_error("recfill: conditions unmet, no erase record waited at the host floor while a checkpoint ran and a flush waited on trim records");
  endtask

  task automatic run_recfill_test(input string name);
`ifdef HSW_TB_NO_PROBES
    tb_error($sformatf("%s: built with HSW_TB_NO_PROBES, so the free count and the checkpoint engine cannot be seen", name));
    return;
`endif
    case (name)
      "recfill": test_recfill();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
