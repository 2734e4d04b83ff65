// Free pool level and count after each grant at the ports of hsw_sb_manager, as in the grant proof
module hsw_grant_sva
  import hsw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [FreeCountWidth-1:0] wm_reserve_i,
    input logic                      format_i,
    input logic                      sb_req_valid_i,
    input logic                      sb_req_ready_o,
    input stream_e                   sb_req_stream_i,
    input logic                      sb_req_failure_i,
    input logic                      record_wait_i,
    input logic                      erase_rec_valid_o,
    input logic                      erase_rec_ready_i,
    input logic                      erase_retire_valid_o,
    input logic                      erase_retire_ready_i,
    input logic [FreeCountWidth-1:0] free_count_o
);

  `include "hsw_assert.svh"

  localparam int unsigned LevelWidth = FreeCountWidth + 2;

  typedef logic [LevelWidth-1:0] level_t;

  logic record_held_q;
  logic retire_held_q;
  logic system;
  logic grant;
  logic failure;
  logic record;
  logic gc_or_cold;
  level_t reserve;
  level_t floor_now;
  logic checked_q;
  level_t floor_q;
  logic grant_q;
  logic format_q;
  logic [FreeCountWidth-1:0] free_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_held_q <= 1'b0;
      retire_held_q <= 1'b0;
    end else begin
      record_held_q <= erase_rec_valid_o && !erase_rec_ready_i;
      retire_held_q <= erase_retire_valid_o && !erase_retire_ready_i;
    end
  end

  assign system     = sb_req_stream_i == StreamSys;
  assign grant      = sb_req_valid_i && sb_req_ready_o;
  assign failure    = sb_req_failure_i || (retire_held_q && system);
  assign record     = (record_wait_i || record_held_q) && system;
  assign gc_or_cold = (sb_req_stream_i == StreamGc) || (sb_req_stream_i == StreamCold);
  assign reserve    = level_t'(wm_reserve_i);

  always_comb begin
    if (record) floor_now = reserve;
    else if (gc_or_cold) floor_now = reserve + level_t'(1);
    else floor_now = reserve + level_t'(2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q    <= 1'b0;
      floor_q      <= '0;
      grant_q      <= 1'b0;
      format_q     <= 1'b0;
      free_count_q <= '0;
    end else begin
      checked_q    <= grant && !failure && !format_i;
      floor_q      <= floor_now;
      grant_q      <= grant;
      format_q     <= format_i;
      free_count_q <= free_count_o;
    end
  end

  // Properties
  `HSW_ASSERT(PoolKeepsLevel, checked_q |-> level_t'(free_count_o) >= floor_q)
  `HSW_ASSERT(PoolFallsOnlyByGrant, !format_q |-> (grant_q ? free_count_o == free_count_q - 1'b1 :
                                                   (free_count_o == free_count_q ||
                                                    free_count_o == free_count_q + 1'b1)))

endmodule
