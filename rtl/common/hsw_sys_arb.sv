// Round-robin merge of the journal's and the checkpoint engine's units onto the system stream's one port
module hsw_sys_arb
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          journal_valid_i,
    output logic          journal_ready_o,
    input  sys_unit_req_t journal_req_i,

    input  logic          ckpt_valid_i,
    output logic          ckpt_ready_o,
    input  sys_unit_req_t ckpt_req_i,
    input  logic          ckpt_hold_i,

    output logic          sys_valid_o,
    input  logic          sys_ready_i,
    output sys_unit_req_t sys_req_o
);

  `include "hsw_assert.svh"

  // Priority flips after every unit taken from the favoured side. A pick offered but not taken is held, so the
  // output never changes under valid, except that a hold withdraws a checkpoint unit still on offer. The allocator
  // allows a waiting request to be replaced.
  logic prefer_ckpt_q;
  logic held_q;
  logic held_ckpt_q;
  logic pick_ckpt;
  logic ckpt_offer;

  assign ckpt_offer = ckpt_valid_i && !ckpt_hold_i;
  assign pick_ckpt = held_q && !ckpt_hold_i ? held_ckpt_q : ckpt_offer && (prefer_ckpt_q || !journal_valid_i);

  assign sys_valid_o     = journal_valid_i || ckpt_offer;
  assign sys_req_o       = pick_ckpt ? ckpt_req_i : journal_req_i;
  assign ckpt_ready_o    = sys_ready_i && pick_ckpt;
  assign journal_ready_o = sys_ready_i && !pick_ckpt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_ckpt_q <= 1'b0;
      held_q        <= 1'b0;
      held_ckpt_q   <= 1'b0;
    end else begin
      held_q      <= sys_valid_o && !sys_ready_i;
      held_ckpt_q <= pick_ckpt;
      if (sys_valid_o && sys_ready_i) prefer_ckpt_q <= !pick_ckpt;
    end
  end

  // Checks
  `HSW_ASSERT(ClientTagged, !sys_valid_o || (sys_req_o.client == (pick_ckpt ? SysClientCkpt : SysClientJournal)))
  `HSW_ASSERT(JournalHeld, journal_valid_i && !journal_ready_o |=> journal_valid_i && $stable(journal_req_i))
  `HSW_ASSERT(CkptHeld, ckpt_valid_i && !ckpt_ready_o |=> ckpt_valid_i && $stable(ckpt_req_i))
  `HSW_ASSERT(OutputHeld,
              sys_valid_o && !sys_ready_i && !ckpt_hold_i |=> ckpt_hold_i || (sys_valid_o && $stable(sys_req_o)))
  `HSW_ASSERT(CkptHeldBack, ckpt_hold_i |-> !ckpt_ready_o)

endmodule
