// Victim choice of the bitmap cache, one cycle ahead of its use
//
// We pick round robin over the slots that are not filling, not held by a chunk read and not touched by the op in
// P1, and register the slot with its tag. The P1 slot is masked straight from its one-hot match, so no encode and
// decode sit ahead of the round robin.
module hsw_valid_victim
  import hsw_pkg::*;
  import hsw_valid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic invalidate_i,

    input bm_key_t [BmSlots-1:0] tag_i,
    input logic    [BmSlots-1:0] tag_valid_i,
    input logic    [BmSlots-1:0] filling_i,
    input logic    [BmSlots-1:0] held_i,

    // Op in P1
    input logic               p1_lookup_i,
    input logic               p1_hit_i,
    input logic               p1_alloc_i,
    input logic [BmSlots-1:0] p1_match_i,

    output logic    [BmSlotWidth-1:0] victim_o,
    output bm_key_t                   victim_tag_o,
    output logic                      victim_tag_valid_o
);

  `include "hsw_assert.svh"

  typedef logic [BmSlotWidth-1:0] slot_t;

  function automatic slot_t first_slot(logic [BmSlots-1:0] vec);
    slot_t idx;
    idx = '0;
    for (int i = BmSlots - 1; i >= 0; i--) begin
      if (vec[i]) idx = slot_t'(i);
    end
    return idx;
  endfunction

  slot_t              victim_q;
  slot_t              victim_ptr_q;
  bm_key_t            victim_tag_q;
  logic               victim_tag_valid_q;

  logic [BmSlots-1:0] evictable;
  logic [BmSlots-1:0] above_ptr;
  logic [BmSlots-1:0] evictable_above;
  slot_t              next_ptr;
  slot_t              candidate;

  assign next_ptr = p1_alloc_i ? victim_q + 1'b1 : victim_ptr_q;

  always_comb begin
    evictable = ~filling_i & ~held_i;
    if (p1_lookup_i) begin
      evictable &= ~p1_match_i;
      if (!p1_hit_i) evictable[victim_q] = 1'b0;
    end
    for (int i = 0; i < BmSlots; i++) above_ptr[i] = (slot_t'(i) >= next_ptr);
    evictable_above = evictable & above_ptr;
    candidate = (evictable_above != '0) ? first_slot(evictable_above) : first_slot(evictable);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q           <= '0;
      victim_ptr_q       <= '0;
      victim_tag_q       <= '0;
      victim_tag_valid_q <= 1'b0;
    end else begin
      victim_q           <= candidate;
      victim_ptr_q       <= next_ptr;
      victim_tag_q       <= tag_i[candidate];
      victim_tag_valid_q <= tag_valid_i[candidate] && !invalidate_i;
    end
  end

  assign victim_o           = victim_q;
  assign victim_tag_o       = victim_tag_q;
  assign victim_tag_valid_o = victim_tag_valid_q;

  `HSW_ASSERT(VictimNotFilling, p1_alloc_i |-> !filling_i[victim_q])
  `HSW_ASSERT(VictimNotHeld, p1_alloc_i |-> !held_i[victim_q])
  `HSW_ASSERT(SomeSlotEvictable, evictable != '0)

endmodule
