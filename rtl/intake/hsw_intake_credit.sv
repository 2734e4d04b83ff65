// Host write credits
//
// We mirror the front end's credit counter so that a WRITE arriving without a credit can be refused, and keep the
// number of credits outstanding (held by the front end or spent on a write not yet completed) at or below the
// limit. While writes are metered, each credit pulse from the watermark controller is banked and spent on one
// grant; the bank is dropped while writes are allowed freely, so metering restarts from zero.
module hsw_intake_credit
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic ready_i,
    input logic wr_allow_i,
    input logic wr_credit_i,

    input  logic write_accept_i,
    output logic write_credited_o,
    input  logic write_done_i,

    output logic credit_o,
    output logic throttle_o
);

  `include "hsw_assert.svh"

  localparam int unsigned CreditWidth = $clog2(WriteCreditLimit + 1);

  logic [CreditWidth-1:0] bank_q;
  logic [CreditWidth-1:0] front_q;
  logic [CreditWidth-1:0] outstanding_q;
  logic grant;
  logic front_take;

  assign grant = ready_i && (outstanding_q < CreditWidth'(WriteCreditLimit)) && (wr_allow_i || (bank_q != '0));
  assign write_credited_o = front_q != '0;
  assign front_take = write_accept_i && write_credited_o;
  // A grant of this cycle reaches the front end only in the next one, so it does not end a throttled cycle
  assign throttle_o = ready_i && (front_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q        <= '0;
      front_q       <= '0;
      outstanding_q <= '0;
      credit_o      <= 1'b0;
    end else begin
      credit_o <= grant;
      front_q <= front_q + CreditWidth'(grant) - CreditWidth'(front_take);
      outstanding_q <= outstanding_q + CreditWidth'(grant) - CreditWidth'(write_done_i);
      if (wr_allow_i) begin
        bank_q <= '0;
      end else if (wr_credit_i && !grant && (bank_q != CreditWidth'(WriteCreditLimit))) begin
        bank_q <= bank_q + 1'b1;
      end else if (!wr_credit_i && grant) begin
        bank_q <= bank_q - 1'b1;
      end
    end
  end

  `HSW_ASSERT(OutstandingWithinLimit, outstanding_q <= CreditWidth'(WriteCreditLimit))
  `HSW_ASSERT(FrontWithinOutstanding, front_q <= outstanding_q)
  `HSW_ASSERT(DoneOnlyOutstanding, write_done_i |-> outstanding_q != '0)
  `HSW_ASSERT_KNOWN(AllowKnown, wr_allow_i)
  `HSW_ASSERT_KNOWN(CreditKnown, wr_credit_i)

endmodule
