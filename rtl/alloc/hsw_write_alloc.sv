// Write-point allocator and stripe builder
//
// Every write stream (host, GC, cold when built, and system) owns an open superblock and a pre-opened next one. The
// data streams publish the next slots of their walk to map update, and commit records write their handle, LBA and
// sequence into the staging entry in the commit cycle. The system stream binds units from its own port instead. A
// die-page goes to the scheduler as one program once all its units are bound or padded (flush and FUA pad the host
// stream at once, a system unit with flush its own stream, and the erase barrier and the checkpoint pad each stream
// once it has been quiet for BarrierIdle cycles). After the program, buffers go back to intake or the GC engine once
// no read holds them, the die-page's footer entries go to DRAM staging, and the durability watermarks follow the
// oldest unprogrammed die-page of each data stream, capped by the journal. A superblock closes when its footer
// die-pages, programmed from staging, have completed. Data units of a failed plane keep their buffers and are placed
// again by CAS from the re-placement buffer, and the watermarks of the streams concerned wait meanwhile.
module hsw_write_alloc
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
#(
    parameter bit HotColdEn = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic ready_i,
    input logic sys_only_i,

    // Slots to map update
    output logic [NumStreams-1:0][SlotCountWidth-1:0] slot_count_o,
    output ppa_t [NumStreams-1:0]                     slot_ppa_o,
    input  logic [NumStreams-1:0]                     slot_pop_i,
    output logic [NumStreams-1:0]                     slot_hold_o,
    input  logic [NumStreams-1:0]                     slot_busy_i,

    // Commit records
    input logic        commit_valid_i,
    input commit_rec_t commit_i,
    input seq_t        seq_cur_i,

    // Superblock manager
    output logic          sb_req_valid_o,
    input  logic          sb_req_ready_i,
    output stream_e       sb_req_stream_o,
    output logic          sb_req_failure_o,
    input  logic          sb_grant_valid_i,
    input  sb_grant_t     sb_grant_i,
    output logic          sb_first_valid_o,
    output sb_seq_evt_t   sb_first_o,
    output logic          sb_close_valid_o,
    output sb_close_evt_t sb_close_o,

    // Programs to the scheduler
    output logic                                          prog_valid_o,
    input  logic                                          prog_ready_i,
    output prog_req_t                                     prog_o,
    input  logic                                          prog_cpl_valid_i,
    input  prog_cpl_t                                     prog_cpl_i,
    input  logic      [NumChannels-1:0]                   stg_rd_valid_i,
    input  logic      [NumChannels-1:0][StageIdWidth-1:0] stg_rd_id_i,
    input  logic      [NumChannels-1:0][UnitIdxWidth-1:0] stg_rd_unit_i,
    output fop_unit_t [NumChannels-1:0]                   stg_rd_data_o,

    // Staged-buffer lookup for reads
    input  logic                               lookup_valid_i,
    input  ppa_t                               lookup_ppa_i,
    output logic                               lookup_rsp_valid_o,
    output buf_lookup_rsp_t                    lookup_rsp_o,
    input  logic                               unpin_valid_i,
    input  logic            [StageIdWidth-1:0] unpin_stage_id_i,

    // Buffer release
    output logic    rel_valid_o,
    input  logic    rel_ready_i,
    output handle_t rel_handle_o,
    output logic    gcbuf_free_valid_o,
    output handle_t gcbuf_free_handle_o,

    // System-unit port
    input  logic          sys_req_valid_i,
    output logic          sys_req_ready_o,
    input  sys_unit_req_t sys_req_i,
    output logic          sys_cpl_valid_o,
    output sys_unit_cpl_t sys_cpl_o,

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

    // Pads and durability
    input  logic pad_req_i,
    input  logic barrier_pad_i,
    input  logic ckpt_pad_i,
    input  logic pad_gc_i,
    input  logic pad_cold_i,
    output logic [RankWidth:0] gc_open_units_o,
    input  logic cap_valid_i,
    input  seq_t cap_seq_i,
    output seq_t host_durable_o,
    output seq_t all_durable_o,

    // Retirement of failed planes
    output logic        retire_valid_o,
    input  logic        retire_ready_i,
    output retire_rec_t retire_o,

    // Re-placement CAS to the map engine
    output logic     rpl_req_valid_o,
    input  logic     rpl_req_ready_i,
    output map_req_t rpl_req_o,
    input  logic     rpl_rsp_valid_i,
    input  map_rsp_t rpl_rsp_i,

    output stat_inc_t stat_o,
    output logic      exc_valid_o,
    output exc_t      exc_o
);

  `include "hsw_assert.svh"

  localparam logic [WriteStreams-1:0] StreamBuilt = {1'b1, HotColdEn, 2'b11};

  // ---------------------------------------------------------------------------------------------------------------
  // Program completions, the scheduler's and those of die-pages that lost every plane
  logic                 cpl_valid;
  prog_cpl_t            cpl;
  logic [1:0]           cpl_stream;
  logic [NumPlanes-1:0] cpl_lost;
  logic                 cpl_failed;

  // ---------------------------------------------------------------------------------------------------------------
  // Per-stream wires
  logic          [WriteStreams-1:0]                                  stream_enable;
  logic          [WriteStreams-1:0]                                  want_sb;
  logic          [WriteStreams-1:0][SlotCountWidth-1:0]              slot_count;
  ppa_t          [WriteStreams-1:0]                                  slot_ppa;
  logic          [WriteStreams-1:0]                                  slot_pop;
  logic          [WriteStreams-1:0]                                  slot_hold;
  logic          [WriteStreams-1:0]                                  slot_busy;
  rank_t         [WriteStreams-1:0]                                  open_units;
  logic          [WriteStreams-1:0]                                  stream_commit;
  logic          [WriteStreams-1:0]                                  issue_valid;
  local_t        [WriteStreams-1:0]                                  issue_local;
  sb_id_t        [WriteStreams-1:0]                                  issue_block;
  logic          [WriteStreams-1:0][   PageWidth-1:0]                issue_page;
  logic          [WriteStreams-1:0][   NumPlanes-1:0]                issue_planes;
  logic          [WriteStreams-1:0]                                  issue_take;
  logic          [WriteStreams-1:0]                                  stream_cpl;
  sb_id_t        [WriteStreams-1:0]                                  cpl_block;
  logic          [WriteStreams-1:0][   PageWidth-1:0]                cpl_page;
  logic          [WriteStreams-1:0][   NumPlanes-1:0]                cpl_planes;
  rank_t         [WriteStreams-1:0]                                  cpl_pad_rank;
  logic          [WriteStreams-1:0]                                  cpl_footer;
  logic          [WriteStreams-1:0][   NumPlanes-1:0]                cpl_drop;
  logic          [WriteStreams-1:0]                                  hold_footed_clear;
  logic          [WriteStreams-1:0]                                  hold_unpin_clear;
  logic          [WriteStreams-1:0]                                  stream_pin;
  logic          [WriteStreams-1:0]                                  stream_unpin;
  logic          [WriteStreams-1:0]                                  unpin_release;
  logic          [WriteStreams-1:0]                                  rel_programmed;
  logic          [WriteStreams-1:0]                                  rel_released;
  logic          [WriteStreams-1:0]                                  rel_pinned;
  logic          [WriteStreams-1:0][   NumPlanes-1:0]                rel_planes;
  rank_t         [WriteStreams-1:0]                                  rel_pad_rank;
  logic          [WriteStreams-1:0]                                  stream_dequeue;
  logic          [WriteStreams-1:0]                                  stream_done;
  logic          [WriteStreams-1:0]                                  lookup_live;
  sb_id_t        [WriteStreams-1:0]                                  lookup_block;
  logic          [WriteStreams-1:0][   PageWidth-1:0]                lookup_page;
  logic          [WriteStreams-1:0][   NumPlanes-1:0]                lookup_planes;
  rank_t         [WriteStreams-1:0]                                  lookup_bound;
  logic          [WriteStreams-1:0][   NumPlanes-1:0]                lookup_held;
  logic          [WriteStreams-1:0][ NumChannels-1:0][NumPlanes-1:0] stg_planes;
  rank_t         [WriteStreams-1:0][ NumChannels-1:0]                stg_pad_rank;
  logic          [WriteStreams-1:0][ NumChannels-1:0]                stg_footer;
  ctx_t          [WriteStreams-1:0][ NumChannels-1:0]                stg_ctx;
  sb_units_t     [WriteStreams-1:0][ NumChannels-1:0]                stg_base;
  logic          [WriteStreams-1:0][ NumChannels-1:0]                stg_page_zero;
  logic          [WriteStreams-1:0]                                  ftr_footer;
  ctx_t          [WriteStreams-1:0]                                  ftr_ctx;
  sb_units_t     [WriteStreams-1:0]                                  ftr_base;
  sb_id_t        [WriteStreams-1:0]                                  ftr_block;
  logic          [WriteStreams-1:0][   PageWidth-1:0]                ftr_page;
  logic          [WriteStreams-1:0][   NumPlanes-1:0]                ftr_planes;
  rank_t         [WriteStreams-1:0]                                  ftr_pad_rank;
  logic          [WriteStreams-1:0]                                  stream_footed;
  stage_id_t                                                         ftr_query_id;
  seq_t          [WriteStreams-1:0]                                  first_open;
  logic          [WriteStreams-1:0]                                  first_valid;
  sb_seq_evt_t   [WriteStreams-1:0]                                  first_evt;
  seq_t          [WriteStreams-1:0][  SbContexts-1:0]                ctx_close_seq;
  sb_header_t    [WriteStreams-1:0][  SbContexts-1:0]                header;
  footer_units_t [WriteStreams-1:0][  SbContexts-1:0]                footer_units;
  logic          [WriteStreams-1:0][  SbContexts-1:0]                zero_pending;
  sb_units_t     [WriteStreams-1:0][  SbContexts-1:0]                zero_from;
  logic          [WriteStreams-1:0][  SbContexts-1:0]                writes_idle;
  logic          [WriteStreams-1:0]                                  stream_ftr_done;
  logic          [WriteStreams-1:0]                                  stream_zero_take;
  logic          [WriteStreams-1:0]                                  close_valid;
  sb_id_t        [WriteStreams-1:0]                                  close_sb;
  seq_t          [WriteStreams-1:0]                                  close_seq;
  logic          [WriteStreams-1:0]                                  close_ready;

  // Superblock opener
  logic                                                          install_valid;
  logic        [            1:0]                                 install_stream;
  sb_id_t                                                        install_sb;
  bad_mask_t                                                     install_bad;
  sb_units_t                                                     install_capacity;
  footer_units_t                                                 install_footer;
  erase_count_t                                                  install_erase;
  seq_t                                                          install_open_seq;

  hsw_alloc_sb_open u_open (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (ready_i),
      .sys_only_i        (sys_only_i),
      .channels_i        (cfg_i.channels),
      .dies_i            (cfg_i.dies_per_channel),
      .pages_i           (cfg_i.pages_per_block),
      .want_i            (want_sb),
      .sb_req_valid_o    (sb_req_valid_o),
      .sb_req_ready_i    (sb_req_ready_i),
      .sb_req_stream_o   (sb_req_stream_o),
      .sb_grant_valid_i  (sb_grant_valid_i),
      .sb_grant_i        (sb_grant_i),
      .install_valid_o   (install_valid),
      .install_stream_o  (install_stream),
      .install_sb_o      (install_sb),
      .install_bad_o     (install_bad),
      .install_capacity_o(install_capacity),
      .install_footer_o  (install_footer),
      .install_erase_o   (install_erase),
      .install_open_seq_o(install_open_seq)
  );

  // A stream that still has units to re-place may take the reserve, and so may the system stream of a checkpoint
  // before READY, since that checkpoint then releases the system superblocks of the one before it
  logic [WriteStreams-1:0] rpl_waiting;

  assign sb_req_failure_o = rpl_waiting[sb_req_stream_o] || sys_only_i;

  // ---------------------------------------------------------------------------------------------------------------
  // Commit decode
  ppa_fields_t commit_ppa;
  logic        commit_real;
  stage_id_t   commit_id;

  assign commit_ppa = ppa_fields_t'(commit_i.new_ppa);
  assign commit_real = commit_valid_i && ((commit_i.kind == CommitWrite) || (commit_i.kind == CommitReloc)) &&
                       (commit_i.new_ppa != PpaUnmapped) && (commit_i.new_ppa != PpaUncorrectable) &&
                       (commit_i.stream != StreamSys);
  assign commit_id = stage_id_of(local_of_ppa(commit_ppa), commit_i.stream);

  // Completion side wires
  logic                           cpl_data;
  local_t                         lookup_local;
  stage_id_t                      rel_query_id;
  logic                           rel_dequeue;
  stage_id_t                      rel_dequeue_id;
  logic                           rel_done;
  stage_id_t                      rel_done_id;
  logic      [WriteStreams-1:0]   rpl_pad;
  logic                           rpl_hold_host;
  logic                           rpl_hold_all;
  seq_t                           all_capped;
  logic                           fail_valid;
  logic      [             1:0]   fail_stream;
  stage_id_t                      fail_id;
  sb_id_t                         fail_sb;
  logic      [   NumPlanes-1:0]   fail_planes;
  logic      [   NumPlanes-1:0]   cpl_failed_planes;
  seq_t                           seq_next;
  local_t    [ NumChannels-1:0]   stg_local;

  for (genvar c = 0; c < NumChannels; c++) begin : g_stg_local
    assign stg_local[c] = local_of(stg_rd_id_i[c]);
  end

  // ---------------------------------------------------------------------------------------------------------------
  // System-unit binds
  logic        sys_bind;
  ppa_t        sys_bind_ppa;
  stage_unit_t sys_bind_unit;
  logic        sys_flush;
  logic        sys_active;

  hsw_alloc_sys u_sys (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (sys_req_valid_i),
      .req_ready_o     (sys_req_ready_o),
      .req_i           (sys_req_i),
      .slot_count_i    (slot_count[StreamSys]),
      .slot_ppa_i      (slot_ppa[StreamSys]),
      .slot_hold_i     (slot_hold[StreamSys]),
      .slot_pop_o      (slot_pop[StreamSys]),
      .commit_write_i  (commit_real),
      .commit_channel_i(commit_ppa.die[ChannelWidth-1:0]),
      .bind_valid_o    (sys_bind),
      .bind_ppa_o      (sys_bind_ppa),
      .bind_unit_o     (sys_bind_unit),
      .pad_req_o       (sys_flush),
      .active_o        (sys_active)
  );

  // Map update sees the data streams only
  for (genvar s = 0; s < DataStreams; s++) begin : g_map_slots
    assign slot_count_o[s] = slot_count[s];
    assign slot_ppa_o[s]   = slot_ppa[s];
    assign slot_hold_o[s]  = slot_hold[s];
    assign slot_pop[s]     = slot_pop_i[s];
    assign slot_busy[s]    = slot_busy_i[s];
  end

  assign slot_count_o[StreamSys] = '0;
  assign slot_ppa_o[StreamSys]   = '0;
  assign slot_hold_o[StreamSys]  = 1'b0;
  assign slot_busy[StreamSys]    = 1'b0;

  // Units bound in the partly filled GC-side die-pages, which hold GC buffers until they are programmed
  assign gc_open_units_o = (RankWidth + 1)'(open_units[StreamGc]) +
                           (HotColdEn ? (RankWidth + 1)'(open_units[StreamCold]) : '0);

  // ---------------------------------------------------------------------------------------------------------------
  // Write streams
  ppa_fields_t sys_bind_fields;
  logic        ftr_done;
  logic [1:0]  ftr_done_stream;
  logic        ftr_done_footer;
  ctx_t        ftr_done_ctx;
  logic        zero_take;
  logic [1:0]  zero_stream;
  ctx_t        zero_ctx;
  logic        footed;
  stage_id_t   footed_id;
  logic        footed_release;

  assign sys_bind_fields = ppa_fields_t'(sys_bind_ppa);

  for (genvar s = 0; s < WriteStreams; s++) begin : g_stream
    logic        install_here;
    logic        pad_now;
    ppa_fields_t bank_commit_ppa;
    seq_t        bank_commit_seq;

    assign stream_enable[s] = (s == StreamSys) ? sys_active : StreamBuilt[s];
    assign install_here = install_valid && (install_stream == 2'(s));
    // Flush and FUA pad the host stream at once, a system unit with flush its own stream, a replacement that may
    // sit in a partly filled die-page its stream, and the GC engine its GC or cold stream when the pool is stuck
    assign pad_now = ((s == StreamHost) && pad_req_i) || ((s == StreamSys) && sys_flush) ||
                     ((s != StreamSys) && rpl_pad[s]) || ((s == StreamGc) && pad_gc_i) ||
                     ((s == StreamCold) && pad_cold_i);

    if (s == StreamSys) begin : g_sys_bind
      assign stream_commit[s] = sys_bind;
      assign bank_commit_ppa  = sys_bind_fields;
      assign bank_commit_seq  = sys_bind_unit.seq;
    end else begin : g_commit
      assign stream_commit[s] = commit_real && (commit_i.stream == stream_e'(s));
      assign bank_commit_ppa  = commit_ppa;
      assign bank_commit_seq  = commit_i.seq;
    end

    assign stream_cpl[s]       = cpl_valid && (stream_of(cpl.stage_id) == 2'(s));
    // A system-stream id marks a hit in the re-placement buffer, which holds no pin
    assign stream_unpin[s]     = unpin_valid_i && (stream_of(unpin_stage_id_i) == 2'(s)) && (s != StreamSys);
    assign stream_dequeue[s]   = rel_dequeue && (stream_of(rel_dequeue_id) == 2'(s));
    assign stream_done[s]      = rel_done && (stream_of(rel_done_id) == 2'(s));
    assign stream_footed[s]    = footed && (stream_of(footed_id) == 2'(s));
    assign stream_ftr_done[s]  = ftr_done && (ftr_done_stream == 2'(s));
    assign stream_zero_take[s] = zero_take && (zero_stream == 2'(s));

    hsw_alloc_stream u_stream (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .enable_i          (stream_enable[s]),
        .channels_i        (cfg_i.channels),
        .dies_i            (cfg_i.dies_per_channel),
        .pages_i           (cfg_i.pages_per_block),
        .seq_cur_i         (seq_cur_i),
        .seq_next_i        (seq_next),
        .want_sb_o         (want_sb[s]),
        .install_valid_i   (install_here),
        .install_sb_i      (install_sb),
        .install_bad_i     (install_bad),
        .install_capacity_i(install_capacity),
        .install_footer_i  (install_footer),
        .install_erase_i   (install_erase),
        .install_open_seq_i(install_open_seq),
        .slot_count_o      (slot_count[s]),
        .slot_ppa_o        (slot_ppa[s]),
        .slot_pop_i        (slot_pop[s]),
        .pad_now_i         (pad_now),
        .quiet_pad_i       (barrier_pad_i || ckpt_pad_i),
        .slot_hold_o       (slot_hold[s]),
        .open_units_o      (open_units[s]),
        .slot_busy_i       (slot_busy[s]),
        .commit_valid_i    (stream_commit[s]),
        .commit_ppa_i      (bank_commit_ppa),
        .commit_seq_i      (bank_commit_seq),
        .issue_valid_o     (issue_valid[s]),
        .issue_local_o     (issue_local[s]),
        .issue_block_o     (issue_block[s]),
        .issue_page_o      (issue_page[s]),
        .issue_planes_o    (issue_planes[s]),
        .issue_take_i      (issue_take[s]),
        .cpl_valid_i       (stream_cpl[s]),
        .cpl_local_i       (local_of(cpl.stage_id)),
        .cpl_block_o       (cpl_block[s]),
        .cpl_page_o        (cpl_page[s]),
        .cpl_planes_o      (cpl_planes[s]),
        .cpl_pad_rank_o    (cpl_pad_rank[s]),
        .cpl_footer_o      (cpl_footer[s]),
        .cpl_drop_o        (cpl_drop[s]),
        .cpl_hold_i        (cpl_failed),
        .hold_footed_clear_o(hold_footed_clear[s]),
        .hold_unpin_clear_o(hold_unpin_clear[s]),
        .fail_valid_i      (fail_valid && (fail_stream == 2'(s))),
        .fail_local_i      (local_of(fail_id)),
        .fail_sb_i         (fail_sb),
        .fail_planes_i     (fail_planes),
        .pin_valid_i       (stream_pin[s]),
        .pin_local_i       (lookup_local),
        .unpin_valid_i     (stream_unpin[s]),
        .unpin_local_i     (local_of(unpin_stage_id_i)),
        .unpin_release_o   (unpin_release[s]),
        .rel_local_i       (local_of(rel_query_id)),
        .rel_programmed_o  (rel_programmed[s]),
        .rel_released_o    (rel_released[s]),
        .rel_pinned_o      (rel_pinned[s]),
        .rel_planes_o      (rel_planes[s]),
        .rel_pad_rank_o    (rel_pad_rank[s]),
        .dequeue_valid_i   (stream_dequeue[s]),
        .dequeue_local_i   (local_of(rel_dequeue_id)),
        .rel_done_valid_i  (stream_done[s]),
        .rel_done_local_i  (local_of(rel_done_id)),
        .lookup_local_i    (lookup_local),
        .lookup_live_o     (lookup_live[s]),
        .lookup_block_o    (lookup_block[s]),
        .lookup_page_o     (lookup_page[s]),
        .lookup_planes_o   (lookup_planes[s]),
        .lookup_bound_o    (lookup_bound[s]),
        .lookup_held_o     (lookup_held[s]),
        .cpl_lost_i        (cpl_lost),
        .stg_local_i       (stg_local),
        .stg_planes_o      (stg_planes[s]),
        .stg_pad_rank_o    (stg_pad_rank[s]),
        .stg_footer_o      (stg_footer[s]),
        .stg_ctx_o         (stg_ctx[s]),
        .stg_base_o        (stg_base[s]),
        .stg_page_zero_o   (stg_page_zero[s]),
        .ftr_local_i       (local_of(ftr_query_id)),
        .ftr_footer_o      (ftr_footer[s]),
        .ftr_ctx_o         (ftr_ctx[s]),
        .ftr_base_o        (ftr_base[s]),
        .ftr_block_o       (ftr_block[s]),
        .ftr_page_o        (ftr_page[s]),
        .ftr_planes_o      (ftr_planes[s]),
        .ftr_pad_rank_o    (ftr_pad_rank[s]),
        .footed_valid_i    (stream_footed[s]),
        .footed_local_i    (local_of(footed_id)),
        .footed_release_i  (footed_release),
        .done_valid_i      (stream_ftr_done[s]),
        .done_footer_i     (ftr_done_footer),
        .done_ctx_i        (ftr_done_ctx),
        .writes_idle_i     (writes_idle[s]),
        .zero_pending_o    (zero_pending[s]),
        .zero_from_o       (zero_from[s]),
        .footer_units_o    (footer_units[s]),
        .zero_take_i       (stream_zero_take[s]),
        .zero_ctx_i        (zero_ctx),
        .header_o          (header[s]),
        .close_seq_o       (ctx_close_seq[s]),
        .first_open_o      (first_open[s]),
        .first_valid_o     (first_valid[s]),
        .first_o           (first_evt[s]),
        .close_valid_o     (close_valid[s]),
        .close_sb_o        (close_sb[s]),
        .close_seq_out_o   (close_seq[s]),
        .close_ready_i     (close_ready[s])
    );
  end

  assign cpl_stream = stream_of(cpl.stage_id);
  assign cpl_data   = (cpl_stream != 2'(StreamSys)) && !cpl_footer[cpl_stream];
  assign stream_pin[StreamSys] = 1'b0;

  // ---------------------------------------------------------------------------------------------------------------
  // Completion side: payload, footers, lookup, release and failed planes
  hsw_alloc_completion u_completion (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .footer_base_i      (cfg_i.footer_base),
      .seq_cur_i          (seq_cur_i),
      .commit_real_i      (commit_real),
      .commit_i           (commit_i),
      .commit_ppa_i       (commit_ppa),
      .commit_id_i        (commit_id),
      .sys_bind_i         (sys_bind),
      .sys_bind_ppa_i     (sys_bind_fields),
      .sys_bind_unit_i    (sys_bind_unit),
      .stg_rd_valid_i     (stg_rd_valid_i),
      .stg_rd_id_i        (stg_rd_id_i),
      .stg_rd_unit_i      (stg_rd_unit_i),
      .stg_rd_data_o      (stg_rd_data_o),
      .stg_planes_i       (stg_planes),
      .stg_pad_rank_i     (stg_pad_rank),
      .stg_footer_i       (stg_footer),
      .stg_ctx_i          (stg_ctx),
      .stg_base_i         (stg_base),
      .stg_page_zero_i    (stg_page_zero),
      .header_i           (header),
      .close_seq_i        (ctx_close_seq),
      .cpl_valid_i        (cpl_valid),
      .cpl_i              (cpl),
      .cpl_stream_i       (cpl_stream),
      .cpl_data_i         (cpl_data),
      .cpl_block_i        (cpl_block),
      .cpl_page_i         (cpl_page),
      .cpl_planes_i       (cpl_planes),
      .cpl_pad_rank_i     (cpl_pad_rank),
      .cpl_drop_i         (cpl_drop),
      .cpl_failed_planes_o(cpl_failed_planes),
      .cpl_lost_o         (cpl_lost),
      .cpl_failed_o       (cpl_failed),
      .fail_valid_o       (fail_valid),
      .fail_stream_o      (fail_stream),
      .fail_id_o          (fail_id),
      .fail_sb_o          (fail_sb),
      .fail_planes_o      (fail_planes),
      .ftr_query_id_o     (ftr_query_id),
      .ftr_footer_i       (ftr_footer),
      .ftr_ctx_i          (ftr_ctx),
      .ftr_base_i         (ftr_base),
      .ftr_block_i        (ftr_block),
      .ftr_page_i         (ftr_page),
      .ftr_planes_i       (ftr_planes),
      .ftr_pad_rank_i     (ftr_pad_rank),
      .zero_pending_i     (zero_pending),
      .zero_from_i        (zero_from),
      .footer_units_i     (footer_units),
      .zero_take_o        (zero_take),
      .zero_stream_o      (zero_stream),
      .zero_ctx_o         (zero_ctx),
      .footed_o           (footed),
      .footed_id_o        (footed_id),
      .footed_release_o   (footed_release),
      .ftr_done_o         (ftr_done),
      .ftr_done_stream_o  (ftr_done_stream),
      .ftr_done_footer_o  (ftr_done_footer),
      .ftr_done_ctx_o     (ftr_done_ctx),
      .writes_idle_o      (writes_idle),
      .sys_cpl_valid_o    (sys_cpl_valid_o),
      .sys_cpl_o          (sys_cpl_o),
      .dram_req_valid_o   (dram_req_valid_o),
      .dram_req_ready_i   (dram_req_ready_i),
      .dram_req_o         (dram_req_o),
      .dram_w_valid_o     (dram_w_valid_o),
      .dram_w_ready_i     (dram_w_ready_i),
      .dram_w_o           (dram_w_o),
      .dram_r_valid_i     (dram_r_valid_i),
      .dram_r_i           (dram_r_i),
      .dram_b_valid_i     (dram_b_valid_i),
      .dram_b_i           (dram_b_i),
      .lookup_valid_i     (lookup_valid_i),
      .lookup_ppa_i       (lookup_ppa_i),
      .lookup_rsp_valid_o (lookup_rsp_valid_o),
      .lookup_rsp_o       (lookup_rsp_o),
      .lookup_local_o     (lookup_local),
      .lookup_live_i      (lookup_live),
      .lookup_held_i      (lookup_held),
      .lookup_block_i     (lookup_block),
      .lookup_page_i      (lookup_page),
      .lookup_planes_i    (lookup_planes),
      .lookup_bound_i     (lookup_bound),
      .pin_o              (stream_pin[DataStreams-1:0]),
      .unpin_valid_i      (unpin_valid_i),
      .unpin_stage_id_i   (unpin_stage_id_i),
      .unpin_release_i    (unpin_release),
      .hold_footed_clear_i(hold_footed_clear),
      .hold_unpin_clear_i (hold_unpin_clear),
      .rel_query_id_o     (rel_query_id),
      .rel_programmed_i   (rel_programmed),
      .rel_released_i     (rel_released),
      .rel_pinned_i       (rel_pinned),
      .rel_planes_i       (rel_planes),
      .rel_pad_rank_i     (rel_pad_rank),
      .rel_dequeue_o      (rel_dequeue),
      .rel_dequeue_id_o   (rel_dequeue_id),
      .rel_done_o         (rel_done),
      .rel_done_id_o      (rel_done_id),
      .rel_valid_o        (rel_valid_o),
      .rel_ready_i        (rel_ready_i),
      .rel_handle_o       (rel_handle_o),
      .gcbuf_free_valid_o (gcbuf_free_valid_o),
      .gcbuf_free_handle_o(gcbuf_free_handle_o),
      .retire_valid_o     (retire_valid_o),
      .retire_ready_i     (retire_ready_i),
      .retire_o           (retire_o),
      .rpl_req_valid_o    (rpl_req_valid_o),
      .rpl_req_ready_i    (rpl_req_ready_i),
      .rpl_req_o          (rpl_req_o),
      .rpl_rsp_valid_i    (rpl_rsp_valid_i),
      .rpl_rsp_i          (rpl_rsp_i),
      .first_open_i       (first_open[DataStreams-1:0]),
      .all_capped_i       (all_capped),
      .rpl_hold_host_o    (rpl_hold_host),
      .rpl_hold_all_o     (rpl_hold_all),
      .rpl_pad_o          (rpl_pad),
      .rpl_waiting_o      (rpl_waiting)
  );
  // ---------------------------------------------------------------------------------------------------------------
  // Program issue and completion
  hsw_alloc_program u_program (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_valid_i   (issue_valid),
      .issue_local_i   (issue_local),
      .issue_block_i   (issue_block),
      .issue_page_i    (issue_page),
      .issue_planes_i  (issue_planes),
      .issue_take_o    (issue_take),
      .prog_valid_o    (prog_valid_o),
      .prog_ready_i    (prog_ready_i),
      .prog_o          (prog_o),
      .prog_cpl_valid_i(prog_cpl_valid_i),
      .prog_cpl_i      (prog_cpl_i),
      .cpl_valid_o     (cpl_valid),
      .cpl_o           (cpl),
      .cpl_block_i     (cpl_block[cpl_stream]),
      .cpl_page_i      (cpl_page[cpl_stream]),
      .cpl_planes_i    (cpl_planes[cpl_stream]),
      .cpl_pad_rank_i  (cpl_pad_rank[cpl_stream]),
      .cpl_drop_i      (cpl_drop[cpl_stream]),
      .cpl_data_i      (cpl_data),
      .cpl_failed_i    (cpl_failed_planes),
      .stat_o          (stat_o),
      .exc_valid_o     (exc_valid_o),
      .exc_o           (exc_o)
  );

  // ---------------------------------------------------------------------------------------------------------------
  // Superblock events
  hsw_alloc_sb_events u_sb_events (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .first_valid_i   (first_valid[DataStreams-1:0]),
      .first_i         (first_evt[DataStreams-1:0]),
      .close_valid_i   (close_valid),
      .close_sb_i      (close_sb),
      .close_seq_i     (close_seq),
      .close_ready_o   (close_ready),
      .sb_first_valid_o(sb_first_valid_o),
      .sb_first_o      (sb_first_o),
      .sb_close_valid_o(sb_close_valid_o),
      .sb_close_o      (sb_close_o)
  );

  // ---------------------------------------------------------------------------------------------------------------
  // Durability watermarks
  hsw_alloc_durable #(
      .HotColdEn(HotColdEn)
  ) u_durable (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .seq_cur_i     (seq_cur_i),
      .seq_next_o    (seq_next),
      .first_open_i  (first_open[DataStreams-1:0]),
      .cap_valid_i   (cap_valid_i),
      .cap_seq_i     (cap_seq_i),
      .hold_host_i   (rpl_hold_host),
      .hold_all_i    (rpl_hold_all),
      .all_capped_o  (all_capped),
      .host_durable_o(host_durable_o),
      .all_durable_o (all_durable_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.enable, cfg_i.blocks_per_plane, cfg_i.lba_count, cfg_i.map_base, cfg_i.bitmap_base,
                           cfg_i.bbt_base, cfg_i.gc_buf_base, cfg_i.gc_buf_count, cfg_i.wm_start_on,
                           cfg_i.wm_start_off, cfg_i.wm_urgent_on, cfg_i.wm_urgent_off, cfg_i.wm_reserve,
                           cfg_i.victim_cost_benefit, cfg_i.journal_base, cfg_i.ckpt_base, cfg_i.rebuild_base,
                           cfg_i.journal_units, cfg_i.ckpt_interval, cfg_i.ckpt_periodic, cfg_i.seq_init,
                           slot_busy_i[StreamSys], slot_pop_i[StreamSys], commit_i.old_ppa, commit_i.fua,
                           first_open[StreamSys], first_valid[StreamSys], first_evt[StreamSys],
                           open_units[StreamHost], open_units[StreamCold], open_units[StreamSys]};

  // ---------------------------------------------------------------------------------------------------------------
  // Checks
  `HSW_ASSERT(OnePopPerCycle, $onehot0(slot_pop_i))
  `HSW_ASSERT(NoSysPop, !slot_pop_i[StreamSys])
  if (!HotColdEn) begin : g_no_cold
    `HSW_ASSERT(ColdNotBuilt, !slot_pop_i[StreamCold] && (slot_count_o[StreamCold] == '0))
  end
  `HSW_ASSERT(CommitStreamBuilt, commit_real |-> StreamBuilt[commit_i.stream])
  `HSW_ASSERT(CompletionStream, cpl_valid |-> StreamBuilt[cpl_stream])
  `HSW_ASSERT_KNOWN(CommitValidKnown, commit_valid_i)
  `HSW_ASSERT_KNOWN(CplValidKnown, cpl_valid)

endmodule
