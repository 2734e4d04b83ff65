// Footer reads, scans and the merge of the replayed superblocks, side by side
//
// The footer step picks the superblocks into the image areas of their stream's ring, the scan builds the images whose
// footer did not read whole, and each stream reader of the merge frees an area once it has read the image in it.
// The three share the system-op port, the DRAM port and the link RAM, where the collect step's reads go first.
module hsw_rebuild_replay
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                           start_i,
    input  logic                           image_step_i,
    input  logic [PageWidth:0]             pages_i,
    input  logic [NumDies-1:0]             dies_i,
    input  dram_addr_t                     scratch_base_i,
    input  dram_addr_t                     bbt_base_i,
    input  dram_addr_t                     table_base_i,
    input  seq_t                           c_i,
    input  logic [NumStreams-1:0]          chain_valid_i,
    input  sb_id_t [NumStreams-1:0]        chain_tail_i,
    output logic                           busy_o,
    output logic                           footer_busy_o,
    output logic                           image_done_o,
    output logic                           merge_finished_o,
    output seq_t                           max_seq_o,
    output logic [31:0]                    sets_o,

    // Map engine
    output logic         set_valid_o,
    input  logic         set_ready_i,
    output map_set_req_t set_o,

    // Link RAM
    output logic     link_rd_valid_o,
    output sb_id_t   link_rd_sb_o,
    input  sb_link_t link_rd_data_i,

    // Die walker, one scanned superblock at a time
    output logic                              walk_start_o,
    output sb_id_t                            walk_sb_o,
    output logic [NumDies-1:0]                walk_dies_o,
    output logic [NumDies-1:0][NumPlanes-1:0] walk_planes_o,
    input  logic                              walk_finished_i,
    output logic                              verdict_stop_o,

    // Beats, registered once by the caller
    input  logic                 beat_valid_i,
    input  logic                 walk_beat_i,
    input  sysop_beat_t          beat_i,
    input  logic [PageWidth-1:0] beat_page_i,
    output logic                 beat_ready_o,

    // System-op port, with the sequencer's own ops and the walker's
    input  logic       direct_valid_i,
    input  sysop_req_t direct_i,
    input  logic       walk_valid_i,
    output logic       walk_ready_o,
    input  sysop_req_t walk_i,
    output logic       sysop_valid_o,
    input  logic       sysop_ready_i,
    output sysop_req_t sysop_o,

    // DRAM port, while busy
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

  localparam int unsigned UnitShift = 12;

  logic collect_busy;
  logic [AreaCount-1:0] footer_found;
  logic [NumStreams-1:0] image_built;
  logic [NumStreams-1:0] image_freed;
  logic collect_rd_valid;
  sb_id_t collect_rd_sb;
  logic collect_req_valid;
  logic collect_req_ready;
  dram_req_t collect_req;
  logic collect_w_valid;
  logic collect_w_ready;
  axi_w_t collect_w;
  logic collect_r_valid;
  logic collect_b_valid;
  logic footer_sysop_valid;
  logic footer_sysop_ready;
  sysop_req_t footer_sysop;
  logic merge_busy;
  logic merge_done;
  logic merge_finished_q;
  logic merge_rd_valid;
  sb_id_t merge_rd_sb;
  logic merge_req_valid;
  logic merge_req_ready;
  dram_req_t merge_req;
  logic merge_w_valid;
  logic merge_w_ready;
  axi_w_t merge_w;
  logic merge_r_valid;
  logic merge_b_valid;
  logic merge_sysop_valid;
  logic merge_sysop_ready;
  sysop_req_t merge_sysop;

  // ---------------------------------------------------------------------------
  // Footer reads and footer images

  hsw_rebuild_collect u_collect (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .pages_i            (pages_i),
      .dies_i             (dies_i),
      .scratch_base_i     (scratch_base_i),
      .bbt_base_i         (bbt_base_i),
      .chain_valid_i      (chain_valid_i),
      .chain_tail_i       (chain_tail_i),
      .busy_o             (collect_busy),
      .footer_busy_o      (footer_busy_o),
      .done_o             (image_done_o),
      .found_o            (footer_found),
      .built_o            (image_built),
      .freed_i            (image_freed),
      .link_rd_valid_o    (collect_rd_valid),
      .link_rd_sb_o       (collect_rd_sb),
      .link_rd_data_i     (link_rd_data_i),
      .walk_start_o       (walk_start_o),
      .walk_sb_o          (walk_sb_o),
      .walk_dies_o        (walk_dies_o),
      .walk_planes_o      (walk_planes_o),
      .walk_finished_i    (walk_finished_i),
      .verdict_stop_o     (verdict_stop_o),
      .walk_beat_valid_i  (walk_beat_i && image_step_i),
      .footer_beat_valid_i(beat_valid_i && (beat_i.tag == TagFooter)),
      .beat_i             (beat_i),
      .beat_page_i        (beat_page_i),
      .beat_ready_o       (beat_ready_o),
      .sysop_valid_o      (footer_sysop_valid),
      .sysop_ready_i      (footer_sysop_ready),
      .sysop_o            (footer_sysop),
      .dram_req_valid_o   (collect_req_valid),
      .dram_req_ready_i   (collect_req_ready),
      .dram_req_o         (collect_req),
      .dram_w_valid_o     (collect_w_valid),
      .dram_w_ready_i     (collect_w_ready),
      .dram_w_o           (collect_w),
      .dram_r_valid_i     (collect_r_valid),
      .dram_r_i           (dram_r_i),
      .dram_b_valid_i     (collect_b_valid)
  );

  // ---------------------------------------------------------------------------
  // Merge and replay

  hsw_rebuild_merge u_merge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .chain_valid_i   (chain_valid_i),
      .chain_tail_i    (chain_tail_i),
      .built_i         (image_built),
      .freed_o         (image_freed),
      .footer_found_i  (footer_found),
      .c_i             (c_i),
      .pages_i         (pages_i),
      .dies_i          (dies_i),
      .scratch_base_i  (scratch_base_i),
      .bbt_base_i      (bbt_base_i),
      .table_base_i    (table_base_i),
      .journal_base_i  (scratch_base_i + (dram_addr_t'(ScratchJournal) << UnitShift)),
      .busy_o          (merge_busy),
      .done_o          (merge_done),
      .max_seq_o       (max_seq_o),
      .sets_o          (sets_o),
      .set_valid_o     (set_valid_o),
      .set_ready_i     (set_ready_i),
      .set_o           (set_o),
      .sysop_valid_o   (merge_sysop_valid),
      .sysop_ready_i   (merge_sysop_ready),
      .sysop_o         (merge_sysop),
      .beat_valid_i    (beat_valid_i && (beat_i.tag == TagJournal)),
      .beat_i          (beat_i),
      .link_rd_valid_o (merge_rd_valid),
      .link_gnt_i      (!collect_rd_valid),
      .link_rd_sb_o    (merge_rd_sb),
      .link_rd_data_i  (link_rd_data_i),
      .dram_req_valid_o(merge_req_valid),
      .dram_req_ready_i(merge_req_ready),
      .dram_req_o      (merge_req),
      .dram_w_valid_o  (merge_w_valid),
      .dram_w_ready_i  (merge_w_ready),
      .dram_w_o        (merge_w),
      .dram_r_valid_i  (merge_r_valid),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (merge_b_valid)
  );

  // The sequencer waits for the merge's end after the footer reads and scans
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_finished_q <= 1'b0;
    end else if (start_i) begin
      merge_finished_q <= 1'b0;
    end else if (merge_done) begin
      merge_finished_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // System-op port and DRAM port

  hsw_rebuild_share u_share (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .direct_valid_i      (direct_valid_i),
      .direct_i            (direct_i),
      .merge_sysop_valid_i (merge_sysop_valid),
      .merge_sysop_ready_o (merge_sysop_ready),
      .merge_sysop_i       (merge_sysop),
      .footer_sysop_valid_i(footer_sysop_valid),
      .footer_sysop_ready_o(footer_sysop_ready),
      .footer_sysop_i      (footer_sysop),
      .walk_valid_i        (walk_valid_i),
      .walk_ready_o        (walk_ready_o),
      .walk_i              (walk_i),
      .sysop_valid_o       (sysop_valid_o),
      .sysop_ready_i       (sysop_ready_i),
      .sysop_o             (sysop_o),
      .collect_busy_i      (collect_busy),
      .merge_busy_i        (merge_busy),
      .collect_req_valid_i (collect_req_valid),
      .collect_req_ready_o (collect_req_ready),
      .collect_req_i       (collect_req),
      .collect_w_valid_i   (collect_w_valid),
      .collect_w_ready_o   (collect_w_ready),
      .collect_w_i         (collect_w),
      .collect_r_valid_o   (collect_r_valid),
      .collect_b_valid_o   (collect_b_valid),
      .merge_req_valid_i   (merge_req_valid),
      .merge_req_ready_o   (merge_req_ready),
      .merge_req_i         (merge_req),
      .merge_w_valid_i     (merge_w_valid),
      .merge_w_ready_o     (merge_w_ready),
      .merge_w_i           (merge_w),
      .merge_r_valid_o     (merge_r_valid),
      .merge_b_valid_o     (merge_b_valid),
      .dram_req_valid_o    (dram_req_valid_o),
      .dram_req_ready_i    (dram_req_ready_i),
      .dram_req_o          (dram_req_o),
      .dram_w_valid_o      (dram_w_valid_o),
      .dram_w_ready_i      (dram_w_ready_i),
      .dram_w_o            (dram_w_o),
      .dram_r_valid_i      (dram_r_valid_i),
      .dram_r_i            (dram_r_i),
      .dram_b_valid_i      (dram_b_valid_i),
      .dram_b_i            (dram_b_i)
  );

  assign busy_o           = collect_busy || merge_busy;
  assign merge_finished_o = merge_finished_q;
  assign link_rd_valid_o  = collect_rd_valid || merge_rd_valid;
  assign link_rd_sb_o     = collect_rd_valid ? collect_rd_sb : merge_rd_sb;

  `HSW_ASSERT(LinkReadsWhileBusy, link_rd_valid_o |-> busy_o)
  `HSW_ASSERT(FreedOnlyWhileMerging, (image_freed != '0) |-> merge_busy)

endmodule
