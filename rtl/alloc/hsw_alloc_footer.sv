// Footer staging writer
//
// Every completed program queues here. For a data or system die-page we read its units back from the payload RAM in
// cycles the scheduler leaves the port free, turn each into a 16-byte footer entry, and write the entries of each
// plane to the superblock's staging area as one two-beat burst. System units also report their completion here. A
// footer die-page only counts towards its superblock's close. Between die-pages we zero the entries from the end of
// a superblock's slots to the end of its footer units, so the footer never carries entries of an earlier superblock.
// A failed die-page whose units would not all fit into the re-placement buffer goes back to the end of the queue
// before its walk starts. Waiting at the head would keep later die-pages from being footed, so the write point could
// not reuse their entries, publish slots, and let the buffer's earlier units land.
module hsw_alloc_footer
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input dram_addr_t footer_base_i,

    // Program completions
    input logic                 cpl_valid_i,
    input stage_id_t            cpl_id_i,
    input logic [NumPlanes-1:0] cpl_ok_i,

    // Entry of the die-page in work, from its stream bank
    output stage_id_t                 query_id_o,
    input  logic                      query_footer_i,
    input  ctx_t                      query_ctx_i,
    input  sb_units_t                 query_base_i,
    input  sb_id_t                    query_block_i,
    input  logic      [PageWidth-1:0] query_page_i,
    input  logic      [NumPlanes-1:0] query_planes_i,
    input  rank_t                     query_pad_rank_i,
    input  logic                      query_held_i,

    // Zero fills asked for by the contexts
    input  logic          [WriteStreams-1:0][SbContexts-1:0] zero_pending_i,
    input  sb_units_t     [WriteStreams-1:0][SbContexts-1:0] zero_from_i,
    input  footer_units_t [WriteStreams-1:0][SbContexts-1:0] zero_units_i,
    output logic                                             zero_take_o,
    output logic          [                             1:0] zero_stream_o,
    output ctx_t                                             zero_ctx_o,

    // Payload reads in cycles the scheduler leaves free
    input  logic        [     NumChannels-1:0] stg_busy_i,
    output logic                               rd_req_o,
    output logic        [    ChannelWidth-1:0] rd_channel_o,
    output logic        [PayloadAddrWidth-1:0] rd_addr_o,
    input  stage_unit_t                        rd_data_i,

    // Bank and context updates
    output logic                                    footed_valid_o,
    output stage_id_t                               footed_id_o,
    output logic                                    footed_release_o,
    output logic                                    done_valid_o,
    output logic      [                        1:0] done_stream_o,
    output logic                                    done_footer_o,
    output ctx_t                                    done_ctx_o,
    output logic      [WriteStreams-1:0][SbContexts-1:0] writes_idle_o,

    // Units of failed planes for re-placement
    input  logic       lost_room_i,
    input  logic       [$clog2(ReplaceDepth+1)-1:0] room_units_i,
    output logic       lost_valid_o,
    output lost_unit_t lost_o,
    output logic       walked_fail_o,

    // System-unit completions
    output logic          sys_cpl_valid_o,
    output sys_unit_cpl_t sys_cpl_o,

    // DRAM client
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

  localparam int unsigned CplDepth = WriteStreams * LocalEntries;
  localparam int unsigned WordDepth = 8;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned OutWidth = 6;
  localparam int unsigned EntryWidth = 128;
  localparam int unsigned AreaCount = WriteStreams * SbContexts;

  typedef struct packed {
    stage_id_t            id;
    logic [NumPlanes-1:0] ok;
  } cpl_entry_t;

  typedef struct packed {
    dram_addr_t                  addr;
    logic [DramLocalIdWidth-1:0] id;
  } req_entry_t;

  typedef struct packed {
    logic                    last;
    logic [AxiDataWidth-1:0] data;
  } word_entry_t;

  typedef enum logic [1:0] {
    FtrIdle,
    FtrQuery,
    FtrUnits,
    FtrZero
  } ftr_state_e;

  // ---------------------------------------------------------------------------------------------------------------
  // Completion queue
  logic       cpl_ready;
  logic       defer;
  cpl_entry_t defer_entry;
  logic       cpl_head_valid;
  logic       cpl_pop;
  cpl_entry_t cpl_head;

  hsw_fifo #(
      .Width($bits(cpl_entry_t)),
      .Depth(CplDepth)
  ) u_cpl_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cpl_valid_i || defer),
      .push_ready_o(cpl_ready),
      .push_data_i (cpl_valid_i ? cpl_entry_t'{id: cpl_id_i, ok: cpl_ok_i} : defer_entry),
      .pop_valid_o (cpl_head_valid),
      .pop_ready_i (cpl_pop),
      .pop_data_o  (cpl_head),
      .count_o     ()
  );

  // Zero fill pick, lowest stream and context first
  logic            zero_any;
  logic      [1:0] zero_stream;
  ctx_t            zero_ctx;

  always_comb begin
    zero_any    = 1'b0;
    zero_stream = '0;
    zero_ctx    = '0;
    for (int s = WriteStreams - 1; s >= 0; s--) begin
      for (int k = SbContexts - 1; k >= 0; k--) begin
        if (zero_pending_i[s][k]) begin
          zero_any    = 1'b1;
          zero_stream = 2'(s);
          zero_ctx    = ctx_t'(k);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------------
  // Walk over the units of one die-page, or over the entries of one zero fill
  ftr_state_e                       state_q;
  stage_id_t                        id_q;
  logic            [ NumPlanes-1:0] ok_q;
  logic            [           1:0] stream_q;
  ctx_t                             ctx_q;
  sb_id_t                           block_q;
  logic            [ PageWidth-1:0] page_q;
  logic            [ NumPlanes-1:0] planes_q;
  rank_t                            pad_rank_q;
  rank_t                            total_q;
  rank_t                            rank_q;
  sb_units_t                        entry_q;
  sb_units_t                        end_q;
  logic                             room;
  logic                             step;
  logic                             unit_step;
  logic                             zero_step;
  logic                             needs_read;
  logic                             unit_last;
  logic                             zero_last;
  logic            [ChannelWidth-1:0] channel;
  logic [$clog2(WordDepth+1)-1:0]   word_count;
  logic [$clog2(ReqDepth+1)-1:0]    req_count;

  assign channel = id_q[StageIdWidth-1-:ChannelWidth];
  assign needs_read = rank_q < pad_rank_q;
  // Leave room for the word and request that the entry in the next stage may still push
  assign room = (word_count < ($bits(word_count))'(WordDepth - 2)) &&
                (req_count < ($bits(req_count))'(ReqDepth - 1));
  assign defer_entry = '{id: id_q, ok: ok_q};

  // Units the failed planes can hold, capped at the die-page's own. Asking room for a whole die-page instead can hang
  // a stream without a second write point: the buffered units wait for slots that only the deferred die-page's
  // staging entry can give once it is footed.
  logic [NumPlanes-1:0] failed_planes;
  rank_t                lost_units;
  logic                 lost_fit;

  assign failed_planes = planes_q & ~ok_q;

  always_comb begin
    lost_units = '0;
    for (int p = 0; p < NumPlanes; p++) begin
      if (failed_planes[p]) lost_units = lost_units + rank_t'(UnitsPerPage);
    end
    if (lost_units > pad_rank_q) lost_units = pad_rank_q;
  end

  assign lost_fit = 32'(lost_units) < 32'(room_units_i);
  assign defer = (state_q == FtrUnits) && (rank_q == '0) && ((ok_q & planes_q) != planes_q) && (pad_rank_q != '0) &&
                 (stream_q != 2'(StreamSys)) && !lost_fit && !cpl_valid_i;
  // A die-page with every plane programmed loses no unit, so it does not wait for room in the re-placement buffer.
  // That buffer drains only into slots, and slots can wait for this die-page to be footed.
  logic lost_wait;
  assign lost_wait = !lost_room_i && ((ok_q & planes_q) != planes_q);
  // A failed die-page may hold units that an earlier re-placement landed here, and reads that re-placement answered
  // may still copy from their buffers. We read its units back only once those reads are done, because a unit captured
  // again could be discarded and its buffer freed under them.
  logic held_wait;
  assign held_wait = ((ok_q & planes_q) != planes_q) && (pad_rank_q != '0) && (stream_q != 2'(StreamSys)) &&
                     query_held_i;
  assign unit_step = (state_q == FtrUnits) && room && !lost_wait && !held_wait && !defer &&
                     !(needs_read && stg_busy_i[channel]);
  assign zero_step = (state_q == FtrZero) && room;
  assign step = unit_step || zero_step;
  assign unit_last = (rank_q + rank_t'(1)) == total_q;
  assign zero_last = (entry_q + sb_units_t'(1)) == end_q;

  assign cpl_pop = (state_q == FtrIdle) && !zero_any && cpl_head_valid;
  assign zero_take_o = (state_q == FtrIdle) && zero_any;
  assign zero_stream_o = zero_stream;
  assign zero_ctx_o = zero_ctx;
  assign query_id_o = id_q;

  assign rd_req_o = unit_step && needs_read;
  assign rd_channel_o = channel;
  assign rd_addr_o = {
    id_q[StageIdWidth-ChannelWidth-1:0], nth_plane(planes_q, rank_q[3:2]), rank_q[1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FtrIdle;
    end else begin
      unique case (state_q)
        FtrIdle: begin
          if (zero_take_o) state_q <= FtrZero;
          else if (cpl_pop) state_q <= FtrQuery;
        end
        FtrQuery: state_q <= query_footer_i ? FtrIdle : FtrUnits;
        FtrUnits: if ((unit_step && unit_last) || defer) state_q <= FtrIdle;
        FtrZero: if (zero_step && zero_last) state_q <= FtrIdle;
        default: state_q <= FtrIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (zero_take_o) begin
      stream_q <= zero_stream;
      ctx_q    <= zero_ctx;
      entry_q  <= zero_from_i[zero_stream][zero_ctx];
      end_q    <= sb_units_t'({zero_units_i[zero_stream][zero_ctx], 8'h00});
    end else if (cpl_pop) begin
      id_q     <= cpl_head.id;
      ok_q     <= cpl_head.ok;
      stream_q <= stream_of(cpl_head.id);
    end
    if (state_q == FtrQuery) begin
      ctx_q      <= query_ctx_i;
      block_q    <= query_block_i;
      page_q     <= query_page_i;
      planes_q   <= query_planes_i;
      pad_rank_q <= query_pad_rank_i;
      total_q    <= unit_total(query_planes_i);
      rank_q     <= '0;
      entry_q    <= query_base_i;
    end
    if (step) begin
      rank_q  <= rank_q + rank_t'(1);
      entry_q <= entry_q + sb_units_t'(1);
    end
  end

  // A footer die-page is done as soon as it is seen
  logic footer_seen;
  assign footer_seen = (state_q == FtrQuery) && query_footer_i;

  // ---------------------------------------------------------------------------------------------------------------
  // Entry stage, one cycle after the payload read
  logic                    e_valid_q;
  logic                    e_zero_q;
  logic                    e_pad_q;
  logic                    e_last_q;
  logic                    e_ok_q;
  logic [PlaneWidth-1:0]   e_plane_q;
  logic [UnitWidth-1:0]    e_unit_q;
  sb_units_t               e_entry_q;
  logic [EntryWidth-1:0]   entry;
  logic [EntryWidth-1:0]   low_q;
  logic [PlaneWidth-1:0]   step_plane;

  assign step_plane = nth_plane(planes_q, rank_q[3:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      e_zero_q  <= zero_step;
      e_pad_q   <= !needs_read;
      e_last_q  <= zero_step ? zero_last : unit_last;
      e_ok_q    <= ok_q[step_plane];
      e_plane_q <= step_plane;
      e_unit_q  <= rank_q[1:0];
      e_entry_q <= entry_q;
    end
  end

  // Footer entry fields
  always_comb begin
    logic [31:0] flags;
    flags = '0;
    entry = '0;
    if (!e_zero_q) begin
      flags[FooterFlagVoid] = !e_ok_q;
      if (e_pad_q) begin
        flags[FooterFlagPad] = 1'b1;
        flags[10:8]          = SparePad;
      end else begin
        flags[FooterFlagData] = 1'b1;
        flags[10:8]           = rd_data_i.stype;
        flags[14:12]          = rd_data_i.flags;
        entry[31:0]           = rd_data_i.lba;
        entry[127:64]         = rd_data_i.seq;
      end
      entry[63:32] = flags;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_valid_q && !e_entry_q[0]) low_q <= entry;
  end

  // Words and requests
  logic        word_push;
  logic        word_ready;
  logic        word_valid;
  word_entry_t word_head;
  logic        req_push;
  logic        req_ready;
  logic        req_valid;
  req_entry_t  req_head;
  dram_addr_t  area_base;
  sb_units_t   burst_entry;

  assign word_push = e_valid_q && e_entry_q[0];
  assign req_push = e_valid_q && (e_entry_q[1:0] == 2'b11);
  assign area_base = footer_base_i + (dram_addr_t'({stream_q, ctx_q}) << FooterAreaShift);
  assign burst_entry = {e_entry_q[SbUnitsWidth-1:2], 2'b00};

  hsw_fifo #(
      .Width($bits(word_entry_t)),
      .Depth(WordDepth)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(word_push),
      .push_ready_o(word_ready),
      .push_data_i ({e_entry_q[1], entry, low_q}),
      .pop_valid_o (word_valid),
      .pop_ready_i (dram_w_ready_i),
      .pop_data_o  (word_head),
      .count_o     (word_count)
  );

  hsw_fifo #(
      .Width($bits(req_entry_t)),
      .Depth(ReqDepth)
  ) u_reqs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(req_push),
      .push_ready_o(req_ready),
      .push_data_i ({
        area_base + (dram_addr_t'(burst_entry) << FooterEntryShift),
        DramLocalIdWidth'({stream_q, ctx_q})
      }),
      .pop_valid_o (req_valid),
      .pop_ready_i (dram_req_ready_i),
      .pop_data_o  (req_head),
      .count_o     (req_count)
  );

  always_comb begin
    dram_req_o       = '0;
    dram_req_o.write = 1'b1;
    dram_req_o.addr  = req_head.addr;
    dram_req_o.len   = 8'd1;
    dram_req_o.id    = req_head.id;
    dram_w_o         = '0;
    dram_w_o.data    = word_head.data;
    dram_w_o.strb    = '1;
    dram_w_o.last    = word_head.last;
  end

  assign dram_req_valid_o = req_valid;
  assign dram_w_valid_o   = word_valid;

  // Staging writes in flight per area, from the queued request to its response
  logic [AreaCount-1:0][OutWidth-1:0] out_q;
  logic [AreaCount-1:0]               out_up;
  logic [AreaCount-1:0]               out_down;

  for (genvar a = 0; a < AreaCount; a++) begin : g_out
    assign out_up[a] = req_push && ({stream_q, ctx_q} == 4'(a));
    assign out_down[a] = dram_b_valid_i && (dram_b_i.id[3:0] == 4'(a));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_q[a] <= '0;
      end else begin
        out_q[a] <= out_q[a] + OutWidth'(out_up[a]) - OutWidth'(out_down[a]);
      end
    end

    assign writes_idle_o[a/SbContexts][a%SbContexts] = out_q[a] == '0;
  end

  // ---------------------------------------------------------------------------------------------------------------
  // Done events, released entries and system completions
  logic e_done;
  assign e_done = e_valid_q && e_last_q;

  assign done_valid_o     = footer_seen || e_done;
  assign done_stream_o    = stream_q;
  assign done_footer_o    = footer_seen;
  assign done_ctx_o       = footer_seen ? query_ctx_i : ctx_q;
  assign footed_valid_o   = footer_seen || (e_done && !e_zero_q);
  assign footed_id_o      = id_q;
  assign footed_release_o = footer_seen || (stream_q == 2'(StreamSys));

  assign sys_cpl_valid_o = e_valid_q && !e_zero_q && !e_pad_q && (stream_q == 2'(StreamSys));

  always_comb begin
    ppa_fields_t ppa;
    ppa.block        = block_q;
    ppa.page         = page_q;
    ppa.die          = {id_q[DieInChannelWidth:1], channel};
    ppa.plane        = e_plane_q;
    ppa.unit         = e_unit_q;
    sys_cpl_o.client = rd_data_i.client;
    sys_cpl_o.tag    = rd_data_i.tag;
    sys_cpl_o.ppa    = ppa;
    sys_cpl_o.ok     = e_ok_q;
  end

  // Lost data units of a failed plane
  logic failed_page;
  assign failed_page = ((ok_q & planes_q) != planes_q) && (pad_rank_q != '0);
  assign lost_valid_o = e_valid_q && !e_zero_q && !e_pad_q && !e_ok_q && (stream_q != 2'(StreamSys));
  assign walked_fail_o = e_done && !e_zero_q && failed_page && (stream_q != 2'(StreamSys));

  always_comb begin
    lost_o        = '0;
    lost_o.stream = stream_q;
    lost_o.source = id_q;
    lost_o.ppa    = sys_cpl_o.ppa;
    lost_o.lba    = rd_data_i.lba;
    lost_o.seq    = rd_data_i.seq;
    lost_o.handle = handle_t'(rd_data_i.src);
  end

  logic unused_read;
  assign unused_read = ^{dram_r_valid_i, dram_r_i, dram_b_i.resp, dram_b_i.id[AxiIdWidth-1:4],
                         rd_data_i.src[AxiAddrWidth-1:HandleWidth]};

  // Checks
  `HSW_ASSERT(CplQueueRoom, cpl_valid_i |-> cpl_ready)
  `HSW_ASSERT(WordRoom, word_push |-> word_ready)
  `HSW_ASSERT(ReqRoom, req_push |-> req_ready)
  `HSW_ASSERT(ZeroAligned, zero_take_o |-> zero_from_i[zero_stream][zero_ctx][1:0] == '0)
  `HSW_ASSERT(ZeroNonEmpty, zero_take_o |-> zero_from_i[zero_stream][zero_ctx] <
                                            sb_units_t'({zero_units_i[zero_stream][zero_ctx], 8'h00}))
  `HSW_ASSERT(ResponseExpected, dram_b_valid_i |-> out_q[dram_b_i.id[3:0]] != '0)
  `HSW_ASSERT(OutNoOverflow, req_push |-> out_q[{stream_q, ctx_q}] != '1)
  `HSW_ASSERT(ReadPortFree, rd_req_o |-> !stg_busy_i[channel])
  `HSW_ASSERT_HANDSHAKE(FooterReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_HANDSHAKE(FooterWordHandshake, dram_w_valid_o, dram_w_ready_i, dram_w_o)

endmodule
