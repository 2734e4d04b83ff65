  // ---------------------------------------------------------------------------
  // Closed system-stream superblocks under frequent flushes at 7% OP

  // Programs in flight by channel and op id
  typedef struct {
    int unsigned block;
    int unsigned die;
    int unsigned page;
    bit          system;
  } sb_program_t;

  bit sb_on = 0;
  sb_program_t sb_programs[int unsigned];
  bit sb_in_packet[NumChannels];
  bit sb_status_first[NumChannels];
  fop_hdr_t sb_header[NumChannels];
  bit sb_header_system[NumChannels];

  // System superblocks since their erase: data die-pages programmed, and the cycle of their close
  bit sb_system_pages[int unsigned][int unsigned];
  longint unsigned sb_closed_at[int unsigned];
  int unsigned sb_closed_peak = 0;
  longint unsigned sb_closed_peak_at = 0;
  int unsigned sb_ckpt_peak = 0;
  longint unsigned sb_ckpt_peak_at = 0;
  longint unsigned sb_system_closes = 0;
  longint unsigned sb_system_erases = 0;

  // Checkpoints as the polls saw them
  bit sb_ckpt_busy = 0;
  logic [15:0] sb_ckpt_count = 0;
  int unsigned sb_ckpt_run_peak = 0;
  string sb_ckpt_runs[$];
  longint unsigned sb_ckpt_start = 0;
  int unsigned sb_ckpt_start_closed = 0;

  // Host side
  longint unsigned sb_last_done_at = 0;
  longint unsigned sb_wait_since = 0;
  longint unsigned sb_done_seen = 0;
  longint unsigned sb_flushes_accepted = 0;
  int unsigned sb_groups = 0;
  int unsigned sb_requests = 0;
  int unsigned sb_free = '1;
  int unsigned sb_free_min = '1;
  bit sb_reported = 0;

  function automatic int unsigned sb_flushes_open();
    longint unsigned done = u_host.done_count[HostFlush];
    return (sb_flushes_accepted > done) ? int'(sb_flushes_accepted - done) : 0;
  endfunction

  function automatic void sb_note_closed();
    int unsigned closed = sb_closed_at.num();
    if (closed > sb_closed_peak) begin
      sb_closed_peak = closed;
      sb_closed_peak_at = cycle;
    end
    if (sb_ckpt_busy) begin
      if (closed > sb_ckpt_peak) begin
        sb_ckpt_peak = closed;
        sb_ckpt_peak_at = cycle;
      end
      if (closed > sb_ckpt_run_peak) sb_ckpt_run_peak = closed;
    end
  endfunction

  // A system superblock counts as closed from the program of its last data die-page until its erase, so it counts a
  // little ahead of the block's own close at the footer. Superblocks 0 and 1 hold anchors and never enter the pool.
  function automatic void sb_program_done(sb_program_t p);
    if (!p.system || p.block < 2 || !u_flash.is_data_diepage(p.block, p.die, p.page)) return;
    sb_system_pages[p.block][p.page * NumDies + p.die] = 1;
    if (sb_closed_at.exists(p.block) || sb_system_pages[p.block].num() < u_flash.data_diepages(p.block)) return;
    sb_closed_at[p.block] = cycle;
    sb_system_closes++;
    sb_note_closed();
  endfunction

  function automatic void sb_erase(int unsigned block);
    if (sb_closed_at.exists(block)) sb_system_erases++;
    sb_closed_at.delete(block);
    sb_system_pages.delete(block);
  endfunction

  always @(posedge clk_i) begin
    fop_unit_t unit;
    fop_sts_hdr_t status;
    int unsigned key;
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        sb_in_packet[c] = 0;
        sb_status_first[c] = 1;
      end
      sb_programs.delete();
    end else if (sb_on) begin
      if (hcmd_valid && hcmd_ready && hcmd.opcode == HostFlush) sb_flushes_accepted++;
      if (u_host.done_count.sum() != sb_done_seen || u_host.busy_count() == 0) sb_wait_since = cycle;
      if (u_host.done_count.sum() != sb_done_seen) begin
        sb_done_seen = u_host.done_count.sum();
        sb_last_done_at = cycle;
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid[c] && fop_req_ready[c]) begin
          if (!sb_in_packet[c]) begin
            sb_header[c] = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
            sb_header_system[c] = 0;
            if (sb_header[c].opcode == FopErase) sb_erase(int'(sb_header[c].block));
            sb_in_packet[c] = !fop_req[c].last;
          end else begin
            unit = fop_unit_t'(fop_req[c].data);
            if (unit.spare.stream == StreamSys && unit.spare.stype != SpareAnchor) sb_header_system[c] = 1;
            if (fop_req[c].last) begin
              sb_in_packet[c] = 0;
              if (sb_header[c].opcode == FopProgram)
                sb_programs[c * 4096 + int'(sb_header[c].op_id)] = '{block: int'(sb_header[c].block),
                                                                      die: int'(sb_header[c].die),
                                                                      page: int'(sb_header[c].page),
                                                                      system: sb_header_system[c]};
            end
          end
        end
        if (fop_sts_valid[c] && fop_sts_ready[c]) begin
          if (sb_status_first[c]) begin
            status = fop_sts_hdr_t'(fop_sts[c].data[FopStsHdrWidth-1:0]);
            key = c * 4096 + int'(status.op_id);
            if (sb_programs.exists(key)) begin
              sb_program_done(sb_programs[key]);
              sb_programs.delete(key);
            end
          end
          sb_status_first[c] = fop_sts[c].last;
        end
      end
    end
  end

  function automatic string sb_closed_list();
    string list = "";
    foreach (sb_closed_at[b]) list = {list, $sformatf(" %0d (closed at cycle %0d)", b, sb_closed_at[b])};
    return (list == "") ? " none" : list;
  endfunction

  function automatic void sb_report();
    if (sb_reported) return;
    sb_reported = 1;
    if (sb_ckpt_busy)
      sb_ckpt_runs.push_back($sformatf("checkpoint from cycle %0d with %0d closed, still running at cycle %0d, peak %0d",
                                       sb_ckpt_start, sb_ckpt_start_closed, cycle, sb_ckpt_run_peak));
    foreach (sb_ckpt_runs[i]) $display("sysbound: %s", sb_ckpt_runs[i]);
    $display("sysbound: %0d flush groups, %0d checkpoint requests written, %0d system superblocks closed and %0d of them erased, last host completion at cycle %0d, lowest polled free count %0d",
             sb_groups, sb_requests, sb_system_closes, sb_system_erases, sb_last_done_at, sb_free_min);
    $display("sysbound: closed system superblocks now %0d:%s", sb_closed_at.num(), sb_closed_list());
    $display("sysbound: closed system-stream superblocks at the flash ports: peak %0d (cycle %0d), peak while a checkpoint ran %0d (cycle %0d)",
             sb_closed_peak, sb_closed_peak_at, sb_ckpt_peak, sb_ckpt_peak_at);
  endfunction

  // FREE_COUNT, STATUS and CKPT_STATUS every 64 cycles. A group of trims and a flush goes in at the host floor, and
  // with request_gap set a checkpoint request goes in at the floor while GC is active.
  bit sb_poll_stop = 0;
  bit sb_poll_running = 0;
  bit sb_stimulus = 0;
  bit sb_stalled = 0;

  task automatic sb_poll(input int unsigned trim_span, input int unsigned trims, input int unsigned flush_gap,
                         input int unsigned flush_depth, input int unsigned request_gap);
    logic [31:0] free_reg, status, ckpt_status;
    logic [15:0] completed;
    longint unsigned last_group_at = 0;
    longint unsigned last_request_at = 0;
    bit at_floor;
    sb_poll_running = 1;
    reg_read(RegCkptStatus, ckpt_status);
    sb_ckpt_count = ckpt_status[31:16];
    while (!sb_poll_stop && !hung && !sb_stalled) begin
      wait_cycles(64);
      reg_read(RegFreeCount, free_reg);
      reg_read(RegStatus, status);
      reg_read(RegCkptStatus, ckpt_status);
      sb_free = free_reg[12:0];
      if (sb_free < sb_free_min) sb_free_min = sb_free;

      // The host watchdog counts open commands only, so a write left waiting for a credit is caught here
      if (u_host.outstanding.num() == 0 && cycle - sb_wait_since > 4 * 64'(watchdog_cycles)) begin
        tb_error($sformatf("sysbound: no host command completed for %0d cycles with none open and %0d queued behind a write that has no credit (STATUS 0x%h, free %0d, CKPT_STATUS 0x%h)",
                           cycle - sb_wait_since, u_host.stim_q.size(), status, sb_free, ckpt_status));
        sb_stalled = 1;
      end

      // checkpoint runs, split where the completed count moves while BUSY stays set
      completed = ckpt_status[31:16] - sb_ckpt_count;
      sb_ckpt_count = ckpt_status[31:16];
      if (sb_ckpt_busy && (completed != 0 || !ckpt_status[0])) begin
        sb_ckpt_busy = 0;
        sb_ckpt_runs.push_back($sformatf("checkpoint from cycle %0d with %0d closed to cycle %0d with %0d closed, peak %0d%s",
                                         sb_ckpt_start, sb_ckpt_start_closed, cycle, sb_closed_at.num(),
                                         sb_ckpt_run_peak,
                                         (completed > 1) ? $sformatf(" (%0d completed)", completed) : ""));
      end else if (completed != 0) begin
        sb_ckpt_runs.push_back($sformatf("%0d checkpoints completed between the polls before cycle %0d", completed, cycle));
      end
      if (ckpt_status[0] && !sb_ckpt_busy) begin
        sb_ckpt_busy = 1;
        sb_ckpt_start = cycle;
        sb_ckpt_start_closed = sb_closed_at.num();
        sb_ckpt_run_peak = 0;
        sb_note_closed();
      end

      // host floor
      at_floor = sb_free <= wm_reserve + 2;
      if (!sb_stimulus || !at_floor) continue;
      if (sb_flushes_open() < flush_depth && cycle - last_group_at >= flush_gap) begin
        for (int k = 0; k < int'(trims); k++) u_host.push_trim($urandom_range(trim_span - 1), 1);
        u_host.push_flush();
        sb_groups++;
        last_group_at = cycle;
      end
      if (request_gap != 0 && status[2] && cycle - last_request_at >= request_gap) begin
        reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b1});
        sb_requests++;
        last_request_at = cycle;
      end
    end
    sb_poll_running = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Every LBA written once and the low LBAs trimmed, then writes of the others at full rate. At the host floor the
  // host adds one-LBA trims of unmapped LBAs with a flush behind them, so that flushes close system superblocks
  // while the pool is short. Commands go in order, so groups queued behind a write that waits for a credit enter
  // together. Host commands must keep completing.
  task automatic test_sysbound();
    int unsigned trim_span = 31;
    int unsigned trims = 2;
    int unsigned flush_gap = 300;
    int unsigned flush_depth = 2;
    int unsigned request_gap = 0;
    int unsigned depth = 32;
    longint unsigned end_at = 600000;
    longint unsigned writes = 0;
    longint unsigned start;

    void'($value$plusargs("sb_trim_span=%d", trim_span));
    void'($value$plusargs("sb_trims=%d", trims));
    void'($value$plusargs("sb_flush_gap=%d", flush_gap));
    void'($value$plusargs("sb_flush_depth=%d", flush_depth));
    void'($value$plusargs("sb_request_gap=%d", request_gap));
    void'($value$plusargs("sb_depth=%d", depth));
    void'($value$plusargs("sb_end=%d", end_at));
    sb_on = 1;
    hr_name = "sysbound";
    hr_bring_up();
    if (geo_lba_count <= trim_span) begin
      tb_error($sformatf("sysbound: LBA_COUNT %0d leaves no LBA above the trimmed span of %0d", geo_lba_count, trim_span));
      return;
    end
    fork
      sb_poll(trim_span, trims, flush_gap, flush_depth, request_gap);
      begin
        wait (hung);
        sb_report();
      end
    join_none

    // fill, then unmap the trim span
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      while (u_host.stim_q.size() > 64 && !hung && !sb_stalled) @(posedge clk_i);
    end
    u_host.push_trim(0, trim_span);
    while (u_host.busy_count() != 0 && !hung && !sb_stalled) @(posedge clk_i);
    $display("sysbound fill: %s at cycle %0d", (hung || sb_stalled) ? "stopped" : "idle", cycle);
    wm_show("sysbound fill");

    // overwrite at full rate
    start = cycle;
    sb_stimulus = 1;
    while (cycle < end_at && !hung && !sb_stalled) begin
      if (u_host.outstanding.num() + u_host.stim_q.size() < depth) begin
        u_host.push_write(trim_span + $urandom_range(geo_lba_count - trim_span - 1));
        writes++;
      end
      @(posedge clk_i);
    end
    sb_stimulus = 0;
    $display("sysbound: %0d writes queued from cycle %0d to cycle %0d", writes, start, cycle);

    // drain
    u_host.push_flush();
    while (u_host.busy_count() != 0 && !hung && !sb_stalled) @(posedge clk_i);
    // the hang process reads the block's state and ends the run
    if (hung) wait (0);
    if (sb_stalled) begin
      wm_show("sysbound: at the stop");
      sb_report();
      skip_final = 1;
      return;
    end
    sb_poll_stop = 1;
    while (sb_poll_running) @(posedge clk_i);
    wm_show("sysbound end");

    // no failure is injected, so no exception may come
    drain_exceptions(fail_seen, fail_overflow);
    exc_handler_on = 0;
    foreach (fail_seen[k]) tb_error($sformatf("sysbound: exception 0x%h with no failure injected", fail_seen[k]));
    final_checks();
    skip_final = 1;
    sb_report();
  endtask

  task automatic run_sysbound_test(input string name);
    case (name)
      "sysbound": test_sysbound();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
