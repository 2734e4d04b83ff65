// Proof harness for the GC relocation engine, following every GC buffer at the engine's ports
module hsw_reloc_proof
  import hsw_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           victim_valid_i,
    input victim_t        victim_i,
    input victim_reason_e victim_reason_i,
    input logic           bm_req_ready_i,
    input logic           bm_rsp_valid_i,
    input logic [AxiDataWidth-1:0] bm_rsp_data_i,
    input logic           gcr_ready_i,
    input logic           gcr_beat_valid_i,
    input gc_read_beat_t  gcr_beat_i,
    input logic           map_req_ready_i,
    input logic           map_rsp_valid_i,
    input map_rsp_t       map_rsp_i,
    input logic           gcbuf_free_valid_i,
    input handle_t        gcbuf_free_handle_i,
    input logic [$clog2(DiePageUnits)+1:0] open_units_i,
    input logic           cnt_evt_valid_i,
    input sb_count_evt_t  cnt_evt_i
);

  localparam int unsigned MaxBuffers = 3;
  localparam int unsigned MaxDies = 2;
  localparam int unsigned MaxPages = 4;
  localparam int unsigned UnitIdxWidth = $clog2(DiePageUnits);
  // With at most three buffers, at most two outcomes or responses stand ahead of any one, and returned buffers and
  // turn-taking at the pool port hold each up a few cycles at most. We allow 8.
  localparam int unsigned CasBound = 8;
  localparam int unsigned ReportBound = 8;
  localparam int unsigned AgeWidth = 6;
  localparam int unsigned PendingWidth = 4;

  // The proof script reads the package with 8 relocation slots and 4 read ids instead of 128 and 32
  if (RelocSlots != 8 || GcReadSlots != 4) begin : g_reduced_package
    $error("hsw_reloc_proof: the proof script must read the reduced package");
  end

  typedef enum logic [2:0] {
    BufFree,
    BufInRead,
    BufAwaitCas,
    BufInCas,
    BufHeld
  } buf_state_e;

  // Geometry and the GC buffer pool are written before the block is enabled and then left alone. This register
  // has no reset and keeps the value it starts with, so the proof covers every value the assumptions allow.
  logic first_q = 1'b1;
  cfg_t cfg;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    cfg     <= cfg;
  end

  // Design under proof
  logic victim_ready;
  logic bm_req_valid;
  sb_id_t bm_req_sb;
  logic [BitmapChunkWidth-1:0] bm_req_chunk;
  logic gcr_valid;
  gc_read_req_t gcr;
  logic map_req_valid;
  map_req_t map_req;
  logic victim_done_valid;
  sb_seq_evt_t victim_done;
  logic reloc_landed;
  logic busy;
  stat_inc_t stat;
  logic exc_valid;
  exc_t exc;
  logic pad_gc;
  logic pad_cold;

  hsw_gc_engine u_gc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .victim_valid_i     (victim_valid_i),
      .victim_ready_o     (victim_ready),
      .victim_i           (victim_i),
      .victim_reason_i    (victim_reason_i),
      .bm_req_valid_o     (bm_req_valid),
      .bm_req_ready_i     (bm_req_ready_i),
      .bm_req_sb_o        (bm_req_sb),
      .bm_req_chunk_o     (bm_req_chunk),
      .bm_rsp_valid_i     (bm_rsp_valid_i),
      .bm_rsp_data_i      (bm_rsp_data_i),
      .gcr_valid_o        (gcr_valid),
      .gcr_ready_i        (gcr_ready_i),
      .gcr_o              (gcr),
      .gcr_beat_valid_i   (gcr_beat_valid_i),
      .gcr_beat_i         (gcr_beat_i),
      .map_req_valid_o    (map_req_valid),
      .map_req_ready_i    (map_req_ready_i),
      .map_req_o          (map_req),
      .map_rsp_valid_i    (map_rsp_valid_i),
      .map_rsp_i          (map_rsp_i),
      .gcbuf_free_valid_i (gcbuf_free_valid_i),
      .gcbuf_free_handle_i(gcbuf_free_handle_i),
      .open_units_i       (open_units_i),
      .pad_gc_o           (pad_gc),
      .pad_cold_o         (pad_cold),
      .cnt_evt_valid_i    (cnt_evt_valid_i),
      .cnt_evt_i          (cnt_evt_i),
      .victim_done_valid_o(victim_done_valid),
      .victim_done_o      (victim_done),
      .reloc_landed_o     (reloc_landed),
      .busy_o             (busy),
      .stat_o             (stat),
      .exc_valid_o        (exc_valid),
      .exc_o              (exc)
  );

  // Port events
  logic gcr_fire;
  logic cas_fire;
  handle_t cas_buffer;
  handle_t return_buffer;
  logic discarded;

  assign gcr_fire = gcr_valid && gcr_ready_i;
  assign cas_fire = map_req_valid && map_req_ready_i;
  assign cas_buffer = map_req.handle - cfg.gc_buf_base;
  assign return_buffer = gcbuf_free_handle_i - cfg.gc_buf_base;
  assign discarded = stat[StatRelocDiscarded] != '0;

  // Buffer tracking
  buf_state_e [MaxBuffers-1:0] buf_state_q;
  logic [MaxBuffers-1:0][GcReadIdWidth-1:0] buf_read_q;
  logic [MaxBuffers-1:0][UnitIdxWidth-1:0] buf_unit_q;
  lba_t [MaxBuffers-1:0] buf_lba_q;
  ppa_t [MaxBuffers-1:0] buf_ppa_q;
  logic [MaxBuffers-1:0] buf_unc_q;
  logic [MaxBuffers-1:0][RelocIdWidth-1:0] buf_reloc_q;
  logic [MaxBuffers-1:0][AgeWidth-1:0] buf_age_q;

  // Beats owed per read id, CASes owed per relocation id, bitmap responses owed
  logic [GcReadSlots-1:0][DiePageUnits-1:0] read_units_q;
  logic [RelocSlots-1:0] cas_open_q;
  logic [RelocSlots-1:0] cas_unc_q;
  logic [3:0] bm_open_q;

  // Environment
  logic [DiePageUnits-1:0] beat_left;

  assign beat_left = read_units_q[gcr_beat_i.gc_id] & ~(DiePageUnits'(1) << gcr_beat_i.unit);

  always_comb begin
    if (first_q) assume (!rst_ni);

    // Small geometry and pool
    assume (cfg.channels == 4'd1);
    assume (cfg.dies_per_channel >= 4'd1 && cfg.dies_per_channel <= 4'(MaxDies));
    assume (cfg.pages_per_block >= (PageWidth + 1)'(2) && cfg.pages_per_block <= (PageWidth + 1)'(MaxPages));
    assume (cfg.gc_buf_count >= 9'd1 && cfg.gc_buf_count <= 9'(MaxBuffers));

    // Handles count from zero. This leaves the base offset untried and keeps the solver off 32-bit subtractions.
    assume (cfg.gc_buf_base == '0);

    // The bitmap port answers each accepted request once, in order
    if (bm_rsp_valid_i) assume (bm_open_q != '0);

    // The die returns one beat per unit of the read, the last one marked
    if (gcr_beat_valid_i) begin
      assume (read_units_q[gcr_beat_i.gc_id][gcr_beat_i.unit]);
      assume (gcr_beat_i.last == (beat_left == '0));
    end

    // The map answers each CAS once
    if (map_rsp_valid_i) assume (map_rsp_i.id < MapReqIdWidth'(RelocSlots) && cas_open_q[RelocIdWidth'(map_rsp_i.id)]);

    // The write allocator returns only buffers of landed relocations, each once
    if (gcbuf_free_valid_i) begin
      assume (return_buffer < handle_t'(MaxBuffers) && buf_state_q[return_buffer[1:0]] == BufHeld);
    end
  end

  // Bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bm_open_q    <= '0;
      read_units_q <= '0;
      cas_open_q   <= '0;
    end else begin
      bm_open_q <= bm_open_q + 4'(bm_req_valid && bm_req_ready_i) - 4'(bm_rsp_valid_i);
      if (gcr_beat_valid_i) read_units_q[gcr_beat_i.gc_id][gcr_beat_i.unit] <= 1'b0;
      if (gcr_fire) read_units_q[gcr.gc_id] <= gcr.unit_mask;
      if (map_rsp_valid_i) cas_open_q[RelocIdWidth'(map_rsp_i.id)] <= 1'b0;
      if (cas_fire) begin
        cas_open_q[RelocIdWidth'(map_req.id)] <= 1'b1;
        cas_unc_q[RelocIdWidth'(map_req.id)]  <= map_req.op == MapCasUncorrectable;
      end
    end
  end

  logic [MaxBuffers-1:0] beat_hit;
  logic [MaxBuffers-1:0] rsp_hit;
  logic beat_data;

  assign beat_data = gcr_beat_i.spare.stype == SpareData &&
      (gcr_beat_i.result == FopOk || gcr_beat_i.result == FopUncorrectable);

  always_comb begin
    for (int b = 0; b < MaxBuffers; b++) begin
      beat_hit[b] = gcr_beat_valid_i && buf_state_q[b] == BufInRead && buf_read_q[b] == gcr_beat_i.gc_id &&
          buf_unit_q[b] == gcr_beat_i.unit;
      rsp_hit[b] = map_rsp_valid_i && buf_state_q[b] == BufInCas &&
          buf_reloc_q[b] == RelocIdWidth'(map_rsp_i.id);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_state_q <= {MaxBuffers{BufFree}};
      buf_age_q   <= '0;
    end else begin
      for (int b = 0; b < MaxBuffers; b++) begin
        if (buf_state_q[b] == BufAwaitCas && map_req_ready_i) buf_age_q[b] <= buf_age_q[b] + 1'b1;
        if (beat_hit[b]) begin
          buf_state_q[b] <= beat_data ? BufAwaitCas : BufFree;
          buf_lba_q[b]   <= gcr_beat_i.spare.lba;
          buf_unc_q[b]   <= gcr_beat_i.result == FopUncorrectable;
          buf_age_q[b]   <= '0;
        end
        if (cas_fire && cas_buffer == handle_t'(b)) begin
          buf_state_q[b] <= BufInCas;
          buf_reloc_q[b] <= RelocIdWidth'(map_req.id);
        end
        if (rsp_hit[b]) buf_state_q[b] <= (map_rsp_i.landed && !buf_unc_q[b]) ? BufHeld : BufFree;
        if (gcbuf_free_valid_i && return_buffer == handle_t'(b)) buf_state_q[b] <= BufFree;
        for (int u = 0; u < DiePageUnits; u++) begin
          if (gcr_fire && gcr.unit_mask[u] && gcr.buf_idx[u] == GcBufIdxWidth'(b)) begin
            buf_state_q[b] <= BufInRead;
            buf_read_q[b]  <= gcr.gc_id;
            buf_unit_q[b]  <= UnitIdxWidth'(u);
            buf_ppa_q[b]   <= {gcr.block, gcr.page, gcr.die, UnitIdxWidth'(u)};
          end
        end
      end
    end
  end

  // Reports owed for answered CASes, oldest first
  logic [PendingWidth-1:0] landed_owed_q;
  logic [PendingWidth-1:0] discard_owed_q;
  logic [AgeWidth-1:0] landed_wait_q;
  logic [AgeWidth-1:0] discard_wait_q;
  logic rsp_plain;

  assign rsp_plain = map_rsp_valid_i && !cas_unc_q[RelocIdWidth'(map_rsp_i.id)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_owed_q  <= '0;
      discard_owed_q <= '0;
      landed_wait_q  <= '0;
      discard_wait_q <= '0;
    end else begin
      landed_owed_q  <= landed_owed_q + PendingWidth'(rsp_plain && map_rsp_i.landed) - PendingWidth'(reloc_landed);
      discard_owed_q <= discard_owed_q + PendingWidth'(rsp_plain && !map_rsp_i.landed) - PendingWidth'(discarded);
      landed_wait_q  <= (landed_owed_q != '0 && !reloc_landed) ? landed_wait_q + 1'b1 : '0;
      discard_wait_q <= (discard_owed_q != '0 && !discarded) ? discard_wait_q + 1'b1 : '0;
    end
  end

  // Properties
  logic [MaxBuffers-1:0] read_taken;
  logic read_buffers_distinct;
  logic read_buffers_in_pool;
  logic read_buffers_free;
  logic cas_ages_ok;

  always_comb begin
    read_taken = '0;
    read_buffers_distinct = 1'b1;
    read_buffers_in_pool = 1'b1;
    read_buffers_free = 1'b1;
    for (int u = 0; u < DiePageUnits; u++) begin
      if (gcr_fire && gcr.unit_mask[u]) begin
        if (gcr.buf_idx[u] >= GcBufIdxWidth'(cfg.gc_buf_count)) read_buffers_in_pool = 1'b0;
        for (int b = 0; b < MaxBuffers; b++) begin
          if (gcr.buf_idx[u] == GcBufIdxWidth'(b)) begin
            if (read_taken[b]) read_buffers_distinct = 1'b0;
            if (buf_state_q[b] != BufFree) read_buffers_free = 1'b0;
            read_taken[b] = 1'b1;
          end
        end
      end
    end
    cas_ages_ok = 1'b1;
    for (int b = 0; b < MaxBuffers; b++) begin
      if (buf_age_q[b] > AgeWidth'(CasBound)) cas_ages_ok = 1'b0;
    end
  end

  // Buffers taken by a read since reset
  logic [MaxBuffers-1:0] buf_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_used_q <= '0;
    end else if (gcr_fire) begin
      buf_used_q <= buf_used_q | read_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      // Ownership: a GC read takes only buffers of the pool that nothing else holds, one per unit
      ReadBufferInPool : assert (read_buffers_in_pool);
      ReadBufferFree : assert (read_buffers_free);
      ReadBuffersDistinct : assert (read_buffers_distinct);

      // Nothing lost or duplicated: each CAS names a filled buffer, its unit's LBA and address, and a free id
      if (cas_fire) begin
        CasBufferInPool : assert (cas_buffer < handle_t'(MaxBuffers));
        if (cas_buffer < handle_t'(MaxBuffers)) begin
          CasBufferFilled : assert (buf_state_q[cas_buffer[1:0]] == BufAwaitCas);
          CasLba : assert (map_req.lba == buf_lba_q[cas_buffer[1:0]]);
          CasExpectPpa : assert (map_req.expect_ppa == buf_ppa_q[cas_buffer[1:0]]);
          CasKind : assert ((map_req.op == MapCasUncorrectable) == buf_unc_q[cas_buffer[1:0]] &&
                            (map_req.op == MapCas || map_req.op == MapCasUncorrectable));
        end
        CasIdFree : assert (map_req.id < MapReqIdWidth'(RelocSlots) && !cas_open_q[RelocIdWidth'(map_req.id)]);
      end

      // Progress: a filled buffer gets its CAS, and every answered CAS is reported landed or discarded
      CasFollowsBeat : assert (cas_ages_ok);
      LandedReported : assert (landed_wait_q <= AgeWidth'(ReportBound));
      DiscardReported : assert (discard_wait_q <= AgeWidth'(ReportBound));
      // Reach: a CAS, both answers reported, and a buffer taken again after its first use
      CoverCas : cover (cas_fire);
      CoverLanded : cover (reloc_landed);
      CoverDiscarded : cover (discarded);
      CoverReuse : cover (gcr_fire && |(read_taken & buf_used_q));

      NoReportWithoutAnswer : assert (!(reloc_landed && landed_owed_q == '0) && !(discarded && discard_owed_q == '0));
    end
  end

endmodule
