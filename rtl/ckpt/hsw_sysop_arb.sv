// System-op arbiter between rebuild and the checkpoint engine
//
// The two never run at once, so a fixed priority to rebuild is enough. Rebuild owns tags 0 to 31 and the checkpoint
// tags 32 to 63, and the top tag bit steers every completion beat back to its owner. Rebuild may hold beats back,
// while the checkpoint takes every beat, so beat ready follows rebuild except while a checkpoint op is in flight.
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
    input  logic        rebuild_beat_ready_i,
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
    output logic        sysop_beat_ready_o,
    input  sysop_beat_t sysop_beat_i
);

  `include "hsw_assert.svh"

  logic pick_ckpt;
  logic beat_ckpt;

  assign pick_ckpt       = !rebuild_valid_i;
  assign sysop_valid_o   = rebuild_valid_i || ckpt_valid_i;
  assign sysop_o         = pick_ckpt ? ckpt_req_i : rebuild_req_i;
  assign rebuild_ready_o = sysop_ready_i;
  assign ckpt_ready_o    = sysop_ready_i && pick_ckpt;

  assign beat_ckpt            = sysop_beat_i.tag[SysOpTagWidth-1];
  assign rebuild_beat_valid_o = sysop_beat_valid_i && !beat_ckpt;
  assign ckpt_beat_valid_o    = sysop_beat_valid_i && beat_ckpt;
  assign rebuild_beat_o       = sysop_beat_i;
  assign ckpt_beat_o          = sysop_beat_i;

  // Checkpoint op in flight
  logic ckpt_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_flight_q <= 1'b0;
    end else if (ckpt_valid_i && ckpt_ready_o) begin
      ckpt_flight_q <= 1'b1;
    end else if (ckpt_beat_valid_o && sysop_beat_i.last) begin
      ckpt_flight_q <= 1'b0;
    end
  end

  assign sysop_beat_ready_o = rebuild_beat_ready_i || ckpt_flight_q;

  // Checks
  `HSW_ASSERT(NeverBoth, !(rebuild_valid_i && ckpt_valid_i))
  `HSW_ASSERT(RebuildTagsLow, rebuild_valid_i |-> !rebuild_req_i.tag[SysOpTagWidth-1])
  `HSW_ASSERT(CkptTagsHigh, ckpt_valid_i |-> ckpt_req_i.tag[SysOpTagWidth-1])
  `HSW_ASSERT_KNOWN(BeatValidKnown, sysop_beat_valid_i)

endmodule
