// Unit testbench for the victim selector
module tb_hsw_victim_select;
  import hsw_pkg::*;

  localparam int unsigned NumSb = 160;
  localparam int unsigned Buckets = 32;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  seq_t seq_cur;
  logic cnt_evt_valid;
  sb_count_evt_t cnt_evt;
  logic gc_run;
  logic gc_urgent;
  logic force_valid;
  logic force_ready;
  sb_id_t force_sb;
  logic victim_valid;
  logic victim_ready;
  victim_t victim;
  logic pick_valid;
  victim_t pick;
  stat_inc_t stat;

  logic wear_force;
  wear_cfg_t wear_cfg;
  victim_reason_e victim_reason;

  hsw_victim_select dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .wear_cfg_i     (wear_cfg),
      .format_i       (1'b0),
      .seq_cur_i      (seq_cur),
      .cnt_evt_valid_i(cnt_evt_valid),
      .cnt_evt_i      (cnt_evt),
      .gc_run_i       (gc_run),
      .gc_urgent_i    (gc_urgent),
      .force_valid_i  (force_valid),
      .force_ready_o  (force_ready),
      .force_sb_i     (force_sb),
      .wear_force_i   (wear_force),
      .victim_valid_o (victim_valid),
      .victim_ready_i (victim_ready),
      .victim_o       (victim),
      .victim_reason_o(victim_reason),
      .pick_valid_o   (pick_valid),
      .pick_o         (pick),
      .stat_o         (stat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model
  int capacity;
  int shift;
  bit listed[NumSb];
  bit in_gc[NumSb];
  int count[NumSb];
  longint unsigned close_seq[NumSb];
  int order_q[Buckets][$];
  // Lowest count of each bucket among the superblocks that took an event there since its last one left
  bit tmin_valid[Buckets];
  int tmin_sb[Buckets];
  int tmin_count[Buckets];
  int tmin_wins;
  // Listed superblocks in the order they closed, whose head a wear victim takes
  int close_order[$];
  victim_reason_e exact_reason;
  int errors;
  int picks;
  int checked_exact;
  int stat_victims;
  int forced_count;
  int wear_count;
  bit exact_mode;
  bit exact_expected_valid;
  int exact_expected;
  longint unsigned exact_seq_cur;

  function automatic int bucket_of(int c);
    int b;
    b = c >>> shift;
    return (b > Buckets - 1) ? Buckets - 1 : b;
  endfunction

  function automatic void compute_geometry();
    int dies;
    int die_pages;
    int data_die_pages;
    int log2;
    dies = cfg.channels * cfg.dies_per_channel;
    die_pages = dies * cfg.pages_per_block;
    data_die_pages = die_pages - (die_pages + 255) / 256;
    capacity = 16 * data_die_pages;
    log2 = 0;
    while ((1 << log2) < capacity) log2++;
    shift = (log2 > 5) ? log2 - 5 : 0;
  endfunction

  function automatic void unlink(int sb);
    foreach (order_q[b]) begin
      for (int i = 0; i < order_q[b].size(); i++) begin
        if (order_q[b][i] == sb) begin
          order_q[b].delete(i);
          if (tmin_valid[b] && tmin_sb[b] == sb) tmin_valid[b] = 1'b0;
          return;
        end
      end
    end
  endfunction

  function automatic void offer_min(int b, int sb, int c);
    if (!tmin_valid[b] || c < tmin_count[b]) begin
      tmin_valid[b] = 1'b1;
      tmin_sb[b] = sb;
      tmin_count[b] = c;
    end
  endfunction

  function automatic void model_event(sb_count_evt_t e);
    int sb;
    sb = int'(e.sb);
    if (sb >= NumSb) return;
    if (listed[sb]) begin
      if (bucket_of(int'(e.count)) != bucket_of(count[sb])) begin
        unlink(sb);
        order_q[bucket_of(int'(e.count))].push_back(sb);
      end
      count[sb] = int'(e.count);
      offer_min(bucket_of(int'(e.count)), sb, int'(e.count));
    end else if (e.closing) begin
      listed[sb] = 1'b1;
      count[sb] = int'(e.count);
      close_seq[sb] = e.seq;
      order_q[bucket_of(int'(e.count))].push_back(sb);
      offer_min(bucket_of(int'(e.count)), sb, int'(e.count));
      close_order.push_back(sb);
    end else if (in_gc[sb]) begin
      count[sb] = int'(e.count);
    end
  endfunction

  function automatic longint unsigned age_of(int sb, longint unsigned now);
    if (now < close_seq[sb]) return 0;
    if (now - close_seq[sb] > 64'hFFFF_FFFF) return 64'hFFFF_FFFF;
    return now - close_seq[sb];
  endfunction

  // Expected greedy or cost-benefit choice over the model's lists. Greedy takes the lower count of the lowest
  // bucket's head and its tracked minimum (the head on a tie), cost-benefit scores each bucket's tracked minimum or,
  // without one, its head.
  function automatic int expected_pick(longint unsigned now);
    int cand [$];
    int best;
    int low;
    low = -1;
    // the bucket of a full superblock gives no ordinary victims
    for (int b = 0; b < bucket_of(capacity) && cand.size() < 4; b++) begin
      if (order_q[b].size() != 0) begin
        if (low < 0) low = b;
        cand.push_back(tmin_valid[b] ? tmin_sb[b] : order_q[b][0]);
      end
    end
    if (cand.size() == 0) return -1;
    if (!cfg.victim_cost_benefit) begin
      if (tmin_valid[low] && tmin_count[low] < count[order_q[low][0]]) begin
        tmin_wins++;
        return tmin_sb[low];
      end
      return order_q[low][0];
    end
    best = cand[0];
    for (int k = 1; k < cand.size(); k++) begin
      bit [127:0] lhs;
      bit [127:0] rhs;
      int cj;
      int cb;
      bit wins;
      cj  = count[cand[k]];
      cb  = count[best];
      lhs = 128'(capacity - cj) * 128'(age_of(cand[k], now)) * 128'(cb);
      rhs = 128'(capacity - cb) * 128'(age_of(best, now)) * 128'(cj);
      if (cj == 0) wins = (cb != 0);
      else wins = (cb != 0) && (lhs > rhs);
      if (wins) best = cand[k];
    end
    return best;
  endfunction

  // Victims by reason, from the handshakes and from the statistics lanes
  int reason_picks[4];
  int reason_stats[4];

  always @(posedge clk) begin
    if (rst_n) begin
      if (victim_valid && victim_ready) reason_picks[int'(victim_reason)]++;
      reason_stats[int'(ReasonGreedy)] += int'(stat[StatVictimGreedy]);
      reason_stats[int'(ReasonCostBenefit)] += int'(stat[StatVictimCostBen]);
      reason_stats[int'(ReasonWear)] += int'(stat[StatVictimWear]);
      reason_stats[int'(ReasonRefresh)] += int'(stat[StatVictimRefresh]);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor: the victim count must include every event before the handshake cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat[StatVictims] != '0) stat_victims++;
      if (pick_valid !== (victim_valid && victim_ready)) begin
        $error("pick_valid does not follow the handshake");
        errors++;
      end
      if (victim_valid && victim_ready) begin
        int sb;
        sb = int'(victim.sb);
        picks++;
        if (pick !== victim) begin
          $error("pick payload differs from victim payload");
          errors++;
        end
        if (sb >= NumSb || !listed[sb]) begin
          $error("picked superblock %0d is not closed in the model", sb);
          errors++;
        end else begin
          if (int'(victim.count) != count[sb]) begin
            $error("victim %0d count %0d, model %0d", sb, victim.count, count[sb]);
            errors++;
          end
          if (exact_mode) begin
            if (!exact_expected_valid || exact_expected != sb) begin
              $error("victim %0d, expected %0d (cost-benefit %0d)", sb, exact_expected,
                     cfg.victim_cost_benefit);
              for (int b = 0; b < Buckets; b++) begin
                if (order_q[b].size() != 0) begin
                  $display("  bucket %0d head %0d count %0d age %0d", b, order_q[b][0],
                           count[order_q[b][0]], age_of(order_q[b][0], exact_seq_cur));
                end
              end
              errors++;
            end
            if (victim_reason != exact_reason) begin
              $error("victim %0d with reason %s, expected %s", sb, victim_reason.name(), exact_reason.name());
              errors++;
            end
            if (count[sb] == 0 && victim.seq != exact_seq_cur) begin
              $error("empty victim %0d seq %0d, expected %0d", sb, victim.seq, exact_seq_cur);
              errors++;
            end
            checked_exact++;
          end
          unlink(sb);
          foreach (close_order[k]) begin
            if (close_order[k] == sb) begin
              close_order.delete(k);
              break;
            end
          end
          listed[sb] = 1'b0;
          in_gc[sb]  = 1'b1;
        end
      end
      if (cnt_evt_valid) model_event(cnt_evt);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  longint unsigned seq_ctr;

  task automatic send_event(int sb, int new_count, bit closing, longint unsigned seq);
    cnt_evt_valid <= 1'b1;
    cnt_evt.sb <= sb_id_t'(sb);
    cnt_evt.count <= sb_count_t'(new_count);
    cnt_evt.seq <= seq;
    cnt_evt.closing <= closing;
    cnt_evt.stream <= stream_e'($urandom_range(0, 2));
    @(posedge clk);
    cnt_evt_valid <= 1'b0;
  endtask

  task automatic random_event();
    int sb;
    int kind;
    kind = $urandom_range(0, 9);
    sb   = $urandom_range(0, NumSb - 1);
    seq_ctr += $urandom_range(1, 3);
    seq_cur <= seq_ctr;
    if (kind < 3 && !listed[sb] && !in_gc[sb]) begin
      longint unsigned age;
      age = ($urandom_range(0, 3) == 0) ? longint'($urandom()) << $urandom_range(0, 4) :
          $urandom_range(0, 5000);
      send_event(sb, $urandom_range(0, capacity), 1'b1, seq_ctr - age);
    end else if (listed[sb] || in_gc[sb]) begin
      int c;
      c = count[sb] - (($urandom_range(0, 7) == 0) ? $urandom_range(1, 300) : $urandom_range(1, 8));
      send_event(sb, (c < 0 || $urandom_range(0, 7) == 0) ? 0 : c, 1'b0, seq_ctr);
    end else begin
      // An open superblock's count change is not the selector's business
      send_event(sb, $urandom_range(0, 100), 1'b0, seq_ctr);
    end
  endtask

  // Picked superblocks come back for reuse now and then
  task automatic recycle();
    for (int sb = 0; sb < NumSb; sb++) begin
      if (in_gc[sb] && $urandom_range(0, 3) == 0) in_gc[sb] = 1'b0;
    end
  endtask

  task automatic exact_pick();
    int timeout;
    int listed_count;
    listed_count = 0;
    foreach (listed[i]) listed_count += listed[i];
    if (listed_count == 0) return;
    // Let the selector apply every event first, so the model's lists are the selector's
    repeat (2) @(posedge clk);
    while (dut.ev_count != 0 || dut.dec_valid_q || dut.list_state_q != 0) @(posedge clk);
    exact_seq_cur = seq_ctr;
    exact_expected = expected_pick(seq_ctr);
    exact_expected_valid = (exact_expected >= 0);
    exact_reason = cfg.victim_cost_benefit ? ReasonCostBenefit : ReasonGreedy;
    // Now and then a forced victim, which goes first: refresh names one, wear takes the oldest closed
    if ($urandom_range(0, 5) == 0) begin
      exact_expected = close_order[0];
      exact_expected_valid = 1'b1;
      exact_reason = ReasonWear;
      wear_force <= 1'b1;
      wear_count++;
    end else if ($urandom_range(0, 5) == 0) begin
      int forced;
      exact_reason = ReasonRefresh;
      forced = $urandom_range(0, NumSb - 1);
      while (!listed[forced]) forced = (forced + 1) % NumSb;
      exact_expected = forced;
      force_valid <= 1'b1;
      force_sb <= sb_id_t'(forced);
      forced_count++;
    end
    exact_mode = 1'b1;
    gc_run <= 1'b1;
    timeout = 0;
    // Handshakes are sampled mid-cycle, ahead of the edge that takes them
    @(negedge clk);
    while (!(victim_valid && victim_ready) && timeout < 200) begin
      if (force_valid && force_ready) begin
        @(posedge clk);
        force_valid <= 1'b0;
      end
      @(negedge clk);
      timeout++;
    end
    @(posedge clk);
    force_valid <= 1'b0;
    wear_force <= 1'b0;
    if (timeout >= 200) begin
      $error("no victim within 200 cycles");
      errors++;
    end
    gc_run <= 1'b0;
    @(posedge clk);
    exact_mode = 1'b0;
    exact_expected_valid = 1'b0;
  endtask

  // Ready drops only while nothing is offered, as the GC engine does
  bit ready_noise;
  always @(posedge clk) begin
    if (!rst_n) begin
      victim_ready <= 1'b1;
    end else if (!victim_valid || victim_ready == 1'b0) begin
      victim_ready <= ready_noise ? ($urandom_range(0, 3) != 0) : 1'b1;
    end
  end

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    foreach (listed[i]) begin
      listed[i] = 1'b0;
      in_gc[i]  = 1'b0;
      count[i]  = 0;
    end
    foreach (order_q[b]) order_q[b].delete();
    foreach (tmin_valid[b]) tmin_valid[b] = 1'b0;
    close_order.delete();
    // A few events right after reset wait in the queue while the table clears
    repeat (5) random_event();
    repeat (NumSuperblocks + 20) @(posedge clk);
  endtask

  task automatic phase(bit cost_benefit, int rounds);
    cfg.victim_cost_benefit = cost_benefit;
    for (int r = 0; r < rounds; r++) begin
      repeat ($urandom_range(
          1, 30
      )) begin
        random_event();
        if ($urandom_range(0, 2) == 0) @(posedge clk);
      end
      exact_pick();
      if (r % 8 == 7) recycle();
    end
  endtask

  // Picks and events overlapping, checked for count and membership only
  task automatic overlap_phase(int cycles);
    ready_noise = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      gc_run <= ($urandom_range(0, 3) != 0);
      if ($urandom_range(0, 3) == 0) random_event();
      else @(posedge clk);
      if (i % 200 == 199) recycle();
    end
    gc_run <= 1'b0;
    ready_noise = 1'b0;
    repeat (20) @(posedge clk);
  endtask

  // One forced victim and wait for its handshake, with GC idle
  task automatic forced_pick(bit refresh, bit wear, output bit taken, output victim_reason_e reason);
    int timeout;
    int forced;
    taken = 1'b0;
    forced = $urandom_range(0, NumSb - 1);
    while (!listed[forced]) forced = (forced + 1) % NumSb;
    force_valid <= refresh;
    force_sb <= sb_id_t'(forced);
    wear_force <= wear;
    timeout = 0;
    @(negedge clk);
    while (!(victim_valid && victim_ready) && timeout < 200) begin
      if (force_valid && force_ready) begin
        @(posedge clk);
        force_valid <= 1'b0;
      end
      @(negedge clk);
      timeout++;
    end
    taken = (timeout < 200);
    reason = victim_reason;
    @(posedge clk);
    force_valid <= 1'b0;
    wear_force <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // A drive that only reads: GC never runs, so no ordinary victim can fill FORCE_GAP. Every refresh request must
  // still be taken, one after another.
  task automatic refresh_idle_phase();
    bit taken;
    victim_reason_e reason;
    int listed_count;
    listed_count = 0;
    foreach (listed[i]) listed_count += listed[i];
    if (listed_count < 8) begin
      $error("refresh with GC idle: only %0d superblocks closed", listed_count);
      errors++;
      return;
    end
    wear_cfg.force_gap = 8'd1;
    gc_run <= 1'b0;
    for (int k = 0; k < 4; k++) begin
      forced_pick(1'b1, 1'b0, taken, reason);
      if (!taken) begin
        $error("refresh request %0d with GC idle and FORCE_GAP 1 not taken within 200 cycles", k);
        errors++;
        force_valid <= 1'b0;
        break;
      end
    end
    wear_cfg.force_gap = '0;
  endtask

  // Refresh and wear both asking at every forced slot: wear must get some of them
  task automatic refresh_wear_phase();
    bit taken;
    victim_reason_e reason;
    int wear_slots;
    wear_slots = 0;
    for (int k = 0; k < 8; k++) begin
      forced_pick(1'b1, 1'b1, taken, reason);
      if (!taken) begin
        $error("forced slot %0d with refresh and wear asking: no victim within 200 cycles", k);
        errors++;
        break;
      end
      if (reason == ReasonWear) wear_slots++;
    end
    if (wear_slots < 4) begin
      $error("refresh and wear asking together: wear took %0d of 8 forced slots", wear_slots);
      errors++;
    end
  endtask

  task automatic drain_all();
    int idle;
    gc_run <= 1'b1;
    idle = 0;
    while (idle < 100) begin
      @(posedge clk);
      idle = (victim_valid || dut.list_state_q != 0 || dut.pick_state_q != 0) ? 0 : idle + 1;
    end
    gc_run <= 1'b0;
    foreach (listed[i]) begin
      if (listed[i] && bucket_of(count[i]) < bucket_of(capacity)) begin
        $error("superblock %0d still closed in the model after drain", i);
        errors++;
      end
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    picks = 0;
    checked_exact = 0;
    stat_victims = 0;
    forced_count = 0;
    wear_count = 0;
    exact_mode = 1'b0;
    exact_expected_valid = 1'b0;
    ready_noise = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.channels = 4'd2;
    cfg.dies_per_channel = 4'd2;
    cfg.pages_per_block = 11'd64;
    cfg.blocks_per_plane = 13'd256;
    compute_geometry();
    seq_ctr = 64'h0000_0001_0000_0000 - 64'd3000;
    seq_cur = seq_ctr;
    cnt_evt_valid = 1'b0;
    cnt_evt = '0;
    gc_run = 1'b0;
    gc_urgent = 1'b0;
    force_valid = 1'b0;
    force_sb = '0;
    wear_force = 1'b0;
    wear_cfg = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (NumSuperblocks + 20) @(posedge clk);
    if (dut.u_score.shift_q != 5'(shift) || int'(dut.u_score.capacity_q) != capacity) begin
      $error("capacity %0d shift %0d, expected %0d and %0d", dut.u_score.capacity_q, dut.u_score.shift_q, capacity,
             shift);
      errors++;
    end

    phase(1'b0, 60);
    phase(1'b1, 60);
    overlap_phase(3000);

    // Reset in mid-traffic, then both policies again
    repeat (50) random_event();
    do_reset();
    phase(1'b1, 40);
    phase(1'b0, 20);
    refresh_idle_phase();
    refresh_wear_phase();
    phase(1'b0, 10);
    overlap_phase(2000);
    drain_all();

    repeat (5) @(posedge clk);
    if (stat_victims != picks) begin
      $error("victim statistic %0d, picks %0d", stat_victims, picks);
      errors++;
    end
    for (int r = 0; r < 4; r++) begin
      if (reason_stats[r] != reason_picks[r]) begin
        $error("victims of reason %0d: statistic %0d, picks %0d", r, reason_stats[r], reason_picks[r]);
        errors++;
      end
    end
    if (wear_count == 0) begin
      $error("no wear victim was forced");
      errors++;
    end
    if (checked_exact < 100) begin
      $error("only %0d exact picks checked", checked_exact);
      errors++;
    end
    if (tmin_wins == 0) begin
      $error("no exact greedy pick took a tracked minimum below its bucket's head");
      errors++;
    end
    $display("picks %0d, exact %0d (%0d greedy ones below the bucket head), forced %0d, wear %0d", picks,
             checked_exact, tmin_wins, forced_count, wear_count);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
