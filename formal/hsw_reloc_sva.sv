// Relocation ownership and progress at the ports of hsw_gc_engine, as in the relocation proof
module hsw_reloc_sva
  import hsw_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input cfg_t          cfg_i,
    input logic          bm_req_valid_o,
    input logic          bm_req_ready_i,
    input logic          bm_rsp_valid_i,
    input logic          gcr_valid_o,
    input logic          gcr_ready_i,
    input gc_read_req_t  gcr_o,
    input logic          gcr_beat_valid_i,
    input gc_read_beat_t gcr_beat_i,
    input logic          map_req_valid_o,
    input logic          map_req_ready_i,
    input map_req_t      map_req_o,
    input logic          map_rsp_valid_i,
    input logic [MapReqIdWidth-1:0] map_rsp_id_i,
    input logic          map_rsp_landed_i,
    input logic          gcbuf_free_valid_i,
    input handle_t       gcbuf_free_handle_i,
    input logic          reloc_landed_o,
    input logic [StatIncWidth-1:0] discard_count_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Buffers = 1 << GcBufIdxWidth;
  localparam int unsigned UnitIdxWidth = $clog2(DiePageUnits);
  // The interface's bound on a relocation slot, which we also use for each step of a relocation
  localparam int unsigned RelocBound = 1 << 20;
  localparam int unsigned AgeWidth = 21;
  localparam int unsigned OwedWidth = RelocIdWidth + 2;

  typedef logic [GcBufIdxWidth-1:0] buf_idx_t;
  typedef logic [RelocIdWidth-1:0] reloc_id_t;

  typedef enum logic [2:0] {
    BufFree,
    BufInRead,
    BufAwaitCas,
    BufInCas,
    BufHeld
  } buf_state_e;

  logic unused_fields;
  assign unused_fields = ^{map_req_o.stream, map_req_o.fua};

  // Port events
  logic gcr_fire;
  logic cas_fire;
  handle_t cas_offset;
  handle_t return_offset;
  buf_idx_t cas_buffer;
  buf_idx_t return_buffer;
  reloc_id_t cas_id;
  reloc_id_t rsp_id;
  logic discarded;

  assign gcr_fire = gcr_valid_o && gcr_ready_i;
  assign cas_fire = map_req_valid_o && map_req_ready_i;
  assign cas_offset = map_req_o.handle - cfg_i.gc_buf_base;
  assign return_offset = gcbuf_free_handle_i - cfg_i.gc_buf_base;
  assign cas_buffer = buf_idx_t'(cas_offset);
  assign return_buffer = buf_idx_t'(return_offset);
  assign cas_id = reloc_id_t'(map_req_o.id);
  assign rsp_id = reloc_id_t'(map_rsp_id_i);
  assign discarded = discard_count_o != '0;

  // Buffer tracking, indexed from the read unit and the CAS id so that each event touches one entry
  buf_state_e buf_state_q[Buffers];
  lba_t buf_lba_q[Buffers];
  ppa_t buf_ppa_q[Buffers];
  logic buf_unc_q[Buffers];
  logic [31:0] buf_since_q[Buffers];
  buf_idx_t read_buf_q[GcReadSlots][DiePageUnits];
  buf_idx_t cas_buf_q[RelocSlots];

  logic [GcReadSlots-1:0][DiePageUnits-1:0] read_units_q;
  logic [RelocSlots-1:0] cas_open_q;
  logic [RelocSlots-1:0] cas_unc_q;
  logic [15:0] bm_open_q;
  logic [31:0] cycle_q;
  logic [GcBufIdxWidth:0] await_count_q;
  logic [AgeWidth-1:0] cas_idle_q;

  logic beat_data;
  logic [DiePageUnits-1:0] beat_left;
  buf_idx_t beat_buffer;
  buf_idx_t rsp_buffer;
  logic beat_hit;
  logic rsp_hit;

  assign beat_data = gcr_beat_i.spare.stype == SpareData &&
      (gcr_beat_i.result == FopOk || gcr_beat_i.result == FopUncorrectable);
  assign beat_left = read_units_q[gcr_beat_i.gc_id] & ~(DiePageUnits'(1) << gcr_beat_i.unit);
  assign beat_buffer = read_buf_q[gcr_beat_i.gc_id][gcr_beat_i.unit];
  assign rsp_buffer = cas_buf_q[rsp_id];
  assign beat_hit = gcr_beat_valid_i && read_units_q[gcr_beat_i.gc_id][gcr_beat_i.unit];
  assign rsp_hit = map_rsp_valid_i && cas_open_q[rsp_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bm_open_q    <= '0;
      read_units_q <= '0;
      cas_open_q   <= '0;
      cas_unc_q    <= '0;
      cycle_q      <= '0;
    end else begin
      cycle_q   <= cycle_q + 1'b1;
      bm_open_q <= bm_open_q + 16'(bm_req_valid_o && bm_req_ready_i) - 16'(bm_rsp_valid_i);
      if (gcr_beat_valid_i) read_units_q[gcr_beat_i.gc_id][gcr_beat_i.unit] <= 1'b0;
      if (gcr_fire) read_units_q[gcr_o.gc_id] <= gcr_o.unit_mask;
      if (map_rsp_valid_i) cas_open_q[rsp_id] <= 1'b0;
      if (cas_fire) begin
        cas_open_q[cas_id] <= 1'b1;
        cas_unc_q[cas_id]  <= map_req_o.op == MapCasUncorrectable;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < Buffers; b++) buf_state_q[b] <= BufFree;
    end else begin
      if (beat_hit) begin
        buf_state_q[beat_buffer] <= beat_data ? BufAwaitCas : BufFree;
        buf_lba_q[beat_buffer]   <= gcr_beat_i.spare.lba;
        buf_unc_q[beat_buffer]   <= gcr_beat_i.result == FopUncorrectable;
        buf_since_q[beat_buffer] <= cycle_q;
      end
      if (cas_fire) begin
        buf_state_q[cas_buffer] <= BufInCas;
        cas_buf_q[cas_id]       <= cas_buffer;
      end
      if (rsp_hit) buf_state_q[rsp_buffer] <= (map_rsp_landed_i && !buf_unc_q[rsp_buffer]) ? BufHeld : BufFree;
      if (gcbuf_free_valid_i) buf_state_q[return_buffer] <= BufFree;
      for (int u = 0; u < DiePageUnits; u++) begin
        if (gcr_fire && gcr_o.unit_mask[u]) begin
          buf_state_q[gcr_o.buf_idx[u]]   <= BufInRead;
          buf_ppa_q[gcr_o.buf_idx[u]]     <= {gcr_o.block, gcr_o.page, gcr_o.die, UnitIdxWidth'(u)};
          read_buf_q[gcr_o.gc_id][u]      <= gcr_o.buf_idx[u];
        end
      end
    end
  end

  // Filled buffers waiting for their CAS, and cycles since the last CAS while any waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      await_count_q <= '0;
      cas_idle_q    <= '0;
    end else begin
      await_count_q <= await_count_q + (GcBufIdxWidth + 1)'(beat_hit && beat_data) - (GcBufIdxWidth + 1)'(cas_fire);
      cas_idle_q    <= (await_count_q != '0 && !cas_fire) ? cas_idle_q + 1'b1 : '0;
    end
  end

  // Reports owed for answered CASes
  logic [OwedWidth-1:0] landed_owed_q;
  logic [OwedWidth-1:0] discard_owed_q;
  logic [AgeWidth-1:0] landed_wait_q;
  logic [AgeWidth-1:0] discard_wait_q;
  logic rsp_plain;

  assign rsp_plain = map_rsp_valid_i && !cas_unc_q[rsp_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_owed_q  <= '0;
      discard_owed_q <= '0;
      landed_wait_q  <= '0;
      discard_wait_q <= '0;
    end else begin
      landed_owed_q  <= landed_owed_q + OwedWidth'(rsp_plain && map_rsp_landed_i) - OwedWidth'(reloc_landed_o);
      discard_owed_q <= discard_owed_q + OwedWidth'(rsp_plain && !map_rsp_landed_i) - OwedWidth'(discarded);
      landed_wait_q  <= (landed_owed_q != '0 && !reloc_landed_o) ? landed_wait_q + 1'b1 : '0;
      discard_wait_q <= (discard_owed_q != '0 && !discarded) ? discard_wait_q + 1'b1 : '0;
    end
  end

  // Buffers of one read
  logic read_buffers_distinct;
  logic read_buffers_in_pool;
  logic read_buffers_free;

  always_comb begin
    read_buffers_distinct = 1'b1;
    read_buffers_in_pool = 1'b1;
    read_buffers_free = 1'b1;
    for (int u = 0; u < DiePageUnits; u++) begin
      if (gcr_o.unit_mask[u]) begin
        if (gcr_o.buf_idx[u] >= GcBufIdxWidth'(cfg_i.gc_buf_count)) read_buffers_in_pool = 1'b0;
        if (buf_state_q[gcr_o.buf_idx[u]] != BufFree) read_buffers_free = 1'b0;
        for (int v = u + 1; v < DiePageUnits; v++) begin
          if (gcr_o.unit_mask[v] && gcr_o.buf_idx[v] == gcr_o.buf_idx[u]) read_buffers_distinct = 1'b0;
        end
      end
    end
  end

  // Proof assumptions
  `HSW_ASSERT(EnvBitmapAnswersRequest, bm_rsp_valid_i |-> bm_open_q != '0)
  `HSW_ASSERT(EnvBeatOfOpenUnit, gcr_beat_valid_i |-> read_units_q[gcr_beat_i.gc_id][gcr_beat_i.unit])
  `HSW_ASSERT(EnvBeatLastMarked, gcr_beat_valid_i |-> gcr_beat_i.last == (beat_left == '0))
  `HSW_ASSERT(EnvAnswerOfOpenCas, map_rsp_valid_i |->
              map_rsp_id_i < MapReqIdWidth'(RelocSlots) && cas_open_q[rsp_id])
  `HSW_ASSERT(EnvReturnOfHeldBuffer, gcbuf_free_valid_i |->
              return_offset < handle_t'(Buffers) && buf_state_q[return_buffer] == BufHeld)
  `HSW_ASSERT(BeatFindsItsBuffer, beat_hit |-> buf_state_q[beat_buffer] == BufInRead)
  `HSW_ASSERT(AnswerFindsItsBuffer, rsp_hit |-> buf_state_q[rsp_buffer] == BufInCas)

  // Ownership: a GC read takes only buffers of the pool that nothing else holds, one per unit
  `HSW_ASSERT(ReadBufferInPool, gcr_fire |-> read_buffers_in_pool)
  `HSW_ASSERT(ReadBufferFree, gcr_fire |-> read_buffers_free)
  `HSW_ASSERT(ReadBuffersDistinct, gcr_fire |-> read_buffers_distinct)

  // Nothing lost or duplicated: each CAS names a filled buffer, its unit's LBA and address, and a free id
  `HSW_ASSERT(CasBufferFilled, cas_fire |-> cas_offset < handle_t'(Buffers) && buf_state_q[cas_buffer] == BufAwaitCas)
  `HSW_ASSERT(CasLba, cas_fire |-> map_req_o.lba == buf_lba_q[cas_buffer])
  `HSW_ASSERT(CasExpectPpa, cas_fire |-> map_req_o.expect_ppa == buf_ppa_q[cas_buffer])
  `HSW_ASSERT(CasKind, cas_fire |-> (map_req_o.op == MapCasUncorrectable) == buf_unc_q[cas_buffer] &&
              (map_req_o.op == MapCas || map_req_o.op == MapCasUncorrectable))
  `HSW_ASSERT(CasIdFree, cas_fire |-> map_req_o.id < MapReqIdWidth'(RelocSlots) && !cas_open_q[cas_id])

  // Progress: a filled buffer gets its CAS, and every answered CAS is reported landed or discarded
  `HSW_ASSERT(CasFollowsBeat, cas_fire |-> cycle_q - buf_since_q[cas_buffer] < 32'(RelocBound))
  `HSW_ASSERT(CasesKeepUp, cas_idle_q < AgeWidth'(RelocBound))
  `HSW_ASSERT(LandedReported, landed_wait_q < AgeWidth'(RelocBound))
  `HSW_ASSERT(DiscardReported, discard_wait_q < AgeWidth'(RelocBound))
  `HSW_ASSERT(NoReportWithoutAnswer, !(reloc_landed_o && landed_owed_q == '0) && !(discarded && discard_owed_q == '0))

endmodule
