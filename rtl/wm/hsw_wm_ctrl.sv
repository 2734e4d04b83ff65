// Watermark controller and host write throttle
//
// We compare the free superblock count against the start and urgent watermarks, each with its own on and off
// threshold, and drive gc_run and gc_urgent. In urgent mode host writes need credits: every landed relocation of the
// current victim adds (S - c) to an accumulator and a credit is released each time it holds c, where S is the data
// units of a superblock and c the victim's valid count at pick, so the host earns (1 - u) x S over the whole victim.
// A victim that is empty at pick grants S credits at once, paced one per cycle.
module hsw_wm_ctrl
  import hsw_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    input  logic                         ready_i,
    input  logic    [FreeCountWidth-1:0] free_count_i,
    input  logic                         pick_valid_i,
    input  victim_t                      pick_i,
    input  logic                         reloc_landed_i,
    input  logic                         sb_freed_i,
    output logic                         gc_run_o,
    output logic                         gc_urgent_o,
    output logic                         wr_allow_o,
    output logic                         wr_credit_o,
    output logic                         exc_valid_o,
    output exc_t                         exc_o
);

  `include "hsw_assert.svh"

  localparam int unsigned DiesWidth = 8;
  localparam int unsigned DiePagesWidth = 18;
  localparam int unsigned UnitsWidth = SbCountWidth;
  localparam int unsigned AccWidth = 42;

  // Superblock data capacity
  logic [DiesWidth-1:0] dies_q;
  logic [DiePagesWidth-1:0] die_pages_q;
  logic [DiePagesWidth-1:0] footer_pages_q;
  logic [UnitsWidth-1:0] sb_units_q;
  logic [DiePagesWidth-1:0] data_pages;

  assign data_pages = die_pages_q - footer_pages_q;

  // The footer needs one unit per 256 data units, rounded up to whole die-pages, so we charge
  // ceil(die_pages / 256) die-pages. Bad planes are not subtracted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dies_q         <= '0;
      die_pages_q    <= '0;
      footer_pages_q <= '0;
      sb_units_q     <= '0;
    end else begin
      dies_q         <= DiesWidth'(cfg_i.channels) * DiesWidth'(cfg_i.dies_per_channel);
      die_pages_q    <= DiePagesWidth'(dies_q) * DiePagesWidth'(cfg_i.pages_per_block);
      footer_pages_q <= (die_pages_q + DiePagesWidth'(255)) >> 8;
      sb_units_q     <= UnitsWidth'({data_pages, 4'b0000});
    end
  end

  // Watermarks with hysteresis
  logic gc_run_q;
  logic gc_urgent_q;
  logic below_reserve_q;
  logic below_reserve;

  assign below_reserve = ready_i && (free_count_i < cfg_i.wm_reserve);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_run_q        <= 1'b0;
      gc_urgent_q     <= 1'b0;
      below_reserve_q <= 1'b0;
    end else begin
      below_reserve_q <= below_reserve;
      if (!ready_i) begin
        gc_run_q    <= 1'b0;
        gc_urgent_q <= 1'b0;
      end else begin
        if (free_count_i < cfg_i.wm_start_on) begin
          gc_run_q <= 1'b1;
        end else if (free_count_i >= cfg_i.wm_start_off) begin
          gc_run_q <= 1'b0;
        end
        if (free_count_i < cfg_i.wm_urgent_on) begin
          gc_urgent_q <= 1'b1;
        end else if (free_count_i >= cfg_i.wm_urgent_off) begin
          gc_urgent_q <= 1'b0;
        end
      end
    end
  end

  assign gc_run_o    = gc_run_q;
  assign gc_urgent_o = gc_urgent_q;
  assign wr_allow_o  = !gc_urgent_q;

  // Reserve entry
  assign exc_valid_o = below_reserve && !below_reserve_q;
  assign exc_o.code  = ExcReserveUsed;
  assign exc_o.info  = 28'(free_count_i);

  // Credit metering
  //
  // We keep margin_q = accumulator - c rather than the accumulator, so the release test is a sign bit and each
  // cycle needs one add. The gain terms are registered from c_q, which means a relocation that lands in the pick
  // cycle itself is still paid at the previous victim's rate.
  logic [UnitsWidth-1:0] count_q;
  logic victim_q;
  logic landed_q;
  logic [UnitsWidth-1:0] bonus_q;
  logic signed [AccWidth-1:0] margin_q;
  logic signed [AccWidth-1:0] gain_q;
  logic signed [AccWidth-1:0] gain_minus_count_q;
  logic signed [AccWidth-1:0] count_neg;
  logic signed [AccWidth-1:0] margin_delta;
  logic bonus_credit;
  logic margin_credit;
  logic unused_inputs;

  assign count_neg = -AccWidth'(signed'({1'b0, count_q}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q             <= '0;
      gain_minus_count_q <= '0;
      landed_q           <= 1'b0;
    end else begin
      landed_q <= reloc_landed_i;
      if (sb_units_q > count_q) begin
        gain_q             <= AccWidth'(signed'({1'b0, sb_units_q - count_q}));
        gain_minus_count_q <= AccWidth'(signed'({1'b0, sb_units_q - count_q})) + count_neg;
      end else begin
        gain_q             <= '0;
        gain_minus_count_q <= count_neg;
      end
    end
  end

  assign bonus_credit  = gc_urgent_q && (bonus_q != '0);
  assign margin_credit = gc_urgent_q && victim_q && !margin_q[AccWidth-1] && !bonus_credit;

  always_comb begin
    unique case ({
      landed_q, margin_credit
    })
      2'b10:   margin_delta = gain_q;
      2'b01:   margin_delta = count_neg;
      2'b11:   margin_delta = gain_minus_count_q;
      default: margin_delta = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      victim_q <= 1'b0;
      bonus_q  <= '0;
      margin_q <= '0;
    end else if (!ready_i) begin
      count_q  <= '0;
      victim_q <= 1'b0;
      bonus_q  <= '0;
      margin_q <= '0;
    end else if (pick_valid_i) begin
      count_q  <= pick_i.count;
      victim_q <= pick_i.count != '0;
      bonus_q  <= (pick_i.count == '0 && gc_urgent_q) ? sb_units_q : '0;
      margin_q <= -AccWidth'(signed'({1'b0, pick_i.count}));
    end else if (!gc_urgent_q) begin
      bonus_q  <= '0;
      margin_q <= count_neg;
    end else begin
      if (bonus_credit) bonus_q <= bonus_q - 1'b1;
      margin_q <= margin_q + margin_delta;
    end
  end

  assign wr_credit_o   = bonus_credit || margin_credit;

  // Freed superblocks reach the host through the free count, not as credits
  assign unused_inputs = ^{sb_freed_i, cfg_i, pick_i};

  // Checks
  `HSW_ASSERT(CreditOnlyUrgent, wr_credit_o |-> gc_urgent_q)
  `HSW_ASSERT(NoCreditBeforeReady, !ready_i |-> !wr_credit_o && !gc_run_o && !gc_urgent_o)
  `HSW_ASSERT_KNOWN(CreditKnown, wr_credit_o)
  `HSW_ASSERT_KNOWN(ExcValidKnown, exc_valid_o)

endmodule
