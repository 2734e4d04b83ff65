// System-op arbiter between rebuild and the checkpoint engine
//
// The two never run at once, so a fixed priority to rebuild is enough. Each accepted request records its source
// under its tag, and the completion beats of that tag go back to the same source. Both sources must keep their tags
// of ops in flight distinct from each other's.
module hsw_sysop_arb
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Rebuild
    input  logic        rebuild_valid_i,
    output logic        rebuild_ready_o,
    input  sysop_req_t  rebuild_req_i,
    output logic        rebuild_beat_valid_o,
    output sysop_beat_t rebuild_beat_o,

    // Checkpoint
    input  logic        ckpt_valid_i,
    output logic        ckpt_ready_o,
    input  sysop_req_t  ckpt_req_i,
    output logic        ckpt_beat_valid_o,
    output sysop_beat_t ckpt_beat_o,

    // Scheduler
    output logic        sysop_valid_o,
    input  logic        sysop_ready_i,
    output sysop_req_t  sysop_o,
    input  logic        sysop_beat_valid_i,
    input  sysop_beat_t sysop_beat_i
);

  `include "hsw_assert.svh"

  localparam int unsigned Tags = 1 << SysOpTagWidth;

  logic pick_ckpt;
  logic [Tags-1:0] from_ckpt_q;
  logic beat_ckpt;

  assign pick_ckpt       = !rebuild_valid_i;
  assign sysop_valid_o   = rebuild_valid_i || ckpt_valid_i;
  assign sysop_o         = pick_ckpt ? ckpt_req_i : rebuild_req_i;
  assign rebuild_ready_o = sysop_ready_i;
  assign ckpt_ready_o    = sysop_ready_i && pick_ckpt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_ckpt_q <= '0;
    end else if (sysop_valid_o && sysop_ready_i) begin
      from_ckpt_q[sysop_o.tag] <= pick_ckpt;
    end
  end

  assign beat_ckpt            = from_ckpt_q[sysop_beat_i.tag];
  assign rebuild_beat_valid_o = sysop_beat_valid_i && !beat_ckpt;
  assign ckpt_beat_valid_o    = sysop_beat_valid_i && beat_ckpt;
  assign rebuild_beat_o       = sysop_beat_i;
  assign ckpt_beat_o          = sysop_beat_i;

  // Checks
  `HSW_ASSERT(NeverBoth, !(rebuild_valid_i && ckpt_valid_i))
  `HSW_ASSERT_KNOWN(BeatValidKnown, sysop_beat_valid_i)

endmodule
