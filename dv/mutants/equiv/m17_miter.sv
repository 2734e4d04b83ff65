// Top of the m17 proof: the miter of the shipped and the mutated hsw_regs, reset in the first cycle
//
// The miter module itself is built by m17.sby and is only declared here. Its trigger covers every output and
// every register except format_seen_q, so k-induction needs no further invariant. The data-only exception
// entries have no reset, and we let both sides start from the same arbitrary contents.
module m17_miter
  import hsw_pkg::*;
(
    input  logic                                 in_clk_i,
    input  logic                                 in_rst_ni,
    input  logic                                 in_psel_i,
    input  logic                                 in_penable_i,
    input  logic                                 in_pwrite_i,
    input  logic      [        ApbAddrWidth-1:0] in_paddr_i,
    input  logic      [        ApbDataWidth-1:0] in_pwdata_i,
    input  logic      [      ApbDataWidth/8-1:0] in_pstrb_i,
    input  logic      [                     2:0] in_pprot_i,
    input  logic                                 in_format_busy_i,
    input  logic                                 in_gc_active_i,
    input  logic                                 in_gc_urgent_i,
    input  logic                                 in_throttle_i,
    input  logic      [      FreeCountWidth-1:0] in_free_count_i,
    input  logic      [      FreeCountWidth-1:0] in_free_min_i,
    input  seq_t                                 in_seq_cur_i,
    input  seq_t                                 in_host_durable_i,
    input  stat_inc_t                            in_stat_i,
    input  logic      [        ExcSources-2:0]   in_exc_valid_i,
    input  exc_t      [        ExcSources-2:0]   in_exc_i,
    output logic                                 trigger
);
endmodule

module m17_top
  import hsw_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         psel_i,
    input logic                         penable_i,
    input logic                         pwrite_i,
    input logic [     ApbAddrWidth-1:0] paddr_i,
    input logic [     ApbDataWidth-1:0] pwdata_i,
    input logic [   ApbDataWidth/8-1:0] pstrb_i,
    input logic [                  2:0] pprot_i,
    input logic                         format_busy_i,
    input logic                         gc_active_i,
    input logic                         gc_urgent_i,
    input logic                         throttle_i,
    input logic [   FreeCountWidth-1:0] free_count_i,
    input logic [   FreeCountWidth-1:0] free_min_i,
    input seq_t                         seq_cur_i,
    input seq_t                         host_durable_i,
    input stat_inc_t                    stat_i,
    input logic [     ExcSources-2:0]   exc_valid_i,
    input exc_t [     ExcSources-2:0]   exc_i
);

  logic trigger;

  m17_miter u_miter (
      .in_clk_i         (clk_i),
      .in_rst_ni        (rst_ni),
      .in_psel_i        (psel_i),
      .in_penable_i     (penable_i),
      .in_pwrite_i      (pwrite_i),
      .in_paddr_i       (paddr_i),
      .in_pwdata_i      (pwdata_i),
      .in_pstrb_i       (pstrb_i),
      .in_pprot_i       (pprot_i),
      .in_format_busy_i (format_busy_i),
      .in_gc_active_i   (gc_active_i),
      .in_gc_urgent_i   (gc_urgent_i),
      .in_throttle_i    (throttle_i),
      .in_free_count_i  (free_count_i),
      .in_free_min_i    (free_min_i),
      .in_seq_cur_i     (seq_cur_i),
      .in_host_durable_i(host_durable_i),
      .in_stat_i        (stat_i),
      .in_exc_valid_i   (exc_valid_i),
      .in_exc_i         (exc_i),
      .trigger          (trigger)
  );

  // First cycle
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (!trigger);
    end
    assert (!trigger);
  end

endmodule
