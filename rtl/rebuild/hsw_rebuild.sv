// Power-on rebuild
//
// The step sequencer runs the rebuild steps in order, and this level ties the units of each step together and shares
// the system-op port, the DRAM port and the link RAM among them. Every flash access goes through the die walker,
// which keeps one system op in flight on each die, except the footer reads, the journal units and the two single
// units that name everything else. Beats of one channel arrive back to back, so the verdict on a die-page is built in
// per-channel registers.
module hsw_rebuild
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Control and status
    input  logic        start_i,
    output logic        busy_o,
    output logic        done_o,
    output logic        failed_o,
    output logic [3:0]  info_o,
    output logic [31:0] cycles_o,

    // Checkpoint found
    output seq_t c_o,
    output seq_t c_end_o,
    output logic [31:0] generation_o,
    output logic [31:0] seen_gen_o,

    // Replay order: per stream the oldest and newest superblock, the rest linked in the link RAM
    output logic   [NumStreams-1:0] chain_valid_o,
    output sb_id_t [NumStreams-1:0] chain_head_o,
    output sb_id_t [NumStreams-1:0] chain_tail_o,

    // Replay through the map engine, and the highest sequence seen
    output logic         set_valid_o,
    input  logic         set_ready_i,
    output map_set_req_t set_o,
    output seq_t         max_seq_o,
    output logic [31:0]  sets_o,
    input  logic         set_idle_i,

    // Clean of the whole map, and the sequence load
    output logic           clean_valid_o,
    input  logic           clean_ready_i,
    output map_clean_req_t clean_o,
    input  logic           clean_done_i,
    output logic           seq_load_valid_o,
    output seq_t           seq_load_o,

    // Validity tracker recount
    output logic        count_clear_o,
    input  logic        count_clear_busy_i,
    output logic        recount_o,
    output logic        count_rec_valid_o,
    output commit_rec_t count_rec_o,
    input  logic        count_rec_credit_i,
    output logic          count_close_valid_o,
    output sb_close_evt_t count_close_o,

    // Superblock table load port
    output logic      sb_load_valid_o,
    input  logic      sb_load_ready_i,
    output sb_entry_t sb_load_o,
    output sb_load_e  sb_load_place_o,

    // Anchor found, and the final checkpoint
    output logic        anchor_valid_o,
    output anchor_pos_t anchor_o,
    output logic        ckpt_start_o,
    input  logic        ckpt_done_i,

    // Superblock headers found by the scan
    input  logic     link_rd_valid_i,
    input  sb_id_t   link_rd_sb_i,
    output sb_link_t link_rd_data_o,

    // System ops
    output logic        sysop_valid_o,
    input  logic        sysop_ready_i,
    output sysop_req_t  sysop_o,
    input  logic        sysop_beat_valid_i,
    output logic        sysop_beat_ready_o,
    input  sysop_beat_t sysop_beat_i,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i,
    input  axi_b_t    dram_b_i
);

  `include "hsw_assert.svh"

  rebuild_step_e step;
  sb_id_t clear_sb;
  logic [NumDies-1:0] dies_used;
  logic seq_walk_start;
  logic walk_finished;
  logic order_start;
  logic collect_start;
  logic footer_busy;
  logic image_done;
  logic image_walk_start;
  sb_id_t image_sb;
  logic [NumDies-1:0] image_dies;
  logic [NumDies-1:0][NumPlanes-1:0] image_planes;
  logic image_stop;
  logic image_beat_ready;
  logic replay_busy;
  logic merge_finished;
  logic replay_rd_valid;
  sb_id_t replay_rd_sb;
  logic replay_req_valid;
  dram_req_t replay_req;
  logic replay_w_valid;
  axi_w_t replay_w;
  logic count_start;
  logic count_busy;
  logic count_done;
  logic count_req_valid;
  dram_req_t count_req;
  logic count_w_valid;
  axi_w_t count_w;
  logic count_recount;
  logic place_start;
  logic place_busy;
  logic place_done;
  logic place_rd_valid;
  sb_id_t place_rd_sb;
  logic place_req_valid;
  dram_req_t place_req;
  logic dirty_rd;
  logic parts_beat_ready;
  logic [NumDies-1:0] slot_busy;

  // ---------------------------------------------------------------------------
  // Incoming beats, registered once

  logic beat_valid_q;
  sysop_beat_t beat_q;
  logic [ChannelWidth-1:0] beat_channel;
  logic beat_unit;
  logic walk_beat;
  logic walk_done;
  logic direct_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      beat_valid_q <= sysop_beat_valid_i && !sysop_beat_i.tag[TagOwnerBit];
      if (sysop_beat_valid_i) beat_q <= sysop_beat_i;
    end
  end

  assign beat_channel = beat_q.die[ChannelWidth-1:0];
  assign beat_unit    = beat_valid_q && !beat_q.header;
  assign walk_beat    = beat_valid_q && ((beat_q.tag == TagSpare) || (beat_q.tag == TagData));
  assign walk_done    = walk_beat && beat_q.last;
  assign direct_done  = beat_valid_q && (beat_q.tag == TagDirect) && beat_q.last;

  // ---------------------------------------------------------------------------
  // Die walker

  logic walk_req_valid;
  logic walk_req_ready;
  sysop_req_t walk_req;
  logic [NumDies-1:0] walk_dies;
  logic walk_identity;
  logic [SbIdWidth:0] walk_count;
  sb_id_t [ListSlots-1:0] walk_list;
  logic [PageWidth:0] walk_pages;
  logic [DiePageUnits-1:0] walk_mask;
  logic verdict_stop;
  logic verdict_data;
  logic row_need;
  sb_id_t row_sb;
  logic row_valid;
  bad_mask_t row;
  logic seq_row_show;
  logic [DiePageUnits-1:0] verdict_mask;
  dram_addr_t verdict_base;
  logic [UnitIndexWidth:0] verdict_resume;
  sb_id_t beat_sb;
  logic [PageWidth-1:0] beat_page;

  hsw_rebuild_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (seq_walk_start || image_walk_start),
      .die_mask_i  (walk_dies),
      .identity_i  (walk_identity),
      .list_count_i(walk_count),
      .list_i      (walk_list),
      .page_limit_i(walk_pages),
      .unit_mask_i (walk_mask),
      .plane_mask_i((step == StImage) ? image_planes : '1),
      .data_hold_i (slot_busy),
      .finished_o  (walk_finished),
      .row_need_o  (row_need),
      .row_sb_o    (row_sb),
      .row_valid_i (row_valid),
      .row_i       (row),
      .req_valid_o (walk_req_valid),
      .req_ready_i (walk_req_ready),
      .req_o       (walk_req),
      .done_valid_i(walk_done),
      .done_die_i  (beat_q.die),
      .stop_i      (verdict_stop),
      .data_valid_i(verdict_data),
      .data_mask_i (verdict_mask),
      .data_base_i (verdict_base),
      .resume_i    (verdict_resume),
      .query_die_i (beat_q.die),
      .query_sb_o  (beat_sb),
      .query_page_o(beat_page)
  );

  assign order_start = (step == StHeaderWalk) && walk_finished;

  // ---------------------------------------------------------------------------
  // System-op port: direct ops only while the walker is idle

  logic direct_valid;
  sysop_req_t direct_req;

  // ---------------------------------------------------------------------------
  // Checkpoint record fields
  seq_t ckpt_c;
  seq_t ckpt_c_end;
  logic [31:0] generation;
  logic [3:0][31:0] part_units;

  // ---------------------------------------------------------------------------
  // Page verdicts, anchor candidates and headers

  logic live_next;
  logic scan_stop;
  logic best_valid;
  logic [31:0] best_gen;
  ppa_t best_ppa;
  logic [PageWidth:0] next_anchor_page;
  logic head_read;
  sb_id_t head_read_sb;
  sb_link_t link_rd_data;
  logic head_write;
  sb_id_t head_sb;
  sb_link_t head_data;

  hsw_rebuild_scan u_scan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (step == StClear),
      .anchor_i        (step == StAnchorWalk),
      .parts_i         (step == StPartsWalk),
      .header_i        (step == StHeaderWalk),
      .walk_beat_i     (walk_beat),
      .beat_unit_i     (beat_unit),
      .beat_i          (beat_q),
      .beat_channel_i  (beat_channel),
      .beat_sb_i       (beat_sb),
      .beat_page_i     (beat_page),
      .c_i             (ckpt_c),
      .generation_i    (generation),
      .part_units_i    (part_units),
      .slot_base_i     (cfg_i.rebuild_base + (dram_addr_t'(1) << RunSlotsShift)),
      .live_o          (live_next),
      .verdict_stop_o  (scan_stop),
      .verdict_data_o  (verdict_data),
      .verdict_mask_o  (verdict_mask),
      .verdict_base_o  (verdict_base),
      .verdict_resume_o(verdict_resume),
      .best_valid_o    (best_valid),
      .best_gen_o      (best_gen),
      .best_ppa_o      (best_ppa),
      .next_anchor_page_o(next_anchor_page),
      .head_read_o     (head_read),
      .head_read_sb_o  (head_read_sb),
      .head_read_data_i(link_rd_data),
      .head_write_o    (head_write),
      .head_sb_o       (head_sb),
      .head_data_o     (head_data)
  );

  assign verdict_stop = (step == StImage) ? image_stop : scan_stop;

  assign anchor_o.sb         = best_ppa[SbOffsetWidth];
  assign anchor_o.next_page  = next_anchor_page;
  assign anchor_o.generation = generation;
  assign seen_gen_o          = best_gen;
  assign anchor_o.c          = ckpt_c;

  // The link RAM is cleared while the anchor is found, and a header may be written many times (once per die)
  logic link_write;
  sb_id_t link_write_sb;
  sb_link_t link_write_data;

  assign link_write      = (step == StClear) || head_write;
  assign link_write_sb   = (step == StClear) ? clear_sb : head_sb;
  assign link_write_data = (step == StClear) ? '0 : head_data;

  // ---------------------------------------------------------------------------
  // Replay set and order

  logic order_busy;
  logic order_done;
  logic order_rd_valid;
  sb_id_t order_rd_sb;
  logic order_wr_valid;
  sb_id_t order_wr_sb;
  sb_link_t order_wr_data;
  logic order_req_valid;
  dram_req_t order_req;
  logic ram_rd_valid;
  sb_id_t ram_rd_sb;
  logic ram_wr_valid;
  sb_id_t ram_wr_sb;
  sb_link_t ram_wr_data;

  hsw_rebuild_order u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (order_start),
      .blocks_i        (cfg_i.blocks_per_plane),
      .table_base_i    (cfg_i.ckpt_base),
      .c_i             (ckpt_c),
      .busy_o          (order_busy),
      .done_o          (order_done),
      .chain_valid_o   (chain_valid_o),
      .chain_head_o    (chain_head_o),
      .chain_tail_o    (chain_tail_o),
      .link_rd_valid_o (order_rd_valid),
      .link_rd_sb_o    (order_rd_sb),
      .link_rd_data_i  (link_rd_data),
      .link_wr_valid_o (order_wr_valid),
      .link_wr_sb_o    (order_wr_sb),
      .link_wr_data_o  (order_wr_data),
      .dram_req_valid_o(order_req_valid),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (order_req),
      .dram_r_valid_i  (dram_r_valid_i && order_busy),
      .dram_r_i        (dram_r_i)
  );

  // ---------------------------------------------------------------------------
  // Footer reads, scans and the merge, side by side, and the system-op port

  hsw_rebuild_replay u_replay (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (collect_start),
      .image_step_i       (step == StImage),
      .pages_i            (cfg_i.pages_per_block),
      .dies_i             (dies_used),
      .scratch_base_i     (cfg_i.rebuild_base),
      .bbt_base_i         (cfg_i.bbt_base),
      .table_base_i       (cfg_i.ckpt_base),
      .c_i                (ckpt_c),
      .chain_valid_i      (chain_valid_o),
      .chain_tail_i       (chain_tail_o),
      .busy_o             (replay_busy),
      .footer_busy_o      (footer_busy),
      .image_done_o       (image_done),
      .merge_finished_o   (merge_finished),
      .max_seq_o          (max_seq_o),
      .sets_o             (sets_o),
      .set_valid_o        (set_valid_o),
      .set_ready_i        (set_ready_i),
      .set_o              (set_o),
      .link_rd_valid_o    (replay_rd_valid),
      .link_rd_sb_o       (replay_rd_sb),
      .link_rd_data_i     (link_rd_data),
      .walk_start_o       (image_walk_start),
      .walk_sb_o          (image_sb),
      .walk_dies_o        (image_dies),
      .walk_planes_o      (image_planes),
      .walk_finished_i    (walk_finished),
      .verdict_stop_o     (image_stop),
      .beat_valid_i       (beat_valid_q),
      .walk_beat_i        (walk_beat),
      .beat_i             (beat_q),
      .beat_page_i        (beat_page),
      .beat_ready_o       (image_beat_ready),
      .direct_valid_i     (direct_valid),
      .direct_i           (direct_req),
      .walk_valid_i       (walk_req_valid),
      .walk_ready_o       (walk_req_ready),
      .walk_i             (walk_req),
      .sysop_valid_o      (sysop_valid_o),
      .sysop_ready_i      (sysop_ready_i),
      .sysop_o            (sysop_o),
      .dram_req_valid_o   (replay_req_valid),
      .dram_req_ready_i   (dram_req_ready_i && !seq_row_show),
      .dram_req_o         (replay_req),
      .dram_w_valid_o     (replay_w_valid),
      .dram_w_ready_i     (dram_w_ready_i),
      .dram_w_o           (replay_w),
      .dram_r_valid_i     (dram_r_valid_i && !row_valid),
      .dram_r_i           (dram_r_i),
      .dram_b_valid_i     (dram_b_valid_i),
      .dram_b_i           (dram_b_i)
  );

  assign collect_start = (step == StOrder) && order_done;

  // ---------------------------------------------------------------------------
  // Recount of the valid counters and bitmaps

  hsw_rebuild_count u_count (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (count_start),
      .lba_count_i     (cfg_i.lba_count),
      .blocks_i        (cfg_i.blocks_per_plane),
      .pages_i         (cfg_i.pages_per_block),
      .map_base_i      (cfg_i.map_base),
      .bitmap_base_i   (cfg_i.bitmap_base),
      .busy_o          (count_busy),
      .done_o          (count_done),
      .clear_o         (count_clear_o),
      .clear_busy_i    (count_clear_busy_i),
      .recount_o       (count_recount),
      .rec_valid_o     (count_rec_valid_o),
      .rec_o           (count_rec_o),
      .rec_credit_i    (count_rec_credit_i),
      .dram_req_valid_o(count_req_valid),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (count_req),
      .dram_w_valid_o  (count_w_valid),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (count_w),
      .dram_r_valid_i  (dram_r_valid_i && count_busy),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i && count_busy)
  );

  assign count_start = (step == StClean) && clean_done_i;
  assign recount_o   = count_recount || (step == StPlace);

  // ---------------------------------------------------------------------------
  // Placement

  hsw_rebuild_place u_place (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (place_start),
      .blocks_i        (cfg_i.blocks_per_plane),
      .table_base_i    (cfg_i.ckpt_base),
      .close_seq_i     (max_seq_o),
      .busy_o          (place_busy),
      .done_o          (place_done),
      .link_rd_valid_o (place_rd_valid),
      .link_rd_sb_o    (place_rd_sb),
      .link_rd_data_i  (link_rd_data),
      .dirty_i         (dirty_rd),
      .load_valid_o    (sb_load_valid_o),
      .load_ready_i    (sb_load_ready_i),
      .load_o          (sb_load_o),
      .load_place_o    (sb_load_place_o),
      .close_valid_o   (count_close_valid_o),
      .close_o         (count_close_o),
      .dram_req_valid_o(place_req_valid),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (place_req),
      .dram_r_valid_i  (dram_r_valid_i && place_busy),
      .dram_r_i        (dram_r_i)
  );

  assign place_start = (step == StCount) && count_done;

  assign sysop_beat_ready_o = ((step != StImage) || image_beat_ready) &&
                              ((step != StPartsWalk) || parts_beat_ready);

  // The collect step's link reads go ahead of the stream readers'
  assign ram_rd_valid   = order_busy ? order_rd_valid : replay_busy ? replay_rd_valid :
                          place_busy ? place_rd_valid : head_read || link_rd_valid_i;
  assign ram_rd_sb      = order_busy ? order_rd_sb : replay_busy ? replay_rd_sb :
                          place_busy ? place_rd_sb : head_read ? head_read_sb : link_rd_sb_i;

  // Page 0 of the superblock read back not erased on some die, whether or not it held a header
  logic dirty_write;

  assign dirty_write = (step == StClear) || ((step == StHeaderWalk) && walk_done && live_next);

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(1)
  ) u_dirty_ram (
      .clk_i    (clk_i),
      .rd_req_i (place_rd_valid),
      .rd_addr_i(place_rd_sb),
      .rd_data_o(dirty_rd),
      .wr_req_i (dirty_write),
      .wr_addr_i((step == StClear) ? clear_sb : beat_sb),
      .wr_data_i(step != StClear)
  );
  assign ram_wr_valid   = order_busy ? order_wr_valid : link_write;
  assign ram_wr_sb      = order_busy ? order_wr_sb : link_write_sb;
  assign ram_wr_data    = order_busy ? order_wr_data : link_write_data;
  assign link_rd_data_o = link_rd_data;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width($bits(sb_link_t))
  ) u_link_ram (
      .clk_i    (clk_i),
      .rd_req_i (ram_rd_valid),
      .rd_addr_i(ram_rd_sb),
      .rd_data_o(link_rd_data),
      .wr_req_i (ram_wr_valid),
      .wr_addr_i(ram_wr_sb),
      .wr_data_i(ram_wr_data)
  );

  // ---------------------------------------------------------------------------
  // DRAM reads of the anchor word and the record words

  logic seq_dram_busy;
  logic seq_req_valid;
  dram_req_t seq_req;
  logic seq_w_valid;
  axi_w_t seq_w;

  assign dram_req_valid_o = seq_req_valid || order_req_valid || replay_req_valid || count_req_valid || place_req_valid;

  // A bad-block row read of the walker goes between the scan's requests
  always_comb begin
    dram_req_o = seq_req;
    if (order_busy) dram_req_o = order_req;
    if (replay_busy) dram_req_o = replay_req;
    if (count_busy) dram_req_o = count_req;
    if (place_busy) dram_req_o = place_req;
    if (seq_row_show) dram_req_o = seq_req;
  end

  assign dram_w_valid_o = replay_w_valid || count_w_valid || seq_w_valid;
  assign dram_w_o       = count_busy ? count_w : seq_dram_busy ? seq_w : replay_w;

  // ---------------------------------------------------------------------------
  // Step sequencer

  hsw_rebuild_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .start_i         (start_i),
      .busy_o          (busy_o),
      .done_o          (done_o),
      .failed_o        (failed_o),
      .info_o          (info_o),
      .cycles_o        (cycles_o),
      .step_o          (step),
      .clear_index_o   (clear_sb),
      .dies_o          (dies_used),
      .c_o             (ckpt_c),
      .c_end_o         (ckpt_c_end),
      .generation_o    (generation),
      .part_units_o    (part_units),
      .walk_start_o    (seq_walk_start),
      .walk_dies_o     (walk_dies),
      .image_sb_i      (image_sb),
      .image_dies_i    (image_dies),
      .walk_identity_o (walk_identity),
      .walk_count_o    (walk_count),
      .list_o          (walk_list),
      .walk_pages_o    (walk_pages),
      .walk_mask_o     (walk_mask),
      .walk_finished_i (walk_finished),
      .row_need_i      (row_need),
      .row_sb_i        (row_sb),
      .row_other_i     (replay_req_valid),
      .row_show_o      (seq_row_show),
      .row_valid_o     (row_valid),
      .row_o           (row),
      .best_valid_i    (best_valid),
      .best_gen_i      (best_gen),
      .best_ppa_i      (best_ppa),
      .direct_valid_o  (direct_valid),
      .direct_o        (direct_req),
      .sysop_ready_i   (sysop_ready_i),
      .direct_done_i   (direct_done),
      .beat_i          (beat_q),
      .beat_valid_i    (beat_valid_q),
      .beat_ready_o    (parts_beat_ready),
      .slot_busy_o     (slot_busy),
      .dram_busy_o     (seq_dram_busy),
      .dram_req_valid_o(seq_req_valid),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (seq_req),
      .dram_w_valid_o  (seq_w_valid),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (seq_w),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i && seq_dram_busy),
      .order_done_i    (order_done),
      .footer_busy_i   (footer_busy),
      .image_done_i    (image_done),
      .merge_done_i    (merge_finished),
      .set_idle_i      (set_idle_i),
      .count_done_i    (count_done),
      .place_done_i    (place_done),
      .ckpt_done_i     (ckpt_done_i),
      .max_seq_i       (max_seq_o),
      .clean_valid_o   (clean_valid_o),
      .clean_ready_i   (clean_ready_i),
      .clean_o         (clean_o),
      .clean_done_i    (clean_done_i),
      .seq_load_valid_o(seq_load_valid_o),
      .seq_load_o      (seq_load_o),
      .anchor_valid_o  (anchor_valid_o),
      .ckpt_start_o    (ckpt_start_o)
  );

  assign c_o          = ckpt_c;
  assign c_end_o      = ckpt_c_end;
  assign generation_o = generation;




  logic unused_rebuild;
  assign unused_rebuild = ^{dram_b_i.resp, beat_q.plane_result};

  `HSW_ASSERT(DirectOnlyWhileWalkerIdle, direct_valid |-> !walk_req_valid)
  `HSW_ASSERT(OneDramReader,
              $onehot0({seq_dram_busy, order_busy, replay_busy, count_busy, place_busy}))
  `HSW_ASSERT(HeaderWritesBeforeOrder, head_write |-> !order_busy)
  `HSW_ASSERT(WritesOnlyFromOwners, dram_w_valid_o |-> replay_busy || count_busy || seq_dram_busy)
  `HSW_ASSERT_HANDSHAKE(SysopHandshake, sysop_valid_o, sysop_ready_i, sysop_o)
  `HSW_ASSERT_HANDSHAKE(DramReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_KNOWN(SysopValidKnown, sysop_valid_o)

endmodule
