// GC relocation engine
//
// Up to two victims are in progress: the scanner walks one victim's bitmap while the other drains. Every die-page
// with valid units gets a read into GC buffers, and every returned data unit becomes a CAS to the map. A unit holds
// a relocation slot from its buffer allocation until its CAS is answered, so at most 128 relocations are in flight
// and the queues behind the read and map ports can never overflow. A victim is done once its reads and CASes are
// all answered and its valid count has reached zero. Landed relocations keep their buffers in the partly filled GC
// and cold die-pages, so once those hold the whole pool and nothing is in flight, we ask the write allocator to pad
// the die-page of the stream that the waiting group does not go to.
module hsw_gc_engine
  import hsw_pkg::*;
#(
    parameter bit HotColdEn = 1'b1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cfg_t                                 cfg_i,
    // Victims
    input  logic                                 victim_valid_i,
    output logic                                 victim_ready_o,
    input  victim_t                              victim_i,
    input  victim_reason_e                       victim_reason_i,
    // Bitmap port
    output logic                                 bm_req_valid_o,
    input  logic                                 bm_req_ready_i,
    output sb_id_t                               bm_req_sb_o,
    output logic          [BitmapChunkWidth-1:0] bm_req_chunk_o,
    input  logic                                 bm_rsp_valid_i,
    input  logic          [    AxiDataWidth-1:0] bm_rsp_data_i,
    // GC reads
    output logic                                 gcr_valid_o,
    input  logic                                 gcr_ready_i,
    output gc_read_req_t                         gcr_o,
    input  logic                                 gcr_beat_valid_i,
    input  gc_read_beat_t                        gcr_beat_i,
    // Map port
    output logic                                 map_req_valid_o,
    input  logic                                 map_req_ready_i,
    output map_req_t                             map_req_o,
    input  logic                                 map_rsp_valid_i,
    input  map_rsp_t                             map_rsp_i,
    // Buffers back from the write allocator
    input  logic                                 gcbuf_free_valid_i,
    input  handle_t                              gcbuf_free_handle_i,
    // Units bound in partly filled GC and cold die-pages, and pad requests for them
    input  logic          [$clog2(DiePageUnits)+1:0] open_units_i,
    output logic                                 pad_gc_o,
    output logic                                 pad_cold_o,
    // Valid counts
    input  logic                                 cnt_evt_valid_i,
    input  sb_count_evt_t                        cnt_evt_i,
    // Results
    output logic                                 victim_done_valid_o,
    output sb_seq_evt_t                          victim_done_o,
    output logic                                 reloc_landed_o,
    output logic                                 busy_o,
    output stat_inc_t                            stat_o,
    output logic                                 exc_valid_o,
    output exc_t                                 exc_o
);

  `include "hsw_assert.svh"

  localparam int unsigned VictimSlots = 2;
  localparam int unsigned UnitIdxWidth = $clog2(DiePageUnits);
  localparam int unsigned ReadCountWidth = GcReadIdWidth + 1;
  localparam int unsigned RelocCountWidth = RelocIdWidth + 1;
  // A landed CAS reaches the valid count a few cycles later; far longer than this means a lost count event
  localparam int unsigned CountWaitBound = 4096;

  typedef logic [GcBufIdxWidth-1:0] buf_idx_t;
  typedef logic [RelocIdWidth-1:0] reloc_id_t;

  typedef struct packed {
    reloc_id_t reloc;
    buf_idx_t  buf_idx;
  } unit_entry_t;

  typedef struct packed {
    logic                 slot;
    die_t                 die;
    logic [PageWidth-1:0] page;
    sb_id_t               sb;
  } read_info_t;

  typedef enum logic [1:0] {
    OutFree,
    OutCas,
    OutCasUncorrectable
  } outcome_e;

  typedef struct packed {
    outcome_e  kind;
    reloc_id_t reloc;
    buf_idx_t  buf_idx;
    lba_t      lba;
    ppa_t      expect_ppa;
    stream_e   stream;
    handle_t   handle;
  } outcome_t;

  typedef struct packed {
    reloc_id_t reloc;
    logic      landed;
  } response_t;

  // ---------------------------------------------------------------------------
  // Victim slots
  logic [VictimSlots-1:0] vs_valid_q;
  sb_id_t [VictimSlots-1:0] vs_sb_q;
  stream_e [VictimSlots-1:0] vs_stream_q;
  logic [VictimSlots-1:0] vs_wear_q;
  sb_count_t [VictimSlots-1:0] vs_count_q;
  seq_t [VictimSlots-1:0] vs_seq_q;
  logic [VictimSlots-1:0] vs_scanned_q;
  logic [VictimSlots-1:0][ReadCountWidth-1:0] vs_reads_q;
  logic [VictimSlots-1:0][RelocCountWidth-1:0] vs_relocs_q;

  logic victim_fire;
  logic new_slot;
  logic [VictimSlots-1:0] reads_inc;
  logic [VictimSlots-1:0] reads_dec;
  logic [VictimSlots-1:0] relocs_inc;
  logic [VictimSlots-1:0] relocs_dec;
  logic [VictimSlots-1:0] scan_done_set;
  logic [VictimSlots-1:0] drained;
  logic [VictimSlots-1:0] finish;

  assign victim_ready_o = !(&vs_valid_q);
  assign victim_fire = victim_valid_i && victim_ready_o;
  assign new_slot = vs_valid_q[0];
  assign busy_o = |vs_valid_q;

  for (genvar s = 0; s < VictimSlots; s++) begin : g_slot_state
    assign drained[s] = vs_valid_q[s] && vs_scanned_q[s] && (vs_reads_q[s] == '0) && (vs_relocs_q[s] == '0);
  end

  // One victim finishes per cycle, slot 0 first
  assign finish[0] = drained[0] && (vs_count_q[0] == '0);
  assign finish[1] = drained[1] && (vs_count_q[1] == '0) && !finish[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_valid_q   <= '0;
      vs_scanned_q <= '0;
      vs_reads_q   <= '0;
      vs_relocs_q  <= '0;
    end else begin
      for (int s = 0; s < VictimSlots; s++) begin
        vs_reads_q[s]  <= vs_reads_q[s] + ReadCountWidth'(reads_inc[s]) - ReadCountWidth'(reads_dec[s]);
        vs_relocs_q[s] <= vs_relocs_q[s] + RelocCountWidth'(relocs_inc[s]) - RelocCountWidth'(relocs_dec[s]);
        if (scan_done_set[s]) vs_scanned_q[s] <= 1'b1;
        if (finish[s]) vs_valid_q[s] <= 1'b0;
      end
      if (victim_fire) begin
        vs_valid_q[new_slot] <= 1'b1;
        // An empty victim has nothing to scan
        vs_scanned_q[new_slot] <= (victim_i.count == '0) ||
            (cnt_evt_valid_i && cnt_evt_i.sb == victim_i.sb && cnt_evt_i.count == '0);
      end
    end
  end

  // Valid counts follow the count events. The erase barrier is the highest seq of any event of the victim, not
  // the seq of the event that reaches zero: a trim's UNMAP carries the seq taken at walk start, which can be older
  // than relocations of the same victim that are not yet programmed.
  logic evt_seq_above_pick;

  assign evt_seq_above_pick = cnt_evt_i.seq > victim_i.seq;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VictimSlots; s++) begin
      if (vs_valid_q[s] && cnt_evt_valid_i && cnt_evt_i.sb == vs_sb_q[s]) begin
        vs_count_q[s] <= cnt_evt_i.count;
        if (cnt_evt_i.seq > vs_seq_q[s]) vs_seq_q[s] <= cnt_evt_i.seq;
      end
    end
    if (victim_fire) begin
      vs_sb_q[new_slot]     <= victim_i.sb;
      vs_stream_q[new_slot] <= victim_i.stream;
      vs_wear_q[new_slot]   <= victim_reason_i == ReasonWear;
      if (cnt_evt_valid_i && cnt_evt_i.sb == victim_i.sb) begin
        vs_count_q[new_slot] <= cnt_evt_i.count;
        vs_seq_q[new_slot]   <= evt_seq_above_pick ? cnt_evt_i.seq : victim_i.seq;
      end else begin
        vs_count_q[new_slot] <= victim_i.count;
        vs_seq_q[new_slot]   <= victim_i.seq;
      end
    end
  end

  // Done report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_done_valid_o <= 1'b0;
      victim_done_o       <= '0;
    end else begin
      victim_done_valid_o <= |finish;
      if (finish[0]) begin
        victim_done_o <= '{sb: vs_sb_q[0], seq: vs_seq_q[0]};
      end else if (finish[1]) begin
        victim_done_o <= '{sb: vs_sb_q[1], seq: vs_seq_q[1]};
      end
    end
  end

  // Scan order follows victim arrival
  logic scan_start_valid;
  logic scan_start_ready;
  logic scan_start_slot;
  logic scan_queue_ready;
  logic [1:0] scan_queue_count;
  logic scan_needed;

  assign scan_needed = victim_fire && !((victim_i.count == '0) ||
      (cnt_evt_valid_i && cnt_evt_i.sb == victim_i.sb && cnt_evt_i.count == '0));

  hsw_fifo #(
      .Width(1),
      .Depth(VictimSlots)
  ) u_scan_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(scan_needed),
      .push_ready_o(scan_queue_ready),
      .push_data_i (new_slot),
      .pop_valid_o (scan_start_valid),
      .pop_ready_i (scan_start_ready),
      .pop_data_o  (scan_start_slot),
      .count_o     (scan_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Bitmap scan
  logic group_valid;
  logic group_ready;
  logic group_marker;
  logic group_slot;
  logic [PageWidth-1:0] group_page;
  die_t group_die;
  logic [DiePageUnits-1:0] group_mask;

  hsw_gc_scan #(
      .SlotWidth(1)
  ) u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .start_valid_i (scan_start_valid),
      .start_ready_o (scan_start_ready),
      .start_slot_i  (scan_start_slot),
      .start_sb_i    (vs_sb_q[scan_start_slot]),
      .bm_req_valid_o(bm_req_valid_o),
      .bm_req_ready_i(bm_req_ready_i),
      .bm_req_sb_o   (bm_req_sb_o),
      .bm_req_chunk_o(bm_req_chunk_o),
      .bm_rsp_valid_i(bm_rsp_valid_i),
      .bm_rsp_data_i (bm_rsp_data_i),
      .group_valid_o (group_valid),
      .group_ready_i (group_ready),
      .group_marker_o(group_marker),
      .group_slot_o  (group_slot),
      .group_page_o  (group_page),
      .group_die_o   (group_die),
      .group_mask_o  (group_mask)
  );

  // ---------------------------------------------------------------------------
  // Read allocation
  logic alloc_unit_fire;
  logic alloc_issue;
  logic alloc_slot;
  reloc_id_t reloc_next;
  buf_idx_t buf_next;
  logic beat_valid_q;
  gc_read_beat_t beat_q;
  read_info_t beat_info;
  unit_entry_t unit_rdata;
  logic buf_push;
  buf_idx_t buf_push_idx;
  logic buf_push_q;
  buf_idx_t buf_push_idx_q;
  logic reloc_push;
  reloc_id_t reloc_push_id;
  logic buf_wait;

  hsw_gc_alloc u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .gc_buf_count_i (cfg_i.gc_buf_count),
      .open_units_i   (open_units_i),
      .slot_sb_i      (vs_sb_q),
      .group_valid_i  (group_valid),
      .group_ready_o  (group_ready),
      .group_marker_i (group_marker),
      .group_slot_i   (group_slot),
      .group_page_i   (group_page),
      .group_die_i    (group_die),
      .group_mask_i   (group_mask),
      .gcr_valid_o    (gcr_valid_o),
      .gcr_ready_i    (gcr_ready_i),
      .gcr_o          (gcr_o),
      .unit_fire_o    (alloc_unit_fire),
      .issue_o        (alloc_issue),
      .alloc_slot_o   (alloc_slot),
      .reloc_next_o   (reloc_next),
      .buf_next_o     (buf_next),
      .buf_wait_o     (buf_wait),
      .beat_valid_i   (gcr_beat_valid_i),
      .beat_id_i      (gcr_beat_i.gc_id),
      .beat_unit_i    (gcr_beat_i.unit),
      .unit_reloc_o   (unit_rdata.reloc),
      .unit_buf_idx_o (unit_rdata.buf_idx),
      .info_id_i      (beat_q.gc_id),
      .info_slot_o    (beat_info.slot),
      .info_die_o     (beat_info.die),
      .info_page_o    (beat_info.page),
      .info_sb_o      (beat_info.sb),
      .release_valid_i(beat_valid_q && beat_q.last),
      .release_id_i   (beat_q.gc_id),
      .buf_push_i     (buf_push_q),
      .buf_push_idx_i (buf_push_idx_q),
      .reloc_push_i   (reloc_push),
      .reloc_push_id_i(reloc_push_id)
  );

  // Relocation slot table
  logic [RelocSlots-1:0] reloc_slot_q;
  buf_idx_t [RelocSlots-1:0] reloc_buf_q;
  logic [RelocSlots-1:0] reloc_unc_q;


  // ---------------------------------------------------------------------------
  // Read beats
  outcome_t outcome_in;
  logic outcome_push_ready;
  logic is_data;
  stream_e reloc_stream;
  stream_e victim_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= gcr_beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gcr_beat_valid_i) beat_q <= gcr_beat_i;
  end

  assign is_data = beat_q.spare.stype == SpareData;
  assign victim_stream = vs_stream_q[beat_info.slot];
  // A wear victim holds the oldest data, so it goes to the cold stream whatever stream wrote it
  assign reloc_stream = (HotColdEn && (victim_stream == StreamGc || victim_stream == StreamCold ||
      vs_wear_q[beat_info.slot])) ? StreamCold : StreamGc;

  always_comb begin
    outcome_in.kind = OutFree;
    if (is_data && beat_q.result == FopOk) begin
      outcome_in.kind = OutCas;
    end else if (is_data && beat_q.result == FopUncorrectable) begin
      outcome_in.kind = OutCasUncorrectable;
    end
    outcome_in.reloc = unit_rdata.reloc;
    outcome_in.buf_idx = unit_rdata.buf_idx;
    outcome_in.lba = beat_q.spare.lba;
    outcome_in.expect_ppa = {
      beat_info.sb,
      beat_info.page,
      beat_info.die,
      beat_q.unit[UnitIdxWidth-1:UnitWidth],
      beat_q.unit[UnitWidth-1:0]
    };
    outcome_in.stream = reloc_stream;
    outcome_in.handle = cfg_i.gc_buf_base + handle_t'(unit_rdata.buf_idx);
  end

  always_comb begin
    reads_inc = '0;
    reads_dec = '0;
    if (alloc_issue) reads_inc[alloc_slot] = 1'b1;
    if (beat_valid_q && beat_q.last) reads_dec[beat_info.slot] = 1'b1;
  end

  // Outcome queue towards the map. Outcomes enter it from a register, because the unit RAM read and the handle
  // sum leave no time for the queue's write.
  logic outcome_in_valid_q;
  outcome_t outcome_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_in_valid_q <= 1'b0;
    end else begin
      outcome_in_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) outcome_in_q <= outcome_in;
  end

  logic outcome_valid;
  logic outcome_pop;
  outcome_t outcome;
  logic [RelocIdWidth:0] outcome_count;

  hsw_fifo #(
      .Width($bits(outcome_t)),
      .Depth(RelocSlots)
  ) u_outcome_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(outcome_in_valid_q),
      .push_ready_o(outcome_push_ready),
      .push_data_i (outcome_in_q),
      .pop_valid_o (outcome_valid),
      .pop_ready_i (outcome_pop),
      .pop_data_o  (outcome),
      .count_o     (outcome_count)
  );

  assign map_req_valid_o = outcome_valid && (outcome.kind != OutFree);
  assign map_req_o = '{
          op: (outcome.kind == OutCasUncorrectable) ? MapCasUncorrectable : MapCas,
          lba: outcome.lba,
          expect_ppa: outcome.expect_ppa,
          stream: outcome.stream,
          handle: outcome.handle,
          fua: 1'b0,
          id: MapReqIdWidth'(outcome.reloc)
      };

  // Map responses
  logic rsp_push_ready;
  logic rsp_valid;
  logic rsp_pop;
  response_t rsp;
  logic [RelocIdWidth:0] rsp_count;

  hsw_fifo #(
      .Width($bits(response_t)),
      .Depth(RelocSlots)
  ) u_response_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(map_rsp_valid_i),
      .push_ready_o(rsp_push_ready),
      .push_data_i (response_t'{reloc: reloc_id_t'(map_rsp_i.id), landed: map_rsp_i.landed}),
      .pop_valid_o (rsp_valid),
      .pop_ready_i (rsp_pop),
      .pop_data_o  (rsp),
      .count_o     (rsp_count)
  );

  // ---------------------------------------------------------------------------
  // Releases. Returned buffers take the pool push first; the queue head of unused units and the map responses
  // share the rest, one per cycle in turn.
  logic ext_valid_q;
  buf_idx_t ext_idx_q;
  logic free_req;
  logic rsp_req;
  logic rsp_keeps_buf;
  logic free_ok;
  logic rsp_ok;
  logic take_free;
  logic take_rsp;
  logic turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_valid_q <= 1'b0;
      ext_idx_q   <= '0;
    end else begin
      ext_valid_q <= gcbuf_free_valid_i;
      if (gcbuf_free_valid_i) ext_idx_q <= buf_idx_t'(gcbuf_free_handle_i - cfg_i.gc_buf_base);
    end
  end

  assign free_req = outcome_valid && (outcome.kind == OutFree);
  assign rsp_req = rsp_valid;
  assign rsp_keeps_buf = rsp.landed && !reloc_unc_q[rsp.reloc];
  assign free_ok = free_req && !ext_valid_q;
  assign rsp_ok = rsp_req && (rsp_keeps_buf || !ext_valid_q);
  assign take_free = free_ok && (!rsp_ok || !turn_q);
  assign take_rsp = rsp_ok && (!free_ok || turn_q);

  assign outcome_pop = take_free || (map_req_valid_o && map_req_ready_i);
  assign rsp_pop = take_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if (take_free) begin
      turn_q <= 1'b1;
    end else if (take_rsp) begin
      turn_q <= 1'b0;
    end
  end

  always_comb begin
    buf_push     = 1'b0;
    buf_push_idx = ext_idx_q;
    if (ext_valid_q) begin
      buf_push = 1'b1;
    end else if (take_free) begin
      buf_push     = 1'b1;
      buf_push_idx = outcome.buf_idx;
    end else if (take_rsp && !rsp_keeps_buf) begin
      buf_push     = 1'b1;
      buf_push_idx = reloc_buf_q[rsp.reloc];
    end
  end

  // A released buffer reaches the pool a cycle later, which keeps the response lookups off the pool's write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_push_q <= 1'b0;
    end else begin
      buf_push_q <= buf_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_push) buf_push_idx_q <= buf_push_idx;
  end

  assign reloc_push = take_free || take_rsp;
  assign reloc_push_id = take_free ? outcome.reloc : rsp.reloc;

  always_comb begin
    relocs_inc = '0;
    relocs_dec = '0;
    if (alloc_unit_fire) relocs_inc[alloc_slot] = 1'b1;
    if (take_free) relocs_dec[reloc_slot_q[outcome.reloc]] = 1'b1;
    if (take_rsp) relocs_dec[reloc_slot_q[rsp.reloc]] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (alloc_unit_fire) begin
      reloc_slot_q[reloc_next] <= alloc_slot;
      reloc_buf_q[reloc_next]  <= buf_next;
      reloc_unc_q[reloc_next]  <= 1'b0;
    end
    if (beat_valid_q && outcome_in.kind == OutCasUncorrectable)
      reloc_unc_q[outcome_in.reloc] <= 1'b1;
  end

  assign scan_done_set = (group_valid && group_ready && group_marker) ? (2'b01 << group_slot) : '0;

  // ---------------------------------------------------------------------------
  // Pad requests. The die-page of the waiting group's own stream holds fewer units than the pool, so with the whole
  // pool in open die-pages the other stream holds some of it, and padding that one is enough.
  logic alloc_cold;
  logic pool_stuck;
  logic pad_gc_q;
  logic pad_cold_q;

  assign alloc_cold = HotColdEn && (vs_stream_q[alloc_slot] == StreamGc || vs_stream_q[alloc_slot] == StreamCold ||
      vs_wear_q[alloc_slot]);
  assign pool_stuck = buf_wait && (vs_relocs_q == '0) &&
      ((GcBufIdxWidth + 1)'(open_units_i) >= (GcBufIdxWidth + 1)'(cfg_i.gc_buf_count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_gc_q   <= 1'b0;
      pad_cold_q <= 1'b0;
    end else begin
      pad_gc_q   <= pool_stuck && (alloc_cold || !HotColdEn);
      pad_cold_q <= pool_stuck && !alloc_cold && HotColdEn;
    end
  end

  assign pad_gc_o   = pad_gc_q;
  assign pad_cold_o = pad_cold_q;

  // ---------------------------------------------------------------------------
  // Statistics, landed pulse and exceptions
  logic landed;
  logic discarded;

  assign landed = take_rsp && rsp.landed && !reloc_unc_q[rsp.reloc];
  assign discarded = take_rsp && !rsp.landed && !reloc_unc_q[rsp.reloc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o         <= '0;
      reloc_landed_o <= 1'b0;
      exc_valid_o    <= 1'b0;
      exc_o          <= '0;
    end else begin
      stat_o                     <= '0;
      stat_o[StatRelocLanded]    <= StatIncWidth'(landed);
      stat_o[StatRelocDiscarded] <= StatIncWidth'(discarded);
      reloc_landed_o             <= landed;
      exc_valid_o                <= beat_valid_q && (outcome_in.kind == OutCasUncorrectable);
      if (beat_valid_q && outcome_in.kind == OutCasUncorrectable) begin
        exc_o <= '{code: ExcGcUncorrect, info: beat_q.spare.lba[27:0]};
      end
    end
  end

  logic unused_signals;
  assign unused_signals = ^{
    cfg_i.enable,
    cfg_i.channels,
    cfg_i.blocks_per_plane,
    cfg_i.lba_count,
    cfg_i.map_base,
    cfg_i.bitmap_base,
    cfg_i.bbt_base,
    cfg_i.wm_start_on,
    cfg_i.wm_start_off,
    cfg_i.wm_urgent_on,
    cfg_i.wm_urgent_off,
    cfg_i.wm_reserve,
    cfg_i.victim_cost_benefit,
    map_rsp_i.old_ppa,
    map_rsp_i.new_ppa,
    map_rsp_i.seq,
    map_rsp_i.id[MapReqIdWidth-1:RelocIdWidth],
    gcbuf_free_handle_i[HandleWidth-1:GcBufIdxWidth],
    scan_queue_ready,
    scan_queue_count,
    outcome_count,
    rsp_count,
    cnt_evt_i.closing,
    cnt_evt_i.stream,
    beat_q.spare.stream,
    beat_q.spare.flags,
    beat_q.spare.aux,
    beat_q.spare.seq,
    outcome_push_ready,
    rsp_push_ready
  };

  // ---------------------------------------------------------------------------
  // Checks
`ifndef SYNTHESIS
  // A CAS discarded while the map still points into the victim lost to a running trim's unwalked range. That unit
  // is invalidated only when the walk reaches it, which has no bound here, so such a victim is not timed.
  logic [VictimSlots-1:0][$clog2(CountWaitBound):0] count_wait_q;
  logic [VictimSlots-1:0] trim_wait_q;
  logic rsp_slot;

  assign rsp_slot = reloc_slot_q[reloc_id_t'(map_rsp_i.id)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_wait_q <= '0;
      trim_wait_q  <= '0;
    end else begin
      for (int s = 0; s < VictimSlots; s++) begin
        count_wait_q[s] <= (drained[s] && vs_count_q[s] != '0 && !trim_wait_q[s]) ? count_wait_q[s] + 1'b1 : '0;
        if (finish[s]) trim_wait_q[s] <= 1'b0;
      end
      if (map_rsp_valid_i && !map_rsp_i.landed && map_rsp_i.old_ppa != PpaUnmapped &&
          map_rsp_i.old_ppa != PpaUncorrectable &&
          map_rsp_i.old_ppa[PpaWidth-1-:SbIdWidth] == vs_sb_q[rsp_slot]) begin
        trim_wait_q[rsp_slot] <= 1'b1;
      end
    end
  end

  `HSW_ASSERT(CountReachesZero0, count_wait_q[0] < ($clog2(CountWaitBound) + 1)'(CountWaitBound))
  `HSW_ASSERT(CountReachesZero1, count_wait_q[1] < ($clog2(CountWaitBound) + 1)'(CountWaitBound))

  // Every relocation completes or is discarded: one slot id is watched at a time, from its allocation until it
  // returns to the pool, and the next id is watched after that. A proof can take the watched id as a free constant.
  localparam int unsigned RelocBound = 1 << 20;
  localparam int unsigned RelocAgeWidth = $clog2(RelocBound) + 1;
  reloc_id_t reloc_watch_q;
  logic reloc_watch_busy_q;
  logic [RelocAgeWidth-1:0] reloc_watch_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reloc_watch_q      <= '0;
      reloc_watch_busy_q <= 1'b0;
      reloc_watch_age_q  <= '0;
    end else if (!reloc_watch_busy_q) begin
      reloc_watch_age_q <= '0;
      if (alloc_unit_fire && reloc_next == reloc_watch_q) reloc_watch_busy_q <= 1'b1;
    end else if (reloc_push && reloc_push_id == reloc_watch_q) begin
      reloc_watch_busy_q <= 1'b0;
      reloc_watch_q      <= reloc_watch_q + 1'b1;
    end else begin
      reloc_watch_age_q <= reloc_watch_age_q + 1'b1;
    end
  end

  `HSW_ASSERT(RelocationCompletesOrDiscards, reloc_watch_age_q < RelocAgeWidth'(RelocBound))
`endif

  `HSW_ASSERT(OutcomeNoOverflow, outcome_in_valid_q |-> outcome_push_ready)
  `HSW_ASSERT(ResponseNoOverflow, map_rsp_valid_i |-> rsp_push_ready)
  `HSW_ASSERT(ScanQueueNoOverflow, scan_needed |-> scan_queue_ready)
  for (genvar s = 0; s < VictimSlots; s++) begin : g_slot_checks
    `HSW_ASSERT(ReadsNoUnderflow, reads_dec[s] && !reads_inc[s] |-> vs_reads_q[s] != '0)
    `HSW_ASSERT(RelocsNoUnderflow, relocs_dec[s] && !relocs_inc[s] |-> vs_relocs_q[s] != '0)
    `HSW_ASSERT(CountersOnlyWhileValid, (reads_inc[s] || relocs_inc[s]) |-> vs_valid_q[s])
  end
  `HSW_ASSERT(
      ReturnedHandleInPool,
      gcbuf_free_valid_i |-> (gcbuf_free_handle_i - cfg_i.gc_buf_base) < handle_t'(cfg_i.gc_buf_count))
  `HSW_ASSERT(ResponseForIssuedCas, map_rsp_valid_i |-> map_rsp_i.id < MapReqIdWidth'(RelocSlots))
  `HSW_ASSERT_HANDSHAKE(MapRequestHandshake, map_req_valid_o, map_req_ready_i, map_req_o)
  `HSW_ASSERT_KNOWN(VictimValidKnown, victim_valid_i)
  `HSW_ASSERT_KNOWN(BeatValidKnown, gcr_beat_valid_i)
  `HSW_ASSERT_KNOWN(MapResponseValidKnown, map_rsp_valid_i)
  `HSW_ASSERT_KNOWN(BufferReturnValidKnown, gcbuf_free_valid_i)

endmodule
