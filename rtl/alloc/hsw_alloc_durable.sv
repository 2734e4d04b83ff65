// Durability watermarks of the write allocator
//
// Each data stream reports the lowest sequence it may still hold unprogrammed. We take the host stream's and the
// lowest over all data streams, one 64-bit compare or subtract per stage, cap both below the journal's oldest
// unprogrammed record, and hold each while a failed program of its streams has units being re-placed. seq_cur is
// delayed so that every sequence it shows already has its commit record counted in the banks.
module hsw_alloc_durable
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
#(
    parameter bit HotColdEn = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  seq_t                   seq_cur_i,
    output seq_t                   seq_next_o,
    input  seq_t [DataStreams-1:0] first_open_i,
    input  logic                   cap_valid_i,
    input  seq_t                   cap_seq_i,
    input  logic                   hold_host_i,
    input  logic                   hold_all_i,

    output seq_t all_capped_o,
    output seq_t host_durable_o,
    output seq_t all_durable_o
);

  `include "hsw_assert.svh"

  seq_t seq_cur_q1;
  seq_t seq_cur_q2;
  seq_t seq_next_q;
  seq_t open_host_q;
  seq_t open_host_gc_q;
  seq_t open_cold_q;
  seq_t host_candidate_q;
  seq_t open_all_q;
  seq_t all_candidate_q;
  seq_t host_capped_q;
  seq_t all_capped_q;
  seq_t host_durable_q;
  seq_t all_durable_q;
  seq_t open_cold;
  logic cap_valid_q;
  seq_t cap_limit_q;

  assign open_cold = HotColdEn ? first_open_i[StreamCold] : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_cur_q1       <= '0;
      seq_cur_q2       <= '0;
      seq_next_q       <= SeqWidth'(1);
      open_host_q      <= SeqWidth'(1);
      open_host_gc_q   <= SeqWidth'(1);
      open_cold_q      <= SeqWidth'(1);
      host_candidate_q <= '0;
      open_all_q       <= SeqWidth'(1);
      all_candidate_q  <= '0;
      host_capped_q    <= '0;
      all_capped_q     <= '0;
      host_durable_q   <= '0;
      all_durable_q    <= '0;
      cap_valid_q      <= 1'b0;
      cap_limit_q      <= '0;
    end else begin
      seq_cur_q1 <= seq_cur_i;
      seq_cur_q2 <= seq_cur_q1;
      seq_next_q <= seq_cur_q2 + SeqWidth'(1);
      open_host_q <= first_open_i[StreamHost];
      open_host_gc_q <= (first_open_i[StreamGc] < first_open_i[StreamHost]) ? first_open_i[StreamGc] :
                                                                              first_open_i[StreamHost];
      open_cold_q <= open_cold;
      host_candidate_q <= open_host_q - SeqWidth'(1);
      open_all_q <= (open_cold_q < open_host_gc_q) ? open_cold_q : open_host_gc_q;
      all_candidate_q <= open_all_q - SeqWidth'(1);

      // Journal cap
      cap_valid_q <= cap_valid_i;
      cap_limit_q <= cap_seq_i - SeqWidth'(1);
      host_capped_q <= (cap_valid_q && (host_candidate_q > cap_limit_q)) ? cap_limit_q : host_candidate_q;
      all_capped_q <= (cap_valid_q && (all_candidate_q > cap_limit_q)) ? cap_limit_q : all_candidate_q;

      // Failure hold
      if (!hold_host_i && (host_capped_q > host_durable_q)) host_durable_q <= host_capped_q;
      if (!hold_all_i && (all_capped_q > all_durable_q)) all_durable_q <= all_capped_q;
    end
  end

  assign seq_next_o     = seq_next_q;
  assign all_capped_o   = all_capped_q;
  assign host_durable_o = host_durable_q;
  assign all_durable_o  = all_durable_q;

  // Checks
  `HSW_ASSERT(OpenSequenceNonZero, (open_host_q != '0) && (open_all_q != '0))
  `HSW_ASSERT(HostDurableMonotonic, host_candidate_q >= host_durable_q)
  `HSW_ASSERT(AllDurableMonotonic, all_candidate_q >= all_durable_q)
  `HSW_ASSERT(AllBelowHost, all_durable_q <= host_durable_q)
  `HSW_ASSERT(DurableBelowCap, cap_valid_i |-> host_durable_q < cap_seq_i)

endmodule
