// Testbench of hsw_wear: random erase events against a model that keeps every erase count
module tb_hsw_wear;
  import hsw_pkg::*;

  localparam int unsigned NumSb = 64;
  localparam int unsigned Events = 16000;
  localparam int unsigned SpreadCap = 50;

  logic clk;
  logic rst_n;
  wear_cfg_t wear_cfg;
  logic format;
  logic evt_valid;
  erase_evt_t evt;
  logic wear_force;
  logic [WearCountWidth-1:0] count_min;
  logic [WearCountWidth-1:0] count_max;

  hsw_wear dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .wear_cfg_i       (wear_cfg),
      .format_i         (format),
      .erase_evt_valid_i(evt_valid),
      .erase_evt_i      (evt),
      .add_i            (1'b0),
      .hold_i           (1'b0),
      .wear_force_o     (wear_force),
      .count_min_o      (count_min),
      .count_max_o      (count_max)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned count[NumSb];
  int errors = 0;
  int checks = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic int unsigned model_min();
    int unsigned m = count[0];
    foreach (count[i]) if (count[i] < m) m = count[i];
    return m;
  endfunction

  function automatic int unsigned model_max();
    int unsigned m = count[0];
    foreach (count[i]) if (count[i] > m) m = count[i];
    return m;
  endfunction

  task automatic send(int unsigned sb, int unsigned value);
    @(negedge clk);
    evt_valid = 1'b1;
    evt.sb = sb_id_t'(sb);
    evt.count = WearCountWidth'(value);
    @(negedge clk);
    evt_valid = 1'b0;
  endtask

  task automatic send_burst(int unsigned n);
    for (int k = 0; k < int'(n); k++) begin
      int unsigned sb = $urandom_range(NumSb - 1);
      int unsigned lo = model_min();
      // keep the spread within the histogram, as wear leveling does
      if (count[sb] + 1 - lo > SpreadCap) begin
        foreach (count[i]) if (count[i] == lo) sb = i;
      end
      count[sb]++;
      @(negedge clk);
      evt_valid = 1'b1;
      evt.sb = sb_id_t'(sb);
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
      send(i, 0);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    format = 1'b0;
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
      send_burst(n);
      done += n;
      if ($urandom_range(9) == 0) wear_cfg.wear_spread = 6'($urandom_range(20));
      check($sformatf("after %0d events", done));
      if (done > int'(Events) * 3 / 4 && done - int'(n) <= int'(Events) * 3 / 4) begin
        $display("minimum %0d and maximum %0d before the second format", model_min(), model_max());
        format_all();
        check("after the second format");
      end
    end
    $display("%0d checks, final minimum %0d maximum %0d", checks, model_min(), model_max());
    if (errors == 0) $display("PASS: tb_hsw_wear");
    else $display("FAIL: tb_hsw_wear with %0d errors", errors);
    $finish;
  end

endmodule
