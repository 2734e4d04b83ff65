// Footer reads and scans of the replayed superblocks, side by side
//
// The footer step picks the superblocks and their image areas, and the scan takes the picks in the same order through
// a queue. The footer reads keep one read in flight per die, and the scan of a superblock waits only for that
// superblock's footer verdict, so the scans keep every die busy while the footers still come in. Row reads and link
// reads of the footer side go first, but a DRAM request of the scan side that is already shown keeps the port until
// it is taken.
module hsw_rebuild_collect
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                            start_i,
    input  logic [PageWidth:0]              pages_i,
    input  logic [NumDies-1:0]              dies_i,
    input  dram_addr_t                      scratch_base_i,
    input  dram_addr_t                      bbt_base_i,
    input  logic [NumStreams-1:0]           chain_valid_i,
    input  sb_id_t [NumStreams-1:0]         chain_tail_i,
    output logic                            busy_o,
    output logic                            footer_busy_o,
    output logic                            done_o,
    output logic [AreaCount-1:0]            found_o,

    // Images ready for the stream readers, and areas they have read
    output logic [NumStreams-1:0]           built_o,
    input  logic [NumStreams-1:0]           freed_i,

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

    // Beats, registered once by the caller: the walker's, and the footer reads'
    input  logic                 walk_beat_valid_i,
    input  logic                 footer_beat_valid_i,
    input  sysop_beat_t          beat_i,
    input  logic [PageWidth-1:0] beat_page_i,
    output logic                 beat_ready_o,

    // Footer reads on the system-op port
    output logic       sysop_valid_o,
    input  logic       sysop_ready_i,
    output sysop_req_t sysop_o,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i
);

  `include "hsw_assert.svh"

  logic footer_busy;
  logic footer_final;
  logic footer_rd_valid;
  sb_id_t footer_rd_sb;
  logic footer_req_valid;
  logic footer_grant;
  dram_req_t footer_req;
  logic [AreaWidth-1:0] image_index;
  logic pick_valid;
  logic pick_ready;
  image_job_t pick;
  logic job_valid;
  logic job_pop;
  image_job_t job;
  logic image_busy;
  logic image_rd_valid;
  sb_id_t image_rd_sb;
  logic image_req_valid;
  dram_req_t image_req;
  logic image_hold_q;

  hsw_rebuild_footer u_footer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .pages_i         (pages_i),
      .dies_i          (dies_i),
      .scratch_base_i  (scratch_base_i),
      .bbt_base_i      (bbt_base_i),
      .chain_valid_i   (chain_valid_i),
      .chain_tail_i    (chain_tail_i),
      .busy_o          (footer_busy),
      .found_o         (found_o),
      .job_valid_o     (pick_valid),
      .job_ready_i     (pick_ready),
      .job_o           (pick),
      .freed_i         (freed_i),
      .query_area_i    (image_index),
      .final_o         (footer_final),
      .link_rd_valid_o (footer_rd_valid),
      .link_rd_sb_o    (footer_rd_sb),
      .link_rd_data_i  (link_rd_data_i),
      .sysop_valid_o   (sysop_valid_o),
      .sysop_ready_i   (sysop_ready_i),
      .sysop_o         (sysop_o),
      .beat_valid_i    (footer_beat_valid_i),
      .beat_i          (beat_i),
      .dram_req_valid_o(footer_req_valid),
      .dram_req_ready_i(dram_req_ready_i && footer_grant),
      .dram_req_o      (footer_req),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i)
  );

  hsw_rebuild_image u_image (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .pages_i         (pages_i),
      .dies_i          (dies_i),
      .scratch_base_i  (scratch_base_i),
      .footer_found_i  (found_o),
      .footer_final_i  (footer_final),
      .footer_busy_i   (footer_busy || job_valid),
      .image_o         (image_index),
      .busy_o          (image_busy),
      .done_o          (done_o),
      .job_valid_i     (job_valid),
      .job_pop_o       (job_pop),
      .job_i           (job),
      .built_o         (built_o),
      .link_gnt_i      (!footer_rd_valid),
      .link_rd_valid_o (image_rd_valid),
      .link_rd_sb_o    (image_rd_sb),
      .link_rd_data_i  (link_rd_data_i),
      .walk_start_o    (walk_start_o),
      .walk_sb_o       (walk_sb_o),
      .walk_dies_o     (walk_dies_o),
      .walk_planes_o   (walk_planes_o),
      .walk_finished_i (walk_finished_i),
      .verdict_stop_o  (verdict_stop_o),
      .beat_valid_i    (walk_beat_valid_i),
      .beat_i          (beat_i),
      .beat_page_i     (beat_page_i),
      .beat_ready_o    (beat_ready_o),
      .dram_req_valid_o(image_req_valid),
      .dram_req_ready_i(dram_req_ready_i && !footer_grant),
      .dram_req_o      (image_req),
      .dram_w_valid_o  (dram_w_valid_o),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (dram_w_o),
      .dram_b_valid_i  (dram_b_valid_i)
  );

  // Picks wait here for the scan, which takes them in order
  hsw_fifo #(
      .Width($bits(image_job_t)),
      .Depth(AreaCount)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start_i),
      .push_valid_i(pick_valid),
      .push_ready_o(pick_ready),
      .push_data_i (pick),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job),
      .count_o     ()
  );

  // Shared ports
  assign footer_grant = footer_req_valid && !(image_hold_q && image_req_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_hold_q <= 1'b0;
    end else begin
      image_hold_q <= image_req_valid && !footer_grant && !dram_req_ready_i;
    end
  end

  assign dram_req_valid_o = footer_grant || image_req_valid;
  assign dram_req_o       = footer_grant ? footer_req : image_req;
  assign link_rd_valid_o  = footer_rd_valid || image_rd_valid;
  assign link_rd_sb_o     = footer_rd_valid ? footer_rd_sb : image_rd_sb;
  assign busy_o           = footer_busy || image_busy;
  assign footer_busy_o    = footer_busy;

  `HSW_ASSERT(FooterReadsOnlyWhileBusy, footer_beat_valid_i |-> footer_busy)
  `HSW_ASSERT_HANDSHAKE(DramReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)

endmodule
