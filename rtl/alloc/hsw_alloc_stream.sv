// One write point: its slot generator, superblock contexts and staging bank
//
// The erase barrier and the checkpoint pad a stream only once it has had no slot pop or commit for BarrierIdle
// cycles, because a stream that is still being written fills its die-pages with data anyway.
module hsw_alloc_stream
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic [        3:0] channels_i,
    input logic [        3:0] dies_i,
    input logic [PageWidth:0] pages_i,
    input seq_t               seq_cur_i,
    input seq_t               seq_next_i,

    // Superblocks from the opener
    output logic          want_sb_o,
    input  logic          install_valid_i,
    input  sb_id_t        install_sb_i,
    input  bad_mask_t     install_bad_i,
    input  sb_units_t     install_capacity_i,
    input  footer_units_t install_footer_i,
    input  erase_count_t  install_erase_i,
    input  seq_t          install_open_seq_i,

    // Slots, pads and binds
    output logic [SlotCountWidth-1:0] slot_count_o,
    output ppa_t                      slot_ppa_o,
    input  logic                      slot_pop_i,
    input  logic                      pad_now_i,
    input  logic                      quiet_pad_i,
    output logic                      slot_hold_o,
    output rank_t                     open_units_o,
    input  logic                      slot_busy_i,
    input  logic                      commit_valid_i,
    input  ppa_fields_t               commit_ppa_i,
    input  seq_t                      commit_seq_i,

    // Program issue and completion
    output logic                   issue_valid_o,
    output local_t                 issue_local_o,
    output sb_id_t                 issue_block_o,
    output logic   [PageWidth-1:0] issue_page_o,
    output logic   [NumPlanes-1:0] issue_planes_o,
    input  logic                   issue_take_i,
    input  logic                   cpl_valid_i,
    input  local_t                 cpl_local_i,
    output sb_id_t                 cpl_block_o,
    output logic   [PageWidth-1:0] cpl_page_o,
    output logic   [NumPlanes-1:0] cpl_planes_o,
    output rank_t                  cpl_pad_rank_o,
    output logic                   cpl_footer_o,
    output logic   [NumPlanes-1:0] cpl_drop_o,
    input  logic                   cpl_hold_i,
    input  logic   [NumPlanes-1:0] cpl_lost_i,
    output logic                   hold_footed_clear_o,
    output logic                   hold_unpin_clear_o,

    // Program failure of one of our die-pages, one cycle after its completion
    input logic                   fail_valid_i,
    input local_t                 fail_local_i,
    input sb_id_t                 fail_sb_i,
    input logic   [NumPlanes-1:0] fail_planes_i,

    // Pins and release
    input  logic                   pin_valid_i,
    input  local_t                 pin_local_i,
    input  logic                   unpin_valid_i,
    input  local_t                 unpin_local_i,
    output logic                   unpin_release_o,
    input  local_t                 rel_local_i,
    output logic                   rel_programmed_o,
    output logic                   rel_released_o,
    output logic                   rel_pinned_o,
    output logic   [NumPlanes-1:0] rel_planes_o,
    output rank_t                  rel_pad_rank_o,
    input  logic                   dequeue_valid_i,
    input  local_t                 dequeue_local_i,
    input  logic                   rel_done_valid_i,
    input  local_t                 rel_done_local_i,

    // Lookup
    input  local_t                 lookup_local_i,
    output logic                   lookup_live_o,
    output sb_id_t                 lookup_block_o,
    output logic   [PageWidth-1:0] lookup_page_o,
    output logic   [NumPlanes-1:0] lookup_planes_o,
    output rank_t                  lookup_bound_o,
    output logic   [NumPlanes-1:0] lookup_held_o,

    // Beat reads
    input  local_t    [NumChannels-1:0]                stg_local_i,
    output logic      [NumChannels-1:0][NumPlanes-1:0] stg_planes_o,
    output rank_t     [NumChannels-1:0]                stg_pad_rank_o,
    output logic      [NumChannels-1:0]                stg_footer_o,
    output ctx_t      [NumChannels-1:0]                stg_ctx_o,
    output sb_units_t [NumChannels-1:0]                stg_base_o,
    output logic      [NumChannels-1:0]                stg_page_zero_o,

    // Footer writer
    input  local_t                                     ftr_local_i,
    output logic                                       ftr_footer_o,
    output ctx_t                                       ftr_ctx_o,
    output sb_units_t                                  ftr_base_o,
    output sb_id_t                                     ftr_block_o,
    output logic          [           PageWidth-1:0]   ftr_page_o,
    output logic          [           NumPlanes-1:0]   ftr_planes_o,
    output rank_t                                      ftr_pad_rank_o,
    input  logic                                       footed_valid_i,
    input  local_t                                     footed_local_i,
    input  logic                                       footed_release_i,
    input  logic                                       done_valid_i,
    input  logic                                       done_footer_i,
    input  ctx_t                                       done_ctx_i,
    input  logic          [          SbContexts-1:0]   writes_idle_i,
    output logic          [          SbContexts-1:0]   zero_pending_o,
    output sb_units_t     [          SbContexts-1:0]   zero_from_o,
    output footer_units_t [          SbContexts-1:0]   footer_units_o,
    input  logic                                       zero_take_i,
    input  ctx_t                                       zero_ctx_i,

    // Context fields for the beats
    output sb_header_t [SbContexts-1:0] header_o,
    output seq_t       [SbContexts-1:0] close_seq_o,

    // Durability and superblock events
    output seq_t        first_open_o,
    output logic        first_valid_o,
    output sb_seq_evt_t first_o,
    output logic        close_valid_o,
    output sb_id_t      close_sb_o,
    output seq_t        close_seq_out_o,
    input  logic        close_ready_i
);

  localparam int unsigned BarrierIdle = 512;
  localparam int unsigned QuietWidth = $clog2(BarrierIdle) + 1;

  // Quiet count, saturating at BarrierIdle
  logic [QuietWidth-1:0] quiet_q;
  logic                  quiet;
  logic                  pad_req;

  assign quiet = quiet_q[QuietWidth-1];
  assign pad_req = pad_now_i || (quiet_pad_i && quiet);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (slot_pop_i || commit_valid_i) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= quiet_q + QuietWidth'(1);
    end
  end

  // Walk to contexts and bank
  logic                            ctx_free;
  ctx_t                            install_ctx;
  local_t                          query_local;
  logic                            query_free;
  logic                            ring_full;
  logic                            alloc_valid;
  sb_id_t                          alloc_block;
  logic           [PageWidth-1:0]  alloc_page;
  logic           [NumPlanes-1:0]  alloc_planes;
  logic                            alloc_footer;
  sb_units_t                       alloc_base;
  rank_t                           alloc_pad_rank;
  logic           [NumPlanes-1:0]  alloc_drop;
  logic                            fail_next_bound;
  ctx_t                            walk_ctx;
  logic                            data_end;
  logic                            footer_end;
  logic                            pad_valid;
  local_t                          pad_local;
  rank_t                           pad_rank;
  logic           [SbContexts-1:0] footer_ready;

  hsw_alloc_slot_gen u_gen (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .channels_i        (channels_i),
      .dies_i            (dies_i),
      .pages_i           (pages_i),
      .want_sb_o         (want_sb_o),
      .ctx_free_i        (ctx_free),
      .install_valid_i   (install_valid_i),
      .install_sb_i      (install_sb_i),
      .install_bad_i     (install_bad_i),
      .install_capacity_i(install_capacity_i),
      .install_footer_i  (install_footer_i),
      .install_ctx_i     (install_ctx),
      .query_local_o     (query_local),
      .query_free_i      (query_free),
      .ring_full_i       (ring_full),
      .alloc_valid_o     (alloc_valid),
      .alloc_block_o     (alloc_block),
      .alloc_page_o      (alloc_page),
      .alloc_planes_o    (alloc_planes),
      .alloc_footer_o    (alloc_footer),
      .alloc_base_o      (alloc_base),
      .alloc_pad_rank_o  (alloc_pad_rank),
      .alloc_drop_o      (alloc_drop),
      .fail_valid_i      (fail_valid_i),
      .fail_sb_i         (fail_sb_i),
      .fail_die_i        ({fail_local_i[DieInChannelWidth:1], fail_local_i[LocalWidth-1-:ChannelWidth]}),
      .fail_planes_i     (fail_planes_i),
      .fail_next_bound_i (fail_next_bound),
      .walk_ctx_o        (walk_ctx),
      .data_end_o        (data_end),
      .footer_end_o      (footer_end),
      .slot_count_o      (slot_count_o),
      .slot_ppa_o        (slot_ppa_o),
      .slot_pop_i        (slot_pop_i),
      .pad_req_i         (pad_req),
      .slot_hold_o       (slot_hold_o),
      .slot_busy_i       (slot_busy_i),
      .pad_valid_o       (pad_valid),
      .pad_local_o       (pad_local),
      .pad_rank_o        (pad_rank)
  );

  assign open_units_o = pad_rank;

  hsw_alloc_sb_track u_track (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seq_cur_i         (seq_cur_i),
      .ctx_free_o        (ctx_free),
      .install_valid_i   (install_valid_i),
      .install_sb_i      (install_sb_i),
      .install_erase_i   (install_erase_i),
      .install_open_seq_i(install_open_seq_i),
      .install_footer_i  (install_footer_i),
      .install_ctx_o     (install_ctx),
      .walk_ctx_i        (walk_ctx),
      .alloc_valid_i     (alloc_valid),
      .alloc_footer_i    (alloc_footer),
      .data_end_i        (data_end),
      .data_units_i      (alloc_base),
      .footer_end_i      (footer_end),
      .zero_pending_o    (zero_pending_o),
      .zero_from_o       (zero_from_o),
      .zero_take_i       (zero_take_i),
      .zero_ctx_i        (zero_ctx_i),
      .done_valid_i      (done_valid_i),
      .done_footer_i     (done_footer_i),
      .done_ctx_i        (done_ctx_i),
      .writes_idle_i     (writes_idle_i),
      .footer_ready_o    (footer_ready),
      .close_seq_o       (close_seq_o),
      .header_o          (header_o),
      .footer_units_o    (footer_units_o),
      .close_valid_o     (close_valid_o),
      .close_sb_o        (close_sb_o),
      .close_seq_out_o   (close_seq_out_o),
      .close_ready_i     (close_ready_i)
  );

  hsw_alloc_stream_bank u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .query_local_i   (query_local),
      .query_free_o    (query_free),
      .ring_full_o     (ring_full),
      .alloc_valid_i   (alloc_valid),
      .alloc_block_i   (alloc_block),
      .alloc_page_i    (alloc_page),
      .alloc_planes_i  (alloc_planes),
      .alloc_footer_i  (alloc_footer),
      .alloc_ctx_i     (walk_ctx),
      .alloc_base_i    (alloc_base),
      .alloc_pad_rank_i(alloc_pad_rank),
      .alloc_drop_i    (alloc_drop),
      .fail_valid_i    (fail_valid_i),
      .fail_local_i    (fail_local_i),
      .fail_planes_i   (fail_planes_i),
      .fail_next_bound_o(fail_next_bound),
      .footer_ready_i  (footer_ready),
      .pad_valid_i     (pad_valid),
      .pad_local_i     (pad_local),
      .pad_rank_i      (pad_rank),
      .commit_valid_i  (commit_valid_i),
      .commit_ppa_i    (commit_ppa_i),
      .commit_seq_i    (commit_seq_i),
      .issue_valid_o   (issue_valid_o),
      .issue_local_o   (issue_local_o),
      .issue_block_o   (issue_block_o),
      .issue_page_o    (issue_page_o),
      .issue_planes_o  (issue_planes_o),
      .issue_take_i    (issue_take_i),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_local_i     (cpl_local_i),
      .cpl_block_o     (cpl_block_o),
      .cpl_page_o      (cpl_page_o),
      .cpl_planes_o    (cpl_planes_o),
      .cpl_pad_rank_o  (cpl_pad_rank_o),
      .cpl_footer_o    (cpl_footer_o),
      .cpl_drop_o      (cpl_drop_o),
      .cpl_hold_i      (cpl_hold_i),
      .cpl_lost_i      (cpl_lost_i),
      .hold_footed_clear_o(hold_footed_clear_o),
      .hold_unpin_clear_o(hold_unpin_clear_o),
      .pin_valid_i     (pin_valid_i),
      .pin_local_i     (pin_local_i),
      .unpin_valid_i   (unpin_valid_i),
      .unpin_local_i   (unpin_local_i),
      .unpin_release_o (unpin_release_o),
      .rel_local_i     (rel_local_i),
      .rel_programmed_o(rel_programmed_o),
      .rel_released_o  (rel_released_o),
      .rel_pinned_o    (rel_pinned_o),
      .rel_planes_o    (rel_planes_o),
      .rel_pad_rank_o  (rel_pad_rank_o),
      .dequeue_valid_i (dequeue_valid_i),
      .dequeue_local_i (dequeue_local_i),
      .rel_done_valid_i(rel_done_valid_i),
      .rel_done_local_i(rel_done_local_i),
      .lookup_local_i  (lookup_local_i),
      .lookup_live_o   (lookup_live_o),
      .lookup_block_o  (lookup_block_o),
      .lookup_page_o   (lookup_page_o),
      .lookup_planes_o (lookup_planes_o),
      .lookup_bound_o  (lookup_bound_o),
      .lookup_held_o   (lookup_held_o),
      .stg_local_i     (stg_local_i),
      .stg_planes_o    (stg_planes_o),
      .stg_pad_rank_o  (stg_pad_rank_o),
      .stg_footer_o    (stg_footer_o),
      .stg_ctx_o       (stg_ctx_o),
      .stg_base_o      (stg_base_o),
      .stg_page_zero_o (stg_page_zero_o),
      .ftr_local_i     (ftr_local_i),
      .ftr_footer_o    (ftr_footer_o),
      .ftr_ctx_o       (ftr_ctx_o),
      .ftr_base_o      (ftr_base_o),
      .ftr_block_o     (ftr_block_o),
      .ftr_page_o      (ftr_page_o),
      .ftr_planes_o    (ftr_planes_o),
      .ftr_pad_rank_o  (ftr_pad_rank_o),
      .footed_valid_i  (footed_valid_i),
      .footed_local_i  (footed_local_i),
      .footed_release_i(footed_release_i),
      .seq_next_i      (seq_next_i),
      .first_open_o    (first_open_o),
      .first_valid_o   (first_valid_o),
      .first_o         (first_o)
  );

endmodule
