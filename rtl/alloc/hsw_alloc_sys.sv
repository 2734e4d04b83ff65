// System-unit port of the system write stream
//
// A request binds its unit to the next published system slot in the cycle it is taken: the slot is popped, the unit
// counts as bound in its staging entry, and its DRAM address, spare and tag go into the payload RAM. A unit with flush
// set asks the pad engine to close the die-page in the next cycle. The stream asks for its first superblock only once
// a unit has arrived, so a design that never uses the system stream keeps its superblocks in the pool.
module hsw_alloc_sys
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          req_valid_i,
    output logic          req_ready_o,
    input  sys_unit_req_t req_i,

    // System slots
    input  logic [SlotCountWidth-1:0] slot_count_i,
    input  ppa_t                      slot_ppa_i,
    input  logic                      slot_hold_i,
    output logic                      slot_pop_o,

    // Payload write port, shared with data commits
    input  logic                        commit_write_i,
    input  logic [    ChannelWidth-1:0] commit_channel_i,
    output logic                        bind_valid_o,
    output ppa_t                        bind_ppa_o,
    output stage_unit_t                 bind_unit_o,

    output logic pad_req_o,
    output logic active_o
);

  `include "hsw_assert.svh"

  logic [ChannelWidth-1:0] slot_channel;
  logic        collide;
  logic        flush_q;
  logic        active_q;

  assign slot_channel = slot_ppa_i[PlaneWidth+UnitWidth+:ChannelWidth];

  // A data commit to the same channel owns the payload write port this cycle
  assign collide = commit_write_i && (commit_channel_i == slot_channel);
  assign req_ready_o = (slot_count_i != '0) && !slot_hold_i && !collide;
  assign bind_valid_o = req_valid_i && req_ready_o;
  assign slot_pop_o = bind_valid_o;
  assign bind_ppa_o = slot_ppa_i;

  always_comb begin
    bind_unit_o        = '0;
    bind_unit_o.client = req_i.client;
    bind_unit_o.tag    = req_i.tag;
    bind_unit_o.src    = req_i.src;
    bind_unit_o.stype  = req_i.spare.stype;
    bind_unit_o.flags  = req_i.spare.flags;
    bind_unit_o.lba    = req_i.spare.lba;
    bind_unit_o.seq    = req_i.spare.seq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q  <= 1'b0;
      active_q <= 1'b0;
    end else begin
      flush_q <= bind_valid_o && req_i.flush;
      if (req_valid_i) active_q <= 1'b1;
    end
  end

  assign pad_req_o = flush_q;
  assign active_o  = active_q;

  logic unused_spare;
  assign unused_spare = ^{req_i.spare.stream, req_i.spare.aux};

  // Checks
  `HSW_ASSERT(SysSpareType, req_valid_i |-> (req_i.spare.stype != SpareData) && (req_i.spare.stype != SparePad) &&
                                             (req_i.spare.stype != SpareTorn))
  `HSW_ASSERT_KNOWN(SysReqValidKnown, req_valid_i)

endmodule
