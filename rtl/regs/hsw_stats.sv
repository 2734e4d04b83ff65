// Statistics counters
//
// Every counter is 64 bits and adds its stat_i lane each cycle. The low and high words are separate adders with the
// carry registered in between, so for one cycle after a wrap the true value is {high + carry, low}. A read of the low
// word latches that sum into the counter's own high-word register, which the high-word read then returns. A FORMAT
// clears every counter.
module hsw_stats
  import hsw_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  stat_inc_t                              stat_i,
    input  logic                                   latch_valid_i,
    input  logic      [$clog2(NumStats)-1:0]       latch_index_i,
    output logic      [        NumStats-1:0][31:0] count_lo_o,
    output logic      [        NumStats-1:0][31:0] count_hi_o
);

  `include "hsw_assert.svh"

  logic [NumStats-1:0][31:0] low_q;
  logic [NumStats-1:0][31:0] high_q;
  logic [NumStats-1:0] carry_q;
  logic [NumStats-1:0][31:0] latched_q;

  for (genvar i = 0; i < NumStats; i++) begin : g_counter
    logic [32:0] low_sum;

    assign low_sum = {1'b0, low_q[i]} + 33'(stat_i[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[i]     <= '0;
        high_q[i]    <= '0;
        carry_q[i]   <= 1'b0;
        latched_q[i] <= '0;
      end else if (clear_i) begin
        low_q[i]     <= '0;
        high_q[i]    <= '0;
        carry_q[i]   <= 1'b0;
        latched_q[i] <= '0;
      end else begin
        low_q[i]   <= low_sum[31:0];
        carry_q[i] <= low_sum[32];
        high_q[i]  <= high_q[i] + 32'(carry_q[i]);
        if (latch_valid_i && (latch_index_i == i)) begin
          latched_q[i] <= high_q[i] + 32'(carry_q[i]);
        end
      end
    end
  end

  assign count_lo_o = low_q;
  assign count_hi_o = latched_q;

  `HSW_ASSERT_KNOWN(StatKnown, stat_i)

endmodule
