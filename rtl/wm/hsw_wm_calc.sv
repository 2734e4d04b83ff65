// Effective over-provisioning, victim valid ratio and the watermarks computed from them
//
// One serial multiplier and one serial divider do all the arithmetic, so a full recompute takes about 150 cycles.
// A pick first turns the victim's valid count into its ratio u and folds it into the weighted ratio v, then the
// watermarks are recomputed. Between picks we recompute every RecomputePeriod cycles so that trims and host writes
// reach the watermarks even while GC is idle. The published values change only in the last step.
module hsw_wm_calc
  import hsw_pkg::*;
#(
    parameter bit HotColdEn = 1'b1
)
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cfg_t                            cfg_i,
    input  wm_cfg_t                         wm_cfg_i,
    input  logic                            ready_i,
    input  sb_count_t                       sb_units_i,
    input  logic       [ValidTotalWidth-1:0] valid_total_i,
    input  logic                            pick_valid_i,
    input  sb_count_t                       pick_count_i,
    output wm_status_t                      status_o,
    output logic                            status_valid_o
);

  `include "hsw_assert.svh"

  localparam int unsigned RecomputePeriod = 1024;
  localparam int unsigned TimerWidth = $clog2(RecomputePeriod);
  localparam int unsigned MulAWidth = ValidTotalWidth;
  localparam int unsigned MulBWidth = 24;
  localparam int unsigned MulPWidth = MulAWidth + MulBWidth;
  localparam int unsigned StepWidth = 5;
  localparam int unsigned RemWidth = SbCountWidth + 1;
  localparam int unsigned WideWidth = 16;
  localparam int unsigned RatioOne = 1 << WmQ16;
  // GC needs a superblock for its own write point and one for the cold stream before it can free anything
  localparam int unsigned GcRoomMin = 2;
  // Open and pre-opened superblocks of the host, GC, cold and system write points
  localparam int unsigned WritePointHold = HotColdEn ? 8 : 6;
  // Quotients in superblocks, the numerator's low bits shifted into the remainder one per step
  localparam int unsigned QuotWidth = FreeCountWidth;
  localparam int unsigned ShiftWidth = 5;

  typedef enum logic [3:0] {
    CalcIdle,
    CalcDivide,
    CalcEwma,
    CalcMulOp,
    CalcOp,
    CalcMulStart,
    CalcMulSpare,
    CalcMulStop,
    CalcDivTotal,
    CalcDivPacked,
    CalcRoom,
    CalcStart,
    CalcCap,
    CalcClamp,
    CalcPublish
  } calc_state_e;

  typedef logic [WideWidth-1:0] wide_t;

  function automatic wide_t max_wide(wide_t a, wide_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic wide_t min_wide(wide_t a, wide_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [FreeCountWidth-1:0] to_count(wide_t value);
    return (value > wide_t'((1 << FreeCountWidth) - 1)) ? '1 : FreeCountWidth'(value);
  endfunction

  // Bucket shift of the victim selector, ceil(log2(S)) - 5 and at least 0
  function automatic logic [ShiftWidth-1:0] bucket_shift(sb_count_t units);
    sb_count_t below;
    logic [ShiftWidth-1:0] width;
    below = units - 1'b1;
    width = '0;
    for (int i = 0; i < SbCountWidth; i++) begin
      if (below[i]) width = ShiftWidth'(i + 1);
    end
    return (width > ShiftWidth'(5)) ? width - ShiftWidth'(5) : '0;
  endfunction

  calc_state_e state_q;
  logic [StepWidth-1:0] step_q;
  logic pick_pending_q;
  sb_count_t pick_count_q;
  logic [TimerWidth-1:0] timer_q;
  logic ready_seen_q;
  logic start_calc;

  // Serial shift-add multiplier
  logic [MulPWidth-1:0] mul_a_q;
  logic [MulBWidth-1:0] mul_b_q;
  logic [MulPWidth-1:0] mul_acc_q;
  logic mul_last;

  logic [MulPWidth-1:0] mul_next;

  assign mul_last = step_q == StepWidth'(MulBWidth - 1);
  assign mul_next = mul_b_q[0] ? mul_acc_q + mul_a_q : mul_acc_q;

  // Lowest valid count of the selector's full bucket, which GC never takes as an ordinary victim
  logic [ShiftWidth-1:0] full_shift_q;
  sb_count_t full_units_q;
  sb_count_t full_top;

  assign full_top = ((sb_units_i >> full_shift_q) > sb_count_t'(31)) ? sb_count_t'(31) : sb_units_i >> full_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_shift_q <= '0;
      full_units_q <= '0;
    end else begin
      full_shift_q <= bucket_shift(sb_units_i);
      full_units_q <= full_top << full_shift_q;
    end
  end

  // Restoring divider, for u = count / S in Q0.16 and for raw and valid units in superblocks. Step 0 sets the top
  // quotient bit, each later step shifts in the next numerator bit.
  logic [RemWidth-1:0] div_rem_q;
  logic [WmQ16:0] div_quot_q;
  logic [QuotWidth-1:0] div_num_q;
  logic [RemWidth-1:0] div_rem_next;
  sb_count_t div_divisor;
  logic div_fits;
  logic div_last;
  logic count_last;
  logic [QuotWidth-1:0] count_quot;

  assign div_rem_next = (step_q == '0) ? div_rem_q : {div_rem_q[RemWidth-2:0], div_num_q[QuotWidth-1]};
  assign div_divisor = (state_q == CalcDivPacked) ? full_units_q : sb_units_i;
  assign div_fits = div_rem_next >= RemWidth'(div_divisor);
  assign div_last = step_q == StepWidth'(WmQ16);
  assign count_last = step_q == StepWidth'(QuotWidth);
  // A quotient of 2^QuotWidth or more saturates
  assign count_quot = div_quot_q[QuotWidth-1] ? '1 : {div_quot_q[QuotWidth-2:0], div_fits};

  // Values of one recompute
  logic [WmQ16-1:0] ratio_now;
  logic [WmQ16-1:0] op_q;
  logic [WmQ16-1:0] one_minus_v;
  wide_t start_term_q;
  wide_t spare_q;
  wide_t stop_term_q;
  wide_t room_q;
  wide_t urgent_on_q;
  wide_t urgent_off_q;
  wide_t start_on_raw_q;
  wide_t stop_raw_q;
  wide_t reach_q;
  wide_t total_q;
  wide_t packed_q;
  wide_t held_q;
  wide_t limit_q;
  wide_t span;
  wide_t hold;
  wide_t start_off_clamped;
  logic [ValidTotalWidth-1:0] free_units;
  logic [MulPWidth-1:0] op_shifted;
  logic [WmQ16-1:0] op_now;
  logic signed [WmQ16+1:0] ewma_delta;
  wm_status_t status_q;
  logic status_valid_q;

  assign free_units = ({1'b0, wm_cfg_i.raw_units} > valid_total_i) ?
      {1'b0, wm_cfg_i.raw_units} - valid_total_i : '0;
  // A full victim or an unset geometry reads as a ratio just below one
  assign ratio_now = (div_quot_q[WmQ16] || sb_units_i == '0) ? '1 : div_quot_q[WmQ16-1:0];
  assign op_shifted = mul_acc_q >> wm_cfg_i.raw_shift;
  assign op_now = (op_shifted > MulPWidth'(RatioOne - 1)) ? '1 : WmQ16'(op_shifted);
  assign one_minus_v = WmQ16'(RatioOne - 1) - status_q.victim_ratio;
  assign ewma_delta = (signed'({2'b00, ratio_now}) - signed'({2'b00, status_q.victim_ratio})) >>>
      wm_cfg_i.ewma_shift;

  // Superblocks held open by the write points: the host's and each GC-side stream's open and pre-opened ones,
  // and the system stream
  assign hold = wide_t'(2) + (max_wide(wide_t'(wm_cfg_i.gc_room), wide_t'(GcRoomMin)) << 1) +
      wide_t'(wm_cfg_i.sys_room);
  assign span = min_wide(wide_t'(wm_cfg_i.start_max),
                         max_wide(wide_t'(1), wide_t'(wm_cfg_i.start_min) + start_term_q));
  assign start_off_clamped = min_wide(stop_raw_q, max_wide(reach_q, urgent_off_q + wide_t'(2)));

  assign start_calc = (state_q == CalcIdle) && ready_i &&
      (pick_pending_q || !ready_seen_q || (timer_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_pending_q <= 1'b0;
      pick_count_q   <= '0;
      timer_q        <= '0;
      ready_seen_q   <= 1'b0;
    end else if (!ready_i) begin
      pick_pending_q <= 1'b0;
      timer_q        <= '0;
      ready_seen_q   <= 1'b0;
    end else begin
      timer_q <= timer_q + 1'b1;
      if (start_calc) ready_seen_q <= 1'b1;
      // A pick during a recompute waits; a second one in that time replaces it, which the ratio tolerates
      if (pick_valid_i) begin
        pick_pending_q <= 1'b1;
        pick_count_q   <= pick_count_i;
      end else if (start_calc) begin
        pick_pending_q <= 1'b0;
      end
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= CalcIdle;
      step_q     <= '0;
      mul_a_q    <= '0;
      mul_b_q    <= '0;
      mul_acc_q  <= '0;
      div_rem_q  <= '0;
      div_quot_q <= '0;
      div_num_q  <= '0;
      op_q       <= '0;
      start_term_q   <= '0;
      spare_q        <= '0;
      stop_term_q    <= '0;
      room_q         <= '0;
      urgent_on_q    <= '0;
      urgent_off_q   <= '0;
      start_on_raw_q <= '0;
      stop_raw_q     <= '0;
      reach_q        <= '0;
      total_q        <= '0;
      packed_q       <= '0;
      held_q         <= '0;
      limit_q        <= '0;
    end else if (!ready_i) begin
      state_q <= CalcIdle;
      step_q  <= '0;
    end else begin
      step_q <= step_q + 1'b1;

      // Multiplier step; a state that ends a product reloads the operands below
      if (state_q == CalcMulOp || state_q == CalcMulStart || state_q == CalcMulSpare ||
          state_q == CalcMulStop) begin
        mul_acc_q <= mul_next;
        mul_a_q   <= {mul_a_q[MulPWidth-2:0], 1'b0};
        mul_b_q   <= mul_b_q >> 1;
      end

      // Divider step of the superblock counts; the state's own lines below reload it at the end
      if (state_q == CalcDivTotal || state_q == CalcDivPacked) begin
        div_rem_q  <= div_fits ? div_rem_next - RemWidth'(div_divisor) : div_rem_next;
        div_quot_q <= {div_quot_q[WmQ16-1:0], div_fits};
        if (step_q != '0) div_num_q <= div_num_q << 1;
      end

      unique case (state_q)
        CalcIdle: begin
          step_q <= '0;
          if (start_calc && pick_pending_q && !pick_valid_i) begin
            state_q    <= CalcDivide;
            div_rem_q  <= RemWidth'(pick_count_q);
            div_quot_q <= '0;
            div_num_q  <= '0;
          end else if (start_calc) begin
            state_q   <= CalcMulOp;
            mul_a_q   <= MulPWidth'(free_units);
            mul_b_q   <= wm_cfg_i.raw_recip;
            mul_acc_q <= '0;
          end
        end

        CalcDivide: begin
          div_rem_q  <= div_fits ? div_rem_next - RemWidth'(sb_units_i) : div_rem_next;
          div_quot_q <= {div_quot_q[WmQ16-1:0], div_fits};
          if (div_last) state_q <= CalcEwma;
        end

        CalcEwma: begin
          state_q   <= CalcMulOp;
          step_q    <= '0;
          mul_a_q   <= MulPWidth'(free_units);
          mul_b_q   <= wm_cfg_i.raw_recip;
          mul_acc_q <= '0;
        end

        CalcMulOp: begin
          if (mul_last) state_q <= CalcOp;
        end

        CalcOp: begin
          op_q      <= op_now;
          state_q   <= CalcMulStart;
          step_q    <= '0;
          mul_a_q   <= MulPWidth'(wm_cfg_i.start_gain);
          mul_b_q   <= MulBWidth'(op_now);
          mul_acc_q <= '0;
        end

        CalcMulStart: begin
          if (mul_last) begin
            start_term_q <= wide_t'(mul_next >> WmQ16);
            state_q      <= CalcMulSpare;
            step_q       <= '0;
            mul_a_q      <= MulPWidth'(wm_cfg_i.sb_total);
            mul_b_q      <= MulBWidth'(op_q);
            mul_acc_q    <= '0;
          end
        end

        CalcMulSpare: begin
          if (mul_last) begin
            spare_q   <= wide_t'(mul_next >> WmQ16);
            state_q   <= CalcMulStop;
            step_q    <= '0;
            mul_a_q   <= MulPWidth'(wm_cfg_i.stop_gain);
            mul_b_q   <= MulBWidth'(one_minus_v);
            mul_acc_q <= '0;
          end
        end

        CalcMulStop: begin
          if (mul_last) begin
            stop_term_q <= wide_t'(mul_next >> WmQ16);
            state_q     <= CalcDivTotal;
            step_q      <= '0;
            div_rem_q   <= RemWidth'(wm_cfg_i.raw_units >> QuotWidth);
            div_num_q   <= wm_cfg_i.raw_units[QuotWidth-1:0];
            div_quot_q  <= '0;
          end
        end

        // Superblocks of raw capacity, floor(R / S)
        CalcDivTotal: begin
          if (count_last) begin
            total_q    <= wide_t'(count_quot);
            state_q    <= CalcDivPacked;
            step_q     <= '0;
            div_rem_q  <= RemWidth'(valid_total_i >> QuotWidth);
            div_num_q  <= valid_total_i[QuotWidth-1:0];
            div_quot_q <= '0;
          end
        end

        // Superblocks that the valid units fill once GC has packed them, floor(V / full-bucket count)
        CalcDivPacked: begin
          if (count_last) begin
            packed_q <= wide_t'(count_quot);
            state_q  <= CalcRoom;
          end
        end

        // Urgent keeps the reserve, GC's write points, the system stream and one checkpoint
        CalcRoom: begin
          room_q <= wide_t'(cfg_i.wm_reserve) +
                    max_wide(wide_t'(wm_cfg_i.gc_room), wide_t'(GcRoomMin)) +
                    wide_t'(wm_cfg_i.sys_room) + wide_t'(wm_cfg_i.ckpt_sb);
          reach_q <= (spare_q > hold) ? (spare_q - hold) >> 1 : '0;
          held_q  <= packed_q + wide_t'(WritePointHold + 1) + wide_t'(wm_cfg_i.ckpt_sb);
          state_q <= CalcStart;
        end

        // The cap is what the packed data leaves beside the write points and CKPT_SB + 1 closed system
        // superblocks, and never below the reserve plus two, so urgent_on stays above the reserve
        CalcStart: begin
          urgent_on_q  <= max_wide(wide_t'(cfg_i.wm_urgent_on), room_q + wide_t'(1));
          urgent_off_q <= max_wide(wide_t'(cfg_i.wm_urgent_off),
                                   max_wide(wide_t'(cfg_i.wm_urgent_on), room_q + wide_t'(1)) +
                                   max_wide(wide_t'(wm_cfg_i.urgent_hyst), wide_t'(1)));
          limit_q <= max_wide(wide_t'(cfg_i.wm_reserve) + wide_t'(2),
                              (total_q > held_q) ? total_q - held_q : '0);
          state_q <= CalcCap;
        end

        CalcCap: begin
          urgent_on_q  <= min_wide(urgent_on_q, limit_q - wide_t'(1));
          urgent_off_q <= min_wide(urgent_off_q, limit_q);
          state_q      <= CalcClamp;
        end

        CalcClamp: begin
          start_on_raw_q <= max_wide(wide_t'(cfg_i.wm_start_on), urgent_off_q + span);
          stop_raw_q <= max_wide(wide_t'(cfg_i.wm_start_off),
                                 max_wide(wide_t'(cfg_i.wm_start_on), urgent_off_q + span) +
                                 max_wide(wide_t'(wm_cfg_i.stop_min), wide_t'(1)) + stop_term_q);
          state_q <= CalcPublish;
        end

        CalcPublish: begin
          state_q <= CalcIdle;
        end

        default: state_q <= CalcIdle;
      endcase

    end
  end

  // Published values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q       <= '0;
      status_valid_q <= 1'b0;
    end else if (!ready_i) begin
      status_q.victim_ratio <= '0;
      status_valid_q        <= 1'b0;
    end else begin
      if (state_q == CalcEwma) begin
        status_q.victim_ratio <= WmQ16'(signed'({2'b00, status_q.victim_ratio}) + ewma_delta);
      end
      if (state_q == CalcPublish) begin
        status_q.op_eff     <= op_q;
        status_q.urgent_on  <= to_count(urgent_on_q);
        status_q.urgent_off <= to_count(urgent_off_q);
        status_q.start_off  <= to_count(start_off_clamped);
        status_q.start_on   <= to_count(min_wide(start_on_raw_q, start_off_clamped - wide_t'(1)));
        status_valid_q      <= 1'b1;
      end
    end
  end

  assign status_o       = status_q;
  assign status_valid_o = status_valid_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, wm_cfg_i.kp_shift};

  // Checks
  `HSW_ASSERT(UrgentHysteresis, status_valid_q |-> status_q.urgent_off > status_q.urgent_on)
  `HSW_ASSERT(StartAboveUrgent, status_valid_q |-> status_q.start_on > status_q.urgent_off)
  `HSW_ASSERT(StopAboveStart, status_valid_q |-> status_q.start_off > status_q.start_on)
  `HSW_ASSERT(UrgentAboveReserve, status_valid_q |-> status_q.urgent_on > cfg_i.wm_reserve)
  `HSW_ASSERT(StepInRange, state_q == CalcDivide |-> step_q <= StepWidth'(WmQ16))
  `HSW_ASSERT_KNOWN(StatusValidKnown, status_valid_o)

endmodule
