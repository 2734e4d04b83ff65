// Bitmap cache DRAM port: line fills, write-back buffer and the client request channel
//
// Fills are single-beat reads tagged with their MSHR index as the local ID. Evicted dirty lines wait in the
// write-back buffer until their B returns, and the cache forwards a line from this buffer instead of reading DRAM,
// so a fill never overtakes the write-back of the same line. Writes all use local ID 0, so their B responses come
// back in issue order and retire the oldest entry. The buffer's lines sit in a RAM whose read port serves the
// cache's forwards first and otherwise prefetches W data into a two-beat queue.
module hsw_valid_dram
  import hsw_pkg::*;
  import hsw_valid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dram_addr_t bitmap_base_i,

    // Fill requests from the cache
    input logic                      fill_req_valid_i,
    input bm_key_t                   fill_req_key_i,
    input logic    [BmMshrWidth-1:0] fill_req_id_i,

    // Write-back buffer
    input  logic                     wb_push_valid_i,
    input  bm_key_t                  wb_push_key_i,
    input  bm_line_t                 wb_push_data_i,
    input  logic     [BmWbDepth-1:0] wb_supersede_i,
    output logic     [BmWbDepth-1:0] wb_match_o,
    output bm_key_t  [BmWbDepth-1:0] wb_key_o,
    output logic     [  BmWbWidth:0] wb_free_o,

    // Forward of a buffered line, data in the next cycle
    input  logic                 fwd_read_i,
    input  logic [BmWbWidth-1:0] fwd_index_i,
    output bm_line_t             fwd_data_o,

    // Fill data to the cache
    output logic                       fill_valid_o,
    output logic     [BmMshrWidth-1:0] fill_id_o,
    output bm_line_t                   fill_data_o,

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

  localparam int unsigned FillReqWidth = AxiAddrWidth + BmMshrWidth;

  // Line addresses are summed as requests are queued, so the add stays off the request register's path. The
  // bitmap base must not change while the block is enabled, so a queued sum cannot go stale.
  dram_addr_t fill_push_addr;
  dram_addr_t wb_push_addr;

  assign fill_push_addr = bitmap_base_i + AxiAddrWidth'({fill_req_key_i, 5'b0});
  assign wb_push_addr   = bitmap_base_i + AxiAddrWidth'({wb_push_key_i, 5'b0});

  // Fill request queue, sized for every MSHR
  logic fill_q_valid;
  logic fill_q_pop;
  logic fill_q_push_ready;
  logic [FillReqWidth-1:0] fill_q_data;

  hsw_fifo #(
      .Width(FillReqWidth),
      .Depth(BmMshrs)
  ) u_fill_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fill_req_valid_i),
      .push_ready_o(fill_q_push_ready),
      .push_data_i ({fill_push_addr, fill_req_id_i}),
      .pop_valid_o (fill_q_valid),
      .pop_ready_i (fill_q_pop),
      .pop_data_o  (fill_q_data),
      .count_o     ()
  );

  // Write-back entries
  logic     [BmWbDepth-1:0] wb_valid_q;
  logic     [BmWbDepth-1:0] wb_match_q;
  bm_key_t  [BmWbDepth-1:0] wb_key_q;
  dram_addr_t [BmWbDepth-1:0] wb_addr_q;
  logic     [BmWbWidth-1:0] wb_tail_q;
  logic     [BmWbWidth-1:0] wb_head_q;
  logic     [BmWbWidth-1:0] wb_req_ptr_q;
  logic     [BmWbWidth-1:0] wb_w_ptr_q;
  logic     [  BmWbWidth:0] wb_count_q;
  logic     [  BmWbWidth:0] wb_unsent_q;
  logic     [  BmWbWidth:0] wb_unfetched_q;
  logic     [  BmWbWidth:0] w_owed_q;
  logic     [  BmWbWidth:0] b_owed_q;

  logic                     req_take;
  logic                     load_fill;
  logic                     load_write;
  logic                     prefer_write_q;
  logic                     w_take;

  assign wb_match_o = wb_match_q & wb_valid_q;
  assign wb_key_o   = wb_key_q;
  assign wb_free_o  = (BmWbWidth + 1)'(BmWbDepth) - wb_count_q;

  // Request register loads when empty or accepted
  logic req_valid_q;
  dram_req_t req_q;
  logic req_is_write_q;

  assign req_take   = !req_valid_q || dram_req_ready_i;
  assign load_write = req_take && (wb_unsent_q != '0) && (prefer_write_q || !fill_q_valid);
  assign load_fill  = req_take && fill_q_valid && !load_write;
  assign fill_q_pop = load_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q    <= 1'b0;
      req_q          <= '0;
      req_is_write_q <= 1'b0;
      prefer_write_q <= 1'b0;
    end else if (req_take) begin
      req_valid_q    <= load_write || load_fill;
      req_is_write_q <= load_write;
      if (load_write) begin
        req_q.write    <= 1'b1;
        req_q.addr     <= wb_addr_q[wb_req_ptr_q];
        req_q.len      <= 8'd0;
        req_q.id       <= '0;
        prefer_write_q <= 1'b0;
      end else if (load_fill) begin
        req_q.write <= 1'b0;
        req_q.addr     <= fill_q_data[FillReqWidth-1:BmMshrWidth];
        req_q.len <= 8'd0;
        req_q.id <= DramLocalIdWidth'(fill_q_data[BmMshrWidth-1:0]);
        prefer_write_q <= 1'b1;
      end
    end
  end

  assign dram_req_valid_o = req_valid_q;
  assign dram_req_o = req_q;

  // Line RAM of the buffer
  logic                 fetch;
  logic [BmWbWidth-1:0] ram_read_addr;
  bm_line_t             ram_read_data;

  assign ram_read_addr = fwd_read_i ? fwd_index_i : wb_w_ptr_q;

  hsw_ram_1r1w #(
      .Depth(BmWbDepth),
      .Width(BmLineBits)
  ) u_line_ram (
      .clk_i    (clk_i),
      .rd_req_i (fwd_read_i || fetch),
      .rd_addr_i(ram_read_addr),
      .rd_data_o(ram_read_data),
      .wr_req_i (wb_push_valid_i),
      .wr_addr_i(wb_tail_q),
      .wr_data_i(wb_push_data_i)
  );

  assign fwd_data_o = ram_read_data;

  // W prefetch, in push order, into two beats of room counted with the read on its way
  logic                 fetch_pending_q;
  logic                 w_beat_valid;
  logic [          1:0] w_beat_count;
  logic                 w_beat_push_ready;
  bm_line_t             w_beat_data;

  assign fetch = !fwd_read_i && (wb_unfetched_q != '0) && ((w_beat_count + 2'(fetch_pending_q)) < 2'd2);

  hsw_fifo #(
      .Width(BmLineBits),
      .Depth(2)
  ) u_w_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fetch_pending_q),
      .push_ready_o(w_beat_push_ready),
      .push_data_i (ram_read_data),
      .pop_valid_o (w_beat_valid),
      .pop_ready_i (w_take),
      .pop_data_o  (w_beat_data),
      .count_o     (w_beat_count)
  );

  // Write data follows its accepted request
  assign w_take = dram_w_valid_o && dram_w_ready_i;
  assign dram_w_valid_o = (w_owed_q != '0) && w_beat_valid;
  assign dram_w_o.data = w_beat_data;
  assign dram_w_o.strb = '1;
  assign dram_w_o.last = 1'b1;

  logic write_accepted;
  assign write_accepted = req_valid_q && dram_req_ready_i && req_is_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q   <= '0;
      wb_match_q   <= '0;
      wb_tail_q    <= '0;
      wb_head_q    <= '0;
      wb_req_ptr_q <= '0;
      wb_w_ptr_q   <= '0;
      wb_count_q   <= '0;
      wb_unsent_q  <= '0;
      wb_unfetched_q <= '0;
      fetch_pending_q <= 1'b0;
      w_owed_q     <= '0;
      b_owed_q     <= '0;
    end else begin
      wb_match_q <= wb_match_q & ~wb_supersede_i;
      if (wb_push_valid_i) begin
        wb_valid_q[wb_tail_q] <= 1'b1;
        wb_match_q[wb_tail_q] <= 1'b1;
        wb_tail_q <= wb_tail_q + 1'b1;
      end
      if (dram_b_valid_i) begin
        wb_valid_q[wb_head_q] <= 1'b0;
        wb_match_q[wb_head_q] <= 1'b0;
        wb_head_q <= wb_head_q + 1'b1;
      end
      wb_count_q <= wb_count_q + (BmWbWidth + 1)'(wb_push_valid_i) - (BmWbWidth + 1)'(dram_b_valid_i);
      if (load_write) wb_req_ptr_q <= wb_req_ptr_q + 1'b1;
      wb_unsent_q <= wb_unsent_q + (BmWbWidth + 1)'(wb_push_valid_i) - (BmWbWidth + 1)'(load_write);
      wb_unfetched_q <= wb_unfetched_q + (BmWbWidth + 1)'(wb_push_valid_i) - (BmWbWidth + 1)'(fetch);
      fetch_pending_q <= fetch;
      if (fetch) wb_w_ptr_q <= wb_w_ptr_q + 1'b1;
      w_owed_q <= w_owed_q + (BmWbWidth + 1)'(write_accepted) - (BmWbWidth + 1)'(w_take);
      b_owed_q <= b_owed_q + (BmWbWidth + 1)'(w_take) - (BmWbWidth + 1)'(dram_b_valid_i);
    end
  end

  // Entry payload is not reset
  always_ff @(posedge clk_i) begin
    if (wb_push_valid_i) begin
      wb_key_q[wb_tail_q]  <= wb_push_key_i;
      wb_addr_q[wb_tail_q] <= wb_push_addr;
    end
  end

  // Read data goes straight to the fill merge
  assign fill_valid_o = dram_r_valid_i;
  assign fill_id_o = dram_r_i.id[BmMshrWidth-1:0];
  assign fill_data_o = dram_r_i.data;

  logic unused_resp;
  assign unused_resp = ^{dram_r_i.id[AxiIdWidth-1:BmMshrWidth], dram_r_i.resp, dram_r_i.last, dram_b_i};

  `HSW_ASSERT(FillQueueNeverFull, fill_req_valid_i |-> fill_q_push_ready)
  `HSW_ASSERT(WbNoOverflow, wb_push_valid_i |-> wb_count_q < (BmWbWidth + 1)'(BmWbDepth))
  `HSW_ASSERT(WbPushIntoFreeEntry, wb_push_valid_i |-> !wb_valid_q[wb_tail_q])
  `HSW_ASSERT(BOnlyWhenOwed, dram_b_valid_i |-> b_owed_q != '0)
  `HSW_ASSERT(WBeatHasRoom, fetch_pending_q |-> w_beat_push_ready)
  `HSW_ASSERT(FetchOfBufferedLine, wb_unfetched_q <= wb_count_q)
  `HSW_ASSERT(WBeatOfOwedWrite, w_take |-> w_beat_valid)
  `HSW_ASSERT(ROnlyLastBeat, dram_r_valid_i |-> dram_r_i.last)
  `HSW_ASSERT_HANDSHAKE(DramReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_HANDSHAKE(DramWHandshake, dram_w_valid_o, dram_w_ready_i, dram_w_o)
  `HSW_ASSERT_KNOWN(RValidKnown, dram_r_valid_i)
  `HSW_ASSERT_KNOWN(BValidKnown, dram_b_valid_i)

endmodule
