// Testbench of hsw_intake_pick against a round-robin reference model
//
// The rule we check is the module's own: the search starts at the slot after the one last taken (slot 0 after
// reset), takes the first requesting slot from there, and wraps past the top. Slots that request while the
// pointer passes over them are never skipped.
module tb_hsw_intake_pick;
  import hsw_pkg::*;

  localparam int unsigned Count = CmdSlots;
  localparam int unsigned IdxWidth = $clog2(Count);
  localparam int unsigned MaxCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [Count-1:0] req;
  logic take;
  logic valid;
  logic [IdxWidth-1:0] idx;

  hsw_intake_pick #(
      .Count(Count)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .take_i (take),
      .valid_o(valid),
      .idx_o  (idx)
  );

  int errors = 0;
  int checks = 0;
  int takes = 0;
  int wraps = 0;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // Reference model
  int next_slot;

  function automatic int model_pick(logic [Count-1:0] request);
    for (int k = 0; k < Count; k++) begin
      int slot;
      slot = (next_slot + k) % Count;
      if (request[slot]) return slot;
    end
    return -1;
  endfunction

  // Check before the edge, then advance the model with the take
  always @(posedge clk) begin
    if (!rst_n) begin
      next_slot = 0;
    end else begin
      int expected;
      expected = model_pick(req);
      checks++;
      if (valid !== (expected >= 0)) begin
        fail($sformatf("valid %b with request %h", valid, req));
      end else if (expected >= 0 && int'(idx) != expected) begin
        fail($sformatf("picked slot %0d, want %0d (request %h, search from %0d)", idx, expected, req,
                       next_slot));
      end
      if (take && expected >= 0) begin
        takes++;
        if (expected < next_slot) wraps++;
        next_slot = (expected + 1) % Count;
      end
    end
  end

  // Stimulus
  function automatic logic [Count-1:0] random_request(int percent);
    logic [Count-1:0] request;
    for (int i = 0; i < Count; i++) request[i] = ($urandom_range(99) < percent);
    return request;
  endfunction

  task automatic drive(logic [Count-1:0] request, bit want_take);
    @(negedge clk);
    req  = request;
    take = want_take && (request != '0);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    req   = '0;
    take  = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // First picks after reset: slots 0 and 1 request, so 0 goes first and 1 next
  task automatic first_picks();
    logic [Count-1:0] two;
    two = '0;
    two[0] = 1'b1;
    two[1] = 1'b1;
    drive(two, 1'b1);
    drive(two, 1'b1);
    drive(two, 1'b1);
    drive('0, 1'b0);
  endtask

  // Every slot requesting: the picks step through the slots in order and wrap
  task automatic sweep();
    repeat (2 * Count + 3) drive('1, 1'b1);
  endtask

  // One slot held while a second one moves around it
  task automatic pairs();
    repeat (400) begin
      logic [Count-1:0] request;
      request = '0;
      request[$urandom_range(Count-1)] = 1'b1;
      request[$urandom_range(Count-1)] = 1'b1;
      drive(request, $urandom_range(99) < 80);
    end
  endtask

  task automatic random_mix(int cycles, int percent);
    repeat (cycles) drive(random_request(percent), $urandom_range(99) < 70);
  endtask

  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req  = '0;
    take = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    first_picks();
    sweep();
    pairs();
    random_mix(2000, 3);
    random_mix(2000, 30);
    random_mix(1000, 90);

    // Reset in mid-traffic clears the pointer
    apply_reset();
    first_picks();
    random_mix(2000, 10);

    drive('0, 1'b0);
    @(negedge clk);
    $display("%0d checks, %0d takes, %0d wraps", checks, takes, wraps);
    if (takes < 1000 || wraps < 20) fail("too few takes or wraps to judge the rotation");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: bench did not finish");
  end

endmodule
