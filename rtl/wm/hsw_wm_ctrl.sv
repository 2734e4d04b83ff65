// Watermark controller and host write throttle
//
// We track effective over-provisioning and a weighted victim valid ratio, and recompute the start, stop and urgent
// watermarks from them (hsw_wm_calc). GC runs from the start on threshold until the stop threshold. Below the start
// on threshold, and in urgent mode, host writes need credits from the meter (hsw_wm_meter) while GC has victims.
// Outside urgent mode a victim that frees almost nothing pauses GC until the host has used a superblock, so GC
// never grinds on full victims toward a threshold it cannot reach. On a drive without host writes since the previous
// pick, such a victim, or one that frees less than the pads and records programmed meanwhile, pauses GC in urgent
// mode too, until the host writes or a trim completes. Neither pause holds while the host or system stream waits for
// a superblock at the pool floor, because only GC can give one back then. GC that has had no victim for a while and
// has no ordinary victim left stops altogether, until a superblock's count drops it below the selector's full bucket.
module hsw_wm_ctrl
  import hsw_pkg::*;
#(
    parameter bit HotColdEn = 1'b1
)
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cfg_t                                 cfg_i,
    input  wm_cfg_t                              wm_cfg_i,
    input  logic                                 ready_i,
    input  logic           [ FreeCountWidth-1:0] free_count_i,
    input  logic           [ValidTotalWidth-1:0] valid_total_i,
    input  logic                                 pick_valid_i,
    input  victim_t                              pick_i,
    input  logic                                 reloc_landed_i,
    input  logic                                 victim_done_i,
    input  logic                                 sb_freed_i,
    input  logic                                 pool_refused_i,
    input  logic                                 gc_busy_i,
    input  logic                                 ordinary_avail_i,
    input  logic                                 host_write_i,
    input  logic                                 host_throttled_i,
    input  logic                                 trim_done_i,
    input  logic           [   StatIncWidth-1:0] sys_units_i,
    input  logic                                 sys_close_i,
    input  logic                                 sys_release_i,
    input  logic                                 ckpt_busy_i,
    output logic                                 ckpt_request_o,
    output logic                                 gc_run_o,
    output logic                                 gc_urgent_o,
    output logic                                 urgent_mode_o,
    output logic                                 wr_allow_o,
    output logic                                 wr_credit_o,
    output wm_status_t                           status_o,
    output logic                                 exc_valid_o,
    output exc_t                                 exc_o
);

  `include "hsw_assert.svh"

  localparam int unsigned DiesWidth = 8;
  localparam int unsigned DiePagesWidth = 18;
  // GC that stays idle this long with writes below the start watermark has nothing to collect
  localparam int unsigned IdleLimit = 1024;
  localparam int unsigned IdleWidth = $clog2(IdleLimit + 1);
  // A victim that frees less than 1/32 of a superblock counts as full
  localparam int unsigned FutileShift = 5;

  // Superblock data capacity
  logic [DiesWidth-1:0] dies_q;
  logic [DiePagesWidth-1:0] die_pages_q;
  logic [DiePagesWidth-1:0] footer_pages_q;
  sb_count_t sb_units_q;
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
      sb_units_q     <= SbCountWidth'({data_pages, 4'b0000});
    end
  end

  // Host or system stream at the pool floor. The write allocator drops a refused request and raises it again a few
  // cycles later, but asks for nothing while another stream's grant is read and installed (about 110 cycles on one
  // die), so we keep the state for StarveLimit cycles after the last refusal.
  localparam int unsigned StarveLimit = 255;
  localparam int unsigned StarveWidth = $clog2(StarveLimit + 1);
  logic [StarveWidth-1:0] starve_q;
  logic starved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
    end else if (!ready_i) begin
      starve_q <= '0;
    end else if (pool_refused_i) begin
      starve_q <= StarveWidth'(StarveLimit);
    end else if (starve_q != '0) begin
      starve_q <= starve_q - 1'b1;
    end
  end

  assign starved = ready_i && (pool_refused_i || (starve_q != '0));

  // Watermarks
  wm_status_t status;
  logic status_valid;

  hsw_wm_calc #(
      .HotColdEn(HotColdEn)
  ) u_calc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .wm_cfg_i      (wm_cfg_i),
      .ready_i       (ready_i),
      .sb_units_i    (sb_units_q),
      .valid_total_i (valid_total_i),
      .pick_valid_i  (pick_valid_i),
      .pick_count_i  (pick_i.count),
      .status_o      (status),
      .status_valid_o(status_valid)
  );

  assign status_o = status;

  // Pads and system units programmed since the pick before the last one, and whether the host stayed quiet since the
  // last pick (no write, never without a credit, since a host without one may be waiting for it, and never refused a
  // superblock, since its accepted writes wait for one). On an idle drive those units are what a relocation costs,
  // because the erase barrier pads the GC write points' die-pages and the journal die-page of the erase record. The
  // pads of a victim come after the next pick when the GC engine takes two victims at once, so we count two pick
  // intervals. Under host writes GC must go on whatever its victims cost, or the pool drains.
  localparam int unsigned CostWidth = SbCountWidth;
  logic [CostWidth-1:0] cost_q;
  logic [CostWidth-1:0] cost_prev_q;
  logic [CostWidth:0] cost_sum;
  logic [CostWidth:0] cost_two;
  logic [CostWidth-1:0] cost;
  logic quiet_q;

  assign cost_sum = {1'b0, cost_q} + (CostWidth + 1)'(sys_units_i);
  assign cost_two = {1'b0, cost_q} + {1'b0, cost_prev_q};
  assign cost = cost_two[CostWidth] ? '1 : cost_two[CostWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_q      <= '0;
      cost_prev_q <= '0;
      quiet_q     <= 1'b1;
    end else if (!ready_i) begin
      cost_q      <= '0;
      cost_prev_q <= '0;
      quiet_q     <= 1'b1;
    end else if (pick_valid_i) begin
      cost_q      <= '0;
      cost_prev_q <= cost_q;
      quiet_q     <= 1'b1;
    end else begin
      cost_q <= cost_sum[CostWidth] ? '1 : cost_sum[CostWidth-1:0];
      if (host_write_i || host_throttled_i || starved) quiet_q <= 1'b0;
    end
  end

  // Hysteresis and the futile-victim stop
  logic gc_run_q;
  logic gc_urgent_q;
  logic below_reserve_q;
  logic below_reserve;
  sb_count_t pick_frees;
  logic futile_pick;

  assign below_reserve = ready_i && (free_count_i < cfg_i.wm_reserve);
  assign pick_frees = (pick_i.count < sb_units_q) ? sb_units_q - pick_i.count : '0;
  assign futile_pick = pick_valid_i && !starved &&
      (((!gc_urgent_q || quiet_q) && (pick_frees <= (sb_units_q >> FutileShift))) || (quiet_q && (pick_frees < cost)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_run_q        <= 1'b0;
      gc_urgent_q     <= 1'b0;
      below_reserve_q <= 1'b0;
    end else begin
      below_reserve_q <= below_reserve;
      if (!ready_i || !status_valid) begin
        gc_run_q      <= 1'b0;
        gc_urgent_q   <= 1'b0;
      end else begin
        if (free_count_i < status.start_on) begin
          gc_run_q <= 1'b1;
        end else if (free_count_i >= status.start_off) begin
          gc_run_q <= 1'b0;
        end
        if (free_count_i < status.urgent_on) begin
          gc_urgent_q <= 1'b1;
        end else if (free_count_i >= status.urgent_off) begin
          gc_urgent_q <= 1'b0;
        end
      end
    end
  end

  // Under host writes a futile pick holds GC outside urgent mode until the free count falls below its value at the
  // pick, so at most one full victim is relocated for each superblock the host fills. A quiet pick holds GC in both
  // modes until the host writes or a trim completes, which may have left a victim worth taking. There the free
  // count must not end the hold, because GC's own write points take superblocks, and an idle drive would relocate
  // futile victims into them for ever. A refusal at the pool floor ends either hold and stops a new one, because the
  // host's accepted writes then wait for a superblock that only relocation can free, and the free count cannot fall.
  logic futile_q;
  logic futile_quiet_q;
  logic [FreeCountWidth-1:0] futile_free_q;
  logic quiet_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      futile_q       <= 1'b0;
      futile_quiet_q <= 1'b0;
      futile_free_q  <= '0;
    end else if (!ready_i) begin
      futile_q <= 1'b0;
    end else if (futile_pick) begin
      futile_q       <= 1'b1;
      futile_quiet_q <= quiet_q;
      futile_free_q  <= free_count_i;
    end else if (starved || (futile_quiet_q ? (host_write_i || trim_done_i) :
                             (gc_urgent_q || (free_count_i < futile_free_q)))) begin
      futile_q <= 1'b0;
    end
  end

  assign quiet_hold = futile_q && futile_quiet_q;

  // Cycles without a pick while the GC engine is idle
  logic [IdleWidth-1:0] idle_q;
  logic gc_idle_long;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!ready_i || gc_busy_i || pick_valid_i) begin
      idle_q <= '0;
    end else if (!gc_idle_long) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  assign gc_idle_long = idle_q == IdleWidth'(IdleLimit);

  // Dry stop. When every closed superblock sits in the selector's full bucket, no ordinary victim can come until a
  // count falls, whatever the watermarks ask, so GC that has been idle for IdleLimit cycles reads as stopped. An
  // ordinary victim ends the stop at once. Forced victims do not wait for gc_run, and their pick restarts the count.
  logic dry;
  logic urgent_mode;

  assign dry           = gc_idle_long && !ordinary_avail_i;
  assign urgent_mode   = ready_i && gc_urgent_q && !quiet_hold;
  assign gc_run_o      = ready_i && !dry && ((gc_run_q && !futile_q) || (gc_urgent_q && !quiet_hold));
  assign gc_urgent_o   = urgent_mode && !dry;

  // The selector spaces forced victims by urgent mode as it stands without the dry stop, so that a dry drive in
  // urgent mode still needs an ordinary victim between two forced ones
  assign urgent_mode_o = urgent_mode;

  // Writes are metered while GC runs and has work, so the pool neither drains nor climbs to the stop threshold
  // in steady state. Credits come only from victims, so we stop metering after IdleLimit cycles without one in
  // urgent mode too. Otherwise a pool with no closed victim waits for the host to close a superblock while the
  // host waits for credits. The superblock manager's host floor still keeps the reserve and GC's headroom.
  logic meter;

  assign meter = ready_i && !gc_idle_long && ((gc_urgent_q && !quiet_hold) || (gc_run_q && !futile_q));
  assign wr_allow_o = ready_i && !meter;

  // Victims whose relocations have all finished and that wait for the erase barrier and the erase. They are as good
  // as free, so the proportional term counts them with the free superblocks. A victim still relocating is not
  // counted, because counting it held the free pool at the urgent watermark and the GC write points' pre-opens then
  // took it down to the reserve.
  localparam int unsigned InGcWidth = 3;
  logic [InGcWidth-1:0] in_gc_q;
  logic [FreeCountWidth-1:0] free_and_gc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_gc_q <= '0;
    end else if (!ready_i) begin
      in_gc_q <= '0;
    end else if (victim_done_i && !sb_freed_i) begin
      if (in_gc_q != '1) in_gc_q <= in_gc_q + 1'b1;
    end else if (sb_freed_i && !victim_done_i) begin
      if (in_gc_q != '0) in_gc_q <= in_gc_q - 1'b1;
    end
  end

  assign free_and_gc = (free_count_i > '1 - FreeCountWidth'(in_gc_q)) ? '1 : free_count_i + FreeCountWidth'(in_gc_q);

  hsw_wm_meter u_meter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_i       (ready_i),
      .meter_i       (meter),
      .sb_units_i    (sb_units_q),
      .kp_shift_i    (wm_cfg_i.kp_shift),
      .free_count_i  (free_and_gc),
      .setpoint_i    (status.start_on - 1'b1),
      .pick_valid_i  (pick_valid_i),
      .pick_count_i  (pick_i.count),
      .reloc_landed_i(reloc_landed_i),
      .charge_i      (sys_units_i),
      .credit_o      (wr_credit_o)
  );

  // Closed system-stream superblocks are released only by a checkpoint. Without one (CKPT_INTERVAL 0, or a journal
  // that fills faster than the interval) they would take the pool's spare space one by one, so we request a
  // checkpoint once more than CKPT_SB + 1 of them wait. The limit leaves room for the checkpoint's own superblocks,
  // which close after its C and stay until the next one.
  logic [FreeCountWidth-1:0] sys_closed_q;
  logic [FreeCountWidth-1:0] sys_limit;
  logic ckpt_wait_q;
  logic ckpt_seen_busy_q;
  logic ckpt_want;

  assign sys_limit = FreeCountWidth'(wm_cfg_i.ckpt_sb) + 1'b1;
  assign ckpt_want = ready_i && (sys_closed_q > sys_limit) && !ckpt_wait_q && !ckpt_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_closed_q     <= '0;
      ckpt_wait_q      <= 1'b0;
      ckpt_seen_busy_q <= 1'b0;
    end else if (!ready_i) begin
      sys_closed_q     <= '0;
      ckpt_wait_q      <= 1'b0;
      ckpt_seen_busy_q <= 1'b0;
    end else begin
      if (sys_close_i && !sys_release_i) begin
        if (sys_closed_q != '1) sys_closed_q <= sys_closed_q + 1'b1;
      end else if (sys_release_i && !sys_close_i) begin
        if (sys_closed_q != '0) sys_closed_q <= sys_closed_q - 1'b1;
      end
      if (ckpt_want) begin
        ckpt_wait_q      <= 1'b1;
        ckpt_seen_busy_q <= 1'b0;
      end else if (ckpt_wait_q && ckpt_busy_i) begin
        ckpt_seen_busy_q <= 1'b1;
      end else if (ckpt_wait_q && ckpt_seen_busy_q) begin
        ckpt_wait_q <= 1'b0;
      end
    end
  end

  assign ckpt_request_o = ckpt_want;

  // Reserve entry
  assign exc_valid_o = below_reserve && !below_reserve_q;
  assign exc_o.code  = ExcReserveUsed;
  assign exc_o.info  = 28'(free_count_i);

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, pick_i.sb, pick_i.stream, pick_i.seq};

  // Checks
  `HSW_ASSERT(CreditOnlyMetered, wr_credit_o |-> !wr_allow_o)
  `HSW_ASSERT(NoCreditBeforeReady, !ready_i |-> !wr_credit_o && !gc_run_o && !gc_urgent_o)
  `HSW_ASSERT(UrgentRunsGc, gc_urgent_o |-> gc_run_o)
  `HSW_ASSERT(UrgentMeters, gc_urgent_o && !gc_idle_long |-> !wr_allow_o)
  `HSW_ASSERT(NoHoldAtPoolFloor, pool_refused_i |=> !futile_q)
  `HSW_ASSERT(NoGcWhenDry, gc_idle_long && !ordinary_avail_i |-> !gc_run_o && !gc_urgent_o)
  `HSW_ASSERT(VictimEndsDry, ordinary_avail_i |-> gc_urgent_o == urgent_mode_o)
  `HSW_ASSERT_KNOWN(CreditKnown, wr_credit_o)
  `HSW_ASSERT_KNOWN(ExcValidKnown, exc_valid_o)
  `HSW_ASSERT_KNOWN(CkptRequestKnown, ckpt_request_o)
  `HSW_ASSERT(CkptRequestOnce, ckpt_request_o |=> !ckpt_request_o)

endmodule
