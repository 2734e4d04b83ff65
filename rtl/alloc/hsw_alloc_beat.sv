// Staged payload and program beats of one channel
//
// The payload RAM holds one record per staged unit, written by a data commit or a system-unit bind. The scheduler
// reads it a cycle ahead of each program beat, and the footer writer reads it back in the cycles the scheduler leaves
// free. A beat is a data, system, footer or pad unit, and in page 0 of a block it also carries its slice of the
// superblock header in the spare's aux field.
module hsw_alloc_beat
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input dram_addr_t footer_base_i,

    // Payload writes
    input logic                              commit_write_i,
    input logic         [PayloadAddrWidth-1:0] commit_addr_i,
    input stage_unit_t                       commit_unit_i,
    input logic                              bind_write_i,
    input logic         [PayloadAddrWidth-1:0] bind_addr_i,
    input stage_unit_t                       bind_unit_i,

    // Scheduler beat reads
    input  logic                    stg_rd_valid_i,
    input  logic [StageIdWidth-1:0] stg_rd_id_i,
    input  logic [UnitIdxWidth-1:0] stg_rd_unit_i,
    output fop_unit_t               stg_rd_data_o,

    // Footer writer reads
    input  logic                        ftr_rd_req_i,
    input  logic [PayloadAddrWidth-1:0] ftr_rd_addr_i,
    output stage_unit_t                 payload_o,

    // Entry fields of this channel's entries, per stream
    input logic          [WriteStreams-1:0][NumPlanes-1:0]  stg_planes_i,
    input rank_t         [WriteStreams-1:0]                 stg_pad_rank_i,
    input logic          [WriteStreams-1:0]                 stg_footer_i,
    input ctx_t          [WriteStreams-1:0]                 stg_ctx_i,
    input sb_units_t     [WriteStreams-1:0]                 stg_base_i,
    input logic          [WriteStreams-1:0]                 stg_page_zero_i,

    // Context fields
    input sb_header_t [WriteStreams-1:0][SbContexts-1:0] header_i,
    input seq_t       [WriteStreams-1:0][SbContexts-1:0] close_seq_i,
    input sb_units_t  [WriteStreams-1:0][SbContexts-1:0] slots_i
);

  `include "hsw_assert.svh"

  stage_unit_t payload;

  hsw_ram_1r1w #(
      .Depth(1 << PayloadAddrWidth),
      .Width($bits(stage_unit_t))
  ) u_payload (
      .clk_i    (clk_i),
      .rd_req_i (stg_rd_valid_i || ftr_rd_req_i),
      .rd_addr_i(stg_rd_valid_i ? {stg_rd_id_i[StageIdWidth-ChannelWidth-1:0], stg_rd_unit_i} : ftr_rd_addr_i),
      .rd_data_o(payload),
      .wr_req_i (commit_write_i || bind_write_i),
      .wr_addr_i(commit_write_i ? commit_addr_i : bind_addr_i),
      .wr_data_i(commit_write_i ? commit_unit_i : bind_unit_i)
  );

  assign payload_o = payload;

  // Units at or past the pad rank are pads, and a footer entry's unit k of the footer area is footer unit k
  logic        [           1:0] stream;
  rank_t                        rank;
  logic                         pad_q;
  logic        [           1:0] stream_q;
  logic                         footer_q;
  ctx_t                         ctx_q;
  sb_units_t                    footer_unit_q;
  logic                         page_zero_q;
  logic        [UnitWidth-1:0] unit_q;

  assign stream = stream_of(stg_rd_id_i);
  assign rank = unit_rank(
      stg_planes_i[stream], stg_rd_unit_i[UnitIdxWidth-1-:PlaneWidth], stg_rd_unit_i[UnitWidth-1:0]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_q         <= 1'b0;
      stream_q      <= '0;
      footer_q      <= 1'b0;
      ctx_q         <= '0;
      footer_unit_q <= '0;
      page_zero_q   <= 1'b0;
      unit_q        <= '0;
    end else if (stg_rd_valid_i) begin
      pad_q         <= rank >= stg_pad_rank_i[stream];
      stream_q      <= stream;
      footer_q      <= stg_footer_i[stream];
      ctx_q         <= stg_ctx_i[stream];
      footer_unit_q <= stg_base_i[stream] + sb_units_t'(rank);
      page_zero_q   <= stg_page_zero_i[stream];
      unit_q        <= stg_rd_unit_i[UnitWidth-1:0];
    end
  end

  dram_addr_t area_base;
  assign area_base = footer_base_i + (dram_addr_t'({stream_q, ctx_q}) << FooterAreaShift);

  always_comb begin
    stg_rd_data_o = '0;
    stg_rd_data_o.spare.stream = stream_e'(stream_q);
    if (pad_q) begin
      stg_rd_data_o.data_ref.kind = DataRefPad;
      stg_rd_data_o.spare.stype   = SparePad;
    end else if (footer_q) begin
      stg_rd_data_o.data_ref.kind = DataRefDram;
      stg_rd_data_o.data_ref.addr = area_base + (dram_addr_t'(footer_unit_q) << FooterUnitShift);
      stg_rd_data_o.spare.stype   = SpareFooter;
      stg_rd_data_o.spare.lba     = lba_t'(footer_unit_q);
      stg_rd_data_o.spare.seq     = close_seq_i[stream_q][ctx_q];
      // The slot count at open lets rebuild tell a footer laid out over another bad-block row
      stg_rd_data_o.spare.aux     = SpareAuxWidth'(slots_i[stream_q][ctx_q]);
    end else if (stream_q == 2'(StreamSys)) begin
      stg_rd_data_o.data_ref.kind = DataRefDram;
      stg_rd_data_o.data_ref.addr = payload.src;
      stg_rd_data_o.spare.stype   = payload.stype;
      stg_rd_data_o.spare.flags   = payload.flags;
      stg_rd_data_o.spare.lba     = payload.lba;
      stg_rd_data_o.spare.seq     = payload.seq;
    end else begin
      stg_rd_data_o.data_ref.kind = (stream_q == 2'(StreamHost)) ? DataRefHost : DataRefGc;
      stg_rd_data_o.data_ref.addr = payload.src;
      stg_rd_data_o.spare.stype   = SpareData;
      stg_rd_data_o.spare.lba     = payload.lba;
      stg_rd_data_o.spare.seq     = payload.seq;
    end
    if (page_zero_q) stg_rd_data_o.spare.aux = header_slice(header_i[stream_q][ctx_q], unit_q);
  end

  // Checks
  `HSW_ASSERT(PayloadOneWriter, !(commit_write_i && bind_write_i))
  `HSW_ASSERT(FooterReadFree, ftr_rd_req_i |-> !stg_rd_valid_i)
  `HSW_ASSERT(FooterUnitInRange, stg_rd_valid_i && stg_footer_i[stream] && (rank < stg_pad_rank_i[stream]) |->
                                 (stg_base_i[stream] + sb_units_t'(rank)) < sb_units_t'(1 << FooterUnitsWidth))
  `HSW_ASSERT_KNOWN(StgReadValidKnown, stg_rd_valid_i)

endmodule
