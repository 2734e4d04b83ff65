// Credit gate progress and safety at the ports of hsw_intake_credit, as in the gate's proof
module hsw_credit_gate_sva
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic wr_allow_i,
    input logic wr_credit_i,
    input logic write_accept_i,
    input logic write_credited_o,
    input logic write_done_i,
    input logic credit_o
);

  `include "hsw_assert.svh"

  localparam int unsigned TallyWidth = 7;
  localparam int unsigned SurplusMax = 127;

  typedef logic [TallyWidth-1:0] count_t;

  // Front end's view
  logic front_take;
  count_t outstanding_q;
  count_t front_q;
  count_t writes_q;
  count_t outstanding;

  assign front_take = write_accept_i && write_credited_o;
  assign outstanding = outstanding_q + count_t'(credit_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      front_q       <= '0;
      writes_q      <= '0;
    end else begin
      outstanding_q <= outstanding_q + count_t'(credit_o) - count_t'(write_done_i);
      front_q       <= front_q + count_t'(credit_o) - count_t'(front_take);
      writes_q      <= writes_q + count_t'(front_take) - count_t'(write_done_i);
    end
  end

  // Metered credits not yet passed on
  logic metered_q;
  logic metered_take;
  count_t owed_q;
  count_t surplus_q;
  logic credit_due;

  assign metered_take = metered_q && credit_o;
  assign credit_due = ready_i && (outstanding < count_t'(WriteCreditLimit)) && (wr_allow_i || (owed_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metered_q <= 1'b0;
      owed_q    <= '0;
      surplus_q <= '0;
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
    end
  end

  // Proof assumptions
  `HSW_ASSERT(EnvAllowOnlyReady, wr_allow_i |-> ready_i)
  `HSW_ASSERT(EnvCreditOnlyMetered, wr_credit_i |-> ready_i && !wr_allow_i)
  `HSW_ASSERT(EnvDoneOnlyCredited, write_done_i |-> writes_q != '0)

  // Properties
  `HSW_ASSERT(CreditReachesFrontEnd, credit_due && !credit_o |-> ##1 (credit_o || !credit_due))
  `HSW_ASSERT(OutstandingWithinLimit, outstanding <= count_t'(WriteCreditLimit))
  `HSW_ASSERT(NoCreditWithoutMeter, metered_take |-> surplus_q != '0)

endmodule
