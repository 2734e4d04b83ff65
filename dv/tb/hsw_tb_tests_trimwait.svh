  // ---------------------------------------------------------------------------
  // A trim of mapped LBAs that waits for journal room at the host floor while GC's victim holds LBAs of its range

  bit tw_on = 0;
  logic tw_room;
  longint unsigned tw_floor_full_cycles = 0;
  longint unsigned tw_run = 0;
  longint unsigned tw_run_max = 0;
  int unsigned tw_runs_long = 0;
  int unsigned tw_wait_min = 2000;

  // Victims picked and superblocks released by a checkpoint, not yet erased
  bit tw_unerased[int unsigned];
  bit tw_released[int unsigned];
  longint unsigned tw_last_erase_at = 0;

  // The trim under test, one attempt at a time
  bit tw_sent = 0;
  bit tw_accepted = 0;
  bit tw_started = 0;
  bit tw_reached = 0;
  logic [31:0] tw_lo;
  logic [31:0] tw_count;
  longint unsigned tw_sent_at;
  longint unsigned tw_accepted_at;
  longint unsigned tw_started_at;
  longint unsigned tw_reached_at;
  longint unsigned tw_erases_at_accept;
  int unsigned tw_picks_at_accept;
  int unsigned tw_free_at_accept;
  logic tw_room_at_accept;
  int unsigned tw_victim;
  int unsigned tw_victim_count;
  int unsigned tw_victim_at_reach;
  int unsigned tw_count_at_reach;

  // GC map updates and victim reads while the trim waits
  int unsigned tw_landed = 0;
  int unsigned tw_discarded = 0;
  int unsigned tw_victim_reads = 0;
  int unsigned tw_programs = 0;

  int unsigned tw_sys_block = 0, tw_sys_page = 0;
  bit tw_in_packet[NumChannels];
  fop_hdr_t tw_hdr[NumChannels];

  function automatic int unsigned tw_valid(input int unsigned sb);
    bit is_open;
    return valid_counter(sb, is_open);
  endfunction

  // A victim whose units have all moved and a released superblock wait only for their erase records
  function automatic bit tw_erase_due();
    if (cycle - tw_last_erase_at <= 64'(u_flash.t_erase) + 64) return 1;
    foreach (tw_unerased[sb]) if (tw_valid(sb) == 0) return 1;
    return tw_released.num() != 0;
  endfunction

  function automatic string tw_unerased_list();
    string list = "";
    foreach (tw_unerased[sb]) list = {list, $sformatf(" victim %0d (%0d valid)", sb, tw_valid(sb))};
    foreach (tw_released[sb]) list = {list, $sformatf(" released %0d", sb)};
    return (list == "") ? " none" : list;
  endfunction

`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) tw_in_packet[c] = 0;
    end else if (tw_on) begin
      int unsigned free;
      free = int'(u_dut.free_count);
      tw_room = u_dut.jrnl_room;

      // the pool at the host floor with no journal room
      if (free <= wm_reserve + 2 && !tw_room) begin
        tw_floor_full_cycles++;
        tw_run++;
      end else if (tw_run != 0) begin
        if (tw_run > tw_run_max) tw_run_max = tw_run;
        if (tw_run >= tw_wait_min) tw_runs_long++;
        tw_run = 0;
      end
      if (u_dut.pick_valid) tw_unerased[int'(u_dut.pick.sb)] = 1;
      if (u_dut.sb_release_valid && u_dut.sb_release_ready) tw_released[int'(u_dut.sb_release_sb)] = 1;

      // acceptance and start of the trim under test
      if (tw_sent && !tw_accepted && hcmd_valid && hcmd_ready && hcmd.opcode == HostTrim && hcmd.lba == tw_lo &&
          hcmd.count == tw_count) begin
        tw_accepted = 1;
        tw_accepted_at = cycle;
        tw_erases_at_accept = st_erases;
        tw_picks_at_accept = hr_picks.size();
        tw_free_at_accept = free;
        tw_room_at_accept = tw_room;
      end
      if (tw_accepted && !tw_started) begin
        if (u_dut.trim_rec_valid && u_dut.trim_rec.lba == tw_lo && u_dut.trim_rec.count == tw_count) begin
          tw_started = 1;
          tw_started_at = cycle;
        end
        if (u_dut.gc_map_rsp_valid) begin
          if (u_dut.gc_map_rsp.landed) tw_landed++;
          else tw_discarded++;
        end
      end

      // the case: the trim has waited at the host floor with no journal room, and the victim still holds its LBAs
      if (tw_accepted && !tw_started && !tw_reached && cycle - tw_accepted_at >= tw_wait_min &&
          free <= wm_reserve + 2 && !tw_room && hr_picks.size() != 0 && tw_valid(hr_picks[$].sb) != 0) begin
        tw_reached = 1;
        tw_reached_at = cycle;
        tw_victim_at_reach = hr_picks[$].sb;
        tw_count_at_reach = tw_valid(hr_picks[$].sb);
      end

      // flash ops while the trim waits, and erases of victims
      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid[c] && fop_req_ready[c]) begin
          if (!tw_in_packet[c]) begin
            tw_hdr[c] = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
            if (tw_hdr[c].opcode == FopErase) begin
              tw_last_erase_at = cycle;
              tw_unerased.delete(int'(tw_hdr[c].block));
              tw_released.delete(int'(tw_hdr[c].block));
            end
            if (tw_accepted && !tw_started) begin
              if (tw_hdr[c].opcode == FopRead && tw_hdr[c].block == tw_victim) tw_victim_reads++;
              if (tw_hdr[c].opcode == FopProgram) tw_programs++;
            end
            tw_in_packet[c] = !fop_req[c].last;
          end else begin
            fop_unit_t unit;
            unit = fop_unit_t'(fop_req[c].data);
            if (tw_hdr[c].opcode == FopProgram && unit.spare.stream == StreamSys) begin
              tw_sys_block = tw_hdr[c].block;
              tw_sys_page = tw_hdr[c].page;
            end
            if (fop_req[c].last) tw_in_packet[c] = 0;
          end
        end
      end
    end
  end
`endif

  function automatic int unsigned tw_trims_open();
    int unsigned n = 0;
    foreach (u_host.stim_q[i]) if (u_host.stim_q[i].op == HostTrim) n++;
    foreach (u_host.outstanding[k]) if (u_host.outstanding[k].op == HostTrim) n++;
    return n;
  endfunction

  function automatic int unsigned tw_writes_queued();
    int unsigned n = 0;
    foreach (u_host.stim_q[i]) if (u_host.stim_q[i].op == HostWrite) n++;
    return n;
  endfunction

  // The trim under test covers one LBA that the victim still holds. GC reads a victim page by page, so the last
  // current unit of its highest page is taken, being the one relocated last.
  function automatic bit tw_push(input int unsigned victim);
    logic [31:0] lbas[$];
    u_flash.current_lbas(victim, lbas);
    if (lbas.size() == 0) return 0;
    tw_lo = lbas[$];
    tw_count = 1;
    tw_victim = victim;
    tw_victim_count = tw_valid(victim);
    tw_accepted = 0;
    tw_started = 0;
    tw_landed = 0;
    tw_discarded = 0;
    tw_victim_reads = 0;
    tw_programs = 0;
    tw_sent = 1;
    tw_sent_at = cycle;
    u_host.push_trim(tw_lo, tw_count);
    return 1;
  endfunction

`ifndef HSW_TB_NO_PROBES
  // ---------------------------------------------------------------------------
  // Writes hold the pool at the host floor and single-LBA trims of unmapped LBAs fill the journal. Once the journal
  // has no room, no other trim is open, GC's victim still holds valid units and no erase is due, one trim of an LBA
  // that the victim holds goes in, so it is the trim that waits for its start. Every command must still complete.
  task automatic test_trimwait();
    int unsigned trim_span;
    int unsigned storm_open = 8;
    int unsigned near_full = 24;
    int unsigned room_hold = 16;
    int unsigned max_attempts = 200;
    longint unsigned wait_max = 0;
    longint unsigned pressure_cycles = 3000000;
    longint unsigned pressure_start;
    int unsigned attempts = 0;
    int unsigned writes = 0;
    int unsigned storm = 0;
    longint unsigned room_low_since = 0;
    logic [31:0] seen[$];
    bit overflow = 0;
    bit gc_idle;

    void'($value$plusargs("tw_storm_open=%d", storm_open));
    void'($value$plusargs("tw_near_full=%d", near_full));
    void'($value$plusargs("tw_room_hold=%d", room_hold));
    void'($value$plusargs("tw_wait_min=%d", tw_wait_min));
    void'($value$plusargs("tw_attempts=%d", max_attempts));
    void'($value$plusargs("tw_cycles=%d", pressure_cycles));
    void'($value$plusargs("progress_limit=%d", hr_progress_limit));
    hr_name = "trimwait";
    hr_bring_up();
    trim_span = geo_lba_count / 10;
    u_host.write_bypass = 1;
    hr_on = 1;
    tw_on = 1;
    fork
      hr_poll();
    join_none

    // fill, then unmap the low tenth for the storm
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      hr_feed(64);
    end
    u_host.push_trim(0, trim_span);
    hr_wait_idle("trimwait fill");
    wm_show("trimwait fill");

    hr_phase = "pressure";
    pressure_start = cycle;
    while (!hr_stalled && !hung && !tw_reached && (attempts < max_attempts || tw_sent) &&
           (cycle - pressure_start < pressure_cycles || tw_sent)) begin
      int unsigned free, open, allowed;
      @(posedge clk_i);
      free = int'(u_dut.free_count);
      if (tw_writes_queued() < 16) begin
        u_host.push_write(trim_span + $urandom_range(geo_lba_count - trim_span - 1));
        writes++;
      end
      open = tw_trims_open();

      // an attempt ends when its trim starts
      if (tw_sent) begin
        if (tw_started) begin
          if (tw_started_at - tw_accepted_at > wait_max) wait_max = tw_started_at - tw_accepted_at;
          if (attempts <= 20 || tw_discarded != 0)
            $display("[%0d] trimwait: attempt %0d, trim 0x%0h+%0d started %0d cycles after its acceptance (free %0d and journal room %0d at acceptance, victim %0d with %0d valid units at the push); meanwhile %0d picks, %0d erases, %0d GC map updates landed and %0d discarded, %0d reads of the victim and %0d programs",
                   cycle, attempts, tw_lo, tw_count, tw_started_at - tw_accepted_at, tw_free_at_accept,
                   tw_room_at_accept, tw_victim, tw_victim_count, hr_picks.size() - tw_picks_at_accept,
                   st_erases - tw_erases_at_accept, tw_landed, tw_discarded, tw_victim_reads, tw_programs);
          tw_sent = 0;
          room_low_since = 0;
        end
        continue;
      end

      if (free > wm_reserve + 2) begin
        room_low_since = 0;
        continue;
      end
      if (tw_room) begin
        allowed = (hr_journal_pending() + near_full >= hr_journal_full_level()) ? 1 : storm_open;
        room_low_since = 0;
        if (open < allowed) begin
          u_host.push_trim(storm % trim_span, 1);
          storm++;
        end
      end else begin
        if (room_low_since == 0) room_low_since = cycle;
        if (open == 0 && cycle - room_low_since >= room_hold && hr_picks.size() != 0 &&
            tw_valid(hr_picks[$].sb) != 0 && !tw_erase_due())
          if (tw_push(hr_picks[$].sb)) attempts++;
      end
    end
    $display("[%0d] trimwait: pressure ended after %0d writes, %0d storm trims and %0d attempts (longest wait of a trim that started %0d cycles), %s",
             cycle, writes, storm, attempts, wait_max, tw_reached ? "case reached" : "case not reached");
    if (tw_reached)
      $display("[%0d] trimwait: trim 0x%0h+%0d accepted at cycle %0d with %0d free and journal room %0d has waited %0d cycles; victim %0d holds %0d valid units (victim %0d with %0d at the push)",
               tw_reached_at, tw_lo, tw_count, tw_accepted_at, tw_free_at_accept, tw_room_at_accept,
               tw_reached_at - tw_accepted_at, tw_victim_at_reach, tw_count_at_reach, tw_victim, tw_victim_count);

    // writes behind the waiting trim, which complete only once it has walked its LBA
    hr_phase = "behind the trim";
    for (int i = 0; i < int'(num_cmds) && !hr_stalled && !hung; i++) begin
      u_host.push_write(trim_span + $urandom_range(geo_lba_count - trim_span - 1));
      hr_feed(32);
    end
    hr_phase = "drain";
    u_host.push_flush();
    hr_wait_idle("trimwait drain");
    if (hr_stalled)
      $display("[%0d] trimwait: at the stop, not erased:%s; system stream last programmed superblock %0d page %0d; checkpoint %s",
               cycle, tw_unerased_list(), tw_sys_block, tw_sys_page, u_dut.ckpt_busy ? "running" : "idle");
    if (hr_stalled && tw_sent && tw_accepted)
      $display("[%0d] trimwait: at the stop the trim 0x%0h+%0d %s, free %0d, journal room %0d; since its acceptance %0d picks, %0d erases, %0d GC map updates landed and %0d discarded, %0d programs",
               cycle, tw_lo, tw_count, tw_started ? $sformatf("started at cycle %0d", tw_started_at) :
               $sformatf("waits since cycle %0d", tw_accepted_at), int'(u_dut.free_count), tw_room,
               hr_picks.size() - tw_picks_at_accept, st_erases - tw_erases_at_accept, tw_landed, tw_discarded,
               tw_programs);
    else if (hr_stalled)
      $display("[%0d] trimwait: at the stop no trim under test was open, free %0d, journal room %0d", cycle,
               int'(u_dut.free_count), tw_room);
    if (hr_stalled)
      for (int p = (hr_picks.size() > 4) ? int'(hr_picks.size()) - 4 : 0; p < int'(hr_picks.size()); p++)
        $display("trimwait: pick of superblock %0d (count %0d) at cycle %0d, %0d valid units now", hr_picks[p].sb,
                 hr_picks[p].count, hr_picks[p].at, tw_valid(hr_picks[p].sb));
    if (!hr_stalled) wait_gc_idle(gc_idle, 0);
    hr_stop_poll();
    hr_on = 0;
    tw_on = 0;
    u_host.write_bypass = 0;
    wm_show("trimwait end");
    $display("trimwait: %0d cycles with the pool at the host floor and no journal room, at most %0d in a row, %0d runs of %0d or more; %0d trims accepted, %0d trim records sent in %0d journal programs",
             tw_floor_full_cycles, tw_run_max, tw_runs_long, tw_wait_min, hr_trims_accepted, hr_trim_records,
             hr_journal_programs);
    hr_pool_report("trimwait");

    drain_exceptions(seen, overflow);
    exc_handler_on = 0;
    foreach (seen[k]) tb_error($sformatf("trimwait: exception 0x%h with no failure injected", seen[k]));
    if (hr_free_min < wm_reserve)
      tb_error($sformatf("trimwait: the free count fell to %0d, below WM_RESERVE %0d, with no failure injected",
                         hr_free_min, wm_reserve));
    if (!hr_stalled) begin
      final_checks();
    end else begin
      $display("trimwait: read-back not run, the drive stopped");
    end
    skip_final = 1;
    // a stop before the case is the failure itself, so the unmet case is only reported then
    if (!tw_reached && hr_stalled)
      $display("trimwait: case not reached, the drive stopped first (%0d attempts)", attempts);
    else if (!tw_reached)
      tb_error($sformatf("trimwait: conditions unmet, no trim of a victim's LBA waited %0d cycles at the host floor with the journal full (%0d attempts)",
                         tw_wait_min, attempts));
  endtask
`endif

  task automatic run_trimwait_test(input string name);
`ifdef HSW_TB_NO_PROBES
    tb_error($sformatf("%s: built with HSW_TB_NO_PROBES, so the journal room and the pick cannot be seen", name));
`else
    test_trimwait();
`endif
  endtask
