// Ports shared by the collect step and the merge, which run side by side
//
// The system-op port serves the step sequencer's own ops first, then journal unit reads, footer reads and the die
// walker, and a request the scheduler has not taken keeps the port. DRAM requests of the two steps take turns, write
// data follows the order of the write requests, and read data and write answers go back by DRAM ID.
module hsw_rebuild_share
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // System-op sources, and the port
    input  logic       direct_valid_i,
    input  sysop_req_t direct_i,
    input  logic       merge_sysop_valid_i,
    output logic       merge_sysop_ready_o,
    input  sysop_req_t merge_sysop_i,
    input  logic       footer_sysop_valid_i,
    output logic       footer_sysop_ready_o,
    input  sysop_req_t footer_sysop_i,
    input  logic       walk_valid_i,
    output logic       walk_ready_o,
    input  sysop_req_t walk_i,
    output logic       sysop_valid_o,
    input  logic       sysop_ready_i,
    output sysop_req_t sysop_o,

    // DRAM sides
    input  logic      collect_busy_i,
    input  logic      merge_busy_i,
    input  logic      collect_req_valid_i,
    output logic      collect_req_ready_o,
    input  dram_req_t collect_req_i,
    input  logic      collect_w_valid_i,
    output logic      collect_w_ready_o,
    input  axi_w_t    collect_w_i,
    output logic      collect_r_valid_o,
    output logic      collect_b_valid_o,
    input  logic      merge_req_valid_i,
    output logic      merge_req_ready_o,
    input  dram_req_t merge_req_i,
    input  logic      merge_w_valid_i,
    output logic      merge_w_ready_o,
    input  axi_w_t    merge_w_i,
    output logic      merge_r_valid_o,
    output logic      merge_b_valid_o,

    // DRAM port, while either side is busy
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

  localparam int unsigned OwnerDepth = 8;

  // ---------------------------------------------------------------------------
  // System-op port

  typedef enum logic [1:0] {
    SrcWalk,
    SrcFooter,
    SrcMerge,
    SrcDirect
  } sysop_src_e;

  sysop_src_e src_pick;
  sysop_src_e src;
  sysop_src_e src_q;
  logic src_lock_q;

  assign src_pick = direct_valid_i ? SrcDirect : merge_sysop_valid_i ? SrcMerge :
                    footer_sysop_valid_i ? SrcFooter : SrcWalk;
  assign src      = src_lock_q ? src_q : src_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_lock_q <= 1'b0;
      src_q      <= SrcWalk;
    end else begin
      src_lock_q <= sysop_valid_o && !sysop_ready_i;
      src_q      <= src;
    end
  end

  assign sysop_valid_o        = direct_valid_i || walk_valid_i || merge_sysop_valid_i || footer_sysop_valid_i;
  assign merge_sysop_ready_o  = sysop_ready_i && (src == SrcMerge);
  assign footer_sysop_ready_o = sysop_ready_i && (src == SrcFooter);
  assign walk_ready_o         = sysop_ready_i && (src == SrcWalk);

  always_comb begin
    unique case (src)
      SrcDirect: sysop_o = direct_i;
      SrcMerge:  sysop_o = merge_sysop_i;
      SrcFooter: sysop_o = footer_sysop_i;
      default: begin
        sysop_o     = walk_i;
        sysop_o.tag = walk_i.spare_only ? TagSpare : TagData;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // DRAM requests in turn

  logic busy;
  logic side_merge;
  logic side_lock_q;
  logic side_q;
  logic side_turn_q;
  logic side_write;
  logic side_shown;
  logic side_fire;
  logic owner_push_ready;
  logic owner_valid;
  logic owner_merge;
  logic owner_pop;

  assign busy       = collect_busy_i || merge_busy_i;
  assign side_merge = side_lock_q ? side_q :
                      (collect_req_valid_i && merge_req_valid_i) ? side_turn_q : merge_req_valid_i;
  assign side_write = side_merge ? merge_req_i.write : collect_req_i.write;
  // A write waits for room in the owner queue before it is shown, so a request once shown stays
  assign side_shown = (collect_req_valid_i || merge_req_valid_i) && (!side_write || owner_push_ready);
  assign side_fire  = dram_req_valid_o && dram_req_ready_i;

  assign dram_req_valid_o    = busy && side_shown;
  assign dram_req_o          = side_merge ? merge_req_i : collect_req_i;
  assign collect_req_ready_o = dram_req_ready_i && side_shown && !side_merge;
  assign merge_req_ready_o   = dram_req_ready_i && side_shown && side_merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_lock_q <= 1'b0;
      side_q      <= 1'b0;
      side_turn_q <= 1'b0;
    end else begin
      side_lock_q <= dram_req_valid_o && !dram_req_ready_i;
      side_q      <= side_merge;
      if (side_fire) side_turn_q <= !side_merge;
    end
  end

  // ---------------------------------------------------------------------------
  // Write data in request order

  hsw_fifo #(
      .Width(1),
      .Depth(OwnerDepth)
  ) u_write_owner (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(side_fire && side_write),
      .push_ready_o(owner_push_ready),
      .push_data_i (side_merge),
      .pop_valid_o (owner_valid),
      .pop_ready_i (owner_pop),
      .pop_data_o  (owner_merge),
      .count_o     ()
  );

  assign dram_w_valid_o    = owner_valid && (owner_merge ? merge_w_valid_i : collect_w_valid_i);
  assign dram_w_o          = owner_merge ? merge_w_i : collect_w_i;
  assign collect_w_ready_o = dram_w_ready_i && owner_valid && !owner_merge;
  assign merge_w_ready_o   = dram_w_ready_i && owner_valid && owner_merge;
  assign owner_pop         = dram_w_valid_o && dram_w_ready_i && dram_w_o.last;

  // ---------------------------------------------------------------------------
  // Answers by ID: the footer step reads only bad-block rows, and the merge writes only through the fold

  logic r_footer;
  logic b_retire;

  assign r_footer = dram_r_i.id[DramLocalIdWidth-1:0] == FooterDramId;
  assign b_retire = dram_b_i.id[DramLocalIdWidth-1:0] == RetireDramId;

  assign collect_r_valid_o = dram_r_valid_i && collect_busy_i && r_footer;
  assign merge_r_valid_o   = dram_r_valid_i && merge_busy_i && !r_footer;
  assign collect_b_valid_o = dram_b_valid_i && collect_busy_i && !b_retire;
  assign merge_b_valid_o   = dram_b_valid_i && merge_busy_i && b_retire;

  logic unused_share;
  assign unused_share = ^{dram_r_i.data, dram_r_i.resp, dram_r_i.last, dram_r_i.id[AxiIdWidth-1:DramLocalIdWidth],
                          dram_b_i.resp, dram_b_i.id[AxiIdWidth-1:DramLocalIdWidth]};

  `HSW_ASSERT(SourceShowing, sysop_valid_o |-> (src == SrcDirect) ? direct_valid_i : (src == SrcMerge) ?
                                merge_sysop_valid_i : (src == SrcFooter) ? footer_sysop_valid_i : walk_valid_i)
  `HSW_ASSERT(DirectAlone, direct_valid_i |-> !merge_sysop_valid_i && !footer_sysop_valid_i)
  `HSW_ASSERT(WriteDataHasRequest, (collect_w_valid_i || merge_w_valid_i) && busy |-> owner_valid)
  `HSW_ASSERT(RequestsOnlyWhileBusy, collect_req_valid_i || merge_req_valid_i |-> busy)
  `HSW_ASSERT_HANDSHAKE(SysopHandshake, sysop_valid_o, sysop_ready_i, sysop_o)
  `HSW_ASSERT_HANDSHAKE(DramReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)

endmodule
