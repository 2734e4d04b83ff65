// Program completion side of the write allocator
//
// Everything that happens after a die-page has been programmed lives here: the staged payload that the scheduler and
// the footer writer read, the footer staging writer, the staged-buffer lookup, the buffer release engine, and the
// handling of failed planes (retirement records and the re-placement buffer). The streams keep their entry state and
// answer the queries of these engines by stage id.
module hsw_alloc_completion
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input dram_addr_t footer_base_i,
    input seq_t       seq_cur_i,

    // Commits and system-unit binds, into the payload and the handle RAM
    input logic        commit_real_i,
    input commit_rec_t commit_i,
    input ppa_fields_t commit_ppa_i,
    input stage_id_t   commit_id_i,
    input logic        sys_bind_i,
    input ppa_fields_t sys_bind_ppa_i,
    input stage_unit_t sys_bind_unit_i,

    // Scheduler beat reads, with the entry fields of every stream per channel
    input  logic          [NumChannels-1:0]                                  stg_rd_valid_i,
    input  logic          [NumChannels-1:0][StageIdWidth-1:0]                stg_rd_id_i,
    input  logic          [NumChannels-1:0][UnitIdxWidth-1:0]                stg_rd_unit_i,
    output fop_unit_t     [NumChannels-1:0]                                  stg_rd_data_o,
    input  logic          [WriteStreams-1:0][NumChannels-1:0][NumPlanes-1:0] stg_planes_i,
    input  rank_t         [WriteStreams-1:0][NumChannels-1:0]                stg_pad_rank_i,
    input  logic          [WriteStreams-1:0][NumChannels-1:0]                stg_footer_i,
    input  ctx_t          [WriteStreams-1:0][NumChannels-1:0]                stg_ctx_i,
    input  sb_units_t     [WriteStreams-1:0][NumChannels-1:0]                stg_base_i,
    input  logic          [WriteStreams-1:0][NumChannels-1:0]                stg_page_zero_i,
    input  sb_header_t    [WriteStreams-1:0][SbContexts-1:0]                 header_i,
    input  seq_t          [WriteStreams-1:0][SbContexts-1:0]                 close_seq_i,

    // Program completions, with the completed die-page's fields from every stream
    input  logic                                         cpl_valid_i,
    input  prog_cpl_t                                    cpl_i,
    input  logic          [1:0]                          cpl_stream_i,
    input  logic                                         cpl_data_i,
    input  sb_id_t        [WriteStreams-1:0]             cpl_block_i,
    input  logic          [WriteStreams-1:0][PageWidth-1:0] cpl_page_i,
    input  logic          [WriteStreams-1:0][NumPlanes-1:0] cpl_planes_i,
    input  rank_t         [WriteStreams-1:0]             cpl_pad_rank_i,
    input  logic          [WriteStreams-1:0][NumPlanes-1:0] cpl_drop_i,
    output logic          [NumPlanes-1:0]                cpl_failed_planes_o,
    output logic          [NumPlanes-1:0]                cpl_lost_o,
    output logic                                         cpl_failed_o,
    output logic                                         fail_valid_o,
    output logic          [1:0]                          fail_stream_o,
    output stage_id_t                                    fail_id_o,
    output sb_id_t                                       fail_sb_o,
    output logic          [NumPlanes-1:0]                fail_planes_o,

    // Footer writer queries and events
    output stage_id_t                                       ftr_query_id_o,
    input  logic          [WriteStreams-1:0]                ftr_footer_i,
    input  ctx_t          [WriteStreams-1:0]                ftr_ctx_i,
    input  sb_units_t     [WriteStreams-1:0]                ftr_base_i,
    input  sb_id_t        [WriteStreams-1:0]                ftr_block_i,
    input  logic          [WriteStreams-1:0][PageWidth-1:0] ftr_page_i,
    input  logic          [WriteStreams-1:0][NumPlanes-1:0] ftr_planes_i,
    input  rank_t         [WriteStreams-1:0]                ftr_pad_rank_i,
    input  logic          [WriteStreams-1:0][SbContexts-1:0] zero_pending_i,
    input  sb_units_t     [WriteStreams-1:0][SbContexts-1:0] zero_from_i,
    input  footer_units_t [WriteStreams-1:0][SbContexts-1:0] footer_units_i,
    output logic                                            zero_take_o,
    output logic          [1:0]                             zero_stream_o,
    output ctx_t                                            zero_ctx_o,
    output logic                                            footed_o,
    output stage_id_t                                       footed_id_o,
    output logic                                            footed_release_o,
    output logic                                            ftr_done_o,
    output logic          [1:0]                             ftr_done_stream_o,
    output logic                                            ftr_done_footer_o,
    output ctx_t                                            ftr_done_ctx_o,
    output logic          [WriteStreams-1:0][SbContexts-1:0] writes_idle_o,
    output logic                                            sys_cpl_valid_o,
    output sys_unit_cpl_t                                   sys_cpl_o,

    // Footer staging in DRAM
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i,
    input  axi_b_t    dram_b_i,

    // Staged-buffer lookup and pins
    input  logic                                         lookup_valid_i,
    input  ppa_t                                         lookup_ppa_i,
    output logic                                         lookup_rsp_valid_o,
    output buf_lookup_rsp_t                              lookup_rsp_o,
    output local_t                                       lookup_local_o,
    input  logic            [WriteStreams-1:0]                lookup_live_i,
    input  logic            [WriteStreams-1:0][NumPlanes-1:0] lookup_held_i,
    input  sb_id_t          [WriteStreams-1:0]                lookup_block_i,
    input  logic            [WriteStreams-1:0][PageWidth-1:0] lookup_page_i,
    input  logic            [WriteStreams-1:0][NumPlanes-1:0] lookup_planes_i,
    input  rank_t           [WriteStreams-1:0]                lookup_bound_i,
    output logic            [DataStreams-1:0]                 pin_o,
    input  logic                                              unpin_valid_i,
    input  logic            [StageIdWidth-1:0]                unpin_stage_id_i,
    input  logic            [WriteStreams-1:0]                unpin_release_i,
    input  logic            [WriteStreams-1:0]                hold_footed_clear_i,
    input  logic            [WriteStreams-1:0]                hold_unpin_clear_i,

    // Buffer release
    output stage_id_t                                 rel_query_id_o,
    input  logic      [WriteStreams-1:0]              rel_programmed_i,
    input  logic      [WriteStreams-1:0]              rel_released_i,
    input  logic      [WriteStreams-1:0]              rel_pinned_i,
    input  logic      [WriteStreams-1:0][NumPlanes-1:0] rel_planes_i,
    input  rank_t     [WriteStreams-1:0]              rel_pad_rank_i,
    output logic                                      rel_dequeue_o,
    output stage_id_t                                 rel_dequeue_id_o,
    output logic                                      rel_done_o,
    output stage_id_t                                 rel_done_id_o,
    output logic                                      rel_valid_o,
    input  logic                                      rel_ready_i,
    output handle_t                                   rel_handle_o,
    output logic                                      gcbuf_free_valid_o,
    output handle_t                                   gcbuf_free_handle_o,

    // Retirement and re-placement
    output logic                          retire_valid_o,
    input  logic                          retire_ready_i,
    output retire_rec_t                   retire_o,
    output logic                          rpl_req_valid_o,
    input  logic                          rpl_req_ready_i,
    output map_req_t                      rpl_req_o,
    input  logic                          rpl_rsp_valid_i,
    input  map_rsp_t                      rpl_rsp_i,
    input  seq_t        [DataStreams-1:0] first_open_i,
    input  seq_t                          all_capped_i,
    output logic                          rpl_hold_host_o,
    output logic                          rpl_hold_all_o,
    output logic        [WriteStreams-1:0] rpl_pad_o,
    output logic        [WriteStreams-1:0] rpl_waiting_o
);

  `include "hsw_assert.svh"

  // Lookup stage and release engine
  logic                          lookup_q;
  ppa_t                          lookup_ppa_q;
  logic                          releasing;
  stage_id_t                     releasing_id;
  logic        [NumPlanes-1:0]   releasing_lost;

  // Footer writer and re-placement
  logic                   lost_room;
  logic [$clog2(ReplaceDepth+1)-1:0] room_units;
  logic                   lost_valid;
  lost_unit_t             lost_unit;
  logic                   walked_fail;
  logic                   drop_valid;
  logic                   drop_ready;
  logic                   drop_host;
  handle_t                drop_handle;
  logic                   rpl_rel_held;
  logic                   rpl_walk_held;
  logic                   rel_retry_valid;
  logic                   rel_retry_ready;
  logic                   rel_retry_take;
  stage_id_t              rel_retry_id;

  // Staged payload and program beats, one RAM per channel
  logic        [PayloadAddrWidth-1:0] commit_payload_addr;
  logic        [PayloadAddrWidth-1:0] bind_payload_addr;
  stage_unit_t                        commit_unit;
  stage_unit_t [     NumChannels-1:0] payload;
  logic                               ftr_rd_req;
  logic        [    ChannelWidth-1:0] ftr_rd_channel;
  logic        [    ChannelWidth-1:0] ftr_rd_channel_q;
  logic        [PayloadAddrWidth-1:0] ftr_rd_addr;

  assign commit_payload_addr = {commit_id_i[StageIdWidth-ChannelWidth-1:0], commit_ppa_i.plane, commit_ppa_i.unit};
  assign bind_payload_addr = {
    stage_id_of(local_of_ppa(sys_bind_ppa_i), 2'(StreamSys))[StageIdWidth-ChannelWidth-1:0],
    sys_bind_ppa_i.plane,
    sys_bind_ppa_i.unit
  };

  always_comb begin
    commit_unit       = '0;
    commit_unit.src   = dram_addr_t'(commit_i.handle);
    commit_unit.stype = SpareData;
    commit_unit.lba   = commit_i.lba;
    commit_unit.seq   = commit_i.seq;
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_beat
    logic          [WriteStreams-1:0][NumPlanes-1:0] planes_here;
    rank_t         [WriteStreams-1:0]                pad_rank_here;
    logic          [WriteStreams-1:0]                footer_here;
    ctx_t          [WriteStreams-1:0]                ctx_here;
    sb_units_t     [WriteStreams-1:0]                base_here;
    logic          [WriteStreams-1:0]                page_zero_here;

    for (genvar s = 0; s < WriteStreams; s++) begin : g_fields
      assign planes_here[s]    = stg_planes_i[s][c];
      assign pad_rank_here[s]  = stg_pad_rank_i[s][c];
      assign footer_here[s]    = stg_footer_i[s][c];
      assign ctx_here[s]       = stg_ctx_i[s][c];
      assign base_here[s]      = stg_base_i[s][c];
      assign page_zero_here[s] = stg_page_zero_i[s][c];
    end

    hsw_alloc_beat u_beat (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .footer_base_i  (footer_base_i),
        .commit_write_i (commit_real_i && (commit_ppa_i.die[ChannelWidth-1:0] == ChannelWidth'(c))),
        .commit_addr_i  (commit_payload_addr),
        .commit_unit_i  (commit_unit),
        .bind_write_i   (sys_bind_i && (sys_bind_ppa_i.die[ChannelWidth-1:0] == ChannelWidth'(c))),
        .bind_addr_i    (bind_payload_addr),
        .bind_unit_i    (sys_bind_unit_i),
        .stg_rd_valid_i (stg_rd_valid_i[c]),
        .stg_rd_id_i    (stg_rd_id_i[c]),
        .stg_rd_unit_i  (stg_rd_unit_i[c]),
        .stg_rd_data_o  (stg_rd_data_o[c]),
        .ftr_rd_req_i   (ftr_rd_req && (ftr_rd_channel == ChannelWidth'(c))),
        .ftr_rd_addr_i  (ftr_rd_addr),
        .payload_o      (payload[c]),
        .stg_planes_i   (planes_here),
        .stg_pad_rank_i (pad_rank_here),
        .stg_footer_i   (footer_here),
        .stg_ctx_i      (ctx_here),
        .stg_base_i     (base_here),
        .stg_page_zero_i(page_zero_here),
        .header_i       (header_i),
        .close_seq_i    (close_seq_i),
        .slots_i        (zero_from_i)
    );

    `HSW_ASSERT(
        StgReadChannel,
        stg_rd_valid_i[c] |-> stg_rd_id_i[c][StageIdWidth-1-:ChannelWidth] == ChannelWidth'(c))
  end

  always_ff @(posedge clk_i) begin
    if (ftr_rd_req) ftr_rd_channel_q <= ftr_rd_channel;
  end

  // ---------------------------------------------------------------------------------------------------------------
  // Footer staging writer
  logic [1:0] ftr_stream;
  logic [NumPlanes-1:0] cpl_ok;

  // A dropped plane was never programmed, so its units count as lost, but only a plane that reported a failure is
  // retired and drops out of the superblock
  assign ftr_stream = stream_of(ftr_query_id_o);
  for (genvar p = 0; p < NumPlanes; p++) begin : g_cpl_ok
    assign cpl_ok[p] = ((cpl_i.result == FopOk) || (cpl_i.plane_result[p] == FopOk)) && !cpl_drop_i[cpl_stream_i][p];
    assign cpl_failed_planes_o[p] = (cpl_i.result != FopOk) && (cpl_i.plane_result[p] != FopOk) &&
                                  cpl_planes_i[cpl_stream_i][p] && !cpl_drop_i[cpl_stream_i][p];
  end

  // Failed planes of a completed program, one cycle later, to the stream that owns the die-page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_o <= 1'b0;
    end else begin
      fail_valid_o <= cpl_valid_i && (cpl_failed_planes_o != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_i) begin
      fail_stream_o <= cpl_stream_i;
      fail_id_o     <= cpl_i.stage_id;
      fail_sb_o     <= cpl_block_i[cpl_stream_i];
      fail_planes_o <= cpl_failed_planes_o;
    end
  end

  hsw_alloc_footer u_footer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .footer_base_i   (footer_base_i),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_id_i        (cpl_i.stage_id),
      .cpl_ok_i        (cpl_ok),
      .query_id_o      (ftr_query_id_o),
      .query_footer_i  (ftr_footer_i[ftr_stream]),
      .query_ctx_i     (ftr_ctx_i[ftr_stream]),
      .query_base_i    (ftr_base_i[ftr_stream]),
      .query_block_i   (ftr_block_i[ftr_stream]),
      .query_page_i    (ftr_page_i[ftr_stream]),
      .query_planes_i  (ftr_planes_i[ftr_stream]),
      .query_pad_rank_i(ftr_pad_rank_i[ftr_stream]),
      .query_held_i    (rpl_walk_held),
      .zero_pending_i  (zero_pending_i),
      .zero_from_i     (zero_from_i),
      .zero_units_i    (footer_units_i),
      .zero_take_o     (zero_take_o),
      .zero_stream_o   (zero_stream_o),
      .zero_ctx_o      (zero_ctx_o),
      .stg_busy_i      (stg_rd_valid_i),
      .rd_req_o        (ftr_rd_req),
      .rd_channel_o    (ftr_rd_channel),
      .rd_addr_o       (ftr_rd_addr),
      .rd_data_i       (payload[ftr_rd_channel_q]),
      .footed_valid_o  (footed_o),
      .footed_id_o     (footed_id_o),
      .footed_release_o(footed_release_o),
      .done_valid_o    (ftr_done_o),
      .done_stream_o   (ftr_done_stream_o),
      .done_footer_o   (ftr_done_footer_o),
      .done_ctx_o      (ftr_done_ctx_o),
      .writes_idle_o   (writes_idle_o),
      .lost_room_i     (lost_room),
      .room_units_i    (room_units),
      .lost_valid_o    (lost_valid),
      .lost_o          (lost_unit),
      .walked_fail_o   (walked_fail),
      .sys_cpl_valid_o (sys_cpl_valid_o),
      .sys_cpl_o       (sys_cpl_o),
      .dram_req_valid_o(dram_req_valid_o),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (dram_req_o),
      .dram_w_valid_o  (dram_w_valid_o),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (dram_w_o),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i),
      .dram_b_i        (dram_b_i)
  );

  // ---------------------------------------------------------------------------------------------------------------
  // Handles and the staged-buffer lookup
  handle_t                         handle_rdata;
  logic                            rel_rd_req;
  logic    [HandleAddrWidth-1:0]   rel_rd_addr;
  logic                            rpl_hit;
  handle_t                         rpl_hit_handle;
  logic [$clog2(ReplaceDepth)-1:0] rpl_hit_idx;
  logic                            rpl_pin;

  hsw_alloc_lookup u_lookup (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_write_i    (commit_real_i),
      .commit_addr_i     ({commit_id_i, commit_ppa_i.plane, commit_ppa_i.unit}),
      .commit_handle_i   (commit_i.handle),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_ppa_i      (lookup_ppa_i),
      .lookup_rsp_valid_o(lookup_rsp_valid_o),
      .lookup_rsp_o      (lookup_rsp_o),
      .lookup_q_o        (lookup_q),
      .lookup_ppa_o      (lookup_ppa_q),
      .lookup_local_o    (lookup_local_o),
      .lookup_live_i     (lookup_live_i),
      .lookup_held_i     (lookup_held_i),
      .lookup_block_i    (lookup_block_i),
      .lookup_page_i     (lookup_page_i),
      .lookup_planes_i   (lookup_planes_i),
      .lookup_bound_i    (lookup_bound_i),
      .pin_o             (pin_o),
      .releasing_i       (releasing),
      .releasing_id_i    (releasing_id),
      .releasing_lost_i  (releasing_lost),
      .rpl_hit_i         (rpl_hit),
      .rpl_handle_i      (rpl_hit_handle),
      .rpl_idx_i         (rpl_hit_idx),
      .rpl_pin_o         (rpl_pin),
      .rel_rd_req_i      (rel_rd_req),
      .rel_rd_addr_i     (rel_rd_addr),
      .rel_rd_data_o     (handle_rdata)
  );

  // ---------------------------------------------------------------------------------------------------------------
  // Release
  logic [1:0] rel_stream;
  logic       unpin_push;
  stage_id_t  unpin_push_id;

  // Footer and system die-pages hold no buffers, so the footer writer releases them
  assign rel_stream = stream_of(rel_query_id_o);

  assign cpl_lost_o   = cpl_data_i ? (~cpl_ok & cpl_planes_i[cpl_stream_i]) : '0;
  assign cpl_failed_o = cpl_valid_i && (cpl_lost_o != '0) && (cpl_pad_rank_i[cpl_stream_i] != '0);

  // Retirements: every failed program, data or not, queues the planes that reported a failure
  hsw_alloc_retire u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fail_valid_i  (cpl_valid_i && (cpl_failed_planes_o != '0)),
      .fail_sb_i     (cpl_block_i[cpl_stream_i]),
      .fail_die_i    ({cpl_i.stage_id[DieInChannelWidth:1], cpl_i.stage_id[StageIdWidth-1-:ChannelWidth]}),
      .fail_page_i   (cpl_page_i[cpl_stream_i]),
      .fail_planes_i (cpl_failed_planes_o),
      .retire_valid_o(retire_valid_o),
      .retire_ready_i(retire_ready_i),
      .retire_o      (retire_o)
  );

  // Re-placement buffer and its CAS
  hsw_alloc_replace u_replace (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fail_valid_i   (cpl_failed_o),
      .fail_stream_i  (cpl_stream_i),
      .walked_i       (walked_fail),
      .walked_stream_i(ftr_done_stream_o),
      .lost_valid_i   (lost_valid),
      .lost_i         (lost_unit),
      .lost_room_o    (lost_room),
      .room_units_o   (room_units),
      .source_clear_a_i(hold_footed_clear_i != '0),
      .source_a_i     (footed_id_o),
      .source_clear_b_i(hold_unpin_clear_i != '0),
      .source_b_i     (unpin_stage_id_i),
      .req_valid_o    (rpl_req_valid_o),
      .req_ready_i    (rpl_req_ready_i),
      .req_o          (rpl_req_o),
      .rsp_valid_i    (rpl_rsp_valid_i),
      .rsp_i          (rpl_rsp_i),
      .seq_cur_i      (seq_cur_i),
      .lookup_valid_i (lookup_q),
      .lookup_ppa_i   (lookup_ppa_q),
      .lookup_hit_o   (rpl_hit),
      .lookup_handle_o(rpl_hit_handle),
      .lookup_idx_o   (rpl_hit_idx),
      .pin_valid_i    (rpl_pin),
      .unpin_valid_i  (unpin_valid_i && (stream_of(unpin_stage_id_i) == 2'(StreamSys))),
      .unpin_idx_i    ($clog2(ReplaceDepth)'(local_of(unpin_stage_id_i))),
      .rel_query_id_i (rel_query_id_o),
      .rel_held_o     (rpl_rel_held),
      .rel_retry_valid_o(rel_retry_valid),
      .rel_retry_ready_i(rel_retry_ready),
      .rel_retry_id_o (rel_retry_id),
      .walk_id_i      (ftr_query_id_o),
      .walk_held_o    (rpl_walk_held),
      .drop_valid_o   (drop_valid),
      .drop_ready_i   (drop_ready),
      .drop_host_o    (drop_host),
      .drop_handle_o  (drop_handle),
      .first_open_i   (first_open_i),
      .all_candidate_i(all_capped_i),
      .hold_host_o    (rpl_hold_host_o),
      .hold_all_o     (rpl_hold_all_o),
      .pad_o          (rpl_pad_o[DataStreams-1:0]),
      .waiting_o      (rpl_waiting_o[DataStreams-1:0])
  );

  // The system stream re-places nothing
  assign rpl_pad_o[StreamSys]     = 1'b0;
  assign rpl_waiting_o[StreamSys] = 1'b0;
  // A re-placement's retry takes the unpin queue in a cycle without an unpin. It pushes only when taken, because
  // the unpin id of a cycle that releases nothing may name a re-placement entry.
  assign rel_retry_ready = !unpin_valid_i;
  assign rel_retry_take = rel_retry_valid && rel_retry_ready;
  assign unpin_push = (unpin_release_i != '0) || rel_retry_take;
  assign unpin_push_id = unpin_valid_i ? unpin_stage_id_i : rel_retry_id;

  hsw_alloc_release u_release (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cpl_valid_i        (cpl_valid_i),
      .cpl_data_i         (cpl_data_i),
      .cpl_id_i           (cpl_i.stage_id),
      .cpl_lost_i         (cpl_lost_o),
      .unpin_push_i       (unpin_push),
      .unpin_id_i         (unpin_push_id),
      .query_id_o         (rel_query_id_o),
      .query_programmed_i (rel_programmed_i[rel_stream]),
      .query_released_i   (rel_released_i[rel_stream]),
      .query_pinned_i     (rel_pinned_i[rel_stream] || rpl_rel_held),
      .query_planes_i     (rel_planes_i[rel_stream]),
      .query_pad_rank_i   (rel_pad_rank_i[rel_stream]),
      .drop_valid_i       (drop_valid),
      .drop_ready_o       (drop_ready),
      .drop_host_i        (drop_host),
      .drop_handle_i      (drop_handle),
      .dequeue_valid_o    (rel_dequeue_o),
      .dequeue_id_o       (rel_dequeue_id_o),
      .done_valid_o       (rel_done_o),
      .done_id_o          (rel_done_id_o),
      .releasing_o        (releasing),
      .releasing_id_o     (releasing_id),
      .releasing_lost_o   (releasing_lost),
      .lookup_busy_i      (lookup_q),
      .lookup_local_i     (lookup_local_o),
      .rd_req_o           (rel_rd_req),
      .rd_addr_o          (rel_rd_addr),
      .rd_data_i          (handle_rdata),
      .rel_valid_o        (rel_valid_o),
      .rel_ready_i        (rel_ready_i),
      .rel_handle_o       (rel_handle_o),
      .gcbuf_free_valid_o (gcbuf_free_valid_o),
      .gcbuf_free_handle_o(gcbuf_free_handle_o)
  );

  logic unused_commit;
  assign unused_commit = ^{commit_i.kind, commit_i.old_ppa, commit_i.new_ppa, commit_i.stream, commit_i.fua,
                           commit_ppa_i.block, commit_ppa_i.page};

  // Checks
  `HSW_ASSERT(FailOnCompletion, fail_valid_o |-> $past(cpl_valid_i))
  `HSW_ASSERT(ReleaseNotHeld, rel_done_o |-> !rpl_rel_held)
  `HSW_ASSERT(UnpinOrRetry, !((unpin_release_i != '0) && rel_retry_take))
  `HSW_ASSERT(UnpinPushData, unpin_push |-> stream_of(unpin_push_id) < 2'(DataStreams))
  `HSW_ASSERT_KNOWN(CplValidKnown, cpl_valid_i)

endmodule
