// Victim bitmap scan for the GC engine
//
// One victim is scanned at a time, chunk by chunk in page order, skipping the 16-die groups that hold no die in use.
// Several chunk requests stay in flight, bounded by the response buffer. Each returned chunk is split into its
// die-pages with any valid unit, one per cycle, and a marker item closes every victim.
module hsw_gc_scan
  import hsw_pkg::*;
#(
    parameter int unsigned SlotWidth = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_t                          cfg_i,
    // Scan start
    input  logic                          start_valid_i,
    output logic                          start_ready_o,
    input  logic   [       SlotWidth-1:0] start_slot_i,
    input  sb_id_t                        start_sb_i,
    // Bitmap port
    output logic                          bm_req_valid_o,
    input  logic                          bm_req_ready_i,
    output sb_id_t                        bm_req_sb_o,
    output logic   [BitmapChunkWidth-1:0] bm_req_chunk_o,
    input  logic                          bm_rsp_valid_i,
    input  logic   [    AxiDataWidth-1:0] bm_rsp_data_i,
    // Die-pages with valid units
    output logic                          group_valid_o,
    input  logic                          group_ready_i,
    output logic                          group_marker_o,
    output logic   [       SlotWidth-1:0] group_slot_o,
    output logic   [       PageWidth-1:0] group_page_o,
    output die_t                          group_die_o,
    output logic   [    DiePageUnits-1:0] group_mask_o
);

  `include "hsw_assert.svh"

  localparam int unsigned ChunkDepth = 8;
  localparam int unsigned GroupsPerChunk = AxiDataWidth / DiePageUnits;
  localparam int unsigned GroupIdxWidth = $clog2(GroupsPerChunk);
  localparam int unsigned DieGroupWidth = DieWidth - GroupIdxWidth;

  typedef struct packed {
    logic [SlotWidth-1:0]     slot;
    logic                     last;
    logic [PageWidth-1:0]     page;
    logic [DieGroupWidth-1:0] die_group;
  } chunk_tag_t;

  typedef struct packed {
    chunk_tag_t              tag;
    logic [AxiDataWidth-1:0] data;
  } chunk_t;

  // Request walk
  logic active_q;
  logic [SlotWidth-1:0] slot_q;
  sb_id_t sb_q;
  logic [PageWidth-1:0] page_q;
  logic [DieGroupWidth-1:0] die_group_q;
  logic [DieGroupWidth:0] die_groups;
  logic last_group;
  logic last_chunk;
  logic req_fire;
  logic [$clog2(ChunkDepth):0] tag_count;
  logic [$clog2(ChunkDepth):0] chunk_count;
  logic credit_ok;

  // A group of 16 dies is {die_in_channel[2:1]}, so it holds a die in use when 2 x group < dies per channel
  assign die_groups = (DieGroupWidth + 1)'((cfg_i.dies_per_channel + 4'd1) >> 1);
  assign last_group = ((DieGroupWidth + 1)'(die_group_q) + 1'b1) >= die_groups;
  assign last_chunk = last_group && ((PageWidth + 1)'(page_q) + 1'b1 >= cfg_i.pages_per_block);
  assign credit_ok = (tag_count + chunk_count) < ($clog2(ChunkDepth) + 1)'(ChunkDepth);

  assign start_ready_o = !active_q;
  assign bm_req_valid_o = active_q && credit_ok;
  assign bm_req_sb_o = sb_q;
  assign bm_req_chunk_o = BitmapChunkWidth'({page_q, die_group_q});
  assign req_fire = bm_req_valid_o && bm_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      slot_q      <= '0;
      sb_q        <= '0;
      page_q      <= '0;
      die_group_q <= '0;
    end else if (start_valid_i && start_ready_o) begin
      active_q    <= 1'b1;
      slot_q      <= start_slot_i;
      sb_q        <= start_sb_i;
      page_q      <= '0;
      die_group_q <= '0;
    end else if (req_fire) begin
      if (last_chunk) begin
        active_q <= 1'b0;
      end else if (last_group) begin
        die_group_q <= '0;
        page_q      <= page_q + 1'b1;
      end else begin
        die_group_q <= die_group_q + 1'b1;
      end
    end
  end

  // Tags of chunks in flight
  chunk_tag_t req_tag;
  chunk_tag_t rsp_tag;
  logic tag_push_ready;
  logic tag_pop_valid;

  assign req_tag = '{slot: slot_q, last: last_chunk, page: page_q, die_group: die_group_q};

  hsw_fifo #(
      .Width($bits(chunk_tag_t)),
      .Depth(ChunkDepth)
  ) u_tag_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(req_fire),
      .push_ready_o(tag_push_ready),
      .push_data_i (req_tag),
      .pop_valid_o (tag_pop_valid),
      .pop_ready_i (bm_rsp_valid_i),
      .pop_data_o  (rsp_tag),
      .count_o     (tag_count)
  );

  // Returned chunks
  chunk_t chunk_in;
  chunk_t head;
  logic   chunk_push_ready;
  logic   head_valid;
  logic   head_pop;

  assign chunk_in = '{tag: rsp_tag, data: bm_rsp_data_i};

  hsw_fifo #(
      .Width($bits(chunk_t)),
      .Depth(ChunkDepth)
  ) u_chunk_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(bm_rsp_valid_i),
      .push_ready_o(chunk_push_ready),
      .push_data_i (chunk_in),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (chunk_count)
  );

  // Split into die-pages
  logic [GroupsPerChunk-1:0] nonzero;
  logic [GroupsPerChunk-1:0] sent_q;
  logic [GroupsPerChunk-1:0] remaining;
  logic [GroupsPerChunk-1:0] remaining_after;
  logic [GroupIdxWidth-1:0] group_idx;
  logic group_fire;

  always_comb begin
    for (int g = 0; g < GroupsPerChunk; g++) begin
      nonzero[g] = |head.data[g*DiePageUnits+:DiePageUnits];
    end
    remaining = nonzero & ~sent_q;
    group_idx = '0;
    for (int g = GroupsPerChunk - 1; g >= 0; g--) begin
      if (remaining[g]) group_idx = GroupIdxWidth'(g);
    end
    remaining_after = remaining;
    remaining_after[group_idx] = 1'b0;
  end

  assign group_valid_o = head_valid && ((remaining != '0) || head.tag.last);
  assign group_marker_o = (remaining == '0);
  assign group_slot_o = head.tag.slot;
  assign group_page_o = head.tag.page;
  assign group_die_o = {head.tag.die_group, group_idx};
  assign group_mask_o = head.data[group_idx*DiePageUnits+:DiePageUnits];
  assign group_fire = group_valid_o && group_ready_i;

  // A chunk leaves with its last die-page, or with its marker, or at once when it holds nothing
  assign head_pop = head_valid && (group_marker_o ? (!head.tag.last || group_ready_i) :
                                   (group_ready_i && (remaining_after == '0) && !head.tag.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (head_pop) begin
      sent_q <= '0;
    end else if (group_fire && !group_marker_o) begin
      sent_q[group_idx] <= 1'b1;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.channels, cfg_i.blocks_per_plane, cfg_i.lba_count, cfg_i.map_base,
                        cfg_i.bitmap_base, cfg_i.bbt_base, cfg_i.gc_buf_base, cfg_i.gc_buf_count,
                        cfg_i.wm_start_on, cfg_i.wm_start_off, cfg_i.wm_urgent_on, cfg_i.wm_urgent_off,
                        cfg_i.wm_reserve, cfg_i.victim_cost_benefit, tag_push_ready, chunk_push_ready};

  // Checks
  `HSW_ASSERT(ResponseHasTag, bm_rsp_valid_i |-> tag_pop_valid)
  `HSW_ASSERT(ChunkBufferNoOverflow, bm_rsp_valid_i |-> chunk_push_ready)
  `HSW_ASSERT_HANDSHAKE(BitmapRequestHandshake, bm_req_valid_o, bm_req_ready_i, {bm_req_sb_o,
                                                                                 bm_req_chunk_o})
  `HSW_ASSERT_HANDSHAKE(GroupHandshake, group_valid_o, group_ready_i, {
                        group_marker_o, group_slot_o, group_page_o, group_die_o, group_mask_o})
  `HSW_ASSERT_KNOWN(ResponseValidKnown, bm_rsp_valid_i)

endmodule
