// Replay set and per-stream replay order
//
// We stream the checkpoint's superblock table image from DRAM, one word per superblock, beside the headers in the
// link RAM, and mark each superblock that must be replayed while keeping, per stream, the replayed superblock with
// the highest open sequence. Then each stream's chain is followed back through the previous-superblock links, and
// every superblock taken gets a forward link, so the merge can walk each stream oldest first.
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

  typedef enum logic [2:0] {
    OrdIdle,
    OrdTable,
    OrdHead,
    OrdHeadData,
    OrdPrev,
    OrdCheck,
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
  logic [NumStreams-1:0] head_valid_q;
  sb_id_t [NumStreams-1:0] head_q;
  seq_t [NumStreams-1:0] head_seq_q;
  sb_id_t [NumStreams-1:0] tail_q;
  stream_e t1_stream;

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

  assign t1_stream = link_rd_data_i.stream;
  // A superblock opened when no sequence had been taken since C has open sequence C and holds newer records
  assign t1_replay = (link_rd_data_i.valid && (link_rd_data_i.open_seq >= c_i)) || (t1_state_q == SbOpen) ||
                     (((t1_state_q == SbClosed) || (t1_state_q == SbVictim)) && (t1_close_q > c_i));

  // ---------------------------------------------------------------------------
  // Chain walk, one stream after another

  logic [1:0] stream_q;
  sb_id_t cur_q;
  seq_t cur_seq_q;
  sb_id_t prev_q;
  logic take;

  assign take = link_rd_data_i.valid && link_rd_data_i.replay && !link_rd_data_i.chained &&
                (link_rd_data_i.stream == stream_e'(stream_q)) && (link_rd_data_i.open_seq <= cur_seq_q);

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
      OrdHead: begin
        link_rd_valid_o = head_valid_q[stream_q];
        link_rd_sb_o    = head_q[stream_q];
      end
      OrdHeadData: begin
        link_wr_valid_o        = 1'b1;
        link_wr_sb_o           = cur_q;
        link_wr_data_o.chained = 1'b1;
        link_wr_data_o.next_sb = SbNone;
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
      head_seq_q   <= '0;
      tail_q       <= '0;
    end else begin
      unique case (state_q)
        OrdIdle: begin
          if (start_i) begin
            state_q      <= OrdTable;
            head_valid_q <= '0;
          end
        end

        OrdTable: begin
          // A pre-opened superblock can share its open sequence with the one before it, which it links to
          if (t1_valid_q && t1_replay && link_rd_data_i.valid &&
              (!head_valid_q[t1_stream] || (link_rd_data_i.open_seq > head_seq_q[t1_stream]) ||
               ((link_rd_data_i.open_seq == head_seq_q[t1_stream]) &&
                (link_rd_data_i.prev_sb == head_q[t1_stream])))) begin
            head_valid_q[t1_stream] <= 1'b1;
            head_q[t1_stream]       <= t1_sb_q;
            head_seq_q[t1_stream]   <= link_rd_data_i.open_seq;
          end
          if (t1_valid_q && (32'(t1_sb_q) == 32'(blocks_i) - 1)) begin
            state_q  <= OrdHead;
            stream_q <= '0;
          end
        end

        OrdHead: begin
          cur_q <= head_q[stream_q];
          if (head_valid_q[stream_q]) begin
            state_q <= OrdHeadData;
          end else if (stream_q == 2'(NumStreams - 1)) begin
            state_q <= OrdDone;
          end else begin
            stream_q <= stream_q + 1'b1;
          end
        end

        OrdHeadData: begin
          cur_seq_q <= link_rd_data_i.open_seq;
          prev_q    <= link_rd_data_i.prev_sb;
          state_q   <= OrdPrev;
        end

        OrdPrev: begin
          if (prev_q != SbNone) begin
            state_q <= OrdCheck;
          end else begin
            tail_q[stream_q] <= cur_q;
            state_q          <= (stream_q == 2'(NumStreams - 1)) ? OrdDone : OrdHead;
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
            state_q          <= (stream_q == 2'(NumStreams - 1)) ? OrdDone : OrdHead;
            stream_q         <= stream_q + 1'b1;
          end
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
