// Victim cost-benefit score
//
// Works out the data capacity S of a superblock from the geometry, keeps the valid count and age of up to four
// candidates as their table reads return, and compares a challenger with the best so far by cross-multiplication.
// Ages are sequence distances saturated to 32 bits over three stages, and each product takes three stages.
module hsw_victim_score
  import hsw_pkg::*;
#(
    parameter int unsigned Candidates = 4,
    parameter int unsigned AgeWidth = 32
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  cfg_t                                  cfg_i,
    input  logic                                  format_i,
    input  seq_t                                  seq_cur_i,
    output logic      [       SbCountWidth-1:0]   capacity_o,
    output logic      [                    4:0]   shift_o,
    // Candidate table reads, data in the cycle after the request
    input  logic                                  rd_valid_i,
    input  logic      [$clog2(Candidates)-1:0]    rd_idx_i,
    input  sb_count_t                             rd_count_i,
    input  seq_t                                  rd_close_seq_i,
    output logic                                  age_lo_valid_o,
    output logic                                  age_hi_valid_o,
    // Comparison, result after ScoreLatency cycles of steady operands
    input  logic      [$clog2(Candidates)-1:0]    challenger_i,
    input  logic      [$clog2(Candidates)-1:0]    best_i,
    output logic                                  challenger_wins_o
);

  `include "hsw_assert.svh"

  localparam int unsigned CandWidth = $clog2(Candidates);
  localparam int unsigned CapWidth = SbCountWidth;
  localparam int unsigned InnerWidth = 2 * CapWidth;
  localparam int unsigned ScoreWidth = InnerWidth + AgeWidth;

  // Capacity and bucket shift from the geometry
  logic [7:0] dies_q;
  logic [18:0] die_pages_q;
  logic [18:0] data_die_pages_q;
  logic [CapWidth-1:0] capacity_q;
  logic [4:0] shift_q;
  logic [CapWidth-1:0] capacity_less_one;
  logic [4:0] capacity_log2;

  always_comb begin
    capacity_less_one = capacity_q - 1'b1;
    capacity_log2 = '0;
    for (int i = 0; i < CapWidth; i++) begin
      if (capacity_less_one[i]) capacity_log2 = 5'(i + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dies_q           <= '0;
      die_pages_q      <= '0;
      data_die_pages_q <= '0;
      capacity_q       <= '0;
      shift_q          <= '0;
    end else begin
      dies_q           <= cfg_i.channels * cfg_i.dies_per_channel;
      die_pages_q      <= 19'(dies_q * cfg_i.pages_per_block);
      data_die_pages_q <= die_pages_q - ((die_pages_q + 19'd255) >> 8);
      capacity_q       <= CapWidth'({data_die_pages_q, 4'b0});
      shift_q          <= (capacity_log2 > 5'd5) ? capacity_log2 - 5'd5 : 5'd0;
    end
  end

  assign capacity_o = capacity_q;
  assign shift_o = shift_q;

  // Candidate counts and ages
  sb_count_t [Candidates-1:0] cand_valid_count_q;
  logic [Candidates-1:0][AgeWidth-1:0] cand_age_q;
  logic age_lo_valid_q;
  logic [CandWidth-1:0] age_idx_q;
  logic [AgeWidth-1:0] age_lo_q;
  logic age_borrow_q;
  logic age_hi_valid_q;
  logic [CandWidth-1:0] age_hi_idx_q;
  logic [SeqWidth-AgeWidth:0] age_hi_q;
  logic [AgeWidth-1:0] age_lo_hold_q;
  logic [SeqWidth-AgeWidth-1:0] age_hi_cur_q;
  logic [SeqWidth-AgeWidth-1:0] age_hi_close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_lo_valid_q <= 1'b0;
      age_idx_q      <= '0;
      age_hi_valid_q <= 1'b0;
    end else begin
      if (!format_i) begin
        age_lo_valid_q <= rd_valid_i;
        age_idx_q      <= rd_idx_i;
      end
      age_hi_valid_q <= age_lo_valid_q;
    end
  end

  assign age_lo_valid_o = age_lo_valid_q;
  assign age_hi_valid_o = age_hi_valid_q;

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      cand_valid_count_q[rd_idx_i] <= rd_count_i;
      {age_borrow_q, age_lo_q} <= {1'b0, seq_cur_i[AgeWidth-1:0]} - {1'b0, rd_close_seq_i[AgeWidth-1:0]};
      age_hi_cur_q <= seq_cur_i[SeqWidth-1:AgeWidth];
      age_hi_close_q <= rd_close_seq_i[SeqWidth-1:AgeWidth];
    end
    if (age_lo_valid_q) begin
      age_hi_idx_q <= age_idx_q;
      age_hi_q      <= {1'b0, age_hi_cur_q} - {1'b0, age_hi_close_q} - (SeqWidth - AgeWidth + 1)'(age_borrow_q);
      age_lo_hold_q <= age_lo_q;
    end
    if (age_hi_valid_q) begin
      if (age_hi_q == '0) begin
        cand_age_q[age_hi_idx_q] <= age_lo_hold_q;
      end else if (age_hi_q[SeqWidth-AgeWidth]) begin
        cand_age_q[age_hi_idx_q] <= '0;
      end else begin
        cand_age_q[age_hi_idx_q] <= '1;
      end
    end
  end

  // Scores of the challenger and of the best so far
  logic [CapWidth-1:0] room_challenger;
  logic [CapWidth-1:0] room_best;
  logic [InnerWidth-1:0] inner_challenger;
  logic [InnerWidth-1:0] inner_best;
  logic [ScoreWidth-1:0] score_challenger;
  logic [ScoreWidth-1:0] score_best;
  logic [AgeWidth-1:0] age_challenger_d1;
  logic [AgeWidth-1:0] age_challenger_d2;
  logic [AgeWidth-1:0] age_challenger_d3;
  logic [AgeWidth-1:0] age_best_d1;
  logic [AgeWidth-1:0] age_best_d2;
  logic [AgeWidth-1:0] age_best_d3;
  sb_count_t count_challenger;
  sb_count_t count_best;

  assign count_challenger = cand_valid_count_q[challenger_i];
  assign count_best = cand_valid_count_q[best_i];

  // An over-full count gives no room and scores zero
  assign room_challenger = (count_challenger >= capacity_q) ? '0 : capacity_q - count_challenger;
  assign room_best = (count_best >= capacity_q) ? '0 : capacity_q - count_best;

  // The challenger wins when (S-c_j) x age_j x c_b > (S-c_b) x age_b x c_j; an empty superblock beats any other
  hsw_victim_mul #(
      .AWidth(CapWidth),
      .BWidth(CapWidth)
  ) u_mul_inner_challenger (
      .clk_i (clk_i),
      .a_i   (room_challenger),
      .b_i   (count_best),
      .prod_o(inner_challenger)
  );

  hsw_victim_mul #(
      .AWidth(CapWidth),
      .BWidth(CapWidth)
  ) u_mul_inner_best (
      .clk_i (clk_i),
      .a_i   (room_best),
      .b_i   (count_challenger),
      .prod_o(inner_best)
  );

  always_ff @(posedge clk_i) begin
    age_challenger_d1 <= cand_age_q[challenger_i];
    age_challenger_d2 <= age_challenger_d1;
    age_challenger_d3 <= age_challenger_d2;
    age_best_d1       <= cand_age_q[best_i];
    age_best_d2       <= age_best_d1;
    age_best_d3       <= age_best_d2;
  end

  hsw_victim_mul #(
      .AWidth(InnerWidth),
      .BWidth(AgeWidth)
  ) u_mul_score_challenger (
      .clk_i (clk_i),
      .a_i   (inner_challenger),
      .b_i   (age_challenger_d3),
      .prod_o(score_challenger)
  );

  hsw_victim_mul #(
      .AWidth(InnerWidth),
      .BWidth(AgeWidth)
  ) u_mul_score_best (
      .clk_i (clk_i),
      .a_i   (inner_best),
      .b_i   (age_best_d3),
      .prod_o(score_best)
  );

  logic score_greater_q;

  always_ff @(posedge clk_i) begin
    score_greater_q <= score_challenger > score_best;
  end

  assign challenger_wins_o = (count_challenger == '0) ? (count_best != '0) :
      ((count_best != '0) && score_greater_q);

  // Only the geometry is read here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.blocks_per_plane, cfg_i.lba_count, cfg_i.map_base, cfg_i.bitmap_base,
                        cfg_i.bbt_base, cfg_i.gc_buf_base, cfg_i.gc_buf_count, cfg_i.wm_start_on, cfg_i.wm_start_off,
                        cfg_i.wm_urgent_on, cfg_i.wm_urgent_off, cfg_i.wm_reserve, cfg_i.victim_cost_benefit};

  `HSW_ASSERT_KNOWN(ReadValidKnown, rd_valid_i)

endmodule
