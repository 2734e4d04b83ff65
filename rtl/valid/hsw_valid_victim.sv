// Victim choice of the bitmap cache, one cycle ahead of its use
//
// We pick round robin over the slots that are not filling, not held by a chunk read and not touched by the op in
// P1, and register the slot, also as a one-hot vector. The P1 slot is masked straight from its one-hot match, so no
// encode and decode sit ahead of the round robin. The victim's tag is not registered here. P0 finds it among its
// own tag matches with the one-hot vector, which keeps the 64-way tag select off the round robin.
module hsw_valid_victim
  import hsw_pkg::*;
  import hsw_valid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    [BmSlots-1:0] filling_i,
    input logic    [BmSlots-1:0] held_i,

    // Op in P1
    input logic               p1_lookup_i,
    input logic               p1_hit_i,
    input logic               p1_alloc_i,
    input logic [BmSlots-1:0] p1_match_i,

    output logic [BmSlotWidth-1:0] victim_o,
    output logic [    BmSlots-1:0] victim_onehot_o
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
  logic [BmSlots-1:0] victim_onehot_q;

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
      victim_q        <= '0;
      victim_ptr_q    <= '0;
      victim_onehot_q <= BmSlots'(1);
    end else begin
      victim_q        <= candidate;
      victim_ptr_q    <= next_ptr;
      victim_onehot_q <= BmSlots'(1) << candidate;
    end
  end

  assign victim_o        = victim_q;
  assign victim_onehot_o = victim_onehot_q;

  `HSW_ASSERT(OneHotMatchesIndex, victim_onehot_q == BmSlots'(1) << victim_q)
  `HSW_ASSERT(VictimNotFilling, p1_alloc_i |-> !filling_i[victim_q])
  `HSW_ASSERT(VictimNotHeld, p1_alloc_i |-> !held_i[victim_q])
  `HSW_ASSERT(SomeSlotEvictable, evictable != '0)

endmodule
