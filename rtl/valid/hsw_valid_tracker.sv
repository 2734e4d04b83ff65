// Validity tracker: per-superblock valid counts and the DRAM validity bitmap
//
// Commit records wait in a 128-entry queue whose places the map engine holds as credits, so commit never stalls.
// A sequencer turns each record into a bit clear and a bit set for the bitmap cache and one counter update. Counts
// of open superblocks live in flops and take every increment; a close moves the count into the counter RAM, which
// from then on only takes decrements. Close events and GC chunk reads carry the record count at their arrival and
// are sequenced exactly at that point of the record stream.
module hsw_valid_tracker
  import hsw_pkg::*;
  import hsw_valid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  cfg_t cfg_i,
    input  logic format_i,
    output logic format_busy_o,

    // Rebuild recount: records then raise counts in the counter RAM and send no count events
    input  logic recount_i,

    // Commit records
    input  logic        commit_valid_i,
    input  commit_rec_t commit_i,
    output logic        rec_credit_o,

    // Superblock open and close
    input logic          sb_open_valid_i,
    input sb_id_t        sb_open_i,
    input logic          sb_close_valid_i,
    input sb_close_evt_t sb_close_i,

    // Count changes of closed superblocks
    output logic          cnt_evt_valid_o,
    output sb_count_evt_t cnt_evt_o,
    input  logic          cnt_evt_room_i,

    // Valid units over all superblocks
    output logic [ValidTotalWidth-1:0] valid_total_o,

    // Bitmap chunk reads for GC
    input  logic                          bm_req_valid_i,
    output logic                          bm_req_ready_o,
    input  sb_id_t                        bm_req_sb_i,
    input  logic   [BitmapChunkWidth-1:0] bm_req_chunk_i,
    output logic                          bm_rsp_valid_o,
    output logic   [    AxiDataWidth-1:0] bm_rsp_data_o,

    // Bitmap write-back to DRAM
    input  logic                          bm_clean_req_i,
    output logic                          bm_clean_done_o,

    // DRAM client port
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

  localparam int unsigned OpenSlots = 16;
  localparam int unsigned OpenIdxWidth = $clog2(OpenSlots);
  localparam int unsigned StampWidth = $clog2(RecQueueDepth) + 1;
  localparam int unsigned CloseDepth = 8;
  localparam int unsigned ChunkDepth = BmChunkDepth;
  localparam int unsigned ChunkCountWidth = $clog2(ChunkDepth) + 1;
  localparam int unsigned FormatAddrWidth = $clog2(NumSuperblocks);

  typedef logic [StampWidth-1:0] stamp_t;

  typedef struct packed {
    commit_kind_e kind;
    ppa_t         old_ppa;
    ppa_t         new_ppa;
    seq_t         seq;
  } rec_t;

  // A close keeps the recount flag of its arrival, because it can leave the queue after recount ends
  typedef struct packed {
    sb_close_evt_t evt;
    logic          recount;
    stamp_t        stamp;
  } close_entry_t;

  typedef struct packed {
    sb_id_t                      sb;
    logic [BitmapChunkWidth-1:0] chunk;
    stamp_t                      stamp;
  } chunk_entry_t;

  function automatic logic is_reserved(ppa_t ppa);
    return (ppa == PpaUnmapped) || (ppa == PpaUncorrectable);
  endfunction

  // ---------------------------------------------------------------------------
  // Format walk over the counter RAM
  logic                       format_busy_q;
  logic [FormatAddrWidth-1:0] format_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_busy_q <= 1'b0;
      format_addr_q <= '0;
    end else if (format_i) begin
      format_busy_q <= 1'b1;
      format_addr_q <= '0;
    end else if (format_busy_q) begin
      format_addr_q <= format_addr_q + 1'b1;
      if (format_addr_q == FormatAddrWidth'(NumSuperblocks - 1)) format_busy_q <= 1'b0;
    end
  end

  assign format_busy_o = format_busy_q;

  // ---------------------------------------------------------------------------
  // Input queues and stamps
  logic   rec_valid;
  logic   rec_pop;
  logic   rec_push_ready;
  rec_t   rec_head;
  stamp_t push_count_q;
  stamp_t pop_count_q;
  stamp_t stamp_now;

  assign stamp_now = push_count_q + StampWidth'(commit_valid_i);

  hsw_fifo #(
      .Width($bits(rec_t)),
      .Depth(RecQueueDepth)
  ) u_rec_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(commit_valid_i),
      .push_ready_o(rec_push_ready),
      .push_data_i ({commit_i.kind, commit_i.old_ppa, commit_i.new_ppa, commit_i.seq}),
      .pop_valid_o (rec_valid),
      .pop_ready_i (rec_pop),
      .pop_data_o  (rec_head),
      .count_o     ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= '0;
      pop_count_q  <= '0;
      rec_credit_o <= 1'b0;
    end else begin
      push_count_q <= stamp_now;
      if (rec_pop) pop_count_q <= pop_count_q + 1'b1;
      rec_credit_o <= rec_pop;
    end
  end

  logic         close_valid;
  logic         close_pop;
  logic         close_push_ready;
  close_entry_t close_head;

  hsw_fifo #(
      .Width($bits(close_entry_t)),
      .Depth(CloseDepth)
  ) u_close_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(sb_close_valid_i),
      .push_ready_o(close_push_ready),
      .push_data_i ({sb_close_i, recount_i, stamp_now}),
      .pop_valid_o (close_valid),
      .pop_ready_i (close_pop),
      .pop_data_o  (close_head),
      .count_o     ()
  );

  logic                               chunk_valid;
  logic                               chunk_pop;
  logic                               chunk_push_ready;
  chunk_entry_t                       chunk_head;
  logic         [ChunkCountWidth-1:0] chunks_out_q;
  logic                               chunk_accept;

  assign bm_req_ready_o = !format_busy_q && (chunks_out_q < ChunkCountWidth'(ChunkDepth));
  assign chunk_accept   = bm_req_valid_i && bm_req_ready_o;

  hsw_fifo #(
      .Width($bits(chunk_entry_t)),
      .Depth(ChunkDepth)
  ) u_chunk_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(chunk_accept),
      .push_ready_o(chunk_push_ready),
      .push_data_i ({bm_req_sb_i, bm_req_chunk_i, stamp_now}),
      .pop_valid_o (chunk_valid),
      .pop_ready_i (chunk_pop),
      .pop_data_o  (chunk_head),
      .count_o     ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunks_out_q <= '0;
    end else begin
      chunks_out_q <= chunks_out_q + ChunkCountWidth'(chunk_accept) - ChunkCountWidth'(bm_rsp_valid_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  logic   bubble_q;
  logic   phase_set_q;
  logic   seq_enable;
  logic   close_due;
  logic   chunk_due;
  logic   do_close;
  logic   op_slot_free;
  logic   op_valid_q;
  bm_op_t op_q;
  logic   op_ready;
  logic   need_clear;
  logic   need_set;
  logic   rec_go;
  logic   rec_load_clear;
  logic   rec_load_set;

  assign seq_enable = !format_busy_q && !bubble_q;
  assign close_due = close_valid && (close_head.stamp == pop_count_q);
  assign chunk_due = chunk_valid && (chunk_head.stamp == pop_count_q);
  assign op_slot_free = !op_valid_q || op_ready;

  assign need_clear = !is_reserved(rec_head.old_ppa);
  assign need_set = !is_reserved(rec_head.new_ppa) && (rec_head.kind != CommitUnmap);

  // Records and closes wait while the victim selector's event queue is short of room, and chunk reads go on
  assign do_close = seq_enable && cnt_evt_room_i && close_due;
  assign chunk_pop = seq_enable && !close_due && chunk_due && op_slot_free;
  assign rec_go = seq_enable && cnt_evt_room_i && !close_due && !chunk_due && rec_valid && op_slot_free;
  assign rec_load_clear = rec_go && !phase_set_q && need_clear;
  assign rec_load_set = rec_go && !rec_load_clear && need_set;
  assign rec_pop = rec_go && !(rec_load_clear && need_set);
  assign close_pop = do_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_q    <= 1'b0;
      phase_set_q <= 1'b0;
      op_valid_q  <= 1'b0;
      op_q        <= '0;
    end else begin
      // A close frees an open-counter slot, so the next record is compared one cycle later
      bubble_q <= do_close;
      if (rec_go) phase_set_q <= !rec_pop;
      if (op_slot_free) begin
        op_valid_q <= chunk_pop || rec_load_clear || rec_load_set;
        if (chunk_pop) begin
          op_q.kind      <= BmTouch;
          op_q.key       <= {chunk_head.sb, chunk_head.chunk};
          op_q.bit_index <= '0;
        end else if (rec_load_clear) begin
          op_q.kind      <= BmClear;
          op_q.key       <= rec_head.old_ppa[PpaWidth-1:BmBitWidth];
          op_q.bit_index <= rec_head.old_ppa[BmBitWidth-1:0];
        end else if (rec_load_set) begin
          op_q.kind      <= BmSet;
          op_q.key       <= rec_head.new_ppa[PpaWidth-1:BmBitWidth];
          op_q.bit_index <= rec_head.new_ppa[BmBitWidth-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap write-back: the cache sweeps its dirty lines once no record or chunk request has come for a while
  logic   bm_quiet;
  logic   clean_wait_q;
  stamp_t clean_stamp_q;
  logic   clean_go;

  assign bm_quiet = !commit_valid_i && !bm_req_valid_i && !rec_valid && !chunk_valid;

  // A clean goes to the cache once every record up to the request has left the queue and its last op is taken
  assign clean_go = clean_wait_q && (pop_count_q == clean_stamp_q) && (!op_valid_q || op_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_wait_q  <= 1'b0;
      clean_stamp_q <= '0;
    end else if (bm_clean_req_i) begin
      clean_wait_q  <= 1'b1;
      clean_stamp_q <= stamp_now;
    end else if (clean_go) begin
      clean_wait_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap cache and its DRAM port
  logic                       fill_req_valid;
  bm_key_t                    fill_req_key;
  logic     [BmMshrWidth-1:0] fill_req_id;
  logic                       wb_push_valid;
  bm_key_t                    wb_push_key;
  bm_line_t                   wb_push_data;
  logic     [  BmWbDepth-1:0] wb_supersede;
  logic     [  BmWbDepth-1:0] wb_match;
  bm_key_t  [  BmWbDepth-1:0] wb_key;
  logic     [    BmWbWidth:0] wb_free;
  logic                       wb_fwd_read;
  logic     [  BmWbWidth-1:0] wb_fwd_index;
  bm_line_t                   wb_fwd_data;
  logic                       fill_valid;
  logic     [BmMshrWidth-1:0] fill_id;
  bm_line_t                   fill_data;

  hsw_valid_bitmap u_bitmap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .invalidate_i     (format_i),
      .quiet_i          (bm_quiet),
      .clean_i          (clean_go),
      .clean_done_o     (bm_clean_done_o),
      .op_valid_i       (op_valid_q),
      .op_ready_o       (op_ready),
      .op_i             (op_q),
      .chunk_rsp_valid_o(bm_rsp_valid_o),
      .chunk_rsp_data_o (bm_rsp_data_o),
      .fill_valid_i     (fill_valid),
      .fill_id_i        (fill_id),
      .fill_data_i      (fill_data),
      .fill_req_valid_o (fill_req_valid),
      .fill_req_key_o   (fill_req_key),
      .fill_req_id_o    (fill_req_id),
      .wb_push_valid_o  (wb_push_valid),
      .wb_push_key_o    (wb_push_key),
      .wb_push_data_o   (wb_push_data),
      .wb_supersede_o   (wb_supersede),
      .wb_match_i       (wb_match),
      .wb_key_i         (wb_key),
      .wb_free_i        (wb_free),
      .wb_ack_i         (dram_b_valid_i),
      .wb_fwd_read_o    (wb_fwd_read),
      .wb_fwd_index_o   (wb_fwd_index),
      .wb_fwd_data_i    (wb_fwd_data)
  );

  hsw_valid_dram u_dram (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bitmap_base_i   (cfg_i.bitmap_base),
      .fill_req_valid_i(fill_req_valid),
      .fill_req_key_i  (fill_req_key),
      .fill_req_id_i   (fill_req_id),
      .wb_push_valid_i (wb_push_valid),
      .wb_push_key_i   (wb_push_key),
      .wb_push_data_i  (wb_push_data),
      .wb_supersede_i  (wb_supersede),
      .wb_match_o      (wb_match),
      .wb_key_o        (wb_key),
      .wb_free_o       (wb_free),
      .fwd_read_i      (wb_fwd_read),
      .fwd_index_i     (wb_fwd_index),
      .fwd_data_o      (wb_fwd_data),
      .fill_valid_o    (fill_valid),
      .fill_id_o       (fill_id),
      .fill_data_o     (fill_data),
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

  // ---------------------------------------------------------------------------
  // Counter pipeline: C0 compares with the open slots, C1 updates the flops or reads the RAM, C2 writes the RAM
  logic    c0_valid_q;
  logic    c0_close_q;
  logic    c0_close_recount_q;
  logic    c0_inc_q;
  logic    c0_dec_q;
  sb_id_t  c0_inc_sb_q;
  sb_id_t  c0_dec_sb_q;
  seq_t    c0_seq_q;
  stream_e c0_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_valid_q  <= 1'b0;
      c0_close_q  <= 1'b0;
      c0_close_recount_q <= 1'b0;
      c0_inc_q    <= 1'b0;
      c0_dec_q    <= 1'b0;
      c0_inc_sb_q <= '0;
      c0_dec_sb_q <= '0;
      c0_seq_q    <= '0;
      c0_stream_q <= StreamHost;
    end else begin
      c0_valid_q <= do_close || rec_pop;
      c0_close_q <= do_close;
      if (do_close) begin
        c0_inc_q    <= 1'b0;
        c0_dec_q    <= 1'b1;
        c0_dec_sb_q <= close_head.evt.sb;
        c0_close_recount_q <= close_head.recount;
        c0_seq_q    <= close_head.evt.seq;
        c0_stream_q <= close_head.evt.stream;
      end else if (rec_pop) begin
        c0_inc_q    <= need_set;
        c0_dec_q    <= need_clear;
        c0_inc_sb_q <= rec_head.new_ppa[PpaWidth-1-:SbIdWidth];
        c0_dec_sb_q <= rec_head.old_ppa[PpaWidth-1-:SbIdWidth];
        c0_seq_q    <= rec_head.seq;
      end
    end
  end

  // Open superblocks
  sb_id_t    [OpenSlots-1:0] open_sb_q;
  sb_count_t [OpenSlots-1:0] open_count_q;
  logic      [OpenSlots-1:0] open_valid_q;

  logic      [OpenSlots-1:0] c0_inc_hit;
  logic      [OpenSlots-1:0] c0_dec_hit;

  always_comb begin
    for (int i = 0; i < OpenSlots; i++) begin
      c0_inc_hit[i] = c0_inc_q && open_valid_q[i] && (open_sb_q[i] == c0_inc_sb_q);
      c0_dec_hit[i] = c0_dec_q && open_valid_q[i] && (open_sb_q[i] == c0_dec_sb_q);
    end
  end

  logic                    c1_valid_q;
  logic                    c1_close_q;
  logic                    c1_inc_q;
  logic                    c1_dec_q;
  logic    [OpenSlots-1:0] c1_inc_hit_q;
  logic    [OpenSlots-1:0] c1_dec_hit_q;
  sb_id_t                  c1_sb_q;
  logic                    c1_recount_q;
  seq_t                    c1_seq_q;
  stream_e                 c1_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q   <= 1'b0;
      c1_close_q   <= 1'b0;
      c1_inc_q     <= 1'b0;
      c1_dec_q     <= 1'b0;
      c1_inc_hit_q <= '0;
      c1_dec_hit_q <= '0;
      c1_sb_q      <= '0;
      c1_recount_q <= 1'b0;
      c1_seq_q     <= '0;
      c1_stream_q  <= StreamHost;
    end else begin
      c1_valid_q <= c0_valid_q;
      if (c0_valid_q) begin
        c1_close_q   <= c0_close_q;
        c1_inc_q     <= c0_inc_q;
        c1_dec_q     <= c0_dec_q;
        c1_inc_hit_q <= c0_inc_hit;
        c1_dec_hit_q <= c0_dec_hit;
        c1_sb_q      <= (recount_i && !c0_dec_q) ? c0_inc_sb_q : c0_dec_sb_q;
        c1_recount_q <= c0_close_q ? c0_close_recount_q : recount_i;
        c1_seq_q     <= c0_seq_q;
        c1_stream_q  <= c0_stream_q;
      end
    end
  end

  // C1: open counters and the RAM read for closed ones
  logic                         c1_dec_closed;
  logic                         c1_inc_closed;
  logic                         c1_close_hit;
  logic                         c1_announce;
  sb_count_t                    c1_close_count;
  logic                         open_alloc;
  logic      [OpenIdxWidth-1:0] open_free_idx;
  logic                         open_any_free;

  assign c1_dec_closed = c1_valid_q && !c1_close_q && c1_dec_q && (c1_dec_hit_q == '0);
  assign c1_inc_closed = c1_valid_q && !c1_close_q && c1_recount_q && c1_inc_q && !c1_dec_q &&
                         (c1_inc_hit_q == '0);
  assign c1_close_hit  = c1_dec_hit_q != '0;
  assign c1_announce   = c1_valid_q && c1_close_q && c1_recount_q && !c1_close_hit;

  always_comb begin
    c1_close_count = '0;
    for (int i = 0; i < OpenSlots; i++) begin
      if (c1_dec_hit_q[i]) c1_close_count |= open_count_q[i];
    end
  end

  always_comb begin
    open_free_idx = '0;
    open_any_free = 1'b0;
    for (int i = OpenSlots - 1; i >= 0; i--) begin
      if (!open_valid_q[i]) begin
        open_free_idx = OpenIdxWidth'(i);
        open_any_free = 1'b1;
      end
    end
  end

  logic open_known;
  always_comb begin
    open_known = 1'b0;
    for (int i = 0; i < OpenSlots; i++) begin
      open_known |= open_valid_q[i] && (open_sb_q[i] == sb_open_i);
    end
  end

  assign open_alloc = sb_open_valid_i && !open_known && open_any_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= '0;
      open_sb_q    <= '0;
      open_count_q <= '0;
    end else if (format_i) begin
      open_valid_q <= '0;
    end else begin
      if (c1_valid_q && !c1_close_q) begin
        for (int i = 0; i < OpenSlots; i++) begin
          open_count_q[i] <= open_count_q[i] + sb_count_t'(c1_inc_hit_q[i]) - sb_count_t'(c1_dec_hit_q[i]);
        end
      end
      if (c1_valid_q && c1_close_q) open_valid_q <= open_valid_q & ~c1_dec_hit_q;
      if (open_alloc) begin
        open_valid_q[open_free_idx] <= 1'b1;
        open_sb_q[open_free_idx]    <= sb_open_i;
        open_count_q[open_free_idx] <= '0;
      end
    end
  end

  logic c2_valid_q;
  logic c2_close_q;
  logic c2_inc_q;
  logic c2_announce_q;
  sb_id_t c2_sb_q;
  seq_t c2_seq_q;
  stream_e c2_stream_q;
  sb_count_t c2_close_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q       <= 1'b0;
      c2_close_q       <= 1'b0;
      c2_inc_q         <= 1'b0;
      c2_announce_q    <= 1'b0;
      c2_sb_q          <= '0;
      c2_seq_q         <= '0;
      c2_stream_q      <= StreamHost;
      c2_close_count_q <= '0;
    end else begin
      c2_valid_q <= c1_dec_closed || c1_inc_closed || (c1_valid_q && c1_close_q);
      c2_close_q <= c1_close_q;
      c2_inc_q   <= c1_inc_closed;
      c2_announce_q <= c1_announce;
      if (c1_valid_q) begin
        c2_sb_q          <= c1_sb_q;
        c2_seq_q         <= c1_seq_q;
        c2_stream_q      <= c1_stream_q;
        c2_close_count_q <= c1_close_count;
      end
    end
  end

  // C2: counter RAM read-modify-write with a one-deep bypass for back-to-back updates
  sb_count_t ram_count;
  logic [1:0] ram_stream;
  logic last_valid_q;
  sb_id_t last_sb_q;
  sb_count_t last_count_q;
  stream_e last_stream_q;
  logic bypass;
  sb_count_t c2_old_count;
  stream_e c2_old_stream;
  sb_count_t c2_new_count;
  stream_e c2_new_stream;
  logic ram_write;
  logic [FormatAddrWidth-1:0] ram_write_addr;
  sb_count_t ram_write_count;
  logic [1:0] ram_write_stream;

  assign bypass = last_valid_q && (last_sb_q == c2_sb_q);
  assign c2_old_count = bypass ? last_count_q : ram_count;
  assign c2_old_stream = bypass ? last_stream_q : stream_e'(ram_stream);
  // In recount a close of a superblock without an open counter announces its recounted count
  assign c2_new_count = c2_close_q ? (c2_announce_q ? c2_old_count : c2_close_count_q) :
                                     (c2_inc_q ? c2_old_count + 1'b1 : c2_old_count - 1'b1);
  assign c2_new_stream = c2_close_q ? c2_stream_q : c2_old_stream;

  assign ram_write = format_busy_q || c2_valid_q;
  assign ram_write_addr = format_busy_q ? format_addr_q : c2_sb_q;
  assign ram_write_count = format_busy_q ? '0 : c2_new_count;
  assign ram_write_stream = format_busy_q ? '0 : c2_new_stream;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbCountWidth)
  ) u_count_ram (
      .clk_i    (clk_i),
      .rd_req_i (c1_dec_closed || c1_inc_closed || c1_announce),
      .rd_addr_i(c1_sb_q),
      .rd_data_o(ram_count),
      .wr_req_i (ram_write),
      .wr_addr_i(ram_write_addr),
      .wr_data_i(ram_write_count)
  );

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(2)
  ) u_stream_ram (
      .clk_i    (clk_i),
      .rd_req_i (c1_dec_closed || c1_inc_closed || c1_announce),
      .rd_addr_i(c1_sb_q),
      .rd_data_o(ram_stream),
      .wr_req_i (ram_write),
      .wr_addr_i(ram_write_addr),
      .wr_data_i(ram_write_stream)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q    <= 1'b0;
      last_sb_q       <= '0;
      last_count_q    <= '0;
      last_stream_q   <= StreamHost;
      cnt_evt_valid_o <= 1'b0;
      cnt_evt_o       <= '0;
    end else begin
      last_valid_q <= c2_valid_q && !format_busy_q;
      if (c2_valid_q) begin
        last_sb_q     <= c2_sb_q;
        last_count_q  <= c2_new_count;
        last_stream_q <= c2_new_stream;
      end
      cnt_evt_valid_o <= c2_valid_q && !format_busy_q && !c2_inc_q;
      if (c2_valid_q) begin
        cnt_evt_o.sb      <= c2_sb_q;
        cnt_evt_o.count   <= c2_new_count;
        cnt_evt_o.seq     <= c2_seq_q;
        cnt_evt_o.closing <= c2_close_q;
        cnt_evt_o.stream  <= c2_new_stream;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid units in total, taken from the records as they are sequenced
  logic [ValidTotalWidth-1:0] valid_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_total_q <= '0;
    end else if (format_i) begin
      valid_total_q <= '0;
    end else if (rec_pop) begin
      valid_total_q <= valid_total_q + ValidTotalWidth'(need_set) - ValidTotalWidth'(need_clear);
    end
  end

  assign valid_total_o = valid_total_q;

  // ---------------------------------------------------------------------------
  // Checks
  logic unused_commit;
  assign unused_commit = ^{commit_i.lba, commit_i.stream, commit_i.handle, commit_i.fua};

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.channels, cfg_i.dies_per_channel, cfg_i.blocks_per_plane,
                        cfg_i.pages_per_block, cfg_i.lba_count, cfg_i.map_base, cfg_i.bbt_base,
                        cfg_i.gc_buf_base, cfg_i.gc_buf_count, cfg_i.wm_start_on, cfg_i.wm_start_off,
                        cfg_i.wm_urgent_on, cfg_i.wm_urgent_off, cfg_i.wm_reserve, cfg_i.victim_cost_benefit};

  `HSW_ASSERT(RecordQueueHasRoom, commit_valid_i |-> rec_push_ready)
  `HSW_ASSERT(CloseQueueHasRoom, sb_close_valid_i |-> close_push_ready)
  `HSW_ASSERT(ChunkQueueHasRoom, chunk_accept |-> chunk_push_ready)
  `HSW_ASSERT(OpenSlotAvailable, sb_open_valid_i |-> open_known || open_any_free)
  `HSW_ASSERT(IncrementOnlyOpen, c1_valid_q && !c1_close_q && c1_inc_q && !c1_recount_q |-> c1_inc_hit_q != '0)
  `HSW_ASSERT(CloseOfOpenSuperblock, c1_valid_q && c1_close_q |-> c1_close_hit || c1_recount_q)
  `HSW_ASSERT(ClosedCountNoUnderflow,
              c2_valid_q && !c2_close_q && !c2_inc_q && !format_busy_q |-> c2_old_count != '0)
  `HSW_ASSERT(RecountOnlySets, c0_valid_q && !c0_close_q && recount_i |-> !c0_dec_q)
  `HSW_ASSERT(
      OpenCountNoUnderflow,
      c1_valid_q && !c1_close_q |-> ((c1_dec_hit_q & ~c1_inc_hit_q) == '0) || (c1_close_count != '0))
  `HSW_ASSERT(ValidTotalNoUnderflow, rec_pop && need_clear && !need_set |-> valid_total_q != '0)
  `HSW_ASSERT(NoRecordsInFormat, format_busy_q |-> !commit_valid_i)
  `HSW_ASSERT(OneOpenMatch, $onehot0(c0_dec_hit) && $onehot0(c0_inc_hit))
  `HSW_ASSERT_HANDSHAKE(BmReqHandshake, bm_req_valid_i, bm_req_ready_o, {
                        bm_req_sb_i, bm_req_chunk_i})
  `HSW_ASSERT_KNOWN(CommitValidKnown, commit_valid_i)
  `HSW_ASSERT_KNOWN(CloseValidKnown, sb_close_valid_i)
  `HSW_ASSERT_KNOWN(OpenValidKnown, sb_open_valid_i)

endmodule
