// Proof harness for the intake's write credit gate, for any allow level and credit pulses from the controller
module hsw_credit_gate_proof
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic wr_allow_i,
    input logic wr_credit_i,
    input logic write_accept_i,
    input logic write_done_i
);

  localparam int unsigned CountWidth = 7;
  localparam int unsigned SurplusMax = 127;

  typedef logic [CountWidth-1:0] count_t;

  logic write_credited;
  logic host_credit;
  logic throttle;

  hsw_intake_credit u_credit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (ready_i),
      .wr_allow_i      (wr_allow_i),
      .wr_credit_i     (wr_credit_i),
      .write_accept_i  (write_accept_i),
      .write_credited_o(write_credited),
      .write_done_i    (write_done_i),
      .credit_o        (host_credit),
      .throttle_o      (throttle)
  );

  // Front end's view. A credit pulse counts from the cycle it is seen.
  logic first_q = 1'b1;
  logic front_take;
  count_t outstanding_q;
  count_t front_q;
  count_t writes_q;
  count_t outstanding;

  assign front_take = write_accept_i && write_credited;
  assign outstanding = outstanding_q + count_t'(host_credit);

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      front_q       <= '0;
      writes_q      <= '0;
    end else begin
      outstanding_q <= outstanding_q + count_t'(host_credit) - count_t'(write_done_i);
      front_q       <= front_q + count_t'(host_credit) - count_t'(front_take);
      writes_q      <= writes_q + count_t'(front_take) - count_t'(write_done_i);
    end
  end

  // Environment
  always_comb begin
    if (first_q) assume (!rst_ni);

    // The controller allows or pays only while the block is ready, and pays only while it meters
    if (wr_allow_i) assume (ready_i);
    if (wr_credit_i) assume (ready_i && !wr_allow_i);

    // Only a write that took a credit completes as one
    if (write_done_i) assume (writes_q != '0);
  end

  // Credits paid by the meter and not yet passed on. Owed credits are followed only while the front end is below
  // the limit, because the gate may drop payments that arrive while it already keeps the limit in its bank.
  logic metered_q;
  logic metered_take;
  count_t owed_q;
  count_t surplus_q;
  logic [1:0] wait_q;
  logic credit_due;

  assign metered_take = metered_q && host_credit;
  assign credit_due = ready_i && (outstanding < count_t'(WriteCreditLimit)) && (wr_allow_i || (owed_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metered_q <= 1'b0;
      owed_q    <= '0;
      surplus_q <= '0;
      wait_q    <= '0;
    end else begin
      metered_q <= !wr_allow_i;
      if (wr_allow_i || outstanding >= count_t'(WriteCreditLimit)) begin
        owed_q <= '0;
      end else begin
        owed_q <= owed_q + count_t'(wr_credit_i) - count_t'(metered_take && owed_q != '0);
      end
      if (wr_allow_i) begin
        surplus_q <= '0;
      end else if (surplus_q == count_t'(SurplusMax)) begin
        surplus_q <= surplus_q - count_t'(metered_take && !wr_credit_i);
      end else begin
        surplus_q <= surplus_q + count_t'(wr_credit_i) - count_t'(metered_take);
      end
      wait_q <= (credit_due && !host_credit) ? wait_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      // Progress: a credit that is due reaches the front end in the next cycle
      CreditReachesFrontEnd : assert (wait_q <= 2'd1);

      // Safety: never more credits outstanding than the limit, and none made up while metered
      OutstandingWithinLimit : assert (outstanding <= count_t'(WriteCreditLimit));
      NoCreditWithoutMeter : assert (!metered_take || surplus_q != '0);

      // Lemmas for induction. They tie our port counts to the gate's own counters and are proved like the
      // properties, so a change of those registers fails the proof rather than passing it.
      LemmaRange : assert (outstanding_q <= count_t'(WriteCreditLimit) &&
                           count_t'(u_credit.bank_q) <= count_t'(WriteCreditLimit));
      LemmaOutstanding : assert (count_t'(u_credit.outstanding_q) == outstanding);
      LemmaFront : assert (count_t'(u_credit.front_q) == front_q + count_t'(host_credit));
      LemmaWrites : assert (outstanding_q == front_q + writes_q && front_q <= outstanding_q);
      LemmaOwed : assert (owed_q <= count_t'(u_credit.bank_q) + count_t'(metered_take));
      LemmaSurplus : assert (wr_allow_i || metered_q ||
                             (u_credit.bank_q == '0 && surplus_q == '0 && !metered_take));
      LemmaBank : assert (count_t'(u_credit.bank_q) + count_t'(metered_take) <= surplus_q);
    end
  end

endmodule
