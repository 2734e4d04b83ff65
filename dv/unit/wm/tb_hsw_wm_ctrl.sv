// Testbench of hsw_wm_ctrl against a fixed-point model of the watermark policy and the credit meter
module tb_hsw_wm_ctrl;
  import hsw_pkg::*;

  localparam int MaxCycles = 3000000;
  localparam int Settle = 400;
  // Cycles without a pick and with the engine idle after which GC may stop
  localparam int GcIdleLimit = 1024;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  wm_cfg_t wm_cfg;
  logic ready;
  logic [FreeCountWidth-1:0] free_count;
  logic [ValidTotalWidth-1:0] valid_total;
  logic pick_valid;
  victim_t pick;
  logic reloc_landed;
  logic victim_done;
  logic sb_freed;
  logic pool_refused;
  logic gc_busy;
  logic ordinary_avail;
  logic host_write;
  logic host_throttled;
  logic trim_done;
  logic [StatIncWidth-1:0] sys_units;
  logic sys_close;
  logic sys_release;
  logic ckpt_busy;
  logic ckpt_request;
  logic gc_run;
  logic gc_urgent;
  logic urgent_mode;
  logic wr_allow;
  logic wr_credit;
  wm_status_t status;
  logic exc_valid;
  exc_t exc;

  hsw_wm_ctrl dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .wm_cfg_i      (wm_cfg),
      .ready_i       (ready),
      .free_count_i  (free_count),
      .valid_total_i (valid_total),
      .pick_valid_i  (pick_valid),
      .pick_i        (pick),
      .reloc_landed_i(reloc_landed),
      .victim_done_i (victim_done),
      .sb_freed_i    (sb_freed),
      .pool_refused_i(pool_refused),
      .gc_busy_i     (gc_busy),
      .ordinary_avail_i(ordinary_avail),
      .host_write_i  (host_write),
      .host_throttled_i(host_throttled),
      .trim_done_i   (trim_done),
      .sys_units_i   (sys_units),
      .sys_close_i   (sys_close),
      .sys_release_i (sys_release),
      .ckpt_busy_i   (ckpt_busy),
      .ckpt_request_o(ckpt_request),
      .gc_run_o      (gc_run),
      .gc_urgent_o   (gc_urgent),
      .urgent_mode_o (urgent_mode),
      .wr_allow_o    (wr_allow),
      .wr_credit_o   (wr_credit),
      .status_o      (status),
      .exc_valid_o   (exc_valid),
      .exc_o         (exc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;
  longint credits;
  int exc_seen;
  int checks;
  int requests;

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (wr_credit) credits++;
    if (exc_valid) exc_seen++;
    if (ckpt_request) requests++;
    if (cycle > MaxCycles) begin
      $error("watchdog: bench still running after %0d cycles", MaxCycles);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Model
  longint unsigned m_units;
  longint unsigned m_ratio;
  int m_in_gc;
  longint unsigned m_start_on, m_start_off, m_urgent_on, m_urgent_off, m_op;

  function automatic longint unsigned lmax(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  function automatic longint unsigned lmin(longint unsigned a, longint unsigned b);
    return a < b ? a : b;
  endfunction

  // Data units of a superblock: every die-page less the footer's, rounded up to whole die-pages
  function automatic longint unsigned model_units();
    longint unsigned die_pages = longint'(cfg.channels) * cfg.dies_per_channel * cfg.pages_per_block;
    return (die_pages - (die_pages + 255) / 256) * 16;
  endfunction

  // Lowest count of the victim selector's full bucket, min(31, S >> k) << k with k = max(0, ceil(log2(S)) - 5)
  function automatic longint unsigned model_full_units();
    int unsigned k = $clog2(m_units) > 5 ? $clog2(m_units) - 5 : 0;
    return lmin(31, m_units >> k) << k;
  endfunction

  // u in Q0.16 with a full victim just below one, then v += (u - v) >> shift rounded toward minus infinity
  function automatic void model_fold(longint unsigned count);
    longint unsigned u = (count * 65536) / m_units;
    longint signed delta;
    if (u > 65535) u = 65535;
    delta = (longint'(u) - longint'(m_ratio)) >>> wm_cfg.ewma_shift;
    m_ratio = longint'(m_ratio) + delta;
  endfunction

  function automatic void model_watermarks();
    longint unsigned free_units = (wm_cfg.raw_units > valid_total) ? wm_cfg.raw_units - valid_total : 0;
    longint unsigned product = free_units * wm_cfg.raw_recip;
    longint unsigned room, span, spare, hold, reach, start_raw, stop_raw, gc_room, total, packed_sbs, held, limit;
    m_op = lmin(65535, product >> wm_cfg.raw_shift);
    gc_room = lmax(wm_cfg.gc_room, 2);
    room = cfg.wm_reserve + gc_room + wm_cfg.sys_room + wm_cfg.ckpt_sb;
    m_urgent_on = lmax(cfg.wm_urgent_on, room + 1);
    m_urgent_off = lmax(cfg.wm_urgent_off, m_urgent_on + lmax(wm_cfg.urgent_hyst, 1));
    // capped by what the packed data leaves beside the write points of the default build and the system stream
    total = lmin(8191, wm_cfg.raw_units / m_units);
    packed_sbs = lmin(8191, valid_total / model_full_units());
    held = packed_sbs + 8 + wm_cfg.ckpt_sb + 1;
    limit = lmax(cfg.wm_reserve + 2, total > held ? total - held : 0);
    m_urgent_on = lmin(m_urgent_on, limit - 1);
    m_urgent_off = lmin(m_urgent_off, limit);
    span = lmin(wm_cfg.start_max, lmax(1, wm_cfg.start_min + ((m_op * wm_cfg.start_gain) >> 16)));
    spare = (m_op * wm_cfg.sb_total) >> 16;
    hold = 2 + 2 * gc_room + wm_cfg.sys_room;
    reach = spare > hold ? (spare - hold) / 2 : 0;
    start_raw = lmax(cfg.wm_start_on, m_urgent_off + span);
    stop_raw = lmax(cfg.wm_start_off, start_raw + lmax(wm_cfg.stop_min, 1) +
                    (((65535 - m_ratio) * wm_cfg.stop_gain) >> 16));
    m_start_off = lmin(stop_raw, lmax(reach, m_urgent_off + 2));
    m_start_on = lmin(start_raw, m_start_off - 1);
    m_start_off = lmin(m_start_off, 8191);
    m_start_on = lmin(m_start_on, 8191);
    m_urgent_on = lmin(m_urgent_on, 8191);
    m_urgent_off = lmin(m_urgent_off, 8191);
  endfunction

  task automatic check_status(string what);
    checks++;
    if (status.op_eff != 16'(m_op)) fail($sformatf("%s: op_eff 0x%h, model 0x%h", what, status.op_eff, m_op));
    if (status.victim_ratio != 16'(m_ratio))
      fail($sformatf("%s: victim ratio 0x%h, model 0x%h", what, status.victim_ratio, m_ratio));
    if (status.start_on != 13'(m_start_on) || status.start_off != 13'(m_start_off))
      fail($sformatf("%s: start %0d/%0d, model %0d/%0d", what, status.start_on, status.start_off, m_start_on,
                     m_start_off));
    if (status.urgent_on != 13'(m_urgent_on) || status.urgent_off != 13'(m_urgent_off))
      fail($sformatf("%s: urgent %0d/%0d, model %0d/%0d", what, status.urgent_on, status.urgent_off,
                     m_urgent_on, m_urgent_off));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // A host write, which ends a hold that a pick without host writes before it started
  task automatic host_write_pulse();
    host_write = 1'b1;
    step();
    host_write = 1'b0;
  endtask

  task automatic do_pick(longint unsigned count);
    pick_valid = 1'b1;
    pick.count = sb_count_t'(count);
    pick.sb = sb_id_t'($urandom);
    step();
    pick_valid = 1'b0;
  endtask

  // A victim whose relocations have finished counts as free until it is back in the pool
  task automatic do_done();
    victim_done = 1'b1;
    step();
    victim_done = 1'b0;
    if (m_in_gc < 7) m_in_gc++;
  endtask

  task automatic do_free();
    sb_freed = 1'b1;
    step();
    sb_freed = 1'b0;
    if (m_in_gc > 0) m_in_gc--;
  endtask

  task automatic random_config();
    longint unsigned raw;
    int shift;
    cfg = '0;
    cfg.channels = 4'($urandom_range(8, 1));
    cfg.dies_per_channel = 4'($urandom_range(8, 1));
    // Superblocks stay under 8K units so that a victim's credits drain in a few thousand cycles
    cfg.pages_per_block = 11'($urandom_range(512 / (cfg.channels * cfg.dies_per_channel), 4));
    cfg.wm_reserve = 13'($urandom_range(4, 1));
    cfg.wm_start_on = 13'($urandom_range(8));
    cfg.wm_start_off = cfg.wm_start_on + 13'($urandom_range(4));
    cfg.wm_urgent_on = 13'($urandom_range(6));
    cfg.wm_urgent_off = cfg.wm_urgent_on + 13'($urandom_range(3));
    m_units = model_units();
    wm_cfg = '0;
    wm_cfg.sb_total = 13'($urandom_range(4095, 48));
    raw = m_units * wm_cfg.sb_total;
    if (raw > 64'hFFFF_FFFF) raw = 64'hFFFF_FFFF;
    shift = $clog2(raw) + 7;
    wm_cfg.raw_units = 32'(raw);
    wm_cfg.raw_shift = 6'(shift);
    wm_cfg.raw_recip = 24'(((64'd1 << (16 + shift)) + raw / 2) / raw);
    wm_cfg.start_min = 8'($urandom_range(8));
    wm_cfg.start_max = 8'($urandom_range(40, 4));
    wm_cfg.stop_min = 4'($urandom_range(4));
    wm_cfg.urgent_hyst = 4'($urandom_range(3));
    wm_cfg.gc_room = 4'($urandom_range(4));
    wm_cfg.sys_room = 4'($urandom_range(3));
    wm_cfg.start_gain = 16'($urandom_range(wm_cfg.sb_total / 4));
    wm_cfg.stop_gain = 16'($urandom_range(16));
    wm_cfg.ckpt_sb = 5'($urandom_range(4));
    wm_cfg.ewma_shift = 4'($urandom_range(6, 1));
    wm_cfg.kp_shift = 4'($urandom_range(8, 2));
  endtask

  task automatic restart();
    ready = 1'b0;
    step(8);
    ready = 1'b1;
    m_ratio = 0;
    m_in_gc = 0;
    step(Settle);
    model_watermarks();
    check_status("after ready");
  endtask

  // Watermarks after picks, trims and writes
  task automatic phase_recompute(int rounds);
    for (int r = 0; r < rounds; r++) begin
      longint unsigned raw = wm_cfg.raw_units;
      valid_total = ValidTotalWidth'($urandom_range(1) ? longint'({$urandom, $urandom}) % (raw + 1) :
                                     raw - longint'($urandom) % (raw / 8 + 1));
      if ($urandom_range(15) == 0) valid_total = ValidTotalWidth'(raw + $urandom_range(100));
      if ($urandom_range(3) != 0) begin
        longint unsigned count = $urandom_range(4) == 0 ? m_units : {$urandom} % (m_units + 1);
        do_pick(count);
        model_fold(count);
        step(Settle);
      end else begin
        // without a pick the periodic recompute picks up the new valid total
        step(1024 + Settle);
      end
      model_watermarks();
      check_status($sformatf("round %0d", r));
    end
  endtask

  // A victim at exactly half of a superblock, whose ratio 0x8000 the divider reaches with a remainder equal to S
  task automatic phase_half_victim();
    do_pick(m_units / 2);
    model_fold(m_units / 2);
    step(Settle);
    model_watermarks();
    check_status("half-full victim");
  endtask

  // Hysteresis of gc_run and gc_urgent over a random walk of the free count
  task automatic phase_hysteresis(int cycles_to_run);
    bit run_m, urgent_m;
    // a full victim of the recompute phase may still hold GC
    host_write_pulse();
    free_count = 13'(m_start_off + 1);
    step(2);
    run_m = free_count < m_start_on;
    urgent_m = free_count < m_urgent_on;
    for (int i = 0; i < cycles_to_run; i++) begin
      longint unsigned top = m_start_off + 3;
      int move = $urandom_range(2) - 1;
      if (move < 0 && free_count > 0) free_count = free_count - 1'b1;
      else if (move > 0 && free_count < 13'(top)) free_count = free_count + 1'b1;
      @(posedge clk);
      if (free_count < m_start_on) run_m = 1;
      else if (free_count >= m_start_off) run_m = 0;
      if (free_count < m_urgent_on) urgent_m = 1;
      else if (free_count >= m_urgent_off) urgent_m = 0;
      @(negedge clk);
      if (gc_run !== (run_m || urgent_m)) fail($sformatf("gc_run %0b at free %0d, model %0b", gc_run, free_count,
                                                         run_m || urgent_m));
      if (gc_urgent !== urgent_m) fail($sformatf("gc_urgent %0b at free %0d, model %0b", gc_urgent,
                                                  free_count, urgent_m));
      // writes are metered while GC runs; the bench keeps GC busy, so the idle release never applies
      if (wr_allow !== !(urgent_m || run_m))
        fail($sformatf("wr_allow %0b at free %0d, model metering %0b", wr_allow, free_count, urgent_m || run_m));
      if (wr_credit && wr_allow) fail("credit while writes are not metered");
    end
  endtask

  // GC stops once the engine has been idle with no pick for 1,024 cycles while the selector has no ordinary victim,
  // and reads as running again as soon as an ordinary victim comes or anything is picked. The engine is idle for most
  // of the phase, and short busy spells, picks and changes of the selector's flag come at random.
  task automatic phase_dry(int cycles_to_run);
    bit run_m, urgent_m, dry_m, was_dry;
    int idle_m = 0;
    int busy_left = 0;
    int masked = 0;
    int ended_by_victim = 0;
    int ended_by_pick = 0;
    int ended_by_busy = 0;
    model_watermarks();
    check_status("dry setup");
    // end a quiet hold left by the earlier phases, then start from both thresholds clear
    host_write_pulse();
    free_count = 13'(m_start_off + 1);
    step(2);
    gc_busy = 1'b0;
    ordinary_avail = 1'b1;
    run_m = 0;
    urgent_m = 0;
    dry_m = 0;
    for (int i = 0; i < cycles_to_run; i++) begin
      longint unsigned top = m_start_off + 3;
      int move = $urandom_range(2) - 1;
      if (move < 0 && free_count > 0) free_count = free_count - 1'b1;
      else if (move > 0 && free_count < 13'(top)) free_count = free_count + 1'b1;
      if (busy_left > 0) busy_left--;
      else if ($urandom_range(2999) == 0) busy_left = $urandom_range(40, 1);
      gc_busy = busy_left > 0;
      // only victims that free half a superblock or more, so that no futile hold starts
      pick_valid = $urandom_range(3999) == 0;
      if (pick_valid) pick.count = sb_count_t'($urandom_range(m_units / 2));
      if ($urandom_range(1499) == 0) ordinary_avail = !ordinary_avail;
      @(posedge clk);
      if (free_count < m_start_on) run_m = 1;
      else if (free_count >= m_start_off) run_m = 0;
      if (free_count < m_urgent_on) urgent_m = 1;
      else if (free_count >= m_urgent_off) urgent_m = 0;
      if (gc_busy || pick_valid) idle_m = 0;
      else if (idle_m < GcIdleLimit) idle_m++;
      was_dry = dry_m;
      dry_m = idle_m == GcIdleLimit && !ordinary_avail;
      if (pick_valid) model_fold(pick.count);
      @(negedge clk);
      pick_valid = 1'b0;
      if (dry_m && (run_m || urgent_m)) masked++;
      if (was_dry && !dry_m) begin
        if (ordinary_avail) ended_by_victim++;
        else if (idle_m == 0 && gc_busy) ended_by_busy++;
        else ended_by_pick++;
      end
      if (gc_run !== (!dry_m && (run_m || urgent_m)))
        fail($sformatf("dry: gc_run %0b at free %0d, idle %0d, ordinary victim %0b, model %0b", gc_run, free_count,
                       idle_m, ordinary_avail, !dry_m && (run_m || urgent_m)));
      if (gc_urgent !== (!dry_m && urgent_m))
        fail($sformatf("dry: gc_urgent %0b at free %0d, idle %0d, ordinary victim %0b, model %0b", gc_urgent,
                       free_count, idle_m, ordinary_avail, !dry_m && urgent_m));
      if (urgent_mode !== urgent_m)
        fail($sformatf("dry: urgent mode %0b at free %0d, model %0b", urgent_mode, free_count, urgent_m));
      if (wr_allow !== !(idle_m < GcIdleLimit && (run_m || urgent_m)))
        fail($sformatf("dry: wr_allow %0b at free %0d, idle %0d, model metering %0b", wr_allow, free_count, idle_m,
                       idle_m < GcIdleLimit && (run_m || urgent_m)));
    end
    $display("dry: %0d cycles with GC stopped by the rule, stops ended by a victim %0d, by a pick %0d, by the engine %0d",
             masked, ended_by_victim, ended_by_pick, ended_by_busy);
    if (masked == 0 || ended_by_victim == 0 || ended_by_pick + ended_by_busy == 0)
      fail("dry: the phase did not reach a stop and both ways out of it");
    gc_busy = 1'b1;
    ordinary_avail = 1'b1;
    step(Settle);
    model_watermarks();
    check_status("dry");
    checks++;
  endtask

  // One victim while metered: S - c credits in proportion to its landings, plus the proportional term, less the
  // charges. The free count stays fixed during the victim.
  task automatic phase_meter(int victims);
    longint signed carry = 0;
    // charges over the last two pick intervals, which a victim must free at least to keep GC running
    longint unsigned cost = 0;
    longint unsigned cost_prev = 0;
    // the setpoint must not move with the victims' ratio during the phase
    wm_cfg.stop_gain = '0;
    host_write_pulse();
    step(1024 + Settle);
    model_watermarks();
    check_status("meter setup");
    for (int n = 0; n < victims; n++) begin
      longint unsigned count = $urandom_range(1, m_units - lmax(m_units >> 5, cost + cost_prev) - 1);
      longint signed error, expected, bonus, charges, earned, half, at_half, net;
      longint unsigned kp = m_units >> wm_cfg.kp_shift;
      longint start_credits;
      free_count = 13'($urandom_range(m_start_on - 1, m_urgent_off));
      if ($urandom_range(3) == 0) free_count = 13'($urandom_range(m_urgent_on - 1));
      // the previous victim usually returns to the pool before the next pick; a victim still in GC counts as free
      while (m_in_gc > 1 || (m_in_gc == 1 && $urandom_range(2) != 0)) do_free();
      step(3);
      error = longint'(free_count) + m_in_gc - longint'(m_start_on - 1);
      if (error > 7) error = 7;
      if (error < -8) error = -8;
      bonus = error * longint'(kp);
      // the term takes at most half of what the victim frees
      if (bonus < -(longint'(m_units - count) / 2)) bonus = -(longint'(m_units - count) / 2);
      charges = 0;
      // the balance never owes more than one superblock, and a debt carries over to the next victim
      net = carry + bonus < -longint'(m_units) ? -longint'(m_units) : carry + bonus;
      start_credits = credits;
      do_pick(count);
      model_fold(count);
      // charges land after the proportional term and before the first relocation, so the debt is paid first
      step(6);
      cost_prev = cost;
      cost = 0;
      repeat ($urandom_range(3)) begin
        int units = $urandom_range(lmin(20, m_units / 8));
        sys_units = 5'(units);
        charges += units;
        cost += units;
        net = (net - units < -longint'(m_units)) ? -longint'(m_units) : net - units;
        step();
      end
      sys_units = '0;
      step(4);
      expected = longint'(m_units - count) + net;
      carry = expected < 0 ? expected : 0;
      half = count / 2;
      for (longint k = 0; k < longint'(count); k++) begin
        reloc_landed = 1'b1;
        step();
        reloc_landed = 1'b0;
        if ($urandom_range(1)) step($urandom_range(3));
        if (k + 1 == half) begin
          step(3 * int'(m_units) + 16);
          earned = (half * longint'(m_units - count)) / longint'(count) + net;
          at_half = credits - start_credits;
          if (earned > 0 && (at_half > earned || at_half + 1 < earned))
            fail($sformatf("victim %0d: %0d credits after half its landings, model %0d", n, at_half, earned));
        end
      end
      step(3 * int'(m_units) + 16);
      do_done();
      if (expected < 0) expected = 0;
      if (credits - start_credits != expected)
        fail($sformatf("victim %0d (S %0d, c %0d, kp %0d, error %0d, charges %0d): %0d credits, model %0d", n,
                       m_units, count, kp, error, charges, credits - start_credits, expected));
      checks++;
      model_watermarks();
    end
  endtask

  // A nearly full victim pauses GC outside urgent mode, until the free count falls under host writes and until the
  // host writes or a trim completes after a quiet pick. After a quiet pick, a victim that frees less than the pads
  // and records programmed since the previous pick pauses urgent GC as well.
  task automatic phase_futile();
    longint unsigned frees;
    longint unsigned charged;
    // without the stop term the watermarks do not move with the full victim's ratio
    wm_cfg.stop_gain = '0;
    step(2 * Settle + 1100);
    model_watermarks();
    check_status("futile setup");
    free_count = 13'(m_start_on);
    step(2);
    free_count = 13'(m_start_on - 1);
    step(2);
    free_count = 13'(m_start_on);
    step(2);
    if (!gc_run) fail("futile: GC not running between the start thresholds");
    do_pick(m_units - (m_units >> 6));
    model_fold(m_units - (m_units >> 6));
    step(2);
    if (gc_run) fail("futile: GC still running after a full victim");
    step(Settle);
    model_watermarks();
    check_status("futile pick");
    // without host writes since the previous pick, a superblock that GC itself takes does not end the hold
    free_count = free_count - 1'b1;
    step(3);
    if (gc_run) fail("futile: GC resumed without a host write after a quiet pick");
    host_write_pulse();
    step(2);
    if (!gc_run) fail("futile: GC did not resume once the host wrote");

    // under host writes the hold ends once the free count falls
    step(Settle);
    free_count = 13'(m_start_on);
    step(3);
    host_write_pulse();
    do_pick(m_units - (m_units >> 6));
    model_fold(m_units - (m_units >> 6));
    step(2);
    if (gc_run) fail("futile: GC still running after a full victim under host writes");
    step(Settle);
    if (gc_run) fail("futile: GC resumed before the free count fell");
    free_count = free_count - 1'b1;
    step(3);
    if (!gc_run) fail("futile: GC did not resume once the host took a superblock");

    // in urgent mode and without host writes, a victim that frees less than the pads and records is futile
    free_count = 13'(m_urgent_on - 1);
    step(3);
    if (!gc_urgent || !gc_run || wr_allow) fail("futile: not urgent and metered below urgent_on");
    do_pick(m_units / 2);
    model_fold(m_units / 2);
    step(3);
    if (!gc_urgent || !gc_run) fail("futile: a victim that frees more than it costs held urgent GC");
    // the ratio folds in both picks only if the second comes after the first one's recompute
    step(Settle);
    frees = (m_units >> 5) + 1;
    charged = 0;
    while (charged <= frees) begin
      sys_units = 5'(lmin(31, frees + 1 - charged));
      charged += lmin(31, frees + 1 - charged);
      step();
    end
    sys_units = '0;
    do_pick(m_units - frees);
    model_fold(m_units - frees);
    step(3);
    if (gc_urgent || gc_run || !wr_allow) fail("futile: a victim that costs more than it frees kept urgent GC");
    free_count = free_count - 1'b1;
    step(3);
    if (gc_urgent || gc_run) fail("futile: urgent GC resumed without a host write or trim");
    trim_done = 1'b1;
    step();
    trim_done = 1'b0;
    step(2);
    if (!gc_urgent || !gc_run) fail("futile: urgent GC did not resume once a trim completed");
    // after a host write, or with the host out of credits, the costs do not hold urgent GC
    for (int variant = 0; variant < 2; variant++) begin
      step(Settle);
      charged = 0;
      while (charged <= frees) begin
        sys_units = 5'(lmin(31, frees + 1 - charged));
        charged += lmin(31, frees + 1 - charged);
        step();
      end
      sys_units = '0;
      if (variant == 0) host_write = 1'b1;
      else host_throttled = 1'b1;
      step();
      host_write = 1'b0;
      host_throttled = 1'b0;
      do_pick(m_units - frees);
      model_fold(m_units - frees);
      step(3);
      if (!gc_urgent || !gc_run)
        fail($sformatf("futile: a victim that costs more than it frees held urgent GC with the host %s",
                       variant == 0 ? "writing" : "out of credits"));
    end
    step(Settle);
    model_watermarks();
    check_status("futile in urgent mode");
    checks++;
  endtask

  // The superblock manager refuses a host or system request at the pool floor
  task automatic refuse_pulse();
    pool_refused = 1'b1;
    step();
    pool_refused = 1'b0;
  endtask

  // A refusal at the pool floor ends both holds and keeps a new one from starting, and the next pick is not quiet
  task automatic phase_floor();
    longint unsigned full;
    full = m_units - (m_units >> 6);

    // quiet hold in urgent mode
    step(Settle);
    model_watermarks();
    free_count = 13'(m_urgent_on - 1);
    step(3);
    do_pick(full);
    model_fold(full);
    step(3);
    if (gc_urgent || gc_run) fail("floor: a quiet full victim did not hold urgent GC");
    step(Settle);
    if (gc_urgent || gc_run) fail("floor: urgent GC resumed without a host write, trim or refusal");
    refuse_pulse();
    step(2);
    if (!gc_urgent || !gc_run) fail("floor: urgent GC stayed held after a refusal at the pool floor");

    // a full victim picked while the refusals go on holds nothing
    step(Settle);
    refuse_pulse();
    step(2);
    do_pick(full);
    model_fold(full);
    step(3);
    if (!gc_urgent || !gc_run) fail("floor: a full victim picked at the pool floor held urgent GC");

    // once the refusals stop, the pick after them is not quiet, so urgent GC goes on
    step(Settle);
    do_pick(full);
    model_fold(full);
    step(3);
    if (!gc_urgent || !gc_run) fail("floor: the pick after a refusal counted as quiet");

    // hold under host writes outside urgent mode
    step(Settle);
    model_watermarks();
    free_count = 13'(m_start_on);
    step(3);
    if (gc_urgent || !gc_run) fail("floor: GC not running outside urgent mode between the start thresholds");
    host_write_pulse();
    do_pick(full);
    model_fold(full);
    step(3);
    if (gc_run) fail("floor: a full victim under host writes did not hold GC");
    step(Settle);
    if (gc_run) fail("floor: GC resumed before the free count fell or a refusal");
    refuse_pulse();
    step(2);
    if (!gc_run) fail("floor: GC stayed held under host writes after a refusal at the pool floor");

    step(Settle);
    model_watermarks();
    check_status("floor");
    checks++;
  endtask

  // Reserve exception on each fall below the reserve
  task automatic phase_reserve();
    int seen0 = exc_seen;
    free_count = cfg.wm_reserve;
    step(3);
    free_count = cfg.wm_reserve - 1'b1;
    step(3);
    free_count = cfg.wm_reserve + 1'b1;
    step(3);
    free_count = cfg.wm_reserve - 1'b1;
    step(3);
    if (exc_seen - seen0 != 2) fail($sformatf("reserve: %0d exceptions for two entries", exc_seen - seen0));
    checks++;
  endtask

  // Closed system superblocks past CKPT_SB + 1 ask for one checkpoint, and no second one until it has run
  task automatic pulse_close(int n);
    repeat (n) begin
      sys_close = 1'b1;
      step();
      sys_close = 1'b0;
      step($urandom_range(3));
    end
  endtask

  task automatic phase_checkpoint();
    int limit = int'(wm_cfg.ckpt_sb) + 1;
    int seen0 = requests;
    pulse_close(limit);
    step(20);
    if (requests != seen0) fail($sformatf("checkpoint: requested with %0d closed system superblocks", limit));
    pulse_close(1);
    step(4);
    if (requests != seen0 + 1)
      fail($sformatf("checkpoint: %0d requests past %0d closed system superblocks", requests - seen0, limit));
    // the checkpoint starts a few cycles later, closes one of its own and releases the older ones
    step(3);
    ckpt_busy = 1'b1;
    step(10);
    pulse_close(3);
    step(10);
    if (requests != seen0 + 1) fail("checkpoint: requested again while one runs");
    repeat (limit + 1) begin
      sys_release = 1'b1;
      step();
      sys_release = 1'b0;
    end
    ckpt_busy = 1'b0;
    step(4);
    // three closed during the run are still waiting, which is over the limit only when CKPT_SB is 1 or less
    if ((3 > limit) != (requests == seen0 + 2))
      fail($sformatf("checkpoint: %0d requests after the run with 3 closed, limit %0d", requests - seen0, limit));
    if (requests == seen0 + 2) begin
      step(2);
      ckpt_busy = 1'b1;
      step(4);
      repeat (3) begin
        sys_release = 1'b1;
        step();
        sys_release = 1'b0;
      end
      ckpt_busy = 1'b0;
    end
    step(20);
    if (requests > seen0 + 2) fail("checkpoint: requested with nothing left to release");
    checks++;
  endtask

  // The two worked examples of the urgent cap in the interface specification: a large drive where it does not bind
  // (urgent 7 and 8) and one die of 24 blocks of 4 pages where it lowers urgent to 5 and 6
  task automatic doc_example(int unsigned pages, int unsigned superblocks, longint unsigned valid, int unsigned ckpt,
                             int unsigned urgent_on, int unsigned urgent_off);
    longint unsigned raw;
    int shift;
    ready = 1'b0;
    step();
    cfg = '0;
    cfg.channels = 4'd1;
    cfg.dies_per_channel = 4'd1;
    cfg.pages_per_block = 11'(pages);
    cfg.wm_reserve = 13'd2;
    m_units = model_units();
    raw = m_units * superblocks;
    shift = $clog2(raw) + 7;
    wm_cfg = '0;
    wm_cfg.raw_units = 32'(raw);
    wm_cfg.raw_shift = 6'(shift);
    wm_cfg.raw_recip = 24'(((64'd1 << (16 + shift)) + raw / 2) / raw);
    wm_cfg.start_min = 8'd2;
    wm_cfg.start_max = 8'h10;
    wm_cfg.stop_min = 4'd2;
    wm_cfg.urgent_hyst = 4'd1;
    wm_cfg.gc_room = 4'd2;
    wm_cfg.sys_room = 4'd1;
    wm_cfg.stop_gain = 16'd4;
    wm_cfg.sb_total = 13'(superblocks);
    wm_cfg.ckpt_sb = 5'(ckpt);
    wm_cfg.ewma_shift = 4'd3;
    wm_cfg.kp_shift = 4'd3;
    valid_total = ValidTotalWidth'(valid);
    restart();
    if (status.urgent_on != 13'(urgent_on) || status.urgent_off != 13'(urgent_off))
      fail($sformatf("example of %0d superblocks: urgent %0d/%0d, specification %0d/%0d", superblocks,
                     status.urgent_on, status.urgent_off, urgent_on, urgent_off));
    checks++;
  endtask

  initial begin
    static int seed = 1;
    static int rounds = 4;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    credits = 0;
    exc_seen = 0;
    checks = 0;
    rst_n = 1'b0;
    ready = 1'b0;
    pick_valid = 1'b0;
    pick = '0;
    reloc_landed = 1'b0;
    sb_freed = 1'b0;
    pool_refused = 1'b0;
    victim_done = 1'b0;
    gc_busy = 1'b1;
    ordinary_avail = 1'b1;
    host_write = 1'b0;
    host_throttled = 1'b0;
    trim_done = 1'b0;
    sys_units = '0;
    sys_close = 1'b0;
    sys_release = 1'b0;
    ckpt_busy = 1'b0;
    requests = 0;
    valid_total = '0;
    free_count = '0;
    random_config();
    step(4);
    rst_n = 1'b1;

    for (int r = 0; r < rounds; r++) begin
      // WM_RESERVE and WM_URGENT belong to the settings copy, which changes only while the block is not ready
      ready = 1'b0;
      step();
      random_config();
      restart();
      phase_half_victim();
      phase_recompute(24);
      phase_hysteresis(3000);
      phase_meter(6);
      phase_futile();
      phase_floor();
      phase_reserve();
      phase_checkpoint();
      phase_dry(40000);
    end
    doc_example(16, 1000, 172800, 1, 7, 8);
    doc_example(4, 22, 248, 2, 5, 6);

    if (errors == 0) $display("PASS: tb_hsw_wm_ctrl, %0d checks", checks);
    else $display("FAIL: tb_hsw_wm_ctrl, %0d errors", errors);
    $finish;
  end

endmodule
