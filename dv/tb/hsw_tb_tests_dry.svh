  // ---------------------------------------------------------------------------
  // GC on a drive whose closed superblocks are all full

  int unsigned dry_quiet_cycles = 60000;
  int unsigned dry_sb_units = 0;
  int unsigned dry_written = 0;

  initial void'($value$plusargs("dry_quiet=%d", dry_quiet_cycles));

  // Flash requests and AXI requests at the ports, and the superblocks whose footer was sent since their last erase
  bit dry_req_header[NumChannels];
  bit dry_in_program[NumChannels];
  int unsigned dry_req_block[NumChannels];
  bit dry_footer[int unsigned];
  longint unsigned dry_flash_requests = 0;
  longint unsigned dry_axi_requests = 0;
  longint unsigned dry_last_flash = 0;
  longint unsigned dry_last_axi = 0;

  always @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!rst_ni) begin
        dry_req_header[ch] = 1;
        dry_in_program[ch] = 0;
      end else if (fop_req_valid[ch] && fop_req_ready[ch]) begin
        if (dry_req_header[ch]) begin
          fop_hdr_t h;
          h = fop_hdr_t'(fop_req[ch].data[FopHdrWidth-1:0]);
          dry_flash_requests++;
          dry_last_flash = cycle;
          dry_req_block[ch] = h.block;
          dry_in_program[ch] = h.opcode == FopProgram;
          if (h.opcode == FopErase) dry_footer.delete(h.block);
        end else if (dry_in_program[ch]) begin
          fop_unit_t u;
          u = fop_unit_t'(fop_req[ch].data);
          if (u.spare.stype == SpareFooter) dry_footer[dry_req_block[ch]] = 1;
        end
        dry_req_header[ch] = fop_req[ch].last;
      end
    end
    if (rst_ni && ((axi_arvalid && axi_arready) || (axi_awvalid && axi_awready))) begin
      dry_axi_requests++;
      dry_last_axi = cycle;
    end
  end

  // Victim picks and their valid counts, through the observability points of the specification
  longint unsigned dry_pick_at[$];
  int unsigned dry_pick_count[$];
  int unsigned dry_pick_free[$];
