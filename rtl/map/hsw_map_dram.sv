// Map cache DRAM side
//
// Line fills and dirty-line write-backs share one DRAM client port. A fill takes one of 32 read ids and lands its two
// beats in a fill buffer until the pipeline installs it. A write-back holds one of 8 line buffers until its last W
// beat has left, and one of 32 write ids, which keeps its line address, until the B response. A fill of a line with
// a write-back still open waits for that response so that DRAM never returns the stale copy. DRAM holds every entry
// inverted, which this block undoes in both directions.
module hsw_map_dram
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input dram_addr_t map_base_i,

    // New misses
    input  logic           fill_push_i,
    input  map_mshr_id_t   fill_mshr_i,
    input  map_line_addr_t fill_line_i,
    output logic           fill_issue_o,
    output logic           fill_return_o,

    // Installs of returned fills
    output logic         install_valid_o,
    output map_fill_id_t install_fid_o,
    output map_mshr_id_t install_mshr_o,
    input  logic         install_take_i,
    input  logic         install_retry_i,
    input  map_fill_id_t install_retry_fid_i,
    input  logic         fill_read_i,
    input  map_fill_id_t fill_read_fid_i,
    output map_line_t    fill_rdata_o,
    input  logic         fill_release_i,
    input  map_fill_id_t fill_release_fid_i,

    // Write-backs of evicted lines
    output logic           [MapWbIdWidth:0] wb_free_count_o,
    output map_wb_id_t                      wb_pick_o,
    input  logic                            wb_alloc_i,
    input  map_line_addr_t                  wb_alloc_line_i,
    input  logic                            wb_data_valid_i,
    input  map_wb_id_t                      wb_data_id_i,
    input  map_line_t                       wb_data_i,

    // Write-backs of cleaned lines, allocated like evictions but with data from the write stage
    input  logic                            clean_data_valid_i,
    input  map_wb_id_t                      clean_data_id_i,
    input  map_line_t                       clean_data_i,
    output logic           [MapWbTrackers-1:0] track_valid_o,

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

  localparam int unsigned FillEntryWidth = MapMshrIdWidth + MapLineAddrWidth;
  localparam int unsigned LineOffsetWidth = $clog2(MapLineBits / 8);
  localparam logic [7:0] LineBurstLen = 8'(MapLineBits / MapBeatBits - 1);

  // ---------------------------------------------------------------------------
  // Fill queue and read ids
  logic fill_head_valid;
  logic fill_pop;
  logic [FillEntryWidth-1:0] fill_head;
  map_mshr_id_t fill_head_mshr;
  map_line_addr_t fill_head_line;

  hsw_fifo #(
      .Width(FillEntryWidth),
      .Depth(64)
  ) u_fill_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fill_push_i),
      .push_ready_o(),
      .push_data_i ({fill_mshr_i, fill_line_i}),
      .pop_valid_o (fill_head_valid),
      .pop_ready_i (fill_pop),
      .pop_data_o  (fill_head),
      .count_o     ()
  );

  assign fill_head_mshr = fill_head[FillEntryWidth-1-:MapMshrIdWidth];
  assign fill_head_line = fill_head[MapLineAddrWidth-1:0];

  logic [MapFills-1:0] fid_free_q;
  logic [MapFills-1:0] fid_beat_q;
  logic [MapFills-1:0] fill_ready_q;
  map_mshr_id_t fid_mshr_q[MapFills];
  map_fill_id_t install_pointer_q;

  logic fid_available;
  map_fill_id_t fid_pick;
  always_comb begin
    fid_available = 1'b0;
    fid_pick = '0;
    for (int i = MapFills - 1; i >= 0; i--) begin
      if (fid_free_q[i]) begin
        fid_available = 1'b1;
        fid_pick = map_fill_id_t'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back line buffers and write ids
  //
  // A line buffer is free again once its data has left, so the B latency ties up only a write id. Installs need
  // room in both, so the count given to the pipeline is the smaller of the two.
  logic [MapWritebacks-1:0] wb_valid_q;
  map_wb_track_t wb_track_q[MapWritebacks];
  map_line_addr_t wb_line_q[MapWritebacks];
  map_line_t wb_data_q[MapWritebacks];
  logic [MapWbIdWidth:0] wb_free_count_q;

  logic [MapWbTrackers-1:0] track_valid_q;
  map_line_addr_t track_line_q[MapWbTrackers];
  logic [MapWbTrackIdWidth:0] track_free_count_q;
  map_wb_track_t track_pick;

  always_comb begin
    wb_pick_o = '0;
    for (int i = MapWritebacks - 1; i >= 0; i--) begin
      if (!wb_valid_q[i]) wb_pick_o = map_wb_id_t'(i);
    end
    track_pick = '0;
    for (int i = MapWbTrackers - 1; i >= 0; i--) begin
      if (!track_valid_q[i]) track_pick = map_wb_track_t'(i);
    end
  end

  assign wb_free_count_o = (32'(track_free_count_q) < 32'(wb_free_count_q)) ?
      (MapWbIdWidth + 1)'(track_free_count_q) : wb_free_count_q;

  // A fill of a line still being written back waits for its B response. One such fill is parked beside the queue
  // so that the fills behind it can go ahead.
  logic park_valid_q;
  map_mshr_id_t park_mshr_q;
  map_line_addr_t park_line_q;
  logic head_blocked;
  logic park_blocked;
  logic park_take;

  always_comb begin
    head_blocked = 1'b0;
    park_blocked = 1'b0;
    for (int i = 0; i < MapWbTrackers; i++) begin
      if (track_valid_q[i] && track_line_q[i] == fill_head_line) head_blocked = 1'b1;
      if (track_valid_q[i] && track_line_q[i] == park_line_q) park_blocked = 1'b1;
    end
  end

  assign park_take = fill_head_valid && head_blocked && !park_valid_q;

  // Write-backs wait for their request in data order. A clean and an eviction can both deliver data in one cycle,
  // so the queue takes two pushes, the clean's first; it never holds more ids than there are line buffers.
  localparam int unsigned WbQueuePtrWidth = MapWbIdWidth + 1;

  logic wb_req_valid;
  logic wb_req_pop;
  map_wb_id_t wb_req_id;
  map_wb_id_t wbq_q[MapWritebacks];
  logic [WbQueuePtrWidth-1:0] wbq_head_q;
  logic [WbQueuePtrWidth-1:0] wbq_tail_q;
  map_wb_id_t wbq_second;

  assign wb_req_valid = wbq_head_q != wbq_tail_q;
  assign wb_req_id = wbq_q[wbq_head_q[MapWbIdWidth-1:0]];
  assign wbq_second = wbq_tail_q[MapWbIdWidth-1:0] + MapWbIdWidth'(clean_data_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbq_head_q <= '0;
      wbq_tail_q <= '0;
      for (int i = 0; i < MapWritebacks; i++) begin
        wbq_q[i] <= '0;
      end
    end else begin
      if (clean_data_valid_i) wbq_q[wbq_tail_q[MapWbIdWidth-1:0]] <= clean_data_id_i;
      if (wb_data_valid_i) wbq_q[wbq_second] <= wb_data_id_i;
      wbq_tail_q <= wbq_tail_q + WbQueuePtrWidth'(clean_data_valid_i) + WbQueuePtrWidth'(wb_data_valid_i);
      if (wb_req_pop) wbq_head_q <= wbq_head_q + 1'b1;
    end
  end

  // A cleaned line can be written again and written back while its first write-back is still open. AXI keeps no
  // order between ids, so the second waits at the queue head for the first one's B response. Only issued
  // write-backs count, since a younger one of the same line may already sit behind the head.
  logic [MapWbTrackers-1:0] track_issued_q;
  logic wb_blocked;
  always_comb begin
    wb_blocked = 1'b0;
    for (int i = 0; i < MapWbTrackers; i++) begin
      if (track_valid_q[i] && track_issued_q[i] && track_line_q[i] == wb_line_q[wb_req_id]) begin
        wb_blocked = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request register, fills and write-backs alternate when both wait
  logic req_valid_q;
  dram_req_t req_q;
  map_wb_id_t req_wb_q;
  logic prefer_wb_q;
  logic load;
  logic fill_candidate;
  logic take_fill;
  logic take_wb;

  assign load = !req_valid_q || dram_req_ready_i;
  logic fill_from_park;
  map_mshr_id_t fill_mshr;
  map_line_addr_t fill_line;

  assign fill_from_park = park_valid_q && !park_blocked;
  assign fill_candidate = fid_available && (fill_from_park || (fill_head_valid && !head_blocked));
  assign fill_mshr = fill_from_park ? park_mshr_q : fill_head_mshr;
  assign fill_line = fill_from_park ? park_line_q : fill_head_line;
  assign take_wb = load && wb_req_valid && !wb_blocked && (prefer_wb_q || !fill_candidate);
  assign take_fill = load && fill_candidate && !take_wb;
  assign fill_pop = (take_fill && !fill_from_park) || park_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
      park_mshr_q  <= '0;
      park_line_q  <= '0;
    end else if (park_take) begin
      park_valid_q <= 1'b1;
      park_mshr_q  <= fill_head_mshr;
      park_line_q  <= fill_head_line;
    end else if (take_fill && fill_from_park) begin
      park_valid_q <= 1'b0;
    end
  end
  assign wb_req_pop   = take_wb;
  assign fill_issue_o = take_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_wb_q    <= '0;
      prefer_wb_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= take_fill || take_wb;
      if (take_fill) begin
        req_q.write <= 1'b0;
        req_q.addr  <= map_base_i + dram_addr_t'({fill_line, {LineOffsetWidth{1'b0}}});
        req_q.len   <= LineBurstLen;
        req_q.id    <= DramLocalIdWidth'(fid_pick);
        prefer_wb_q <= 1'b1;
      end else if (take_wb) begin
        req_q.write <= 1'b1;
        req_q.addr  <= map_base_i + dram_addr_t'({wb_line_q[wb_req_id], {LineOffsetWidth{1'b0}}});
        req_q.len   <= LineBurstLen;
        req_q.id    <= DramLocalIdWidth'(wb_track_q[wb_req_id]);
        req_wb_q    <= wb_req_id;
        prefer_wb_q <= 1'b0;
      end
    end
  end

  assign dram_req_valid_o = req_valid_q;
  assign dram_req_o = req_q;

  // ---------------------------------------------------------------------------
  // Write data, sent once the request has been taken
  logic w_head_valid;
  logic w_pop;
  map_wb_id_t w_head_id;
  logic w_beat_q;
  logic write_accepted;

  assign write_accepted = req_valid_q && dram_req_ready_i && req_q.write;

  hsw_fifo #(
      .Width(MapWbIdWidth),
      .Depth(MapWritebacks)
  ) u_w_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(write_accepted),
      .push_ready_o(),
      .push_data_i (req_wb_q),
      .pop_valid_o (w_head_valid),
      .pop_ready_i (w_pop),
      .pop_data_o  (w_head_id),
      .count_o     ()
  );

  logic [MapLineBits-1:0] w_line;
  assign w_line = ~wb_data_q[w_head_id];
  assign dram_w_valid_o = w_head_valid;
  assign dram_w_o.data = w_beat_q ? w_line[MapBeatBits+:MapBeatBits] : w_line[MapBeatBits-1:0];
  assign dram_w_o.strb = '1;
  assign dram_w_o.last = w_beat_q;
  assign w_pop = w_head_valid && dram_w_ready_i && w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= 1'b0;
    end else if (w_head_valid && dram_w_ready_i) begin
      w_beat_q <= !w_beat_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back state
  map_wb_track_t b_id;
  assign b_id = dram_b_i.id[MapWbTrackIdWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q         <= '0;
      wb_free_count_q    <= (MapWbIdWidth + 1)'(MapWritebacks);
      track_valid_q      <= '0;
      track_issued_q     <= '0;
      track_free_count_q <= (MapWbTrackIdWidth + 1)'(MapWbTrackers);
      for (int i = 0; i < MapWritebacks; i++) begin
        wb_track_q[i] <= '0;
        wb_line_q[i]  <= '0;
      end
      for (int i = 0; i < MapWbTrackers; i++) begin
        track_line_q[i] <= '0;
      end
    end else begin
      if (wb_alloc_i) begin
        wb_valid_q[wb_pick_o]     <= 1'b1;
        wb_track_q[wb_pick_o]     <= track_pick;
        wb_line_q[wb_pick_o]      <= wb_alloc_line_i;
        track_valid_q[track_pick] <= 1'b1;
        track_issued_q[track_pick] <= 1'b0;
        track_line_q[track_pick]  <= wb_alloc_line_i;
      end
      if (take_wb) track_issued_q[wb_track_q[wb_req_id]] <= 1'b1;
      if (w_pop) wb_valid_q[w_head_id] <= 1'b0;
      if (dram_b_valid_i) track_valid_q[b_id] <= 1'b0;
      wb_free_count_q <= wb_free_count_q - (MapWbIdWidth + 1)'(wb_alloc_i)
                         + (MapWbIdWidth + 1)'(w_pop);
      track_free_count_q <= track_free_count_q - (MapWbTrackIdWidth + 1)'(wb_alloc_i)
                            + (MapWbTrackIdWidth + 1)'(dram_b_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_data_valid_i) wb_data_q[wb_data_id_i] <= wb_data_i;
    if (clean_data_valid_i) wb_data_q[clean_data_id_i] <= clean_data_i;
  end

  assign track_valid_o = track_valid_q;

  // ---------------------------------------------------------------------------
  // Read data into the fill buffer
  map_fill_id_t r_fid;
  logic r_beat;
  assign r_fid  = dram_r_i.id[MapFillIdWidth-1:0];
  assign r_beat = fid_beat_q[r_fid];

  logic [MapBeatBits-1:0] fill_low;
  logic [MapBeatBits-1:0] fill_high;

  hsw_ram_1r1w #(
      .Depth(MapFills),
      .Width(MapBeatBits)
  ) u_fill_low (
      .clk_i    (clk_i),
      .rd_req_i (fill_read_i),
      .rd_addr_i(fill_read_fid_i),
      .rd_data_o(fill_low),
      .wr_req_i (dram_r_valid_i && !r_beat),
      .wr_addr_i(r_fid),
      .wr_data_i(dram_r_i.data)
  );

  hsw_ram_1r1w #(
      .Depth(MapFills),
      .Width(MapBeatBits)
  ) u_fill_high (
      .clk_i    (clk_i),
      .rd_req_i (fill_read_i),
      .rd_addr_i(fill_read_fid_i),
      .rd_data_o(fill_high),
      .wr_req_i (dram_r_valid_i && r_beat),
      .wr_addr_i(r_fid),
      .wr_data_i(dram_r_i.data)
  );

  assign fill_rdata_o  = map_line_t'(~{fill_high, fill_low});
  assign fill_return_o = dram_r_valid_i && r_beat;

  // Install pick, round-robin from the pointer
  always_comb begin
    install_valid_o = 1'b0;
    install_fid_o   = '0;
    for (int i = MapFills - 1; i >= 0; i--) begin
      if (fill_ready_q[i]) begin
        install_valid_o = 1'b1;
        install_fid_o   = map_fill_id_t'(i);
      end
    end
    for (int i = MapFills - 1; i >= 0; i--) begin
      if (fill_ready_q[i] && map_fill_id_t'(i) >= install_pointer_q) begin
        install_fid_o = map_fill_id_t'(i);
      end
    end
  end

  assign install_mshr_o = fid_mshr_q[install_fid_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fid_free_q        <= '1;
      fid_beat_q        <= '0;
      fill_ready_q      <= '0;
      install_pointer_q <= '0;
      for (int i = 0; i < MapFills; i++) begin
        fid_mshr_q[i] <= '0;
      end
    end else begin
      if (take_fill) begin
        fid_free_q[fid_pick] <= 1'b0;
        fid_mshr_q[fid_pick] <= fill_mshr;
      end
      if (fill_release_i) fid_free_q[fill_release_fid_i] <= 1'b1;
      if (dram_r_valid_i) begin
        fid_beat_q[r_fid] <= !r_beat;
        if (r_beat) fill_ready_q[r_fid] <= 1'b1;
      end
      if (install_take_i) begin
        fill_ready_q[install_fid_o] <= 1'b0;
        install_pointer_q <= install_fid_o + 1'b1;
      end
      if (install_retry_i) fill_ready_q[install_retry_fid_i] <= 1'b1;
    end
  end

  `HSW_ASSERT_HANDSHAKE(DramReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_HANDSHAKE(DramWHandshake, dram_w_valid_o, dram_w_ready_i, dram_w_o)
  `HSW_ASSERT(ReadForOpenFill, dram_r_valid_i |-> !fid_free_q[r_fid] && !fill_ready_q[r_fid])
  `HSW_ASSERT(ReadResponseOkay, dram_r_valid_i |-> dram_r_i.resp == 2'b00)
  `HSW_ASSERT(WriteResponseOkay, dram_b_valid_i |-> dram_b_i.resp == 2'b00)
  `HSW_ASSERT(ReadLastOnSecondBeat, dram_r_valid_i |-> dram_r_i.last == r_beat)
  `HSW_ASSERT(WriteResponseForOpenEntry, dram_b_valid_i |-> track_valid_q[b_id])
  `HSW_ASSERT(WbAllocHasRoom, wb_alloc_i |-> wb_free_count_q != 0 && track_free_count_q != 0)
  `HSW_ASSERT(WbDataLeavesOpenBuffer, w_pop |-> wb_valid_q[w_head_id])
  `HSW_ASSERT(WbCountMatches, wb_free_count_q == (MapWbIdWidth + 1)'(MapWritebacks - $countones
              (wb_valid_q)))
  `HSW_ASSERT(TrackCountMatches,
              track_free_count_q == (MapWbTrackIdWidth + 1)'(MapWbTrackers - $countones
              (track_valid_q)))
  `HSW_ASSERT(WbDataIdsDiffer, !(wb_data_valid_i && clean_data_valid_i && wb_data_id_i == clean_data_id_i))
  `HSW_ASSERT(WbQueueBound, (wbq_tail_q - wbq_head_q) <= WbQueuePtrWidth'(MapWritebacks))
  `HSW_ASSERT(ReleaseOfUsedFid, fill_release_i |-> !fid_free_q[fill_release_fid_i])
  `HSW_ASSERT_KNOWN(DramReqValidKnown, dram_req_valid_o)
  `HSW_ASSERT_KNOWN(DramWValidKnown, dram_w_valid_o)

endmodule
