// Line state of the map cache: valid, dirty, lock and age of every way, with the victim choice for an install
//
// The lookup stage reads one set's row and updates it in the same cycle, and the write stage marks lines dirty or
// clean. An install takes an empty way first, starting from a set hash so that sparse sets spread over the banks,
// and otherwise the oldest way. A way that is locked (waiters still replaying) or busy in a later stage is never
// chosen.
module hsw_map_lines
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row of the lookup stage
    input  map_set_t                            set_i,
    output logic     [MapCacheWays-1:0]         valid_o,
    output logic     [MapCacheWays-1:0]         dirty_o,
    output logic     [MapCacheWays-1:0]         lock_o,
    input  logic     [MapCacheWays-1:0]         busy_i,
    output logic                                victim_found_o,
    output map_way_t                            victim_way_o,

    // Updates from the lookup stage
    input logic     touch_i,
    input map_way_t touch_way_i,
    input logic     install_i,
    input logic     unlock_i,
    input map_way_t unlock_way_i,

    // Updates from the write stage
    input logic     mark_dirty_i,
    input logic     mark_clean_i,
    input map_set_t mark_set_i,
    input map_way_t mark_way_i,

    // Row under the clean sweep
    input  map_set_t                    clean_set_i,
    output logic     [MapCacheWays-1:0] clean_row_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Ways = MapCacheWays;
  localparam int unsigned Sets = MapCacheSets;

  typedef logic [Ways-1:0][MapAgeWidth-1:0] age_row_t;

  logic     [Ways-1:0] valid_q[Sets];
  logic     [Ways-1:0] dirty_q[Sets];
  logic     [Ways-1:0] lock_q [Sets];
  age_row_t            age_q  [Sets];

  age_row_t ages;
  assign valid_o     = valid_q[set_i];
  assign dirty_o     = dirty_q[set_i];
  assign lock_o      = lock_q[set_i];
  assign ages        = age_q[set_i];
  assign clean_row_o = valid_q[clean_set_i] & dirty_q[clean_set_i];

  // Victim
  logic     [      Ways-1:0] candidates;
  logic     [      Ways-1:0] free_candidates;
  logic     [MapWayWidth-1:0] rotate;

  assign candidates = ~lock_o & ~busy_i;
  assign free_candidates = candidates & ~valid_o;
  assign rotate = set_i[1:0] ^ set_i[3:2] ^ set_i[5:4] ^ set_i[7:6];

  always_comb begin
    map_way_t rotated;
    victim_found_o = |candidates;
    victim_way_o   = '0;
    rotated        = '0;
    if (|free_candidates) begin
      for (int k = Ways - 1; k >= 0; k--) begin
        rotated = rotate + map_way_t'(k);
        if (free_candidates[rotated]) victim_way_o = rotated;
      end
    end else begin
      for (int a = 0; a < Ways; a++) begin
        for (int w = 0; w < Ways; w++) begin
          if (candidates[w] && ages[w] == MapAgeWidth'(a)) victim_way_o = map_way_t'(w);
        end
      end
    end
  end

  // Ages: the touched way becomes the youngest
  age_row_t ages_next;
  always_comb begin
    ages_next = ages;
    for (int w = 0; w < Ways; w++) begin
      if (ages[w] < ages[touch_way_i]) ages_next[w] = ages[w] + 1'b1;
    end
    ages_next[touch_way_i] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s] <= '0;
        dirty_q[s] <= '0;
        lock_q[s]  <= '0;
        for (int w = 0; w < Ways; w++) begin
          age_q[s][w] <= MapAgeWidth'(w);
        end
      end
    end else begin
      if (touch_i) age_q[set_i] <= ages_next;
      if (install_i) begin
        valid_q[set_i][victim_way_o] <= 1'b1;
        dirty_q[set_i][victim_way_o] <= 1'b0;
        lock_q[set_i][victim_way_o]  <= 1'b1;
      end
      if (unlock_i) lock_q[set_i][unlock_way_i] <= 1'b0;
      if (mark_dirty_i) dirty_q[mark_set_i][mark_way_i] <= 1'b1;
      if (mark_clean_i) dirty_q[mark_set_i][mark_way_i] <= 1'b0;
    end
  end

  `HSW_ASSERT(InstallHasVictim, install_i |-> victim_found_o)
  `HSW_ASSERT(UnlockLocked, unlock_i |-> lock_o[unlock_way_i])
  `HSW_ASSERT(DirtyOrClean, !(mark_dirty_i && mark_clean_i))

endmodule
