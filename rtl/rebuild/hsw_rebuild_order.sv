// Replay set and per-stream replay order
//
// We stream the checkpoint's superblock table image from DRAM, one word per superblock, beside the headers in the
// link RAM, and mark each superblock that must be replayed while keeping, per stream, the replayed superblock with
// the highest open sequence. Each stream's segment is then followed back through the previous-superblock links, and
// every superblock taken gets a forward link, so the merge can walk each stream oldest first. GC erases superblocks
// in the middle of a stream's history, so a link can end early: we pass over the link RAM again for the next
// segment, which is older than every one found before and is linked in front of them, until none is left.
module hsw_rebuild_order
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic [SbIdWidth:0] blocks_i,
    input  dram_addr_t         table_base_i,
    input  seq_t               c_i,
    output logic               busy_o,
    output logic               done_o,

    // Per-stream result: oldest and newest superblock of each chain
    output logic   [NumStreams-1:0] chain_valid_o,
    output sb_id_t [NumStreams-1:0] chain_head_o,
    output sb_id_t [NumStreams-1:0] chain_tail_o,

    // Link RAM
    output logic     link_rd_valid_o,
    output sb_id_t   link_rd_sb_o,
    input  sb_link_t link_rd_data_i,
    output logic     link_wr_valid_o,
    output sb_id_t   link_wr_sb_o,
    output sb_link_t link_wr_data_o,

    // DRAM reads of the table image
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i
);

  `include "hsw_assert.svh"

  localparam int unsigned BurstWords = 16;
  localparam int unsigned MaxBursts = 4;
  localparam int unsigned BurstCountWidth = $clog2(MaxBursts) + 1;

  typedef enum logic [3:0] {
    OrdIdle,
    OrdTable,
    OrdScan,
    OrdHead,
    OrdHeadData,
    OrdPrev,
    OrdCheck,
    OrdNext,
    OrdDone
  } ord_e;

  ord_e state_q;
  logic [SbIdWidth:0] issued_q;
  logic [SbIdWidth:0] arrived_q;
  logic [BurstCountWidth-1:0] bursts_q;
  logic req_valid_q;
  dram_req_t req_q;

  // ---------------------------------------------------------------------------
  // Table image reads, up to four bursts in flight on one ID so they return in order

  logic [SbIdWidth:0] left;
  logic [SbIdWidth:0] burst_len;
  logic issue;
  logic word;
  logic burst_end;

  assign left      = blocks_i - issued_q;
  assign burst_len = (left < (SbIdWidth + 1)'(BurstWords)) ? left : (SbIdWidth + 1)'(BurstWords);
  assign issue     = (state_q == OrdTable) && (left != '0) && (!req_valid_q || dram_req_ready_i) &&
                     (bursts_q < BurstCountWidth'(MaxBursts));
  assign word      = (state_q == OrdTable) && dram_r_valid_i;
  assign burst_end = word && dram_r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      issued_q    <= '0;
      bursts_q    <= '0;
    end else if (start_i) begin
      req_valid_q <= 1'b0;
      issued_q    <= '0;
      bursts_q    <= '0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
        req_q.write <= 1'b0;
        req_q.addr  <= table_base_i + (dram_addr_t'(issued_q) << SbtWordShift);
        req_q.len   <= 8'(burst_len - 1'b1);
        req_q.id    <= '0;
        issued_q    <= issued_q + burst_len;
      end else if (dram_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      bursts_q <= bursts_q + BurstCountWidth'(issue) - BurstCountWidth'(burst_end);
    end
  end

  assign dram_req_valid_o = req_valid_q;
  assign dram_req_o       = req_q;

  // ---------------------------------------------------------------------------
  // Replay flags: the word of superblock s meets its link entry one cycle later

  logic t1_valid_q;
  sb_id_t t1_sb_q;
  sb_state_e t1_state_q;
  seq_t t1_close_q;
  logic t1_replay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_sb_q    <= '0;
      t1_state_q <= SbFree;
      t1_close_q <= '0;
      arrived_q  <= '0;
    end else begin
      t1_valid_q <= word;
      if (start_i) arrived_q <= '0;
      if (word) begin
        t1_sb_q    <= sb_id_t'(arrived_q);
        t1_state_q <= sb_state_e'(dram_r_i.data[2:0]);
        t1_close_q <= dram_r_i.data[191:128];
        arrived_q  <= arrived_q + 1'b1;
      end
    end
  end

  // A superblock opened when no sequence had been taken since C has open sequence C and holds newer records
  assign t1_replay = (link_rd_data_i.valid && (link_rd_data_i.open_seq >= c_i)) || (t1_state_q == SbOpen) ||
                     (((t1_state_q == SbClosed) || (t1_state_q == SbVictim)) && (t1_close_q > c_i));

  // ---------------------------------------------------------------------------
  // Later passes over the link RAM look for replayed superblocks that no segment has taken yet

  logic [SbIdWidth:0] scan_q;
  logic s1_valid_q;
  sb_id_t s1_sb_q;
  logic scan_issue;

  assign scan_issue = (state_q == OrdScan) && (scan_q < blocks_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q     <= '0;
      s1_valid_q <= 1'b0;
      s1_sb_q    <= '0;
    end else begin
      s1_valid_q <= scan_issue;
      if (scan_issue) begin
        scan_q  <= scan_q + 1'b1;
        s1_sb_q <= sb_id_t'(scan_q);
      end
      if (state_q != OrdScan) scan_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Segment heads: per stream the untaken replayed superblock with the highest open sequence

  logic cand_in;
  sb_id_t cand_sb;
  logic cand_replay;
  logic [NumStreams-1:0] cand_valid_q;
  sb_id_t [NumStreams-1:0] cand_q;
  seq_t [NumStreams-1:0] cand_seq_q;
  stream_e cand_stream;
  logic cand_better;

  assign cand_in     = ((state_q == OrdTable) && t1_valid_q) || ((state_q == OrdScan) && s1_valid_q);
  assign cand_sb     = (state_q == OrdTable) ? t1_sb_q : s1_sb_q;
  assign cand_replay = (state_q == OrdTable) ? t1_replay : link_rd_data_i.replay;
  assign cand_stream = link_rd_data_i.stream;
  // A pre-opened superblock can share its open sequence with the one before it, which it links to
  assign cand_better = cand_in && cand_replay && link_rd_data_i.valid && !link_rd_data_i.chained &&
                       (!cand_valid_q[cand_stream] || (link_rd_data_i.open_seq > cand_seq_q[cand_stream]) ||
                        ((link_rd_data_i.open_seq == cand_seq_q[cand_stream]) &&
                         (link_rd_data_i.prev_sb == cand_q[cand_stream])));

  // ---------------------------------------------------------------------------
  // Segment walk, one stream after another

  logic [1:0] stream_q;
  sb_id_t cur_q;
  seq_t cur_seq_q;
  sb_id_t prev_q;
  logic take;
  logic [NumStreams-1:0] head_valid_q;
  sb_id_t [NumStreams-1:0] head_q;
  sb_id_t [NumStreams-1:0] tail_q;
  logic last_stream;

  assign take = link_rd_data_i.valid && link_rd_data_i.replay && !link_rd_data_i.chained &&
                (link_rd_data_i.stream == stream_e'(stream_q)) && (link_rd_data_i.open_seq <= cur_seq_q);
  assign last_stream = stream_q == 2'(NumStreams - 1);

  always_comb begin
    link_rd_valid_o = 1'b0;
    link_rd_sb_o    = '0;
    link_wr_valid_o = 1'b0;
    link_wr_sb_o    = '0;
    link_wr_data_o  = link_rd_data_i;
    unique case (state_q)
      OrdTable: begin
        link_rd_valid_o        = word;
        link_rd_sb_o           = sb_id_t'(arrived_q);
        link_wr_valid_o        = t1_valid_q;
        link_wr_sb_o           = t1_sb_q;
        link_wr_data_o.replay  = t1_replay;
        link_wr_data_o.chained = 1'b0;
        link_wr_data_o.next_sb = SbNone;
      end
      OrdScan: begin
        link_rd_valid_o = scan_issue;
        link_rd_sb_o    = sb_id_t'(scan_q);
      end
      OrdHead: begin
        link_rd_valid_o = cand_valid_q[stream_q];
        link_rd_sb_o    = cand_q[stream_q];
      end
      // An older segment's newest superblock links forward to the oldest of the segments found before it
      OrdHeadData: begin
        link_wr_valid_o        = 1'b1;
        link_wr_sb_o           = cur_q;
        link_wr_data_o.chained = 1'b1;
        link_wr_data_o.next_sb = head_valid_q[stream_q] ? tail_q[stream_q] : SbNone;
      end
      OrdPrev: begin
        link_rd_valid_o = prev_q != SbNone;
        link_rd_sb_o    = prev_q;
      end
      OrdCheck: begin
        link_wr_valid_o        = take;
        link_wr_sb_o           = prev_q;
        link_wr_data_o.chained = 1'b1;
        link_wr_data_o.next_sb = cur_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OrdIdle;
      stream_q     <= '0;
      cur_q        <= '0;
      cur_seq_q    <= '0;
      prev_q       <= '0;
      head_valid_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      cand_valid_q <= '0;
      cand_q       <= '0;
      cand_seq_q   <= '0;
    end else begin
      if (cand_better) begin
        cand_valid_q[cand_stream] <= 1'b1;
        cand_q[cand_stream]       <= cand_sb;
        cand_seq_q[cand_stream]   <= link_rd_data_i.open_seq;
      end

      unique case (state_q)
        OrdIdle: begin
          if (start_i) begin
            state_q      <= OrdTable;
            head_valid_q <= '0;
            cand_valid_q <= '0;
          end
        end

        OrdTable: begin
          if (t1_valid_q && (32'(t1_sb_q) == 32'(blocks_i) - 1)) begin
            state_q  <= OrdHead;
            stream_q <= '0;
          end
        end

        // A pass that finds no untaken replayed superblock ends the order step
        OrdScan: begin
          if (s1_valid_q && (32'(s1_sb_q) == 32'(blocks_i) - 1)) begin
            state_q  <= OrdHead;
            stream_q <= '0;
          end
        end

        OrdHead: begin
          cur_q <= cand_q[stream_q];
          if (cand_valid_q[stream_q]) begin
            state_q <= OrdHeadData;
          end else if (last_stream) begin
            state_q <= OrdNext;
          end else begin
            stream_q <= stream_q + 1'b1;
          end
        end

        OrdHeadData: begin
          cur_seq_q <= link_rd_data_i.open_seq;
          prev_q    <= link_rd_data_i.prev_sb;
          if (!head_valid_q[stream_q]) begin
            head_valid_q[stream_q] <= 1'b1;
            head_q[stream_q]       <= cur_q;
          end
          state_q <= OrdPrev;
        end

        OrdPrev: begin
          if (prev_q != SbNone) begin
            state_q <= OrdCheck;
          end else begin
            tail_q[stream_q] <= cur_q;
            state_q          <= last_stream ? OrdNext : OrdHead;
            stream_q         <= stream_q + 1'b1;
          end
        end

        OrdCheck: begin
          if (take) begin
            cur_q     <= prev_q;
            cur_seq_q <= link_rd_data_i.open_seq;
            prev_q    <= link_rd_data_i.prev_sb;
            state_q   <= OrdPrev;
          end else begin
            tail_q[stream_q] <= cur_q;
            state_q          <= last_stream ? OrdNext : OrdHead;
            stream_q         <= stream_q + 1'b1;
          end
        end

        OrdNext: begin
          cand_valid_q <= '0;
          state_q      <= (cand_valid_q != '0) ? OrdScan : OrdDone;
        end

        OrdDone: state_q <= OrdIdle;

        default: state_q <= OrdIdle;
      endcase
    end
  end

  assign busy_o        = state_q != OrdIdle;
  assign done_o        = state_q == OrdDone;
  assign chain_valid_o = head_valid_q;
  assign chain_head_o  = head_q;
  assign chain_tail_o  = tail_q;

  logic unused_order;
  assign unused_order = ^{dram_r_i.id, dram_r_i.resp, dram_r_i.data[255:192], dram_r_i.data[127:3]};

  `HSW_ASSERT(TableBurstsBounded, bursts_q <= BurstCountWidth'(MaxBursts))
  `HSW_ASSERT(WordsOnlyAsked, word |-> bursts_q != '0)
  `HSW_ASSERT(StartWhenIdle, start_i |-> state_q == OrdIdle)
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)

endmodule