`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.pick_valid) begin
      dry_pick_at.push_back(cycle);
      dry_pick_count.push_back(int'(u_dut.pick.count));
      dry_pick_free.push_back(int'(u_dut.free_count));
    end
  end
`endif

  // First pick at or after a cycle, -1 for none
  function automatic int dry_first_pick(input longint unsigned from);
    foreach (dry_pick_at[i]) if (dry_pick_at[i] >= from) return int'(dry_pick_count[i]);
    return -1;
  endfunction

  // STATUS and FREE_COUNT about every 20 cycles: the last cycle at which GC_ACTIVE, GC_URGENT and THROTTLE read 1,
  // and the lowest free counts seen
  bit dry_poll_stop = 0;
  bit dry_poll_running = 0;
  longint unsigned dry_bit_last[3] = '{default: 0};
  longint unsigned dry_bit_polls[3] = '{default: 0};
  longint unsigned dry_polls = 0;
  int unsigned dry_free_min = '1;
  int unsigned dry_lowest_min = '1;
  logic [31:0] dry_status = '0;
  string dry_bit_name[3] = '{"GC_ACTIVE", "GC_URGENT", "THROTTLE"};

  task automatic dry_poll();
    logic [31:0] st, fc;
    dry_poll_running = 1;
    while (!dry_poll_stop) begin
      wait_cycles(16);
      reg_read(RegStatus, st);
      reg_read(RegFreeCount, fc);
      dry_status = st;
      dry_polls++;
      for (int i = 0; i < 3; i++) begin
        if (st[2+i]) begin
          dry_bit_last[i] = cycle;
          dry_bit_polls[i]++;
        end
      end
      if (fc[12:0] < dry_free_min) dry_free_min = fc[12:0];
      if (fc[28:16] < dry_lowest_min) dry_lowest_min = fc[28:16];
    end
    dry_poll_running = 0;
  endtask

  task automatic dry_poll_end();
    dry_poll_stop = 1;
    while (dry_poll_running) @(posedge clk_i);
  endtask

  // Setup by the capacity rule at the reset watermark policy, CKPT_SB by its rule, then format and enable
  task automatic dry_bring_up();
    wm_span = 32'h1212_1002;
    wm_start_gain = 0;
    wm_stop_gain = 4;
    wm_ewma_shift = 3;
    wm_kp_shift = 3;
    geo_lba_count = settle_lba_count(dry_sb_units);
    setup_models();
    wm_ckpt_sb = (2 * ((geo_lba_count + 1023) / 1024 + 2 * ((geo_blocks + 127) / 128)) + 64 + dry_sb_units - 1) /
                 dry_sb_units;
    configure();
    format_and_enable();
    $display("dry_stop: S %0d, LBA_COUNT %0d, CKPT_SB %0d, WM_RESERVE %0d, cost-benefit %0d", dry_sb_units,
             geo_lba_count, wm_ckpt_sb, wm_reserve, cost_benefit);
    if (geo_lba_count < 2 * dry_sb_units) begin
      tb_error($sformatf("dry_stop: LBA_COUNT %0d holds fewer than two whole superblocks of %0d units", geo_lba_count,
                         dry_sb_units));
      finish_test();
    end
    dry_poll_stop = 0;
    fork
      dry_poll();
    join_none
  endtask

  // Wait until every write buffer is released, that is every die-page written so far is programmed. A flush would
  // pad a die-page that staging has not filled yet on a drive of several dies, and the padded superblock would
  // close below full.
  task automatic dry_wait_programmed(input string what);
    longint unsigned t0 = cycle;
    wait_idle(what);
    while (u_host.unreleased() != 0 && cycle - t0 < 200000) @(posedge clk_i);
    if (u_host.unreleased() != 0)
      tb_error($sformatf("dry_stop: %s: %0d write buffers not released after 200000 cycles", what,
                         u_host.unreleased()));
    wait_cycles(4 * u_flash.t_prog);
  endtask

  // Whole superblocks of LBAs in order from LBA 0, no overwrite and no flush
  task automatic dry_fill(input int unsigned superblocks);
    dry_written = superblocks * dry_sb_units;
    for (int unsigned l = 0; l < dry_written; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    dry_wait_programmed("dry_stop: fill");
    wm_show("dry_stop: fill");
  endtask

  // A full superblock forced out by refresh fills a GC or cold superblock exactly, so the drive stays dry while
  // GC's write points take their superblocks, which brings the free count below start_on. We refresh closed data
  // superblocks other than the one holding LBA 0, a GC-stream one first where the cold stream exists, until the free
  // count is below start_on, at most six times.
  task automatic dry_warm(input int first_block);
    logic [31:0] start_cur, fc, lbas[$];
    longint unsigned t0;
    int target;
    int unsigned reads = 8;
    int unsigned refreshed = 0;
    wear_registers(0, 4, reads);
    forever begin
      reg_read(RegWmStartCur, start_cur);
      reg_read(RegFreeCount, fc);
      if (fc[12:0] < start_cur[12:0] || refreshed == 6) break;
      target = -1;
      for (int unsigned b = 2; b < geo_blocks; b++) begin
        if (!dry_footer.exists(b) || int'(b) == first_block || !u_flash.block_stream.exists(b)) continue;
        if (u_flash.block_stream[b] == StreamSys) continue;
        if (target < 0 || (HotColdEn && u_flash.block_stream[b] == StreamGc)) target = int'(b);
      end
      if (target < 0) break;
      lbas.delete();
      u_flash.current_lbas(target, lbas);
      t0 = cycle;
      for (int unsigned i = 0; i < reads + 8; i++) u_host.push_read(lbas[i%lbas.size()]);
      wait_idle("dry_stop: refresh reads");
      while (!(mon_erase_at.exists(target) && mon_erase_at[target] > t0) && cycle - t0 < 4 * dry_victim_cycles() + 4096)
        wait_cycles(64);
      refreshed++;
      $display("dry_stop: refresh of superblock %0d (stream %0d, %0d LBAs): erased %0b, free %0d, start_on %0d",
               target, u_flash.block_stream[target], lbas.size(), mon_erase_at.exists(target) && mon_erase_at[target] > t0,
               fc[12:0], start_cur[12:0]);
      if (!(mon_erase_at.exists(target) && mon_erase_at[target] > t0))
        tb_error($sformatf("dry_stop: superblock %0d was not refreshed after %0d reads", target, reads + 8));
      // the GC superblock closes once its footer is sent
      wait_cycles(2 * dry_victim_cycles());
    end
    wear_registers(0, 4, 0);
    $display("dry_stop: %0d refresh victims, free %0d, start_on %0d", refreshed, fc[12:0], start_cur[12:0]);
  endtask

  // A victim that frees 1/32 of a superblock or less, as a refresh victim of a full superblock does, holds GC until
  // the free count falls below its value at that pick, and a quiet futile pick holds it until the host writes. New
  // LBAs in whole superblocks, at least one, take the host a new superblock until the free count is below that
  // value, so no such hold is left in force when the drive is checked.
  task automatic dry_release_hold(input int unsigned max_superblocks);
    logic [31:0] fc;
    int unsigned pick_free, added = 0;
    reg_read(RegFreeCount, fc);
    pick_free = (dry_pick_free.size() != 0) ? dry_pick_free[$] : '1;
    while ((fc[12:0] >= pick_free || added == 0) && added < max_superblocks) begin
      for (int unsigned l = 0; l < dry_sb_units; l++) begin
        u_host.push_write(dry_written + l);
        feed(64);
      end
      dry_written += dry_sb_units;
      added++;
      dry_wait_programmed("dry_stop: new superblock");
      reg_read(RegFreeCount, fc);
    end
    $display("dry_stop: %0d superblocks of new LBAs written, %0d LBAs in all, free %0d, %0d at the last pick", added,
             dry_written, fc[12:0], pick_free);
`ifndef HSW_TB_NO_PROBES
    if (fc[12:0] >= pick_free)
      tb_error($sformatf("dry_stop: the free count %0d is not below its value %0d at the last forced pick", fc[12:0],
                         pick_free));
`endif
  endtask

  // Superblock holding the current data of an LBA, by the flash model and the reference model
  function automatic int dry_block_of(input int unsigned lba);
    for (int unsigned b = 2; b < geo_blocks; b++) begin
      logic [31:0] lbas[$];
      u_flash.current_lbas(b, lbas);
      foreach (lbas[i]) if (lbas[i] == lba) return int'(b);
    end
    return -1;
  endfunction

  // Closed data superblocks (footer sent, not system stream) and how many of them hold fewer than S current LBAs
  function automatic void dry_closed(output int unsigned closed, output int unsigned below, output string list);
    closed = 0;
    below = 0;
    list = "";
    for (int unsigned b = 2; b < geo_blocks; b++) begin
      logic [31:0] lbas[$];
      if (!dry_footer.exists(b)) continue;
      if (u_flash.block_stream.exists(b) && u_flash.block_stream[b] == StreamSys) continue;
      u_flash.current_lbas(b, lbas);
      closed++;
      list = {list, $sformatf(" %0d:%0d", b, lbas.size())};
      if (lbas.size() < dry_sb_units) below++;
    end
  endfunction

  // The drive must be dry: at least one closed data superblock, every one of them full
  task automatic dry_expect_dry(input string phase, input int unsigned at_least);
    int unsigned closed, below;
    string list;
    dry_closed(closed, below, list);
    $display("dry_stop: %s: closed data superblocks (block:current LBAs)%s", phase, list);
    if (closed < at_least || below != 0)
      tb_error($sformatf("dry_stop: %s: %0d closed data superblocks, %0d of them below %0d current LBAs, expected at least %0d and all full",
                         phase, closed, below, dry_sb_units, at_least));
  endtask

  // Time one die needs to relocate a superblock: every page read and programmed, the erase, and the pads of a GC
  // die-page and of the journal die-page of the erase record
  function automatic longint unsigned dry_victim_cycles();
    return 64'(geo_pages) * (u_flash.t_read + u_flash.t_prog) + u_flash.t_erase + 2 * u_flash.t_prog;
  endfunction

  // GC stops after 1,024 cycles without a pick, with its engine idle and no ordinary victim. From the start of the
  // phase we allow the given GC work, then those 1,024 cycles and 256 more for the register path and the poll.
  // From there on STATUS must read GC_ACTIVE, GC_URGENT and THROTTLE 0 and no flash or AXI request may be made,
  // and we watch that for dry_quiet_cycles.
  task automatic dry_expect_stop(input string phase, input longint unsigned start, input longint unsigned work);
    longint unsigned bound = work + 1024 + 256;
    longint unsigned flash0, axi0, victims0, victims1;
    for (int i = 0; i < 3; i++) begin
      dry_bit_last[i] = 0;
      dry_bit_polls[i] = 0;
    end
    while (cycle < start + bound) @(posedge clk_i);
    flash0 = dry_flash_requests;
    axi0 = dry_axi_requests;
    read_stat(StatVictims, victims0);
    while (cycle < start + bound + dry_quiet_cycles) @(posedge clk_i);
    read_stat(StatVictims, victims1);
    $display("dry_stop: %s: bound %0d cycles (GC work %0d), then %0d watched; last flash request at idle cycle %0d, last AXI request at %0d; GC_ACTIVE in %0d polls, GC_URGENT in %0d, THROTTLE in %0d, the last at idle cycles %0d, %0d and %0d; STATUS 0x%h",
             phase, bound, work, dry_quiet_cycles, longint'(dry_last_flash) - longint'(start),
             longint'(dry_last_axi) - longint'(start), dry_bit_polls[0], dry_bit_polls[1], dry_bit_polls[2],
             dry_bit_polls[0] ? longint'(dry_bit_last[0] - start) : -1, dry_bit_polls[1] ? longint'(dry_bit_last[1] - start) : -1,
             dry_bit_polls[2] ? longint'(dry_bit_last[2] - start) : -1, dry_status);
    for (int i = 0; i < 3; i++) begin
      if (dry_bit_last[i] >= start + bound)
        tb_error($sformatf("dry_stop: %s: STATUS.%s read 1 at idle cycle %0d, past the bound of %0d", phase,
                           dry_bit_name[i], dry_bit_last[i] - start, bound));
    end
    if (dry_flash_requests != flash0 || dry_axi_requests != axi0)
      tb_error($sformatf("dry_stop: %s: %0d flash and %0d AXI requests in the %0d cycles after the bound of %0d", phase,
                         dry_flash_requests - flash0, dry_axi_requests - axi0, dry_quiet_cycles, bound));
    if (victims1 != victims0)
      tb_error($sformatf("dry_stop: %s: %0d victims picked in the %0d cycles after the bound", phase,
                         victims1 - victims0, dry_quiet_cycles));
  endtask

  // The trim or overwrite that follows must find GC asked to run by the start watermark. While the free count is
  // not below start_on and LBA_COUNT has room, one more superblock of new LBAs is written.
  task automatic dry_expect_below_start(input string phase, output bit below);
    logic [31:0] start, fc;
    reg_read(RegWmStartCur, start);
    reg_read(RegFreeCount, fc);
    while (fc[12:0] >= start[12:0] && dry_written + dry_sb_units <= geo_lba_count) begin
      for (int unsigned l = 0; l < dry_sb_units; l++) begin
        u_host.push_write(dry_written + l);
        feed(64);
      end
      dry_written += dry_sb_units;
      dry_wait_programmed("dry_stop: new superblock before the trim");
      wait_cycles(2048);
      reg_read(RegWmStartCur, start);
      reg_read(RegFreeCount, fc);
    end
    below = fc[12:0] < start[12:0];
    $display("dry_stop: %s: free %0d, start_on %0d, start_off %0d", phase, fc[12:0], start[12:0], start[28:16]);
    if (!below)
      tb_error($sformatf("dry_stop: %s: free count %0d is not below start_on %0d, so the drive cannot show GC resuming",
                         phase, fc[12:0], start[12:0]));
  endtask

  // After a trim or overwrite that takes one superblock out of the full bucket, GC must pick it within the bound and
  // erase it. Its count events come one LBA at a time, so the pick (the first one since pick_from) may see any count
  // from the final one, low, to S - 1. With exact set, no other victim may follow.
  task automatic dry_expect_victim(input string phase, input longint unsigned pick_from, input longint unsigned start,
                                   input int unsigned block, input int unsigned low, input bit exact,
                                   input longint unsigned victims0, input longint unsigned ordinary0);
    longint unsigned victims, ordinary, limit;
    int pick;
    limit = 1024 + 2 * dry_victim_cycles() + 1024;
    do begin
      wait_cycles(64);
      read_stat(StatVictims, victims);
    end while (victims == victims0 && cycle - start < limit);
    while (cycle - start < limit) @(posedge clk_i);
    read_stat(StatVictims, victims);
    read_stat(cost_benefit ? StatVictimCostBen : StatVictimGreedy, ordinary);
    pick = dry_first_pick(pick_from);
    $display("dry_stop: %s: %0d victims (%0d by %s) within %0d cycles, first pick of count %0d, superblock %0d erased %0b, expected a count of %0d to %0d",
             phase, victims - victims0, ordinary - ordinary0, cost_benefit ? "cost-benefit" : "greedy", limit, pick,
             block, !dry_footer.exists(block), low, dry_sb_units - 1);
    if (victims == victims0)
      tb_error($sformatf("dry_stop: %s: GC took no victim within %0d cycles although superblock %0d left the full bucket with free below start_on",
                         phase, limit, block));
    else if (exact && (victims - victims0 != 1 || ordinary - ordinary0 != 1))
      tb_error($sformatf("dry_stop: %s: %0d victims (%0d ordinary) where exactly one superblock was below the full bucket",
                         phase, victims - victims0, ordinary - ordinary0));
`ifndef HSW_TB_NO_PROBES
    if (victims != victims0 && (pick < int'(low) || pick >= int'(dry_sb_units)))
      tb_error($sformatf("dry_stop: %s: the first pick counts %0d valid units, superblock %0d went from %0d to %0d",
                         phase, pick, block, dry_sb_units, low));
`else
    $display("dry_stop: %s: count at the pick not checked, built without probes", phase);
`endif
    if (victims != victims0 && dry_footer.exists(block))
      tb_error($sformatf("dry_stop: %s: superblock %0d was not erased after its pick", phase, block));
  endtask

  // Every LBA against the reference model, whatever happened before
  task automatic dry_read_back(input string phase);
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_read(l);
      feed(128);
    end
    wait_idle($sformatf("dry_stop: %s read-back", phase));
  endtask

  // Reserve and exceptions at the end
  task automatic dry_finish(input string phase);
    logic [31:0] fc;
    logic [31:0] seen[$];
    bit overflow = 0;
    dry_poll_end();
    reg_read(RegFreeCount, fc);
    $display("dry_stop: %s: free %0d, lowest polled %0d, lowest since format %0d, reserve %0d", phase, fc[12:0],
             dry_free_min, fc[28:16], wm_reserve);
    if (fc[28:16] < wm_reserve || dry_free_min < wm_reserve)
      tb_error($sformatf("dry_stop: %s: the free count fell below WM_RESERVE %0d (lowest since format %0d, polled %0d)",
                         phase, wm_reserve, fc[28:16], dry_free_min));
    drain_exceptions(seen, overflow);
    if (seen.size() != 0 || overflow)
      tb_error($sformatf("dry_stop: %s: %0d exceptions queued with no failure injected, the first 0x%h", phase,
                         seen.size(), seen.size() != 0 ? seen[0] : 32'h0));
  endtask

  // ---------------------------------------------------------------------------
  // Whole superblocks written in order leave GC nothing to collect. GC must stop, start again when a trim takes
  // half of the first superblock out of the full bucket with the free count below start_on, and stop once more.
  task automatic test_dry_stop_trim_resume();
    longint unsigned start, pick_from, victims0, ordinary0;
    int first_block;
    int unsigned half, left;
    bit below;
    logic [31:0] lbas[$];

    dry_bring_up();
    dry_fill(geo_lba_count / dry_sb_units - 1);
    first_block = dry_block_of(0);
    dry_warm(first_block);
    dry_release_hold(1);

    // the last refresh victim's erase record and the footer of its GC superblock may still follow
    start = cycle;
    dry_expect_stop("fill", start, dry_victim_cycles());
    dry_expect_dry("stopped", 1);
    wm_show("dry_stop: stopped");

    // half of the first superblock trimmed
    dry_expect_below_start("before the trim", below);
    read_stat(StatVictims, victims0);
    read_stat(cost_benefit ? StatVictimCostBen : StatVictimGreedy, ordinary0);
    half = dry_sb_units / 2;
    pick_from = cycle;
    u_host.push_trim(0, half);
    wait_idle("dry_stop: trim");
    start = cycle;
    if (first_block < 0) begin
      tb_error("dry_stop: no superblock holds LBA 0 after the fill");
    end else begin
      u_flash.current_lbas(first_block, lbas);
      left = lbas.size();
      $display("dry_stop: trim of LBAs 0 to %0d leaves superblock %0d with %0d current LBAs", half - 1, first_block,
               left);
      dry_expect_victim("trim", pick_from, start, first_block, left, 1, victims0, ordinary0);
    end
    dry_expect_dry("after the victim", 1);
    dry_expect_stop("after the victim", start, 1024 + 2 * dry_victim_cycles());
    wm_show("dry_stop: stopped again");

    dry_read_back("end");
    dry_finish("end");
  endtask

  // ---------------------------------------------------------------------------
  // Host writes on a stopped drive: new LBAs are taken unmetered and read back, then overwrites of half the first
  // superblock give GC a victim, which it must take while the reserve holds. Relocated units and pads can close a
  // GC superblock below full, so GC may go on with more victims.
  task automatic test_dry_stop_host_writes();
    longint unsigned start, pick_from, victims0, ordinary0, throttled0, throttled1, wait_start;
    int first_block;
    int unsigned fresh, half, left, burst, sent;
    bit below;
    logic [31:0] lbas[$];

    dry_bring_up();
    dry_fill(geo_lba_count / dry_sb_units - 2);
    first_block = dry_block_of(0);
    dry_warm(first_block);
    dry_release_hold(1);
    start = cycle;
    dry_expect_stop("fill", start, dry_victim_cycles());
    dry_expect_dry("stopped", 1);

    // new LBAs in bursts of up to 32, each burst sent only once every credit is back
    fresh = geo_lba_count - dry_written;
    for (int i = 0; i < 3; i++) begin
      dry_bit_last[i] = 0;
      dry_bit_polls[i] = 0;
    end
    read_stat(StatThrottleCycles, throttled0);
    sent = 0;
    while (sent < fresh) begin
      wait_start = cycle;
      while (u_host.credits != WriteCreditLimit && cycle - wait_start < 4096) @(posedge clk_i);
      if (u_host.credits != WriteCreditLimit) begin
        tb_error($sformatf("dry_stop: new writes: the front end holds %0d of %0d write credits 4096 cycles after the last burst completed",
                           u_host.credits, WriteCreditLimit));
        break;
      end
      burst = (fresh - sent > 32) ? 32 : fresh - sent;
      for (int unsigned k = 0; k < burst; k++) u_host.push_write(dry_written + sent + k);
      sent += burst;
      wait_idle("dry_stop: burst of new writes");
    end
    read_stat(StatThrottleCycles, throttled1);
    $display("dry_stop: %0d new LBAs written, throttle statistic grew by %0d, GC_ACTIVE in %0d polls, GC_URGENT in %0d, THROTTLE in %0d, credits held %0d",
             sent, throttled1 - throttled0, dry_bit_polls[0], dry_bit_polls[1], dry_bit_polls[2], u_host.credits);
    for (int i = 0; i < 3; i++)
      if (dry_bit_polls[i] != 0)
        tb_error($sformatf("dry_stop: new writes: STATUS.%s read 1 in %0d polls while the host wrote new LBAs",
                           dry_bit_name[i], dry_bit_polls[i]));
    if (throttled1 != throttled0)
      tb_error($sformatf("dry_stop: new writes: the throttle statistic counted %0d cycles with bursts below the credit limit",
                         throttled1 - throttled0));
    u_host.push_flush();
    wait_idle("dry_stop: flush of new writes");
    dry_read_back("new writes");

    // overwrites of half the first superblock
    dry_expect_below_start("before the overwrites", below);
    read_stat(StatVictims, victims0);
    read_stat(cost_benefit ? StatVictimCostBen : StatVictimGreedy, ordinary0);
    half = dry_sb_units / 2;
    pick_from = cycle;
    for (int unsigned l = 0; l < half; l++) u_host.push_write(l);
    u_host.push_flush();
    wait_idle("dry_stop: overwrites");
    start = cycle;
    if (first_block < 0) begin
      tb_error("dry_stop: no superblock holds LBA 0 after the fill");
    end else begin
      u_flash.current_lbas(first_block, lbas);
      left = lbas.size();
      $display("dry_stop: overwrites of LBAs 0 to %0d leave superblock %0d with %0d current LBAs", half - 1,
               first_block, left);
      dry_expect_victim("overwrites", pick_from, start, first_block, left, 0, victims0, ordinary0);
    end

    dry_read_back("end");
    dry_finish("end");
  endtask

  // ---------------------------------------------------------------------------
  // Wear leveling on a stopped drive. Checkpoints on request cycle the free pool until the highest erase count is
  // at least 3 above the lowest, which the full data superblocks keep at 0. Then WEAR_SPREAD 1 must force the oldest
  // closed superblock, the first one written, as a wear victim.
  task automatic test_dry_stop_wear();
    logic [31:0] ck, ck0, erase_count;
    longint unsigned start, wear0, wear1, limit, cold0;
    int first_block, pick;
    int unsigned requests = 0;

    // a spread limit the checkpoints cannot pass, so no pause is armed while the spread builds up
    dry_bring_up();
    mon_reset_counts();
    wear_registers(61, 0, 0);
    dry_fill(geo_lba_count / dry_sb_units);
    start = cycle;
    dry_expect_stop("fill", start, 4 * u_flash.t_prog);
    dry_expect_dry("stopped", 1);
    first_block = dry_block_of(0);

    // checkpoints on request
    mon_update_spread();
    while (mon_max < mon_min + 3 && requests < 80) begin
      reg_read(RegCkptStatus, ck0);
      reg_write(RegCkptCtrl, 32'h1);
      requests++;
      limit = cycle + 400000;
      do begin
        wait_cycles(64);
        reg_read(RegCkptStatus, ck);
      end while (ck[31:16] == ck0[31:16] && cycle < limit);
      if (ck[31:16] == ck0[31:16]) begin
        tb_error($sformatf("dry_stop: checkpoint request %0d did not complete within 400000 cycles", requests));
        break;
      end
      mon_update_spread();
    end
    check_erase_counts();
    reg_read(RegEraseCount, erase_count);
    $display("dry_stop: %0d checkpoints requested, erase counts %0d to %0d by the dies, ERASE_COUNT 0x%h", requests,
             mon_min, mon_max, erase_count);
    if (mon_max < mon_min + 3) tb_error("dry_stop: the checkpoints did not raise the erase-count spread to 3");
    dry_expect_dry("before wear leveling", 1);
    start = cycle;
    dry_expect_stop("checkpoints", start, dry_victim_cycles());

    // WEAR_SPREAD 1 with FORCE_GAP 0
    read_stat(StatVictimWear, wear0);
    cold0 = st_cold_units;
    start = cycle;
    wear_registers(1, 0, 0);
    limit = 1024 + 4 * dry_victim_cycles();
    while (cycle - start < limit && !(first_block >= 0 && mon_erase_at.exists(first_block) &&
                                      mon_erase_at[first_block] > start))
      wait_cycles(64);
    read_stat(StatVictimWear, wear1);
    pick = dry_first_pick(start);
    $display("dry_stop: %0d wear victims within %0d cycles, first pick of count %0d, first superblock %0d erased at %0d cycles, %0d cold units",
             wear1 - wear0, cycle - start, pick, first_block,
             (first_block >= 0 && mon_erase_at.exists(first_block) && mon_erase_at[first_block] > start) ?
             mon_erase_at[first_block] - start : 0, st_cold_units - cold0);
    if (wear1 == wear0)
      tb_error($sformatf("dry_stop: wear: no wear victim within %0d cycles with erase counts %0d to %0d and WEAR_SPREAD 1",
                         limit, mon_min, mon_max));
    if (first_block < 0 || !mon_erase_at.exists(first_block) || mon_erase_at[first_block] <= start)
      tb_error($sformatf("dry_stop: wear: the oldest closed superblock %0d was not erased within %0d cycles",
                         first_block, limit));
`ifndef HSW_TB_NO_PROBES
    if (pick != int'(dry_sb_units))
      tb_error($sformatf("dry_stop: wear: the first pick counts %0d valid units, every closed superblock holds %0d",
                         pick, dry_sb_units));
`endif
    if (HotColdEn && wear1 != wear0 && st_cold_units == cold0)
      tb_error("dry_stop: wear: a wear victim was not relocated to the cold stream");

    // let forcing run out before the read-back
    wait_cycles(8 * dry_victim_cycles());
    wear_registers(0, 0, 0);
    check_erase_counts();
    dry_read_back("end");
    dry_finish("end");
  endtask
