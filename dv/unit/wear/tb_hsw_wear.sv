// Testbench of hsw_wear: random erase events against a model that keeps every erase count
module tb_hsw_wear;
  import hsw_pkg::*;

  localparam int unsigned NumSb = 64;
  localparam int unsigned Events = 16000;
  localparam int unsigned SpreadCap = 50;
  // Superblocks 0 and 1 are the anchors, whose erases wear leveling ignores
  localparam int unsigned FirstSb = 2;

  logic clk;
  logic rst_n;
  wear_cfg_t wear_cfg;
  logic format;
  logic evt_valid;
  logic add;
  logic remove;
  logic hold;
  erase_evt_t evt;
  logic grant_take;
  stream_e grant_stream;
  logic grant_valid;
  erase_count_t grant_count;
  sb_id_t grant_sb;

  logic wear_force;
  logic ckpt_request;
  logic [WearCountWidth-1:0] count_min;
  logic [WearCountWidth-1:0] count_max;

  hsw_wear dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .wear_cfg_i       (wear_cfg),
      .format_i         (format),
      .erase_evt_valid_i(evt_valid),
      .erase_evt_i      (evt),
      .add_i            (add),
      .remove_i         (remove),
      .hold_i           (hold),
      .grant_take_i     (grant_take),
      .grant_stream_i   (grant_stream),
      .grant_valid_i    (grant_valid),
      .grant_sb_i       (grant_sb),
      .grant_count_i    (grant_count),
      .wear_force_o     (wear_force),
      .ckpt_request_o   (ckpt_request),
      .count_min_o      (count_min),
      .count_max_o      (count_max)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned count[NumSb];
  // Superblocks whose erase left no good block, out of use until the next format
  bit gone[NumSb];
  int errors = 0;
  int checks = 0;
  int unsigned requests = 0;

  always @(posedge clk) if (rst_n && ckpt_request) requests++;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic int unsigned model_min();
    int unsigned m = '1;
    foreach (count[i]) if (!gone[i] && count[i] < m) m = count[i];
    return m;
  endfunction

  // The block keeps the highest count of any erase, a retired superblock's included
  function automatic int unsigned model_max();
    int unsigned m = count[0];
    foreach (count[i]) if (count[i] > m) m = count[i];
    return m;
  endfunction

  task automatic send(int unsigned sb, int unsigned value);
    @(negedge clk);
    evt_valid = 1'b1;
    evt.sb = sb_id_t'(FirstSb + sb);
    evt.count = WearCountWidth'(value);
    @(negedge clk);
    evt_valid = 1'b0;
  endtask

  task automatic send_burst(int unsigned n);
    for (int k = 0; k < int'(n); k++) begin
      int unsigned sb;
      int unsigned lo = model_min();
      do sb = $urandom_range(NumSb - 1); while (gone[sb]);
      // keep the spread within the histogram, as wear leveling does
      if (count[sb] + 1 - lo > SpreadCap) begin
        foreach (count[i]) if (!gone[i] && count[i] == lo) sb = i;
      end
      count[sb]++;
      @(negedge clk);
      evt_valid = 1'b1;
      evt.sb = sb_id_t'(FirstSb + sb);
      evt.count = WearCountWidth'(count[sb]);
      if ($urandom_range(1)) begin
        @(negedge clk);
        evt_valid = 1'b0;
      end
    end
    @(negedge clk);
    evt_valid = 1'b0;
  endtask

  task automatic check(string when);
    int unsigned lo = model_min();
    int unsigned hi = model_max();
    bit want;
    // a host grant ends any pause, which pause_phase checks on its own
    grant(StreamHost, lo);
    repeat (SpreadCap + 8) @(posedge clk);
    want = (wear_cfg.wear_spread != 0) && (hi - lo > wear_cfg.wear_spread);
    checks++;
    if (count_min != lo || count_max != hi)
      fail($sformatf("%s: minimum %0d maximum %0d, model %0d and %0d", when, count_min, count_max, lo, hi));
    if (wear_force != want)
      fail($sformatf("%s: wear_force %0b with spread %0d and threshold %0d", when, wear_force, hi - lo,
                     wear_cfg.wear_spread));
  endtask

  task automatic format_all();
    @(negedge clk);
    format = 1'b1;
    @(negedge clk);
    format = 1'b0;
    foreach (count[i]) begin
      count[i] = 0;
      gone[i] = 1'b0;
      send(i, 0);
    end
  endtask

  // An erase leaves the only superblock at the lowest count with no good block. It leaves use, so from then on the
  // minimum must follow the superblocks still in use.
  task automatic retire_phase();
    int unsigned low = 0;
    foreach (count[i]) if (!gone[i] && count[i] < count[low]) low = i;
    foreach (count[i]) begin
      if (i != low && !gone[i] && count[i] == count[low]) begin
        count[i]++;
        send(i, count[i]);
      end
    end
    check("before the retirement");
    count[low]++;
    gone[low] = 1'b1;
    remove = 1'b1;
    send(low, count[low]);
    remove = 1'b0;
    check($sformatf("after superblock %0d left use at the lowest count", low));
  endtask

  // Rebuild: format clears, then every superblock is added with its loaded count in superblock order, so a lower count
  // can follow a higher one
  task automatic rebuild_load(int unsigned base);
    @(negedge clk);
    format = 1'b1;
    hold = 1'b1;
    @(negedge clk);
    format = 1'b0;
    foreach (count[i]) begin
      count[i] = base + $urandom_range(SpreadCap - 10);
      repeat ($urandom_range(8)) @(negedge clk);
      evt_valid = 1'b1;
      add = 1'b1;
      evt.sb = sb_id_t'(FirstSb + i);
      evt.count = WearCountWidth'(count[i]);
      @(negedge clk);
      evt_valid = 1'b0;
      add = 1'b0;
    end
    repeat (4) @(negedge clk);
    hold = 1'b0;
  endtask

  // One superblock never erased, as one that a write point holds open: after as many rounds of FORCE_GAP + 1 erases
  // as there are superblocks with the spread over the threshold, a checkpoint must be asked for
  task automatic pinned_phase();
    int unsigned pinned = 0;
    int unsigned requests_start;
    int unsigned erases;
    foreach (count[i]) if (count[i] < count[pinned]) pinned = i;
    wear_cfg.wear_spread = 6'd2;
    wear_cfg.force_gap = 8'd1;
    erases = 3 * NumSb * 2;
    requests_start = requests;
    for (int k = 0; k < int'(erases); k++) begin
      int unsigned sb;
      do sb = $urandom_range(NumSb - 1); while (sb == pinned);
      if (count[sb] + 1 - count[pinned] > SpreadCap) begin
        int unsigned low = (pinned == 0) ? 1 : 0;
        foreach (count[i]) if (i != pinned && count[i] < count[low]) low = i;
        sb = low;
      end
      count[sb]++;
      send(sb, count[sb]);
    end
    repeat (8) @(posedge clk);
    $display("%0d checkpoint requests with superblock %0d pinned at %0d", requests - requests_start, pinned, count[pinned]);
    if (requests == requests_start)
      fail($sformatf("no checkpoint request in %0d erases with superblock %0d pinned at the lowest count", erases,
                     pinned));
    check("with a pinned superblock");
    wear_cfg.force_gap = '0;
  endtask

  task automatic grant(stream_e stream, int unsigned value, int unsigned sb = NumSb);
    @(negedge clk);
    grant_take = 1'b1;
    grant_stream = stream;
    @(negedge clk);
    grant_take = 1'b0;
    grant_stream = StreamHost;
    repeat (3) @(negedge clk);
    grant_valid = 1'b1;
    grant_count = erase_count_t'(value);
    grant_sb = sb_id_t'(FirstSb + sb);
    @(negedge clk);
    grant_valid = 1'b0;
  endtask

  // The system stream holds a superblock at the lowest count: once the spread is over the threshold every round of
  // FORCE_GAP + 1 erases asks for a checkpoint. A host grant between must not change that.
  task automatic system_phase();
    int unsigned pinned = 0;
    int unsigned requests_start;
    int unsigned rounds_over = 0;
    foreach (count[i]) if (count[i] < count[pinned]) pinned = i;
    wear_cfg.wear_spread = 6'd2;
    wear_cfg.force_gap = 8'd1;
    grant(StreamSys, count[pinned], pinned);
    grant(StreamHost, count[pinned] + 7);
    requests_start = requests;
    for (int k = 0; k < 80; k++) begin
      int unsigned sb;
      do sb = $urandom_range(NumSb - 1); while (sb == pinned);
      if (count[sb] + 1 - count[pinned] > SpreadCap) begin
        int unsigned low = (pinned == 0) ? 1 : 0;
        foreach (count[i]) if (i != pinned && count[i] < count[low]) low = i;
        sb = low;
      end
      count[sb]++;
      send(sb, count[sb]);
      if (k % 2 == 1 && model_max() - count[pinned] > 2 && model_min() == count[pinned]) rounds_over++;
    end
    repeat (8) @(posedge clk);
    $display("%0d checkpoint requests in %0d rounds with the system superblock %0d at the lowest count",
             requests - requests_start, rounds_over, pinned);
    if (requests - requests_start + 2 < rounds_over)
      fail($sformatf("%0d checkpoint requests in %0d rounds with a system superblock at the lowest count",
                     requests - requests_start, rounds_over));
    check("with a system superblock at the lowest count");
    // its release erases it, after which it is no longer held
    count[pinned]++;
    send(pinned, count[pinned]);
    requests_start = requests;
    for (int k = 0; k < 20; k++) begin
      int unsigned sb = $urandom_range(NumSb - 1);
      if (sb == pinned || count[sb] + 1 - model_min() > SpreadCap) continue;
      count[sb]++;
      send(sb, count[sb]);
    end
    repeat (8) @(posedge clk);
    if (requests != requests_start)
      fail($sformatf("%0d checkpoint requests after the system superblock was released", requests - requests_start));
    wear_cfg.force_gap = '0;
  endtask

  // An erase that sets a new maximum with the spread over the threshold stops forcing until the host stream takes a
  // superblock, the minimum rises or the spread falls within the threshold
  task automatic pause_phase();
    int unsigned top = 0;
    foreach (count[i]) if (count[i] > count[top]) top = i;
    wear_cfg.wear_spread = 6'd2;
    repeat (4) @(posedge clk);
    if (!wear_force) fail("pause: no forcing before the phase");
    count[top]++;
    send(top, count[top]);
    repeat (8) @(posedge clk);
    checks++;
    if (model_max() - model_min() <= 2) fail("pause: the spread is not over the threshold");
    if (wear_force) fail("pause: forcing goes on after an erase set a new maximum");
    grant(StreamSys, 0);
    repeat (4) @(posedge clk);
    if (wear_force) fail("pause: a system grant ended the pause");
    grant(StreamHost, model_min());
    repeat (4) @(posedge clk);
    if (!wear_force) fail("pause: forcing did not resume after a host grant");
    check("after a pause");
  endtask

  initial begin
    rst_n = 1'b0;
    grant_take = 1'b0;
    grant_stream = StreamHost;
    grant_valid = 1'b0;
    grant_count = '0;
    grant_sb = '0;

    format = 1'b0;
    add = 1'b0;
    remove = 1'b0;
    hold = 1'b0;
    foreach (gone[i]) gone[i] = 1'b0;
    evt_valid = 1'b0;
    evt = '0;
    wear_cfg = '{wear_spread: 6'd5, refresh_reads: '0, force_gap: '0};
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    format_all();
    check("after format");
    for (int done = 0; done < int'(Events);) begin
      automatic int unsigned n = 1 + $urandom_range(7);
      automatic int unsigned spread_before = wear_cfg.wear_spread;
      automatic int unsigned requests_before = requests;
      send_burst(n);
      done += n;
      // an anchor erase at any count changes nothing
      if ($urandom_range(15) == 0) begin
        @(negedge clk);
        evt_valid = 1'b1;
        evt.sb = sb_id_t'($urandom_range(FirstSb - 1));
        evt.count = WearCountWidth'($urandom_range(1000));
        @(negedge clk);
        evt_valid = 1'b0;
      end
      if ($urandom_range(9) == 0) wear_cfg.wear_spread = 6'($urandom_range(20));
      check($sformatf("after %0d events", done));
      if (spread_before == 0 && wear_cfg.wear_spread == 0 && requests != requests_before)
        fail($sformatf("after %0d events: a checkpoint request with wear leveling off", done));
      if (done > int'(Events) * 3 / 4 && done - int'(n) <= int'(Events) * 3 / 4) begin
        $display("minimum %0d and maximum %0d before the second format", model_min(), model_max());
        format_all();
        check("after the second format");
      end
      if (done > int'(Events) / 2 && done - int'(n) <= int'(Events) / 2) begin
        rebuild_load(7);
        check("after a rebuild");
      end
      // a drive in service: every loaded count lies far above the minimum's reset value
      if (done > int'(Events) * 9 / 16 && done - int'(n) <= int'(Events) * 9 / 16) begin
        rebuild_load(1000);
        check("after a rebuild with counts from 1000");
      end
      if (done > int'(Events) / 4 && done - int'(n) <= int'(Events) / 4) pinned_phase();
      if (done > int'(Events) / 8 && done - int'(n) <= int'(Events) / 8) system_phase();
      if (done > int'(Events) * 5 / 8 && done - int'(n) <= int'(Events) * 5 / 8) pause_phase();
      if (done > int'(Events) * 11 / 16 && done - int'(n) <= int'(Events) * 11 / 16) retire_phase();
    end
    $display("%0d checks, final minimum %0d maximum %0d", checks, model_min(), model_max());
    if (errors == 0) $display("PASS: tb_hsw_wear");
    else $display("FAIL: tb_hsw_wear with %0d errors", errors);
    $finish;
  end

endmodule
