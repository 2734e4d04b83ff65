  // ---------------------------------------------------------------------------
  // READs of units re-placed after a program failure

  localparam int unsigned RplRoundWrites = 128;
  localparam int unsigned RplRoundLimit = 100000;
  localparam int unsigned RplSideWindow = 64;

  int unsigned rpl_rounds = 24;
  int unsigned rpl_hold = 6000;
  int unsigned rpl_hold_window = 1000;
  int unsigned rpl_read_gap = 2;
  int unsigned rpl_lba_gap = 32;
  int unsigned rpl_filler = 1;
  int unsigned rpl_span = 0;
  int unsigned rpl_fail_pct = 0;
  int unsigned rpl_fail_max = 14;
  int unsigned rpl_fail_forced = 0;
  bit rpl_watch = 0;

  // Port view per LBA: the last WRITE or TRIM accepted, and the last program request that carried a unit of it
  longint unsigned rpl_update_at[int unsigned];
  longint unsigned rpl_program_at[int unsigned];
  bit rpl_in_packet[NumChannels];
  fop_hdr_t rpl_header[NumChannels];

  // READs in flight by tag, and every READ completed
  typedef struct {
    int unsigned lba;
    logic [63:0] expect_tag;
    longint unsigned accepted;
    longint unsigned done;
    cpl_status_e status;
  } rpl_read_t;

  rpl_read_t rpl_open_reads[int unsigned];
  rpl_read_t rpl_done_reads[$];
  longint unsigned rpl_hit_at[int unsigned];

  // Copies held by the host: LBA, hit, copy-done, and whether the unit's current write was programmed by then
  typedef struct {
    int unsigned lba;
    longint unsigned hit;
    longint unsigned done;
    bit programmed;
  } rpl_held_t;

  rpl_held_t rpl_held[$];

  // Overwrites and trims sent at a failure, by LBA and cycle of acceptance
  int unsigned rpl_overwrite_lba[$];
  longint unsigned rpl_overwrite_at[$];

  // Re-placement CAS answers, seen at the map port for coverage only
  typedef struct {
    int unsigned lba;
    longint unsigned at;
    bit landed;
  } rpl_cas_t;

  rpl_cas_t rpl_cas[$];
  int unsigned rpl_cas_lba[int unsigned];

  function automatic void rpl_command(host_cmd_t c);
    rpl_open_reads.delete(int'(c.tag));
    case (c.opcode)
      HostWrite: rpl_update_at[int'(c.lba)] = cycle;
      HostTrim: for (int unsigned l = c.lba; l < c.lba + c.count && l < geo_lba_count; l++) rpl_update_at[l] = cycle;
      HostRead: begin
        rpl_read_t r;
        r.lba = c.lba;
        r.expect_tag = ref_current_value(c.lba);
        r.accepted = cycle;
        r.done = 0;
        r.status = StatusOk;
        rpl_open_reads[int'(c.tag)] = r;
      end
      default: ;
    endcase
  endfunction

  function automatic void rpl_completion(host_cpl_t c);
    rpl_read_t r;
    if (!rpl_open_reads.exists(int'(c.tag))) return;
    r = rpl_open_reads[int'(c.tag)];
    rpl_open_reads.delete(int'(c.tag));
    r.done = cycle;
    r.status = c.status;
    rpl_done_reads.push_back(r);
    if (c.status == StatusBufferHit) begin
      rpl_hit_at[int'(c.tag)] = cycle;
      rpl_open_reads[int'(c.tag)] = r;
    end
  endfunction

  // A copy-done ends a hit; a copy held for at least half the hold time counts as held
  function automatic void rpl_copy_done(tag_t t);
    rpl_read_t r;
    longint unsigned hit;
    if (!rpl_hit_at.exists(int'(t)) || !rpl_open_reads.exists(int'(t))) return;
    r = rpl_open_reads[int'(t)];
    hit = rpl_hit_at[int'(t)];
    rpl_open_reads.delete(int'(t));
    rpl_hit_at.delete(int'(t));
    if (cycle - hit < rpl_hold / 2) return;
    rpl_held.push_back('{lba: r.lba, hit: hit, done: cycle, programmed: ref_tag_programmed(r.expect_tag) != 0});
  endfunction

  // Program requests: the LBAs they carry, and the draw of the random line's failures
  function automatic void rpl_flash_port();
    for (int c = 0; c < NumChannels; c++) begin
      if (!(fop_req_valid[c] && fop_req_ready[c])) continue;
      if (!rpl_in_packet[c]) begin
        rpl_header[c] = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
        rpl_in_packet[c] = !fop_req[c].last;
        // the flash model fails the next program of any kind but an anchor on its lowest plane
        if (rpl_fail_pct != 0 && rpl_header[c].opcode == FopProgram && rpl_header[c].block >= 2 &&
            rpl_fail_forced < rpl_fail_max && u_flash.force_fail_kind.size() == 0 &&
            $urandom_range(99) < rpl_fail_pct) begin
          u_flash.force_fail_kind.push_back("any");
          rpl_fail_forced++;
        end
      end else begin
        fop_unit_t unit = fop_unit_t'(fop_req[c].data);
        if (rpl_header[c].opcode == FopProgram && unit.spare.stype == SpareData)
          rpl_program_at[int'(unit.spare.lba)] = cycle;
        if (fop_req[c].last) rpl_in_packet[c] = 0;
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && rpl_watch) begin
      if (hcmd_valid && hcmd_ready) rpl_command(hcmd);
      if (hcpl_valid && hcpl_ready && hcpl.kind == CplCmdDone) rpl_completion(hcpl);
      if (hcopy_valid && hcopy_ready) rpl_copy_done(hcopy_tag);
      rpl_flash_port();
    end
  end

`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) begin
    if (rst_ni && rpl_watch) begin
      if (u_dut.rpl_req_valid && u_dut.rpl_req_ready) rpl_cas_lba[int'(u_dut.rpl_req.id)] = u_dut.rpl_req.lba;
      if (u_dut.rpl_rsp_valid && rpl_cas_lba.exists(int'(u_dut.rpl_rsp.id)))
        rpl_cas.push_back('{lba: rpl_cas_lba[int'(u_dut.rpl_rsp.id)], at: cycle, landed: u_dut.rpl_rsp.landed});
    end
  end
`endif

  // The current write of an LBA is acknowledged or in flight, and its unit not yet programmed
  function automatic bit rpl_unprogrammed(int unsigned lba);
    return rpl_update_at.exists(lba) && ref_current_mapped(lba) && !ref_tag_programmed(ref_current_value(lba));
  endfunction

  function automatic bit rpl_read_due(const ref longint unsigned last_read[int unsigned], input int unsigned lba);
    return !last_read.exists(lba) || cycle >= last_read[lba] + rpl_lba_gap;
  endfunction

  // READs of each re-placement's LBA: accepted in the window before its CAS answer, after it, and across it
  task automatic rpl_cas_report(input string name, output int unsigned both_sides, output int unsigned across);
    int unsigned landed = 0, discarded = 0;
    int unsigned across_status[8] = '{default: 0};
    both_sides = 0;
    across = 0;
    foreach (rpl_cas[i]) begin
      bit earlier = 0, later = 0;
      if (rpl_cas[i].landed) landed++;
      else discarded++;
      foreach (rpl_done_reads[k]) begin
        rpl_read_t r = rpl_done_reads[k];
        if (r.lba != rpl_cas[i].lba) continue;
        if (r.accepted < rpl_cas[i].at && r.accepted + RplSideWindow >= rpl_cas[i].at) earlier = 1;
        if (r.accepted >= rpl_cas[i].at && r.accepted < rpl_cas[i].at + RplSideWindow) later = 1;
        if (r.accepted < rpl_cas[i].at && r.done >= rpl_cas[i].at) begin
          across++;
          across_status[r.status]++;
        end
      end
      if (earlier && later) both_sides++;
    end
    $display("%s: %0d re-placement CAS answers seen (%0d landed, %0d discarded), %0d with READs of their LBA accepted within %0d cycles on both sides",
             name, rpl_cas.size(), landed, discarded, both_sides, RplSideWindow);
    $display("%s: %0d READs accepted before a CAS answer of their LBA and completed after it: OK %0d, BUFFER_HIT %0d, UNCORRECTABLE %0d, UNMAPPED %0d",
             name, across, across_status[StatusOk], across_status[StatusBufferHit], across_status[StatusUncorrectable],
             across_status[StatusUnmapped]);
  endtask

  // One round: a burst of writes of fresh LBAs from base with one forced program failure, and READs of the LBAs
  // whose units are not yet programmed until every unit of the burst is. Once the failure is seen at the die, mode
  // "write" or "trim" sends an overwrite or a trim of each LBA on the failed plane behind two READs of it, and mode
  // "held" holds the copies of the hits on the failed plane's LBAs and on those not yet sent to a die for
  // rpl_hold_window cycles after the failure.
  task automatic rpl_round(input string name, input int unsigned round, input int unsigned base, input string mode);
    int unsigned target = base + 2 + $urandom_range(13);
    int unsigned fails0 = prog_fail_log.size();
    int unsigned failed_lbas[$];
    int unsigned next_write = 0;
    int unsigned flushes_sent = 0;
    int unsigned turn = 0;
    int unsigned reads = 0;
    bit failed = 0;
    bit overwritten = 0;
    longint unsigned flushes0 = u_host.done_count[HostFlush];
    longint unsigned start = cycle;
    longint unsigned failed_at = 0;
    longint unsigned next_read = 0;
    longint unsigned last_read[int unsigned];

    u_flash.force_fail_lba[target] = 1;
    forever begin
      int unsigned urgent[$];
      int unsigned rest[$];
      int unsigned left = 0;
      @(posedge clk_i);

      // the failure, as the die saw it
      if (!failed && prog_fail_log.size() > fails0) begin
        logic [29:0] f = prog_fail_log[fails0];
        string list = "";
        failed = 1;
        failed_at = cycle;
        for (int u = 0; u < int'(UnitsPerPage); u++) begin
          int unsigned ppa = make_ppa(f[21:10], f[9:0], f[27:22], f[29:28], u);
          if (u_flash.fail_spare.exists(ppa) && u_flash.fail_spare[ppa].spare.stype == SpareData) begin
            failed_lbas.push_back(u_flash.fail_spare[ppa].spare.lba);
            list = {list, $sformatf(" 0x%0h", u_flash.fail_spare[ppa].spare.lba)};
          end
        end
        $display("%s round %0d: program of die %0d block %0d page %0d failed on plane %0d at cycle %0d, LBAs on the plane:%s",
                 name, round, f[27:22], f[21:10], f[9:0], f[29:28], cycle, list);
      end

      // overwrites or trims of the failed plane's LBAs behind READs of them
      if (failed && !overwritten && (mode == "write" || mode == "trim")) begin
        foreach (failed_lbas[i]) begin
          u_host.push_read(failed_lbas[i]);
          u_host.push_read(failed_lbas[i]);
          if (mode == "write") u_host.push_write(failed_lbas[i]);
          else u_host.push_trim(failed_lbas[i], 1);
          u_host.push_read(failed_lbas[i]);
        end
        u_host.push_flush();
        flushes_sent++;
        overwritten = 1;
      end

      // LBAs to read: the failed plane's and those not yet sent to a die come first. Each LBA is read at most once
      // per rpl_lba_gap cycles, because denser READs of a re-placed LBA have held its re-placement back for as long
      // as they went on, a liveness case of its own that these lines do not check.
      foreach (failed_lbas[i])
        if (rpl_unprogrammed(failed_lbas[i]) && rpl_read_due(last_read, failed_lbas[i])) urgent.push_back(failed_lbas[i]);
      for (int unsigned l = base; l < base + next_write; l++) begin
        if (!rpl_unprogrammed(l)) continue;
        left++;
        if (!rpl_read_due(last_read, l)) continue;
        rest.push_back(l);
        if (!(rpl_program_at.exists(l) && rpl_program_at[l] > rpl_update_at[l])) urgent.push_back(l);
      end

      if (failed && flushes_sent != 0 && next_write == RplRoundWrites && left == 0 &&
          u_host.done_count[HostFlush] >= flushes0 + flushes_sent)
        break;

      // A flush covers only the writes acknowledged before it arrived, and held copies can hold back the last
      // writes of the burst, so another flush follows while units are left
      if (flushes_sent != 0 && next_write == RplRoundWrites && left != 0 &&
          u_host.done_count[HostFlush] >= flushes0 + flushes_sent) begin
        u_host.push_flush();
        flushes_sent++;
      end
      if (cycle - start > RplRoundLimit) begin
        tb_error($sformatf("%s round %0d: the burst was not programmed within %0d cycles (%0d LBAs left, failure %s, %0d of %0d flushes done)",
                           name, round, RplRoundLimit, left, failed ? "seen" : "not seen",
                           u_host.done_count[HostFlush] - flushes0, flushes_sent));
        for (int unsigned l = base; l < base + next_write; l++)
          if (rpl_unprogrammed(l))
            $display("%s round %0d: LBA 0x%0h written at cycle %0d, last sent to a die at cycle %0d", name, round, l,
                     rpl_update_at[l], rpl_program_at.exists(l) ? rpl_program_at[l] : 0);
        break;
      end

      // stimulus: writes of the burst and READs in turn, then a flush
      if (u_host.stim_q.size() >= 2) continue;
      turn++;
      if (next_write < RplRoundWrites && turn % 2 == 0) begin
        u_host.push_write(base + next_write);
        next_write++;
        if (next_write == RplRoundWrites) begin
          u_host.push_flush();
          flushes_sent++;
        end
      end else if (cycle < next_read) begin
        continue;
      end else if (urgent.size() != 0 && turn % 4 != 3) begin
        // in mode "held" the copies of the first hits after the failure are held
        if (mode == "held" && failed && cycle < failed_at + rpl_hold_window)
          u_host.copy_hold_next[urgent[turn % urgent.size()]] = rpl_hold;
        u_host.push_read(urgent[turn % urgent.size()]);
        last_read[urgent[turn % urgent.size()]] = cycle;
        reads++;
        next_read = cycle + rpl_read_gap;
      end else if (rest.size() != 0) begin
        u_host.push_read(rest[turn % rest.size()]);
        last_read[rest[turn % rest.size()]] = cycle;
        reads++;
        next_read = cycle + rpl_read_gap;
      end else if (rpl_filler != 0 && round != 0) begin
        // reads of units already programmed keep the read path busy
        u_host.push_read($urandom_range(rpl_span - 1));
        next_read = cycle + rpl_read_gap;
      end
    end
    if (overwritten)
      foreach (failed_lbas[i]) begin
        rpl_overwrite_lba.push_back(failed_lbas[i]);
        rpl_overwrite_at.push_back(rpl_update_at[failed_lbas[i]]);
      end
    $display("%s round %0d: burst of LBAs 0x%0h to 0x%0h programmed at cycle %0d, %0d READs sent", name, round, base,
             base + RplRoundWrites - 1, cycle, reads);
  endtask

  task automatic rpl_setup();
    void'($value$plusargs("rpl_rounds=%d", rpl_rounds));
    void'($value$plusargs("rpl_hold=%d", rpl_hold));
    void'($value$plusargs("rpl_hold_window=%d", rpl_hold_window));
    void'($value$plusargs("rpl_read_gap=%d", rpl_read_gap));
    void'($value$plusargs("rpl_lba_gap=%d", rpl_lba_gap));
    void'($value$plusargs("rpl_filler=%d", rpl_filler));
    void'($value$plusargs("rpl_fail_pct=%d", rpl_fail_pct));
    void'($value$plusargs("rpl_fail_max=%d", rpl_fail_max));
    fail_bring_up();
    rpl_watch = 1;
    rpl_span = (geo_lba_count / RplRoundWrites < 32 ? geo_lba_count / RplRoundWrites : 32) * RplRoundWrites;
  endtask

  // Rounds take fresh LBAs and start over from 0 once the span is used
  function automatic int unsigned rpl_base(input int unsigned round);
    return (round * RplRoundWrites) % rpl_span;
  endfunction

  // Host-stream re-placements that land: every READ of a re-placed unit completes BUFFER_HIT or OK with its data
  task automatic test_rplread_landing();
    int unsigned both_sides, across;
    rpl_setup();
    for (int unsigned r = 0; r < rpl_rounds; r++) rpl_round("rplread_landing", r, rpl_base(r), "landing");
    wait_idle("re-placement rounds");
    fail_check("rplread_landing");
    rpl_cas_report("rplread_landing", both_sides, across);
    if (rpl_landed == 0) tb_error("rplread_landing: no re-placement CAS landed");
    if (both_sides == 0) tb_error("rplread_landing: no re-placement CAS had READs of its LBA on both sides");
  endtask

  // Re-placements discarded for a WRITE or TRIM of the LBA, with READs sent before it still in flight
  task automatic test_rplread_discard();
    int unsigned both_sides, across;
    int unsigned in_flight = 0;
    rpl_setup();
    for (int unsigned r = 0; r < rpl_rounds; r++)
      rpl_round("rplread_discard", r, rpl_base(r), r % 2 == 0 ? "write" : "trim");
    wait_idle("overwrite rounds");
    fail_check("rplread_discard");
    rpl_cas_report("rplread_discard", both_sides, across);
    foreach (rpl_overwrite_lba[i])
      foreach (rpl_done_reads[k])
        if (rpl_done_reads[k].lba == rpl_overwrite_lba[i] && rpl_done_reads[k].accepted < rpl_overwrite_at[i] &&
            rpl_done_reads[k].done > rpl_overwrite_at[i])
          in_flight++;
    $display("rplread_discard: %0d READs still in flight when the WRITE or TRIM of their LBA was accepted", in_flight);
    if (rpl_discarded == 0) tb_error("rplread_discard: no re-placement CAS was discarded");
    if (in_flight == 0) tb_error("rplread_discard: no READ was in flight when the WRITE or TRIM of its LBA was accepted");
  endtask

  // Hits on re-placed units whose copies the host holds while the re-placement lands and is programmed
  task automatic test_rplread_held();
    int unsigned both_sides, across;
    int unsigned before_cas = 0, across_cas = 0, past_program = 0;
    rpl_setup();
    for (int unsigned r = 0; r < rpl_rounds; r++) rpl_round("rplread_held", r, rpl_base(r), "held");
    wait_idle("held-copy rounds");
    fail_check("rplread_held");
    rpl_cas_report("rplread_held", both_sides, across);
    // held hits taken before a landed CAS of their LBA, those whose copy-done came after it, and of these the
    // ones whose copy-done also came after the new slot was programmed
    foreach (rpl_held[i]) begin
      bit taken = 0;
      foreach (rpl_cas[k])
        if (rpl_cas[k].lba == rpl_held[i].lba && rpl_cas[k].landed && rpl_cas[k].at > rpl_held[i].hit &&
            rpl_cas[k].at < rpl_held[i].hit + RplRoundLimit && !taken) begin
          taken = 1;
          before_cas++;
          if (rpl_cas[k].at < rpl_held[i].done) begin
            across_cas++;
            if (rpl_held[i].programmed) past_program++;
          end
        end
    end
    $display("rplread_held: %0d copies held %0d cycles, %0d of hits taken before their unit's re-placement CAS, %0d of these held across the CAS, %0d also past the new slot's program",
             rpl_held.size(), rpl_hold, before_cas, across_cas, past_program);
    if (before_cas == 0) tb_error("rplread_held: no held hit was taken before its unit's re-placement CAS");
  endtask

  // Random traffic over the first 1,500 LBAs with program failures drawn at the flash ports. Three READs in five take
  // one of the last 128 LBAs written, which are the ones a failure re-places.
  task automatic test_rplread_random();
    int unsigned span = 1500;
    int unsigned both_sides, across;
    int unsigned recent[$];
    rpl_fail_pct = 8;
    rpl_setup();
    if (span > geo_lba_count) span = geo_lba_count;
    for (int unsigned i = 0; i < num_cmds; i++) begin
      int unsigned x = $urandom_range(99);
      if (x < 50) begin
        int unsigned l = rand_lba(span);
        u_host.push_write(l, $urandom_range(99) < 5);
        recent.push_back(l);
        if (recent.size() > 128) void'(recent.pop_front());
      end else if (x < 82) begin
        if (recent.size() != 0 && $urandom_range(4) < 3) u_host.push_read(recent[$urandom_range(recent.size() - 1)]);
        else u_host.push_read(rand_lba(span));
      end else if (x < 95) u_host.push_trim(rand_lba(span - 4), 1 + $urandom_range(3));
      else u_host.push_flush();
      feed(8);
    end
    wait_idle("random traffic with program failures");
    fail_check("rplread_random");
    rpl_cas_report("rplread_random", both_sides, across);
    $display("rplread_random: %0d program failures forced at the flash ports", rpl_fail_forced);
  endtask

  task automatic run_rplread_test(input string name);
`ifdef HSW_TB_NO_PROBES
    tb_error($sformatf("%s: built with HSW_TB_NO_PROBES, so the re-placement CAS cannot be seen", name));
    return;
`endif
    case (name)
      "rplread_landing": test_rplread_landing();
      "rplread_discard": test_rplread_discard();
      "rplread_held": test_rplread_held();
      "rplread_random": test_rplread_random();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
