// Credit meter progress at the ports of hsw_wm_ctrl, as in the meter's proof
module hsw_meter_sva
  import hsw_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input cfg_t      cfg_i,
    input logic      ready_i,
    input logic      pick_valid_i,
    input sb_count_t pick_count_i,
    input logic      reloc_landed_i,
    input logic      gc_busy_i,
    input logic      ordinary_avail_i,
    input logic [StatIncWidth-1:0] sys_units_i,
    input logic      gc_run_o,
    input logic      gc_urgent_o,
    input logic      wr_allow_o,
    input logic      wr_credit_o
);

  `include "hsw_assert.svh"

  localparam int unsigned GcIdleLimit = 1024;
  localparam int unsigned IdleWidth = 11;
  localparam int unsigned WideWidth = 48;
  // Landings that can come between a port event and its effect on the meter's credits
  localparam int unsigned PortSlack = 4;

  typedef logic [WideWidth-1:0] wide_t;

  // Superblock data units from the geometry
  wide_t dies;
  wide_t die_pages;
  wide_t sb_units;

  assign dies = wide_t'(cfg_i.channels) * wide_t'(cfg_i.dies_per_channel);
  assign die_pages = dies * wide_t'(cfg_i.pages_per_block);
  assign sb_units = (die_pages - ((die_pages + wide_t'(255)) >> 8)) << 4;

  // Landings since the meter last paid
  sb_count_t victim_count_q;
  logic victim_seen_q;
  logic starve_window;
  wide_t landings_q;
  wide_t landing_bound;

  assign starve_window = ready_i && !wr_allow_o && victim_seen_q && (victim_count_q != '0) &&
      (wide_t'(victim_count_q) < sb_units);
  assign landing_bound = (sb_units + wide_t'(2)) * wide_t'(victim_count_q) + wide_t'(2) + wide_t'(PortSlack);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_count_q <= '0;
      victim_seen_q  <= 1'b0;
      landings_q     <= '0;
    end else begin
      if (!ready_i) begin
        victim_seen_q <= 1'b0;
      end else if (pick_valid_i) begin
        victim_count_q <= pick_count_i;
        victim_seen_q  <= 1'b1;
      end
      if (!starve_window || wr_credit_o || pick_valid_i || (sys_units_i != '0)) begin
        landings_q <= '0;
      end else if (reloc_landed_i) begin
        landings_q <= landings_q + 1'b1;
      end
    end
  end

  // Landings since the last pick
  wide_t since_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_pick_q <= '0;
    end else if (!ready_i || pick_valid_i) begin
      since_pick_q <= '0;
    end else if (reloc_landed_i) begin
      since_pick_q <= since_pick_q + 1'b1;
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

  // Proof assumptions
  `HSW_ASSERT(EnvPickWithinSuperblock, pick_valid_i |-> wide_t'(pick_count_i) <= sb_units)
  `HSW_ASSERT(EnvLandingsAfterPick, reloc_landed_i && ready_i && !pick_valid_i |->
              since_pick_q < wide_t'(victim_count_q) + (sb_units << 1) + wide_t'(RelocSlots))

  // Properties
  `HSW_ASSERT(MeterPaysWithinLandings, landings_q <= landing_bound)
  `HSW_ASSERT(MeteringEndsWhenGcIdle, ready_i && gc_idle_q == IdleWidth'(GcIdleLimit) |-> wr_allow_o)
  `HSW_ASSERT(GcStopsWhenDry, ready_i && gc_idle_q == IdleWidth'(GcIdleLimit) && !ordinary_avail_i |->
              !gc_run_o && !gc_urgent_o)
  `HSW_ASSERT(NothingBeforeReady, !ready_i |-> !wr_credit_o && !gc_run_o && !gc_urgent_o)

endmodule
