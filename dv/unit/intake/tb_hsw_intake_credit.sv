// Testbench of hsw_intake_credit against a cycle model of the host write-credit rules
//
// The model follows the interface rules: no credit before ready, never more than WriteCreditLimit outstanding
// (held by the front end or spent on a write not yet completed), credits as fast as the limit allows while writes
// are free, and while they are metered exactly one grant per credit pulse. Pulses wait in a bank that is dropped
// when writes become free again. A pulse that finds WriteCreditLimit pulses already banked is lost, which the
// design does to bound its counter.
module tb_hsw_intake_credit;
  import hsw_pkg::*;

  localparam int unsigned MaxCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic ready;
  logic wr_allow;
  logic wr_credit;
  logic write_accept;
  logic write_credited;
  logic write_done;
  logic credit;
  logic throttle;

  hsw_intake_credit dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ready_i         (ready),
      .wr_allow_i      (wr_allow),
      .wr_credit_i     (wr_credit),
      .write_accept_i  (write_accept),
      .write_credited_o(write_credited),
      .write_done_i    (write_done),
      .credit_o        (credit),
      .throttle_o      (throttle)
  );

  int errors = 0;
  int grants = 0;
  int metered_grants = 0;
  int pulses = 0;
  int at_limit = 0;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // Model state
  int held;
  int in_flight;
  int bank;
  bit grant_last;

  // Check before the edge, then advance the model
  always @(posedge clk) begin
    if (!rst_n) begin
      held = 0;
      in_flight = 0;
      bank = 0;
      grant_last = 0;
    end else begin
      bit grant;
      bit take;
      grant = ready && (held + in_flight < int'(WriteCreditLimit)) && (wr_allow || bank != 0);
      take = write_accept && (held != 0);

      if (credit !== grant_last) begin
        fail($sformatf("credit %b, want %b (held %0d, in flight %0d, bank %0d, allow %b)", credit,
                       grant_last, held, in_flight, bank, wr_allow));
      end
      if (write_credited !== (held != 0)) begin
        fail($sformatf("write_credited %b with %0d credits held", write_credited, held));
      end
      // A grant decided in this cycle reaches the front end in the next, so it does not end a throttled cycle
      if (throttle !== (ready && held == 0)) begin
        fail($sformatf("throttle %b (ready %b, held %0d, grant %b)", throttle, ready, held, grant));
      end

      if (grant) grants++;
      if (grant && !wr_allow) metered_grants++;
      if (wr_credit) pulses++;
      if (held + in_flight == int'(WriteCreditLimit)) at_limit++;

      if (wr_allow) bank = 0;
      else if (wr_credit && !grant && bank < int'(WriteCreditLimit)) bank++;
      else if (!wr_credit && grant) bank--;
      held = held + int'(grant) - int'(take);
      in_flight = in_flight + int'(take) - int'(write_done);
      grant_last = grant;
    end
  end

  // Front end and watermark controller, driven between edges from the model's counts
  int accept_pct;
  int done_pct;
  int pulse_pct;

  always @(negedge clk) begin
    if (rst_n) begin
      write_accept = ($urandom_range(99) < accept_pct);
      write_done = (in_flight != 0) && ($urandom_range(99) < done_pct);
      wr_credit = !wr_allow && ($urandom_range(99) < pulse_pct);
    end else begin
      write_accept = 1'b0;
      write_done = 1'b0;
      wr_credit = 1'b0;
    end
  end

  task automatic phase(int cycles, bit allow, int accept, int done, int pulse);
    @(negedge clk);
    wr_allow   = allow;
    accept_pct = accept;
    done_pct   = done;
    pulse_pct  = pulse;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    ready = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ready = 1'b0;
    wr_allow = 1'b1;
    accept_pct = 0;
    done_pct = 0;
    pulse_pct = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Nothing is granted before ready
    phase(10, 1'b1, 0, 0, 0);
    ready = 1'b1;

    // Metered from the start with an empty bank: no credit until a pulse
    phase(20, 1'b0, 0, 0, 0);
    phase(200, 1'b0, 50, 30, 10);

    // Free writes up to the limit with a stalled back end, then draining
    phase(200, 1'b1, 20, 0, 0);
    phase(300, 1'b1, 60, 50, 0);

    // Metered with the table full so pulses pile up, some past the bank limit
    phase(100, 1'b0, 0, 0, 90);
    phase(300, 1'b0, 70, 40, 5);

    // Switching often between free and metered writes, with ready dropping now and then
    repeat (200) begin
      phase($urandom_range(1, 30), $urandom_range(1), $urandom_range(100), $urandom_range(100),
            $urandom_range(60));
      if ($urandom_range(99) < 10) begin
        ready = 1'b0;
        phase($urandom_range(1, 10), $urandom_range(1), 30, 30, 30);
        ready = 1'b1;
      end
    end

    // Reset with credits out, then metered again from an empty bank
    apply_reset();
    ready = 1'b1;
    phase(20, 1'b0, 0, 0, 0);
    phase(500, 1'b0, 50, 50, 20);

    $display("%0d grants (%0d metered), %0d pulses, %0d cycles at the limit", grants, metered_grants,
             pulses, at_limit);
    if (metered_grants < 100 || at_limit < 50) fail("too few metered grants or cycles at the limit");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: bench did not finish");
  end

endmodule
