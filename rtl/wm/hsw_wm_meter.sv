// Host write credit meter
//
// Each victim with valid count c grants the host S - c credits, released in proportion to its relocations: every
// landed relocation adds S - c to an accumulator and one credit is released each time it holds c. At the pick a
// proportional term adds or takes kp credits for each superblock the free count stands above or below its
// setpoint, and pads, footers and system-stream units are taken as host cost. A signed balance collects all of
// these and pays one credit per cycle while it is positive and writes are metered.
module hsw_wm_meter
  import hsw_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            ready_i,
    input  logic                            meter_i,
    input  sb_count_t                       sb_units_i,
    input  logic       [               3:0] kp_shift_i,
    input  logic       [FreeCountWidth-1:0] free_count_i,
    input  logic       [FreeCountWidth-1:0] setpoint_i,
    input  logic                            pick_valid_i,
    input  sb_count_t                       pick_count_i,
    input  logic                            reloc_landed_i,
    input  logic       [  StatIncWidth-1:0] charge_i,
    output logic                            credit_o
);

  `include "hsw_assert.svh"

  localparam int unsigned AccWidth = 2 * SbCountWidth + 2;
  localparam int unsigned BalanceWidth = SbCountWidth + 5;
  localparam int unsigned ErrorWidth = 4;
  localparam int signed ErrorMax = (1 << (ErrorWidth - 1)) - 1;
  localparam int signed ErrorMin = -(1 << (ErrorWidth - 1));

  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [BalanceWidth-1:0] balance_t;

  // Release in proportion to relocations
  sb_count_t count_q;
  logic victim_q;
  logic landed_q;
  acc_t margin_q;
  acc_t gain_q;
  acc_t gain_minus_count_q;
  acc_t count_neg;
  acc_t margin_delta;
  logic release_credit;

  assign count_neg = -acc_t'(signed'({1'b0, count_q}));
  assign release_credit = victim_q && !margin_q[AccWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q             <= '0;
      gain_minus_count_q <= '0;
      landed_q           <= 1'b0;
    end else begin
      landed_q <= reloc_landed_i;
      if (sb_units_i > count_q) begin
        gain_q             <= acc_t'(signed'({1'b0, sb_units_i - count_q}));
        gain_minus_count_q <= acc_t'(signed'({1'b0, sb_units_i - count_q})) + count_neg;
      end else begin
        gain_q             <= '0;
        gain_minus_count_q <= count_neg;
      end
    end
  end

  always_comb begin
    unique case ({
      landed_q, release_credit
    })
      2'b10:   margin_delta = gain_q;
      2'b01:   margin_delta = count_neg;
      2'b11:   margin_delta = gain_minus_count_q;
      default: margin_delta = '0;
    endcase
  end

  // The gain terms are registered from count_q, so a relocation that lands in the pick cycle is still paid at
  // the previous victim's rate. With two victims in the engine the older one's tail is paid at the newer rate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      victim_q <= 1'b0;
      margin_q <= '0;
    end else if (!ready_i) begin
      count_q  <= '0;
      victim_q <= 1'b0;
      margin_q <= '0;
    end else if (pick_valid_i) begin
      count_q  <= pick_count_i;
      victim_q <= pick_count_i != '0;
      margin_q <= -acc_t'(signed'({1'b0, pick_count_i}));
    end else begin
      margin_q <= margin_q + margin_delta;
    end
  end

  // Proportional term, four cycles after the pick. The error times kp is a sum of shifted copies of kp, split
  // over two register stages to keep each stage to one add.
  logic pick_q;
  logic pick_d2_q;
  logic pick_empty_q;
  logic signed [ErrorWidth-1:0] error_q;
  logic signed [FreeCountWidth+1:0] error_wide;
  sb_count_t kp_units;
  balance_t kp_wide;
  balance_t low_part_q;
  balance_t high_part_q;
  logic pick_d3_q;
  balance_t bonus_raw_q;
  balance_t bonus_floor_q;
  logic bonus_valid_q;
  balance_t bonus_q;

  assign error_wide = signed'({2'b00, free_count_i}) - signed'({2'b00, setpoint_i});
  assign kp_units = sb_units_i >> kp_shift_i;
  assign kp_wide = balance_t'(signed'({1'b0, kp_units}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q        <= 1'b0;
      pick_d2_q     <= 1'b0;
      pick_d3_q     <= 1'b0;
      bonus_raw_q   <= '0;
      bonus_floor_q <= '0;
      pick_empty_q  <= 1'b0;
      error_q       <= '0;
      low_part_q    <= '0;
      high_part_q   <= '0;
      bonus_valid_q <= 1'b0;
      bonus_q       <= '0;
    end else begin
      pick_q        <= ready_i && pick_valid_i;
      pick_d2_q     <= pick_q;
      pick_d3_q     <= pick_d2_q;
      bonus_valid_q <= pick_d3_q;
      if (pick_valid_i) begin
        pick_empty_q <= pick_count_i == '0;
        if (error_wide > (FreeCountWidth + 2)'(ErrorMax)) error_q <= ErrorWidth'(ErrorMax);
        else if (error_wide < (FreeCountWidth + 2)'(ErrorMin)) error_q <= ErrorWidth'(ErrorMin);
        else error_q <= ErrorWidth'(error_wide);
      end
      // An empty victim has no relocations to pace it, so its whole superblock is granted at once
      if (pick_q) begin
        low_part_q  <= (error_q[0] ? kp_wide : '0) + (error_q[1] ? kp_wide <<< 1 : '0) +
                       (pick_empty_q ? balance_t'(signed'({1'b0, sb_units_i})) : '0);
        high_part_q <= (error_q[2] ? kp_wide <<< 2 : '0) - (error_q[3] ? kp_wide <<< 3 : '0);
      end
      // The term never takes more than half of what the victim frees, so writes keep moving while GC frees
      // anything, even when the pool cannot climb back to the setpoint
      if (pick_d2_q) begin
        bonus_raw_q   <= low_part_q + high_part_q;
        bonus_floor_q <= -balance_t'(gain_q >>> 1);
      end
      if (pick_d3_q) bonus_q <= (bonus_raw_q < bonus_floor_q) ? bonus_floor_q : bonus_raw_q;
    end
  end

  // Balance. Charges count a cycle late, to keep the allocator's charge logic out of the balance sum.
  balance_t balance_q;
  balance_t balance_sum;
  balance_t debt_limit;
  balance_t credit_limit;
  logic pay;
  logic [StatIncWidth-1:0] charge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= '0;
    end else begin
      charge_q <= charge_i;
    end
  end

  assign debt_limit = -balance_t'(signed'({1'b0, sb_units_i}));
  assign credit_limit = balance_t'(signed'({1'b0, sb_units_i})) <<< 1;
  assign pay = meter_i && (balance_q > 0);
  assign balance_sum = balance_q + balance_t'(release_credit) - balance_t'(pay) -
      balance_t'(signed'({1'b0, charge_q})) + (bonus_valid_q ? bonus_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else if (!ready_i || !meter_i) begin
      balance_q <= '0;
    end else if (balance_sum < debt_limit) begin
      balance_q <= debt_limit;
    end else if (balance_sum > credit_limit) begin
      balance_q <= credit_limit;
    end else begin
      balance_q <= balance_sum;
    end
  end

  assign credit_o = pay;

  // Progress: while metering with a victim that frees space, the landings between two credits are bounded by
  // the debt limit and the victim's count, since every landing adds at least one to an accumulator drained by c.
  localparam int unsigned LandWidth = 2 * SbCountWidth + 2;
  logic [LandWidth-1:0] landed_since_credit_q;
  logic starve_watch;

  assign starve_watch = ready_i && meter_i && victim_q && (sb_units_i > count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_since_credit_q <= '0;
    end else if (!starve_watch || pay || pick_valid_i || (charge_q != '0) || bonus_valid_q) begin
      landed_since_credit_q <= '0;
    end else if (landed_q) begin
      landed_since_credit_q <= landed_since_credit_q + 1'b1;
    end
  end

  // Checks
  `HSW_ASSERT(BalanceInRange, balance_q >= debt_limit && balance_q <= credit_limit)
  `HSW_ASSERT(PayOnlyMetered, credit_o |-> meter_i)
  `HSW_ASSERT(HostCreditsNotStarved,
              landed_since_credit_q <= LandWidth'((SbCountWidth + 2)'(sb_units_i) + 2) * LandWidth'(count_q) + 2)
  `HSW_ASSERT_KNOWN(CreditKnown, credit_o)

endmodule
