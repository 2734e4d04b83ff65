// Watermark controller tests, included inside hsw_tb_top

  import "DPI-C" function void wa_policy(input int unsigned raw_units, input int unsigned raw_recip,
                                         input int unsigned span, input int unsigned gain,
                                         input int unsigned meter, input int unsigned reserve,
                                         input int unsigned start_floor, input int unsigned urgent_floor);
  import "DPI-C" function int unsigned wa_start_on();
  import "DPI-C" function int unsigned wa_start_off();

  localparam logic [11:0] RegWmRawUnits = 12'h0C0;
  localparam logic [11:0] RegWmRawRecip = 12'h0C4;
  localparam logic [11:0] RegWmSpan = 12'h0C8;
  localparam logic [11:0] RegWmGain = 12'h0CC;
  localparam logic [11:0] RegWmMeter = 12'h0D0;
  localparam logic [11:0] RegWmState = 12'h0D4;
  localparam logic [11:0] RegWmStartCur = 12'h0D8;
  localparam logic [11:0] RegWmUrgentCur = 12'h0DC;

  // Policy settings. Neither the system stream nor checkpoints exist yet, so the testbench leaves them no room.
  int unsigned wm_span = 32'h0212_1002;
  int unsigned wm_start_gain = 0;
  int unsigned wm_stop_gain = 4;
  int unsigned wm_ckpt_sb = 0;
  int unsigned wm_ewma_shift = 3;
  int unsigned wm_kp_shift = 3;
  int unsigned wm_span_lba = 0;
  int unsigned flat_low_op = 0;
  int unsigned flat_warm = 0;
  int unsigned flat_high_cmds = 8192;

  initial begin
    void'($value$plusargs("wm_span=%h", wm_span));
    void'($value$plusargs("wm_start_gain=%d", wm_start_gain));
    void'($value$plusargs("wm_stop_gain=%d", wm_stop_gain));
    void'($value$plusargs("wm_ckpt_sb=%d", wm_ckpt_sb));
    void'($value$plusargs("wm_ewma_shift=%d", wm_ewma_shift));
    void'($value$plusargs("wm_kp_shift=%d", wm_kp_shift));
    void'($value$plusargs("flat_low_op=%d", flat_low_op));
    void'($value$plusargs("flat_warm=%d", flat_warm));
    void'($value$plusargs("flat_high_cmds=%d", flat_high_cmds));
  end

  // Reciprocal of raw capacity: RAW_RECIP = round(2^(16 + shift) / raw) with shift = clog2(raw) + 7
  task automatic wm_configure();
    longint unsigned raw = wa_raw_units();
    int unsigned shift = $clog2(raw) + 7;
    longint unsigned recip = ((64'd1 << (16 + shift)) + raw / 2) / raw;
    int unsigned recip_reg = {2'b00, 6'(shift), 24'(recip)};
    int unsigned gain = {16'(wm_stop_gain), 16'(wm_start_gain)};
    int unsigned meter = {4'(wm_kp_shift), 4'(wm_ewma_shift), 3'b000, 5'(wm_ckpt_sb), 3'b000, 13'(geo_blocks)};
    // each superblock's bitmap takes 128 KiB, and the testbench's bitmap area ends at the bad-block table
    if (geo_blocks > (BbtBase - BitmapBase) / (64'd1 << 17))
      tb_error($sformatf("testbench: %0d blocks overrun the bitmap area, which holds %0d superblocks", geo_blocks,
                         (BbtBase - BitmapBase) / (64'd1 << 17)));
    reg_write(RegWmRawUnits, 32'(raw));
    reg_write(RegWmRawRecip, recip_reg);
    reg_write(RegWmSpan, wm_span);
    reg_write(RegWmGain, gain);
    reg_write(RegWmMeter, meter);
    reg_expect(RegWmRawUnits, '1, 32'(raw));
    reg_expect(RegWmRawRecip, 32'h3FFF_FFFF, recip_reg);
    reg_expect(RegWmMeter, 32'hFF1F_1FFF, meter);
    wa_policy(32'(raw), recip_reg, wm_span, gain, meter, wm_reserve, wm_start, wm_urgent);
  endtask

  task automatic wm_show(input string what);
    logic [31:0] state, start, urgent, free;
    reg_read(RegWmState, state);
    reg_read(RegWmStartCur, start);
    reg_read(RegWmUrgentCur, urgent);
    reg_read(RegFreeCount, free);
    $display("%s: effective OP %0.3f, victim ratio %0.3f, start %0d/%0d, urgent %0d/%0d, free %0d (minimum %0d)",
             what, real'(state[15:0]) / 65536.0, real'(state[31:16]) / 65536.0, start[12:0], start[28:16],
             urgent[12:0], urgent[28:16], free[12:0], free[28:16]);
  endtask

  // Write completion times for the throughput windows
  bit flat_on = 0;
  longint unsigned flat_done[$];
  longint unsigned flat_seen = 0;

  int unsigned flat_free_min = '1;

  // Controller state over each block of 1,024 writes of the measured run
  int unsigned trace_free_min, trace_free_max, trace_urgent_entries, trace_picks, trace_credits;
  longint unsigned trace_urgent_cycles, trace_allow_cycles, trace_pick_sum, trace_start;
  bit trace_urgent_q;

  function automatic void flat_trace_clear();
    trace_free_min = '1;
    trace_free_max = 0;
    trace_urgent_entries = 0;
    trace_picks = 0;
    trace_credits = 0;
    trace_urgent_cycles = 0;
    trace_allow_cycles = 0;
    trace_pick_sum = 0;
    trace_start = cycle;
  endfunction

`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) begin
    if (flat_on && u_dut.free_count < flat_free_min) flat_free_min = u_dut.free_count;
    if (flat_on) begin
      if (u_dut.free_count < trace_free_min) trace_free_min = u_dut.free_count;
      if (u_dut.free_count > trace_free_max) trace_free_max = u_dut.free_count;
      if (u_dut.gc_urgent && !trace_urgent_q) trace_urgent_entries++;
      if (u_dut.gc_urgent) trace_urgent_cycles++;
      if (u_dut.wr_allow) trace_allow_cycles++;
      if (u_dut.wr_credit) trace_credits++;
      if (u_dut.pick_valid) begin
        trace_picks++;
        trace_pick_sum += u_dut.pick.count;
      end
    end
    trace_urgent_q = u_dut.gc_urgent;
    if (flat_on && u_host.done_count[1] != flat_seen) begin
      repeat (int'(u_host.done_count[1] - flat_seen)) begin
        flat_done.push_back(cycle);
        if (flat_done.size() % 1024 == 0) begin
          $display("flat block %0d: %0d cycles, free %0d to %0d, start_on %0d, urgent %0d entries %0d cycles, allowed %0d cycles, %0d credits, %0d picks of mean count %0.1f, op %0.3f, ratio %0.3f, valid %0d",
                   flat_done.size() / 1024 - 1, cycle - trace_start, trace_free_min, trace_free_max,
                   u_dut.wm_status.start_on, trace_urgent_entries, trace_urgent_cycles, trace_allow_cycles,
                   trace_credits, trace_picks, (trace_picks == 0) ? 0.0 : real'(trace_pick_sum) / trace_picks,
                   real'(u_dut.wm_status.op_eff) / 65536.0, real'(u_dut.wm_status.victim_ratio) / 65536.0,
                   u_dut.valid_total);
          flat_trace_clear();
        end
      end
      flat_seen = u_host.done_count[1];
    end
  end
`endif

  // Worst window of 1,024 writes over the mean rate of the run
  function automatic real flat_worst(input longint unsigned start, output real mean_rate);
    real worst = 1.0e9;
    int n = flat_done.size();
    mean_rate = real'(n) / real'(flat_done[n-1] - start);
    for (int i = 0; i + 1024 <= n; i++) begin
      longint unsigned begin_cycle = (i == 0) ? start : flat_done[i-1];
      real rate = 1024.0 / real'(flat_done[i+1023] - begin_cycle);
      if (rate < worst) worst = rate;
    end
    return worst / mean_rate;
  endfunction

  // Uniform random overwrite after preconditioning. With +flat_low_op the drive exports the LBA count of that
  // over-provisioning from format on, and the run drops to it from the +op working set as in the test plan.
  task automatic test_flat_throughput();
    int unsigned span;
    longint unsigned start;
    logic [31:0] free;
    real mean_rate, worst;
`ifdef HSW_TB_NO_PROBES
    tb_error("flat_throughput: built with HSW_TB_NO_PROBES, so the free pool and the write windows are not seen");
    return;
`endif
    if (flat_low_op != 0) begin
      longint unsigned raw;
      setup_models();
      raw = wa_raw_units();
      span = geo_lba_count;
      geo_lba_count = 32'(capacity_units(raw) * (100 - flat_low_op) / 100);
      setup_models();
      configure();
      format_and_enable();
    end else begin
      bring_up();
      span = geo_lba_count;
    end
    for (int unsigned l = 0; l < span; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int i = 0; i < int'(flat_warm); i++) begin
      u_host.push_write($urandom_range(span - 1));
      feed(64);
    end
    wait_idle("precondition");
    wm_show("precondition");
    flat_done.delete();
    flat_seen = u_host.done_count[1];
    flat_free_min = '1;
    start = cycle;
    flat_trace_clear();
    flat_on = 1;
    if (flat_low_op != 0) begin
      for (int i = 0; i < int'(flat_high_cmds); i++) begin
        u_host.push_write($urandom_range(span - 1));
        feed(64);
      end
      $display("flat drop: %0d writes at %0d%% sent, widening from %0d to %0d LBAs", flat_high_cmds, op_pct, span,
               geo_lba_count);
      // each new LBA in order, then an overwrite among the LBAs written so far
      for (int unsigned l = span; l < geo_lba_count; l++) begin
        u_host.push_write(l);
        u_host.push_write($urandom_range(l));
        feed(64);
      end
      span = geo_lba_count;
      $display("flat drop: widening sent, %0d writes to settle", flat_warm);
      for (int i = 0; i < int'(flat_warm); i++) begin
        u_host.push_write($urandom_range(span - 1));
        feed(64);
      end
      $display("flat drop: settled, %0d writes at %0d%% follow", num_cmds, flat_low_op);
    end
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(span - 1));
      feed(64);
    end
    wait_idle("measured run");
    flat_on = 0;
    wm_show("measured run");
    worst = flat_worst(start, mean_rate);
    reg_read(RegFreeCount, free);
    $display("flat throughput: %0d writes, mean %0.4f writes per cycle, worst window of 1024 at %0.3f of the mean (target 0.70 or more), free minimum %0d in the run and %0d since format, reserve %0d",
             flat_done.size(), mean_rate, worst, flat_free_min, free[28:16], wm_reserve);
    if (st_gc_units == 0) tb_error("flat throughput: GC never ran");
    if (flat_free_min <= wm_reserve) tb_error("flat throughput: the free pool touched the reserve in the run");
    if (worst < 0.70) target_missed = "flat throughput: a window of 1024 writes fell below 70% of the mean";
  endtask

  // A trim of a large range while the block is urgent: the trim passes, effective OP rises, the watermarks
  // follow and the block leaves urgent mode
  task automatic test_trim_urgent();
    logic [31:0] st, state0, state1, start0, start1, free, urgent;
    longint unsigned since;
    int unsigned trims0, ckpt;
    bring_up();
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    wait_idle("precondition");
    wm_show("precondition");
    // firmware grows the checkpoint, which lifts urgent_on above the free count
    reg_read(RegFreeCount, free);
    ckpt = int'(free[12:0]) + 1 - int'(wm_reserve) - 2 - int'(wm_span[31:28]);
    reg_write(RegWmMeter, {4'(wm_kp_shift), 4'(wm_ewma_shift), 3'b000, 5'(ckpt), 3'b000, 13'(geo_blocks)});
    since = cycle;
    do begin
      reg_read(RegStatus, st);
    end while (!st[3] && cycle - since < 100000);
    if (!st[3]) begin
      tb_error("trim_urgent: the block did not enter urgent mode");
      return;
    end
    wm_show("urgent");
    reg_read(RegWmState, state0);
    reg_read(RegWmStartCur, start0);
    reg_read(RegWmUrgentCur, urgent);
    // the trim must complete while writes wait for credit
    trims0 = u_host.done_count[2];
    u_host.push_trim(0, geo_lba_count / 2);
    for (int i = 0; i < 64; i++) u_host.push_write(geo_lba_count / 2 + $urandom_range(geo_lba_count / 2 - 1));
    since = cycle;
    while (u_host.done_count[2] == trims0 && cycle - since < 500000) @(posedge clk_i);
    if (u_host.done_count[2] == trims0) tb_error("trim_urgent: the trim did not complete in urgent mode");
    reg_read(RegStatus, st);
    $display("trim_urgent: trim of %0d LBAs completed %0d cycles after issue, urgent %0b at completion",
             geo_lba_count / 2, cycle - since, st[3]);
    since = cycle;
    while (st[3] && cycle - since < 2000000) begin
      wait_cycles(256);
      reg_read(RegStatus, st);
    end
    wm_show("after trim");
    reg_read(RegWmState, state1);
    reg_read(RegWmStartCur, start1);
    if (st[3]) tb_error("trim_urgent: the block stayed in urgent mode after the trim");
    else $display("trim_urgent: left urgent mode %0d cycles after the trim completed (urgent %0d/%0d)",
                  cycle - since, urgent[12:0], urgent[28:16]);
    if (state1[15:0] <= state0[15:0]) tb_error("trim_urgent: effective OP did not rise with the trim");
    if (start1 == start0) tb_error("trim_urgent: the start watermarks were not recomputed");
    random_traffic(2000, geo_lba_count, 60, 30, 5, 5, 0, 64);
    wait_idle("after trim");
  endtask

  // Map path throughput with GC running: relocations in flight are sampled in the window
  bit reloc_probe_on = 0;
  int unsigned reloc_peak = 0;
  longint unsigned reloc_sum = 0;
  longint unsigned reloc_samples = 0;

  always @(posedge clk_i) begin
    if (reloc_probe_on) begin
`ifdef HSW_TB_MAP_PROBE
      int unsigned in_flight;
      in_flight = int'(u_dut.u_gc.u_alloc.reloc_fresh_q) - int'(u_dut.u_gc.u_alloc.reloc_pool_count);
      if (in_flight > reloc_peak) reloc_peak = in_flight;
      reloc_sum += in_flight;
`endif
      reloc_samples++;
    end
  end

  task automatic test_map_throughput_gc();
    longint unsigned acc0, cyc0, acc1, cyc1, hits0, miss0, hits1, miss1, gc0;
    int unsigned hot = 2048;
    real per_cycle, hit_rate;
    bring_up();
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int i = 0; i < int'(flat_warm); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    while (u_host.stim_q.size() != 0) @(posedge clk_i);
    wm_show("precondition");
    read_stat(StatMapHits, hits0);
    read_stat(StatMapMisses, miss0);
    acc0 = u_host.accepted;
    cyc0 = cycle;
    gc0 = st_gc_units;
    probe_on = 1;
    reloc_probe_on = 1;
    for (int i = 0; i < int'(num_cmds); i++) begin
      int unsigned l = ($urandom_range(1) == 0) ? $urandom_range(hot - 1) : $urandom_range(geo_lba_count - 1);
      if ($urandom_range(1)) u_host.push_write(l);
      else u_host.push_read(l);
      feed(256);
    end
    while (u_host.stim_q.size() != 0) @(posedge clk_i);
    acc1 = u_host.accepted;
    cyc1 = cycle;
    probe_on = 0;
    reloc_probe_on = 0;
    read_stat(StatMapHits, hits1);
    read_stat(StatMapMisses, miss1);
    wait_idle("throughput window");
    per_cycle = real'(acc1 - acc0) / real'(cyc1 - cyc0);
    hit_rate = (hits1 + miss1 - hits0 - miss0) == 0 ? 0.0 :
               real'(hits1 - hits0) / real'(hits1 + miss1 - hits0 - miss0);
    $display("map throughput with GC: %0d commands in %0d cycles = %0.2f cycles per command (target 8 or fewer), map cache hit rate %0.2f, GC units %0d",
             acc1 - acc0, cyc1 - cyc0, 1.0 / per_cycle, hit_rate, st_gc_units - gc0);
    $display("map throughput with GC: relocations in flight peak %0d, mean %0.1f; MSHR peak %0d, fills outstanding peak %0d, AXI read %0.3f and write %0.3f beats per cycle",
             reloc_peak, real'(reloc_sum) / real'(reloc_samples), probe_mshr_peak, probe_fills_peak,
             real'(probe_r_beats) / real'(cyc1 - cyc0), real'(probe_w_beats) / real'(cyc1 - cyc0));
    vt_report("map throughput with GC");
    if (st_gc_units == gc0) tb_error($sformatf("%s: GC relocated nothing in the window", test_name));
    if (test_name == "map_throughput_gc_full") begin
      if (geo_channels != 8 || geo_dies_per_channel != 8 || u_host.max_tags != 64)
        tb_error($sformatf("%s: conditions unmet, %0d channels x %0d dies with %0d host tags (8 x 8 with 64 expected)",
                           test_name, geo_channels, geo_dies_per_channel, u_host.max_tags));
      if (hit_rate < 0.40 || hit_rate > 0.60)
        tb_error($sformatf("%s: conditions unmet, map cache hit rate %0.2f outside 0.40 to 0.60", test_name, hit_rate));
    end
    if (per_cycle < 0.125)
      target_missed = $sformatf("%s: fewer than one command per 8 cycles accepted", test_name);
  endtask

  // Victim and free-pool figures beside the write-amplification result, to tell the causes of a gap apart
  import "DPI-C" function real wa_mean_victim_valid();
  import "DPI-C" function real wa_mean_free();

  bit wa_probe_on = 0;
  longint unsigned wa_picks = 0;
  longint unsigned wa_pick_valid = 0;
  longint unsigned wa_free_sum = 0;
  longint unsigned wa_free_samples = 0;
  longint unsigned wa_writes_seen = 0;
  longint unsigned wa_pick_excess = 0;
  longint unsigned wa_picks_not_lowest = 0;

`ifdef HSW_TB_WA_PROBE
  // Lowest valid count still listed in the victim selector at an ordinary pick, from its info table (behavioural
  // RAM build), so that the part of a gap that the choice itself leaves can be told from the rest
  // An info word is the in-list flag, the 5-bit bucket and the count, from the top bit down
  localparam int unsigned VictimInfoWidth = 1 + 5 + SbCountWidth;

  function automatic void wa_lowest_at_pick();
    int unsigned lowest = '1;
    for (int unsigned b = 0; b < geo_blocks; b++) begin
      logic [VictimInfoWidth-1:0] word;
      word = u_dut.u_victim.u_info_ram.g_array.mem_q[b];
      if (word[VictimInfoWidth-1] && int'(word[SbCountWidth-1:0]) < lowest) lowest = int'(word[SbCountWidth-1:0]);
    end
    if (lowest != '1 && lowest < int'(u_dut.pick.count)) begin
      wa_pick_excess += u_dut.pick.count - lowest;
      wa_picks_not_lowest++;
    end
  endfunction

  // gc_steady marks the model after its 2 x LBA-count preconditioning writes
  always @(posedge clk_i) begin
    if (test_name == "gc_steady" && geo_lba_count != 0 && u_host.done_count[1] >= 2 * longint'(geo_lba_count))
      wa_probe_on = 1;
    if (wa_probe_on) begin
      if (u_dut.pick_valid) begin
        wa_picks++;
        wa_pick_valid += u_dut.pick.count;
        wa_lowest_at_pick();
      end
      if (u_host.done_count[1] != wa_writes_seen) begin
        wa_free_sum += u_dut.free_count;
        wa_free_samples++;
        wa_writes_seen = u_host.done_count[1];
      end
    end
  end
`endif

  final begin
    if (test_name == "gc_steady" && wa_picks != 0)
      $display("write amplification: mean victim valid units at pick block %0.1f, model %0.1f; mean free superblocks block %0.2f, model %0.2f; victims %0d",
               real'(wa_pick_valid) / real'(wa_picks), wa_mean_victim_valid(),
               real'(wa_free_sum) / real'(wa_free_samples), wa_mean_free(), wa_picks);
    if (test_name == "gc_steady" && wa_picks != 0)
      $display("write amplification: %0d of %0d picks left a lower valid count listed, %0.1f units above it on average over all picks",
               wa_picks_not_lowest, wa_picks, real'(wa_pick_excess) / real'(wa_picks));
  end
