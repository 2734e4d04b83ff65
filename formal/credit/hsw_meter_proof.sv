// Proof harness for the watermark controller and its credit meter, counting at the controller's ports
module hsw_meter_proof
  import hsw_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       ready_i,
    input logic [ FreeCountWidth-1:0] free_count_i,
    input logic [ValidTotalWidth-1:0] valid_total_i,
    input logic                       pick_valid_i,
    input victim_t                    pick_i,
    input logic                       reloc_landed_i,
    input logic                       victim_done_i,
    input logic                       sb_freed_i,
    input logic                       gc_busy_i,
    input logic                       ordinary_avail_i,
    input logic                       host_write_i,
    input logic                       host_throttled_i,
    input logic                       trim_done_i,
    input logic [   StatIncWidth-1:0] sys_units_i,
    input logic                       sys_close_i,
    input logic                       sys_release_i,
    input logic                       ckpt_busy_i
);

  // Small geometry: at most two dies of at most four pages, so S is at most 112
  localparam int unsigned MaxDies = 2;
  localparam int unsigned MaxPages = 4;
  localparam int unsigned GcIdleLimit = 1024;
  localparam int unsigned IdleWidth = 11;
  localparam int unsigned WideWidth = 24;
  localparam int unsigned PickLatency = 4;

  typedef logic [WideWidth-1:0] wide_t;

  // Geometry and policy registers are written before the block is enabled and then left alone. These registers
  // have no reset and keep the value they start with, so the proof covers every value the assumptions allow.
  cfg_t cfg;
  wm_cfg_t wm_cfg;

  always_ff @(posedge clk_i) begin
    cfg    <= cfg;
    wm_cfg <= wm_cfg;
  end

  // Design under proof. The proof script cuts out the watermark calculator, so the properties hold for any
  // watermarks it could publish.
  logic gc_run;
  logic gc_urgent;
  logic urgent_mode;
  logic wr_allow;
  logic wr_credit;
  logic ckpt_request;
  wm_status_t status;
  logic exc_valid;
  exc_t exc;

  hsw_wm_ctrl u_wm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .wm_cfg_i      (wm_cfg),
      .ready_i       (ready_i),
      .free_count_i  (free_count_i),
      .valid_total_i (valid_total_i),
      .pick_valid_i  (pick_valid_i),
      .pick_i        (pick_i),
      .reloc_landed_i(reloc_landed_i),
      .victim_done_i (victim_done_i),
      .sb_freed_i    (sb_freed_i),
      .gc_busy_i     (gc_busy_i),
      .ordinary_avail_i(ordinary_avail_i),
      .host_write_i  (host_write_i),
      .host_throttled_i(host_throttled_i),
      .trim_done_i   (trim_done_i),
      .sys_units_i   (sys_units_i),
      .sys_close_i   (sys_close_i),
      .sys_release_i (sys_release_i),
      .ckpt_busy_i   (ckpt_busy_i),
      .ckpt_request_o(ckpt_request),
      .gc_run_o      (gc_run),
      .gc_urgent_o   (gc_urgent),
      .urgent_mode_o (urgent_mode),
      .wr_allow_o    (wr_allow),
      .wr_credit_o   (wr_credit),
      .status_o      (status),
      .exc_valid_o   (exc_valid),
      .exc_o         (exc)
  );

  // Superblock data units, from the geometry as the interface defines them. With at most 8 die-pages the footer
  // takes exactly one.
  wide_t die_pages;
  wide_t sb_units;

  assign die_pages = (cfg.dies_per_channel == 4'd2) ? wide_t'(cfg.pages_per_block) << 1 :
      wide_t'(cfg.pages_per_block);
  assign sb_units = (die_pages - wide_t'(1)) << 4;

  // Environment
  logic first_q = 1'b1;

  logic [2:0] since_reset_q;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_ni);

    assume (cfg.channels == 4'd1);
    assume (cfg.dies_per_channel >= 4'd1 && cfg.dies_per_channel <= 4'(MaxDies));
    assume (cfg.pages_per_block >= (PageWidth + 1)'(2) && cfg.pages_per_block <= (PageWidth + 1)'(MaxPages));

`ifdef SMALLEST_SB
    // One die of two pages, so S is 16 and the landing bound of a victim with c = 1 or 2 (20 or 38 landings) is
    // within reach of a bounded proof
    assume (cfg.dies_per_channel == 4'd1 && cfg.pages_per_block == (PageWidth + 1)'(2));
`endif

    // The block is ready only once a format or rebuild has finished, thousands of cycles after reset, while the
    // controller takes four cycles to derive S from the geometry
    if (since_reset_q != '1) assume (!ready_i);

    // A victim never holds more valid units than a superblock has
    if (pick_valid_i) assume (wide_t'(pick_i.count) <= sb_units);
  end

  // Landings since the meter last paid, while writes are metered and the last victim frees space. We count them
  // in rounds of S + 2, so the bound (S + 2) x c + 2 + slack needs no multiplier.
  sb_count_t victim_count_q;
  logic victim_seen_q;
  logic starve_window;
  wide_t round_q;
  wide_t rounds_q;
  logic [PickLatency-1:0] pick_history_q;
  logic pick_recent;

  // The pick's proportional term reaches the meter's balance four cycles after the pick, and a charge one cycle
  // after it is seen. The meter's own count starts there and keeps (S + 2) x c + 2. PORT_EVENTS counts from the
  // events at the ports, as the interface words the bound, which adds the up to four landings in between.
  logic charge_seen_q;
  logic charge_recent;

`ifdef PORT_EVENTS
  localparam int unsigned Slack = 4;

  assign pick_recent = pick_valid_i;
  assign charge_recent = sys_units_i != '0;
`else
  localparam int unsigned Slack = 0;

  assign pick_recent = pick_valid_i || (pick_history_q != '0);
  assign charge_recent = (sys_units_i != '0) || charge_seen_q;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_history_q <= '0;
      charge_seen_q  <= 1'b0;
    end else begin
      pick_history_q <= {pick_history_q[PickLatency-2:0], pick_valid_i};
      charge_seen_q  <= sys_units_i != '0;
    end
  end

  assign starve_window = ready_i && !wr_allow && victim_seen_q && (victim_count_q != '0) &&
      (wide_t'(victim_count_q) < sb_units);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_count_q <= '0;
      victim_seen_q  <= 1'b0;
      round_q        <= '0;
      rounds_q       <= '0;
    end else begin
      if (!ready_i) begin
        victim_seen_q <= 1'b0;
      end else if (pick_valid_i) begin
        victim_count_q <= pick_i.count;
        victim_seen_q  <= 1'b1;
      end
      if (!starve_window || wr_credit || pick_recent || charge_recent) begin
        round_q  <= '0;
        rounds_q <= '0;
      end else if (reloc_landed_i) begin
        if (round_q == sb_units + wide_t'(1)) begin
          round_q  <= '0;
          rounds_q <= rounds_q + 1'b1;
        end else begin
          round_q <= round_q + 1'b1;
        end
      end
    end
  end

  // Cycles in a row without a victim while GC is idle
  logic [IdleWidth-1:0] gc_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_idle_q <= '0;
    end else if (!ready_i || gc_busy_i || pick_valid_i) begin
      gc_idle_q <= '0;
    end else if (gc_idle_q != IdleWidth'(GcIdleLimit)) begin
      gc_idle_q <= gc_idle_q + 1'b1;
    end
  end

`ifdef LANDING_LEMMAS
  // Lemmas for the induction of the landing bounds. They hold at S = 16 only, which SMALLEST_SB fixes.
  typedef logic signed [15:0] lemma_t;

  // Landings after a pick come from the victim and from an older victim still in the engine, so they stay below
  // c + 2S + the relocation slots. Without this bound the landings could go on for ever, and the meter's margin
  // would grow until its register wraps.
  localparam int unsigned LandingLimit = 2 * 16 + RelocSlots;

  wide_t landings_since_pick_q;
  logic landed_since_pick_q;
  sb_count_t previous_count_q;
  logic meter_window;
  wide_t meter_landings_q;
  wide_t early_landings_q;
  logic [2:0] event_age_q;
  logic landed_counted_q;
  wide_t landings_waiting_q;
  wide_t landings_releasing_q;
  wide_t releases_q;

  // The meter's own window starts when the pick's term and a charge have reached the balance. Landings the port
  // count takes before that are early landings.
  assign meter_window = starve_window && !wr_credit && !pick_valid_i && (pick_history_q == '0) &&
      (sys_units_i == '0) && !charge_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landings_since_pick_q <= '0;
      landed_since_pick_q   <= 1'b0;
      previous_count_q      <= '0;
      meter_landings_q      <= '0;
      early_landings_q      <= '0;
      event_age_q           <= '0;
      landed_counted_q      <= 1'b0;
      landings_waiting_q    <= '0;
      landings_releasing_q  <= '0;
      releases_q            <= '0;
    end else begin
      previous_count_q <= u_wm.u_meter.count_q;

      if (!ready_i || pick_valid_i) begin
        landings_since_pick_q <= '0;
        landed_since_pick_q   <= 1'b0;
      end else begin
        landings_since_pick_q <= landings_since_pick_q + wide_t'(reloc_landed_i);
        landed_since_pick_q   <= reloc_landed_i;
      end

      if (pick_valid_i || (sys_units_i != '0)) event_age_q <= '0;
      else if (event_age_q != '1) event_age_q <= event_age_q + 1'b1;

      if (!starve_window || wr_credit || pick_recent || charge_recent) early_landings_q <= '0;
      else if (reloc_landed_i && !meter_window) early_landings_q <= early_landings_q + 1'b1;

      // Landings in the meter's window, split by whether the margin released a credit in the cycle it took them
      if (!meter_window) begin
        meter_landings_q     <= '0;
        landed_counted_q     <= 1'b0;
        landings_waiting_q   <= '0;
        landings_releasing_q <= '0;
        releases_q           <= '0;
      end else begin
        if (reloc_landed_i) meter_landings_q <= meter_landings_q + 1'b1;
        landed_counted_q <= reloc_landed_i;
        releases_q       <= releases_q + wide_t'(u_wm.u_meter.release_credit);
        if (u_wm.u_meter.landed_q && landed_counted_q) begin
          if (u_wm.u_meter.release_credit) landings_releasing_q <= landings_releasing_q + 1'b1;
          else landings_waiting_q <= landings_waiting_q + 1'b1;
        end
      end
    end
  end

  lemma_t count_value;
  lemma_t previous_count_value;
  lemma_t margin_value;
  lemma_t gain_value;
  lemma_t gain_minus_count_value;
  lemma_t balance_value;
  lemma_t waiting_value;
  lemma_t releasing_value;
  lemma_t releases_value;
  lemma_t since_pick_value;

  assign count_value = lemma_t'(signed'({1'b0, u_wm.u_meter.count_q}));
  assign previous_count_value = lemma_t'(signed'({1'b0, previous_count_q}));
  assign margin_value = lemma_t'(u_wm.u_meter.margin_q);
  assign gain_value = lemma_t'(u_wm.u_meter.gain_q);
  assign gain_minus_count_value = lemma_t'(u_wm.u_meter.gain_minus_count_q);
  assign balance_value = lemma_t'(u_wm.u_meter.balance_q);
  assign waiting_value = lemma_t'(landings_waiting_q);
  assign releasing_value = lemma_t'(landings_releasing_q);
  assign releases_value = lemma_t'(releases_q);
  assign since_pick_value = lemma_t'(landings_since_pick_q);

  always_comb begin
    if (reloc_landed_i && ready_i && !pick_valid_i) begin
      assume (landings_since_pick_q < wide_t'(victim_count_q) + wide_t'(LandingLimit));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      // Ranges
      LemmaMarginRange : assert ($signed(u_wm.u_meter.margin_q) >= -4096 && $signed(u_wm.u_meter.margin_q) < 4096);
      LemmaCounterRange : assert (meter_landings_q < wide_t'(1024) && landings_waiting_q < wide_t'(1024) &&
                                  landings_releasing_q < wide_t'(1024) && releases_q < wide_t'(1024) &&
                                  landings_since_pick_q < wide_t'(1024) && round_q <= wide_t'(17));
      LemmaVictimCount : assert (victim_count_q <= sb_count_t'(16));
      LemmaBalance : assert (balance_value >= -16 && balance_value <= 32);

      // Geometry and reset
      LemmaDies : assert (since_reset_q < 3'd1 || u_wm.dies_q == 8'd1);
      LemmaDiePages : assert (since_reset_q < 3'd2 || u_wm.die_pages_q == 18'd2);
      LemmaFooter : assert (since_reset_q < 3'd3 || u_wm.footer_pages_q == 18'd1);
      LemmaUnits : assert (since_reset_q < 3'd4 || u_wm.sb_units_q == sb_count_t'(16));
      LemmaIdleBeforeReady : assert (since_reset_q == 3'd7 || (u_wm.u_meter.count_q == '0 &&
                                     u_wm.u_meter.margin_q == '0 && u_wm.u_meter.balance_q == '0 && !victim_seen_q));

      // Victim and margin
      LemmaCount : assert (u_wm.u_meter.count_q == (victim_seen_q ? victim_count_q : '0));
      LemmaVictim : assert (u_wm.u_meter.victim_q == (u_wm.u_meter.count_q != '0));
      LemmaGain : assert (since_reset_q < 3'd6 ||
                          (gain_value == ((previous_count_value < 16) ? 16 - previous_count_value : 0) &&
                           gain_minus_count_value == gain_value - previous_count_value));
      LemmaMarginAtPick : assert (!(pick_history_q[0] || previous_count_q != u_wm.u_meter.count_q) ||
                                  margin_value == -count_value);
      LemmaMarginLow : assert (margin_value >= -count_value);
      LemmaMarginHigh : assert (margin_value <= (since_pick_value - lemma_t'(landed_since_pick_q) + 1) * 16);
      LemmaMarginFull : assert (count_value < 8 || margin_value <= 16 - count_value);

      // Events in flight
      LemmaPickStages : assert ((!u_wm.u_meter.pick_q || pick_history_q[0]) &&
                                (!u_wm.u_meter.pick_d2_q || pick_history_q[1]) &&
                                (!u_wm.u_meter.pick_d3_q || pick_history_q[2]) &&
                                (!u_wm.u_meter.bonus_valid_q || pick_history_q[3]));
      LemmaCharge : assert ((u_wm.u_meter.charge_q != '0) == charge_seen_q);
      LemmaEventAge : assert ((event_age_q < 3'd1 || (!pick_history_q[0] && !charge_seen_q)) &&
                              (event_age_q < 3'd2 || pick_history_q[1:0] == '0) &&
                              (event_age_q < 3'd3 || pick_history_q[2:0] == '0) &&
                              (event_age_q < 3'd4 || pick_history_q == '0));

      // Counts
      LemmaPortCount : assert (rounds_q * wide_t'(18) + round_q == meter_landings_q + early_landings_q);
      LemmaEarlyLandings : assert (early_landings_q <= wide_t'(Slack) && early_landings_q <= wide_t'(event_age_q));
      LemmaMeterCount : assert (meter_landings_q == landings_waiting_q + landings_releasing_q +
                                wide_t'(landed_counted_q));
      LemmaMeterBound : assert (meter_landings_q <= wide_t'(18) * wide_t'(victim_count_q) + wide_t'(2));
      LemmaLandedCounted : assert (!landed_counted_q || u_wm.u_meter.landed_q);

      // Releases and value in the meter's window
      LemmaReleases : assert (balance_value - releases_value >= -16);
      LemmaReleasingLandings : assert (releasing_value <= releases_value);
      LemmaWindowBalance : assert ((landings_waiting_q == '0 && landings_releasing_q == '0 && releases_q == '0) ||
                                   balance_value <= 1);
      LemmaValue : assert ((16 - count_value) * (waiting_value + releasing_value) <=
                           margin_value + count_value + count_value * releases_value);
      LemmaWaiting : assert ((16 - count_value) * waiting_value <= count_value * releases_value + 15);
    end
  end
`endif

  // Properties
  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      // Progress: the meter pays within (S + 2) x c + 2 + Slack landings of a victim that frees space
      MeterPaysWithinLandings : assert (rounds_q < wide_t'(victim_count_q) ||
                                        (rounds_q == wide_t'(victim_count_q) && round_q <= wide_t'(2 + Slack)));

      // Progress: metering ends once GC has had no victim for 1,024 cycles
      MeteringEndsWhenGcIdle : assert (!(ready_i && gc_idle_q == IdleWidth'(GcIdleLimit)) || wr_allow);

      // GC with neither a victim for 1,024 cycles nor an ordinary victim left reads as stopped
      GcStopsWhenDry : assert (!(ready_i && gc_idle_q == IdleWidth'(GcIdleLimit) && !ordinary_avail_i) ||
                               (!gc_run && !gc_urgent));

      // Only a ready block meters, pays or runs GC
      NothingBeforeReady : assert (ready_i || (!wr_credit && !gc_run && !gc_urgent && !urgent_mode));

      // Reach: writes metered for a victim that frees space, and landings in that window without a credit
      CoverMetered : cover (starve_window && reloc_landed_i);
      CoverLandings : cover (round_q == wide_t'(3));
`ifdef PORT_EVENTS
      // Reach: the meter's own bound, and one landing past it, counted from the ports
      CoverAtBound : cover (rounds_q == wide_t'(victim_count_q) && round_q == wide_t'(2));
      CoverPastBound : cover (rounds_q == wide_t'(victim_count_q) && round_q == wide_t'(3));
`endif

`ifdef IDLE_LEMMA
      // Lemma for induction, proved like the properties
      LemmaIdle : assert (u_wm.idle_q == gc_idle_q);
`endif
    end
  end

endmodule
