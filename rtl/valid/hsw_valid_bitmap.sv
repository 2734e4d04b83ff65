// Non-blocking write-back cache for the validity bitmap
//
// Lines are 256 bits, one DRAM beat, held in 64 fully associative slots. Every operation runs down a three-stage
// pipeline: P0 compares the line key with all tags and registers the match, P1 picks the slot, allocates on a miss
// and reads the line RAM, and P2 modifies the line and writes it back. A slot that is being filled keeps a mask of
// the bits that updates have already written, and the fill merges DRAM data under that mask, so updates never wait
// for a miss. When the tracker has been quiet for a while, or on a clean request, a walker sends each dirty line
// down the pipeline once more and on to the write-back buffer, and the line stays valid and clean.
module hsw_valid_bitmap
  import hsw_pkg::*;
  import hsw_valid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic invalidate_i,

    // Sweep and clean
    input  logic quiet_i,
    input  logic clean_i,
    output logic clean_done_o,

    // Bit updates and chunk touches, in record order
    input  logic   op_valid_i,
    output logic   op_ready_o,
    input  bm_op_t op_i,

    // Chunk read data, in touch order
    output logic     chunk_rsp_valid_o,
    output bm_line_t chunk_rsp_data_o,

    // Fill data
    input logic                       fill_valid_i,
    input logic     [BmMshrWidth-1:0] fill_id_i,
    input bm_line_t                   fill_data_i,

    // Fill requests
    output logic                      fill_req_valid_o,
    output bm_key_t                   fill_req_key_o,
    output logic    [BmMshrWidth-1:0] fill_req_id_o,

    // Write-back buffer
    output logic                     wb_push_valid_o,
    output bm_key_t                  wb_push_key_o,
    output bm_line_t                 wb_push_data_o,
    output logic     [BmWbDepth-1:0] wb_supersede_o,
    input  logic     [BmWbDepth-1:0] wb_match_i,
    input  bm_key_t  [BmWbDepth-1:0] wb_key_i,
    input  logic     [  BmWbWidth:0] wb_free_i,
    input  logic                     wb_ack_i,

    // Forward read of a buffered line, data in the next cycle
    output logic                 wb_fwd_read_o,
    output logic [BmWbWidth-1:0] wb_fwd_index_o,
    input  bm_line_t             wb_fwd_data_i
);

  `include "hsw_assert.svh"

  localparam int unsigned RamWidth = 2 * BmLineBits;
  localparam int unsigned FillWidth = BmMshrWidth + BmLineBits;
  localparam int unsigned WbCountWidth = BmWbWidth + 1;

  // Write-back places a sweep leaves free for the evictions of the ops behind it
  localparam int unsigned SweepWbReserve = 4;

  typedef logic [BmSlotWidth-1:0] slot_t;
  typedef logic [BmMshrWidth-1:0] mshr_t;

  function automatic logic is_lookup(bm_kind_e kind);
    return kind inside {BmClear, BmSet, BmTouch};
  endfunction

  function automatic slot_t first_slot(logic [BmSlots-1:0] vec);
    slot_t idx;
    idx = '0;
    for (int i = BmSlots - 1; i >= 0; i--) begin
      if (vec[i]) idx = slot_t'(i);
    end
    return idx;
  endfunction

  // Slot state
  bm_key_t  [      BmSlots-1:0] tag_q;
  logic     [      BmSlots-1:0] tag_valid_q;
  logic     [      BmSlots-1:0] dirty_q;
  logic     [      BmSlots-1:0] filling_q;

  // MSHRs
  logic     [      BmMshrs-1:0] mshr_busy_q;
  slot_t    [      BmMshrs-1:0] mshr_slot_q;
  logic     [    BmMshrWidth:0] mshr_free_q;

  // Victim candidate, chosen one cycle ahead
  slot_t                        victim_q;
  logic     [      BmSlots-1:0] victim_onehot;

  // Chunk reads waiting for their line
  logic                         chunk_ready;
  slot_t                        chunk_head_slot;
  logic     [      BmSlots-1:0] held;

  // Pipeline registers
  logic                         p0_valid_q;
  bm_kind_e                     p0_kind_q;
  bm_key_t                      p0_key_q;
  logic     [   BmBitWidth-1:0] p0_bit_q;
  slot_t                        p0_slot_q;
  mshr_t                        p0_mshr_q;
  bm_line_t                     p0_data_q;
  logic                         p0_sweep_q;

  logic                         p1_valid_q;
  bm_kind_e                     p1_kind_q;
  bm_key_t                      p1_key_q;
  logic     [   BmBitWidth-1:0] p1_bit_q;
  slot_t                        p1_slot_q;
  mshr_t                        p1_mshr_q;
  bm_line_t                     p1_data_q;
  logic     [      BmSlots-1:0] p1_match_q;
  logic     [    BmWbDepth-1:0] p1_wb_match_q;
  logic                         p1_sweep_q;

  logic                         p2_valid_q;
  bm_kind_e                     p2_kind_q;
  logic     [   BmBitWidth-1:0] p2_bit_q;
  slot_t                        p2_slot_q;
  mshr_t                        p2_mshr_q;
  bm_line_t                     p2_data_q;
  logic                         p2_alloc_q;
  logic                         p2_forward_q;
  logic                         p2_evict_q;
  bm_key_t                      p2_victim_key_q;
  logic                         p2_sweep_q;
  logic                         p2_sweep_push_q;

  logic                         p2_write;
  logic     [     RamWidth-1:0] p2_wdata;

  // Last RAM write, for the read-after-write bypass
  logic                         last_write_valid_q;
  slot_t                        last_write_slot_q;
  logic     [     RamWidth-1:0] last_write_data_q;

  // ---------------------------------------------------------------------------
  // Fill data queue, one place per MSHR
  logic                         fill_head_valid;
  logic                         fill_pop;
  logic                         fill_push_ready;
  logic     [    FillWidth-1:0] fill_head;

  hsw_fifo #(
      .Width(FillWidth),
      .Depth(BmMshrs)
  ) u_fill_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fill_valid_i),
      .push_ready_o(fill_push_ready),
      .push_data_i ({fill_id_i, fill_data_i}),
      .pop_valid_o (fill_head_valid),
      .pop_ready_i (fill_pop),
      .pop_data_o  (fill_head),
      .count_o     ()
  );

  // ---------------------------------------------------------------------------
  // Issue
  logic p0_advance;
  logic p0_free;
  logic issue_fill;
  logic issue_chunk;
  logic issue_op;
  logic [1:0] lookups_01;
  logic [1:0] lookups_012;
  logic [1:0] sweeps_012;
  logic resources_ok;
  logic p2_lookup;
  logic issue_sweep;
  logic sweep_base;
  logic sweep_room;
  logic sweep_force;
  slot_t walk_ptr;

  assign p2_lookup = p2_valid_q && is_lookup(p2_kind_q);
  assign lookups_01 = 2'(p0_valid_q && is_lookup(
      p0_kind_q
  )) + 2'(p1_valid_q && is_lookup(
      p1_kind_q
  ));
  assign lookups_012 = lookups_01 + 2'(p2_lookup);
  assign sweeps_012 = 2'(p0_valid_q && p0_sweep_q) + 2'(p1_valid_q && p1_sweep_q) + 2'(p2_valid_q && p2_sweep_q);

  // Each lookup or sweep ahead of the new op may still take an MSHR or push a write-back
  assign resources_ok = (mshr_free_q > (BmMshrWidth + 1)'(lookups_01)) &&
                        (wb_free_i > WbCountWidth'(lookups_012) + WbCountWidth'(sweeps_012));

  assign p0_free = !p0_valid_q || p0_advance;
  assign issue_fill = p0_free && fill_head_valid;
  assign issue_chunk = p0_free && !fill_head_valid && chunk_ready;
  assign op_ready_o = p0_free && !fill_head_valid && !chunk_ready && resources_ok && !(sweep_force && sweep_room);
  assign issue_op = op_valid_i && op_ready_o;
  assign fill_pop = issue_fill;

  // A sweep takes P0 only when no op is offered, unless a clean has waited too long for a gap. It also leaves
  // room in the write-back buffer, so evictions of the ops that follow do not stall behind its write.
  assign sweep_room = wb_free_i > WbCountWidth'(lookups_012) + WbCountWidth'(sweeps_012) +
                                  WbCountWidth'(SweepWbReserve);
  assign issue_sweep = p0_free && !fill_head_valid && !chunk_ready && sweep_base && sweep_room &&
                       (!op_valid_i || sweep_force);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p0_kind_q  <= BmClear;
      p0_key_q   <= '0;
      p0_bit_q   <= '0;
      p0_slot_q  <= '0;
      p0_mshr_q  <= '0;
      p0_sweep_q <= 1'b0;
    end else if (p0_free) begin
      p0_valid_q <= issue_fill || issue_chunk || issue_op || issue_sweep;
      p0_sweep_q <= issue_sweep;
      if (issue_fill) begin
        p0_kind_q <= BmFill;
        p0_mshr_q <= fill_head[FillWidth-1:BmLineBits];
      end else if (issue_chunk) begin
        p0_kind_q <= BmChunkRead;
        p0_slot_q <= chunk_head_slot;
      end else if (issue_op) begin
        p0_kind_q <= op_i.kind;
        p0_key_q  <= op_i.key;
        p0_bit_q  <= op_i.bit_index;
      end else if (issue_sweep) begin
        p0_kind_q <= BmChunkRead;
        p0_slot_q <= walk_ptr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fill) p0_data_q <= fill_head[BmLineBits-1:0];
  end

  // ---------------------------------------------------------------------------
  // P0: tag and write-back compare
  logic [BmSlots-1:0] p0_match;
  logic [BmWbDepth-1:0] p0_wb_match;
  logic interlock;

  always_comb begin
    for (int i = 0; i < BmSlots; i++) begin
      p0_match[i] = tag_valid_q[i] && (tag_q[i] == p0_key_q);
    end
    for (int e = 0; e < BmWbDepth; e++) begin
      p0_wb_match[e] = wb_match_i[e] && (wb_key_i[e] == p0_key_q);
    end
  end

  // A lookup waits while the op ahead of it may allocate its line, evict it, or is about to push it into the
  // write-back buffer, because the tags and the buffer show that change only one or two cycles later.
  // The victim's line is found among the P0 tag matches. Its tag and valid bit can only have changed since the
  // victim was chosen by an allocation into another slot or by an invalidate, which this sees as well.
  logic victim_match;
  assign victim_match = (p0_match & victim_onehot) != '0;

  assign interlock = is_lookup(
      p0_kind_q
  ) && ((p1_valid_q && is_lookup(
      p1_kind_q
  ) && ((p1_key_q == p0_key_q) || victim_match)) ||
      (p2_valid_q && p2_evict_q && (p2_victim_key_q == p0_key_q)));

  assign p0_advance = p0_valid_q && !interlock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q    <= 1'b0;
      p1_kind_q     <= BmClear;
      p1_key_q      <= '0;
      p1_bit_q      <= '0;
      p1_slot_q     <= '0;
      p1_mshr_q     <= '0;
      p1_match_q    <= '0;
      p1_wb_match_q <= '0;
      p1_sweep_q    <= 1'b0;
    end else begin
      p1_valid_q <= p0_advance;
      if (p0_advance) begin
        p1_kind_q     <= p0_kind_q;
        p1_key_q      <= p0_key_q;
        p1_bit_q      <= p0_bit_q;
        p1_slot_q     <= p0_slot_q;
        p1_mshr_q     <= p0_mshr_q;
        p1_match_q    <= p0_match;
        p1_wb_match_q <= p0_wb_match;
        p1_sweep_q    <= p0_sweep_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p0_advance) p1_data_q <= p0_data_q;
  end

  // ---------------------------------------------------------------------------
  // P1: resolve, allocate, read
  logic                    p1_lookup;
  logic                    p1_hit;
  slot_t                   p1_hit_slot;
  logic                    p1_alloc;
  logic                    p1_forward;
  logic                    p1_evict;
  slot_t                   p1_slot;
  mshr_t                   p1_new_mshr;
  logic     [RamWidth-1:0] ram_rdata;

  assign p1_lookup = p1_valid_q && is_lookup(p1_kind_q);
  assign p1_hit = |p1_match_q;
  assign p1_hit_slot = first_slot(p1_match_q);
  assign p1_alloc = p1_lookup && !p1_hit;
  assign p1_forward = p1_alloc && (p1_wb_match_q != '0);
  assign p1_evict = p1_alloc && tag_valid_q[victim_q] && dirty_q[victim_q];

  always_comb begin
    if (p1_lookup) begin
      p1_slot = p1_hit ? p1_hit_slot : victim_q;
    end else if (p1_kind_q == BmFill) begin
      p1_slot = mshr_slot_q[p1_mshr_q];
    end else begin
      p1_slot = p1_slot_q;
    end
  end

  always_comb begin
    p1_new_mshr = '0;
    for (int m = BmMshrs - 1; m >= 0; m--) begin
      if (!mshr_busy_q[m]) p1_new_mshr = mshr_t'(m);
    end
  end

  // The forwarded line arrives from the buffer's RAM in P2
  always_comb begin
    wb_fwd_index_o = '0;
    for (int e = 0; e < BmWbDepth; e++) begin
      if (p1_wb_match_q[e]) wb_fwd_index_o |= BmWbWidth'(e);
    end
  end

  assign wb_fwd_read_o = p1_forward;

  assign fill_req_valid_o = p1_alloc && !p1_forward;
  assign fill_req_key_o = p1_key_q;
  assign fill_req_id_o = p1_new_mshr;

  // Sweep pushes a line that is dirty and complete. Only the op behind can change the slot before P2, and its
  // changes show one cycle after P2 has taken the line, so the state seen here holds for the push.
  logic p1_sweep_push;

  assign p1_sweep_push = p1_valid_q && p1_sweep_q && tag_valid_q[p1_slot_q] && dirty_q[p1_slot_q] &&
                         !filling_q[p1_slot_q] && !invalidate_i;

  hsw_ram_1r1w #(
      .Depth(BmSlots),
      .Width(RamWidth)
  ) u_line_ram (
      .clk_i    (clk_i),
      .rd_req_i (p1_valid_q),
      .rd_addr_i(p1_slot),
      .rd_data_o(ram_rdata),
      .wr_req_i (p2_write),
      .wr_addr_i(p2_slot_q),
      .wr_data_i(p2_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q      <= 1'b0;
      p2_kind_q       <= BmClear;
      p2_bit_q        <= '0;
      p2_slot_q       <= '0;
      p2_mshr_q       <= '0;
      p2_alloc_q      <= 1'b0;
      p2_forward_q    <= 1'b0;
      p2_evict_q      <= 1'b0;
      p2_victim_key_q <= '0;
      p2_sweep_q      <= 1'b0;
      p2_sweep_push_q <= 1'b0;
    end else begin
      p2_valid_q      <= p1_valid_q;
      p2_evict_q      <= p1_evict;
      p2_sweep_push_q <= p1_sweep_push;
      if (p1_valid_q) begin
        p2_kind_q       <= p1_kind_q;
        p2_bit_q        <= p1_bit_q;
        p2_slot_q       <= p1_slot;
        p2_mshr_q       <= p1_mshr_q;
        p2_alloc_q      <= p1_alloc;
        p2_forward_q    <= p1_forward;
        p2_sweep_q      <= p1_sweep_q;
        p2_victim_key_q <= p1_sweep_q ? tag_q[p1_slot_q] : tag_q[victim_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) p2_data_q <= p1_data_q;
  end

  // ---------------------------------------------------------------------------
  // P2: modify and write
  logic [RamWidth-1:0] p2_rdata;
  bm_line_t p2_value;
  bm_line_t p2_known;
  bm_line_t p2_base_value;
  bm_line_t p2_base_known;
  bm_line_t p2_bit_mask;

  assign p2_rdata = (last_write_valid_q && (last_write_slot_q == p2_slot_q)) ? last_write_data_q : ram_rdata;
  assign p2_value = p2_rdata[BmLineBits-1:0];
  assign p2_known = p2_rdata[RamWidth-1:BmLineBits];
  assign p2_bit_mask = bm_line_t'(1) << p2_bit_q;

  always_comb begin
    if (p2_alloc_q) begin
      p2_base_value = p2_forward_q ? wb_fwd_data_i : '0;
      p2_base_known = '0;
    end else begin
      p2_base_value = p2_value;
      p2_base_known = p2_known;
    end
  end

  always_comb begin
    p2_write = 1'b0;
    p2_wdata = {p2_base_known, p2_base_value};
    if (p2_valid_q) begin
      unique case (p2_kind_q)
        BmClear: begin
          p2_write = 1'b1;
          p2_wdata = {p2_base_known | p2_bit_mask, p2_base_value & ~p2_bit_mask};
        end
        BmSet: begin
          p2_write = 1'b1;
          p2_wdata = {p2_base_known | p2_bit_mask, p2_base_value | p2_bit_mask};
        end
        BmTouch: begin
          p2_write = p2_alloc_q;
        end
        BmFill: begin
          p2_write = 1'b1;
          p2_wdata = {p2_known, (p2_data_q & ~p2_known) | (p2_value & p2_known)};
        end
        default: begin
          p2_write = 1'b0;
        end
      endcase
    end
  end

  // Old value of the updated bit, where the line holds it: a complete line, a forwarded one, or a bit that an
  // earlier op wrote while the line was filling. A clear must find it set and a set must find it clear, so a
  // lost or doubled update shows here rather than as a count that drifts from the bitmap.
  logic p2_bit_known;
  logic p2_bit_old;

  assign p2_bit_known = p2_alloc_q ? p2_forward_q : (!filling_q[p2_slot_q] || p2_known[p2_bit_q]);
  assign p2_bit_old = p2_base_value[p2_bit_q];

  logic sweep_push;
  logic [BmWbDepth-1:0] push_supersede;

  assign sweep_push = p2_valid_q && p2_sweep_push_q && !invalidate_i;
  assign wb_push_valid_o = (p2_valid_q && p2_evict_q) || sweep_push;
  assign wb_push_key_o = p2_victim_key_q;
  assign wb_push_data_o = p2_value;

  // A swept line stays cached, so an older entry of the same line can still be forwardable when the line is
  // pushed again. Every push clears the forward match of older entries with its key, to keep one match per line.
  always_comb begin
    for (int e = 0; e < BmWbDepth; e++) begin
      push_supersede[e] = wb_push_valid_o && wb_match_i[e] && (wb_key_i[e] == p2_victim_key_q);
    end
  end

  assign wb_supersede_o = (p1_forward ? p1_wb_match_q : '0) | push_supersede;

  assign chunk_rsp_valid_o = p2_valid_q && (p2_kind_q == BmChunkRead) && !p2_sweep_q;
  assign chunk_rsp_data_o = p2_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_valid_q <= 1'b0;
      last_write_slot_q  <= '0;
    end else begin
      last_write_valid_q <= p2_write;
      if (p2_write) last_write_slot_q <= p2_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_write) last_write_data_q <= p2_wdata;
  end

  // ---------------------------------------------------------------------------
  // Slot, MSHR and chunk state
  logic p2_fill_done;
  logic chunk_push;
  logic chunk_pop;

  assign p2_fill_done = p2_valid_q && (p2_kind_q == BmFill);
  assign chunk_push = p1_valid_q && (p1_kind_q == BmTouch);
  assign chunk_pop = chunk_rsp_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      dirty_q     <= '0;
      filling_q   <= '0;
      mshr_busy_q <= '0;
      mshr_free_q <= (BmMshrWidth + 1)'(BmMshrs);
    end else begin
      // The op in P1 writes after the swept copy was taken, so its dirty set below wins
      if (sweep_push) dirty_q[p2_slot_q] <= 1'b0;
      if (p1_alloc) begin
        tag_valid_q[victim_q] <= 1'b1;
        filling_q[victim_q]   <= !p1_forward;
        dirty_q[victim_q]     <= p1_forward || (p1_kind_q != BmTouch);
        if (!p1_forward) mshr_busy_q[p1_new_mshr] <= 1'b1;
      end else if (p1_lookup && (p1_kind_q != BmTouch)) begin
        dirty_q[p1_hit_slot] <= 1'b1;
      end
      if (p2_fill_done) begin
        filling_q[p2_slot_q]   <= 1'b0;
        mshr_busy_q[p2_mshr_q] <= 1'b0;
      end
      mshr_free_q <= mshr_free_q - (BmMshrWidth + 1)'(fill_req_valid_o) +
                     (BmMshrWidth + 1)'(p2_fill_done);
      // Format drops every line, while fills already in flight still land in their slots
      if (invalidate_i) begin
        tag_valid_q <= '0;
        dirty_q     <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_alloc) tag_q[victim_q] <= p1_key_q;
    if (fill_req_valid_o) mshr_slot_q[p1_new_mshr] <= victim_q;
  end

  hsw_valid_chunks u_chunks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (chunk_push),
      .push_slot_i(p1_slot),
      .issue_i    (issue_chunk),
      .pop_i      (chunk_pop),
      .filling_i  (filling_q),
      .ready_o    (chunk_ready),
      .head_slot_o(chunk_head_slot),
      .held_o     (held)
  );

  // ---------------------------------------------------------------------------
  // Victim choice

  hsw_valid_victim u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .filling_i         (filling_q),
      .held_i            (held),
      .p1_lookup_i       (p1_lookup),
      .p1_hit_i          (p1_hit),
      .p1_alloc_i        (p1_alloc),
      .p1_match_i        (p1_match_q),
      .victim_o          (victim_q),
      .victim_onehot_o   (victim_onehot)
  );

  // ---------------------------------------------------------------------------
  // Sweep walker and clean

  hsw_valid_sweep u_sweep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .invalidate_i (invalidate_i),
      .quiet_i      (quiet_i),
      .clean_i      (clean_i),
      .clean_done_o (clean_done_o),
      .tag_valid_i  (tag_valid_q),
      .dirty_i      (dirty_q),
      .filling_i    (filling_q),
      .op_valid_i   (op_valid_i),
      .op_issue_i   (issue_op),
      .p0_valid_i   (p0_valid_q),
      .p0_advance_i (p0_advance),
      .issue_i      (issue_sweep),
      .walk_ptr_o   (walk_ptr),
      .sweep_base_o (sweep_base),
      .sweep_force_o(sweep_force),
      .push_valid_i (wb_push_valid_o),
      .push_slot_i  (p2_slot_q),
      .wb_free_i    (wb_free_i),
      .wb_ack_i     (wb_ack_i)
  );

  // ---------------------------------------------------------------------------
  // Checks
  `HSW_ASSERT(FillDataNeverFull, fill_valid_i |-> fill_push_ready)
  `HSW_ASSERT(FillForBusyMshr, p2_fill_done |-> mshr_busy_q[p2_mshr_q])
  `HSW_ASSERT(MshrAvailableOnMiss, fill_req_valid_o |-> !mshr_busy_q[p1_new_mshr])
  `HSW_ASSERT(OneTagMatch, p1_lookup |-> $onehot0(p1_match_q))
  `HSW_ASSERT(OneWriteBackMatch, p1_lookup |-> $onehot0(p1_wb_match_q))
  `HSW_ASSERT(ClearFindsBitSet, p2_valid_q && (p2_kind_q == BmClear) && p2_bit_known |-> p2_bit_old)
  `HSW_ASSERT(SetFindsBitClear, p2_valid_q && (p2_kind_q == BmSet) && p2_bit_known |-> !p2_bit_old)
  `HSW_ASSERT(MshrCountMatches, mshr_free_q == (BmMshrWidth + 1)'(BmMshrs - $countones(mshr_busy_q)
              ))
  `HSW_ASSERT(OneIssue, $onehot0({issue_fill, issue_chunk, issue_op, issue_sweep}))
  `HSW_ASSERT(SweepKeepsReserve, issue_sweep |-> wb_free_i > WbCountWidth'(SweepWbReserve))
  `HSW_ASSERT(OnePushPerCycle, !(p2_valid_q && p2_evict_q && sweep_push))
  `HSW_ASSERT(SweptLineComplete, sweep_push |-> !filling_q[p2_slot_q] && tag_valid_q[p2_slot_q])
  `HSW_COVER(SweepPushed, sweep_push)
  `HSW_COVER(SweepForced, issue_sweep && op_valid_i)
  `HSW_COVER(SweepAndEvictSameLine, sweep_push && p1_evict && (victim_q == p2_slot_q))
  `HSW_ASSERT_HANDSHAKE(OpHandshake, op_valid_i, op_ready_o, op_i)
  `HSW_ASSERT_KNOWN(OpValidKnown, op_valid_i)

endmodule
