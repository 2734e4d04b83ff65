// Recount of the valid counters and bitmaps from the map table
//
// We clear the validity tracker's counters, zero the used rows of every superblock's bitmap in DRAM, and then read
// the map table and hand the tracker one write record per mapped LBA, with the tracker in recount mode so each raises
// its superblock's count in the counter RAM. Records take the tracker's queue credits like the map engine's do.
module hsw_rebuild_count
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic [LbaWidth-1:0] lba_count_i,
    input  logic [SbIdWidth:0] blocks_i,
    input  logic [PageWidth:0] pages_i,
    input  dram_addr_t         map_base_i,
    input  dram_addr_t         bitmap_base_i,
    output logic               busy_o,
    output logic               done_o,

    // Validity tracker
    output logic        clear_o,
    input  logic        clear_busy_i,
    output logic        recount_o,
    output logic        rec_valid_o,
    output commit_rec_t rec_o,
    input  logic        rec_credit_i,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i
);

  `include "hsw_assert.svh"

  localparam int unsigned BitmapSbShift = 17;
  localparam int unsigned RowWordsShift = 2;
  localparam int unsigned Burst = 16;
  localparam int unsigned BufferWords = 32;
  localparam int unsigned EntriesPerWord = 8;
  localparam int unsigned CreditWidth = $clog2(RecQueueDepth) + 1;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned OutstandingMax = 120;
  localparam int unsigned WordCountWidth = LbaWidth - 2;

  typedef enum logic [2:0] {
    CntIdle,
    CntClear,
    CntZero,
    CntZeroWait,
    CntMap,
    CntDrain,
    CntDone
  } count_e;

  count_e state_q;
  logic [SbIdWidth:0] sb_q;
  logic [PageWidth+RowWordsShift:0] row_sent_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [WordCountWidth-1:0] words_q;
  logic [WordCountWidth-1:0] asked_q;
  logic [WordCountWidth-1:0] used_q;
  logic [$clog2(BufferWords):0] in_flight_q;
  logic [CreditWidth-1:0] credits_q;
  logic [3:0] drain_q;

  // ---------------------------------------------------------------------------
  // Zero fill of bitmap rows: pages x 4 words from each superblock's base

  logic [PageWidth+RowWordsShift:0] row_words;
  logic [PageWidth+RowWordsShift:0] row_left;
  logic [PageWidth+RowWordsShift:0] zero_len;
  logic zero_issue;
  logic w_push_ready;
  logic w_valid;
  logic [7:0] w_len;
  logic [7:0] w_beat_q;

  assign row_words  = (PageWidth + RowWordsShift + 1)'(pages_i) << RowWordsShift;
  assign row_left   = row_words - row_sent_q;
  assign zero_len   = (row_left < (PageWidth + RowWordsShift + 1)'(Burst)) ? row_left :
                                                                              (PageWidth + RowWordsShift + 1)'(Burst);
  assign zero_issue = (state_q == CntZero) && (row_left != '0) && w_push_ready &&
                      (outstanding_q < OutstandingWidth'(OutstandingMax));

  hsw_fifo #(
      .Width(8),
      .Depth(4)
  ) u_w_len (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(zero_issue && dram_req_ready_i),
      .push_ready_o(w_push_ready),
      .push_data_i (8'(zero_len - 1'b1)),
      .pop_valid_o (w_valid),
      .pop_ready_i (w_valid && dram_w_ready_i && (w_beat_q == w_len)),
      .pop_data_o  (w_len),
      .count_o     ()
  );

  assign dram_w_valid_o = w_valid;

  always_comb begin
    dram_w_o      = '0;
    dram_w_o.strb = '1;
    dram_w_o.last = w_beat_q == w_len;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q      <= '0;
      outstanding_q <= '0;
    end else begin
      if (w_valid && dram_w_ready_i) w_beat_q <= (w_beat_q == w_len) ? '0 : w_beat_q + 1'b1;
      outstanding_q <= outstanding_q + OutstandingWidth'(zero_issue && dram_req_ready_i) -
                       OutstandingWidth'(dram_b_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Map table reads into a word buffer, then one entry per cycle

  logic map_issue;
  logic word_valid;
  logic word_pop;
  logic [AxiDataWidth-1:0] word;
  logic [$clog2(BufferWords):0] word_count;
  logic [2:0] entry_q;
  logic [31:0] entry_lba_q;
  ppa_t entry_ppa;
  logic last_entry;
  logic entry_go;

  assign map_issue = (state_q == CntMap) && (asked_q < words_q) &&
                     (32'(word_count) + 32'(in_flight_q) + Burst <= BufferWords);

  hsw_fifo #(
      .Width(AxiDataWidth),
      .Depth(BufferWords)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start_i),
      .push_valid_i(dram_r_valid_i && (state_q == CntMap)),
      .push_ready_o(),
      .push_data_i (dram_r_i.data),
      .pop_valid_o (word_valid),
      .pop_ready_i (word_pop),
      .pop_data_o  (word),
      .count_o     (word_count)
  );

  // DRAM holds map entries inverted
  assign entry_ppa  = ~word[32*entry_q+:32];
  assign last_entry = (entry_q == 3'(EntriesPerWord - 1)) || (entry_lba_q == lba_count_i - 1'b1);
  assign entry_go   = (state_q == CntMap) && word_valid && (credits_q != '0) && (used_q < words_q);
  assign word_pop   = entry_go && last_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      entry_lba_q <= '0;
      used_q      <= '0;
      rec_valid_o <= 1'b0;
      rec_o       <= '0;
    end else begin
      rec_valid_o <= 1'b0;
      if (start_i) begin
        entry_q     <= '0;
        entry_lba_q <= '0;
        used_q      <= '0;
      end else if (entry_go) begin
        entry_q     <= last_entry ? '0 : entry_q + 1'b1;
        entry_lba_q <= entry_lba_q + 1'b1;
        if (last_entry) used_q <= used_q + 1'b1;
        if ((entry_ppa != PpaUnmapped) && (entry_ppa != PpaUncorrectable)) begin
          rec_valid_o     <= 1'b1;
          rec_o           <= '0;
          rec_o.kind      <= CommitWrite;
          rec_o.lba       <= entry_lba_q;
          rec_o.old_ppa   <= PpaUnmapped;
          rec_o.new_ppa   <= entry_ppa;
        end
      end
    end
  end

  // A word that ends with an unmapped entry takes no credit for it, so the credit check is only a bound
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditWidth'(RecQueueDepth);
    end else begin
      credits_q <= credits_q - CreditWidth'(entry_go && (entry_ppa != PpaUnmapped) &&
                                            (entry_ppa != PpaUncorrectable)) + CreditWidth'(rec_credit_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Requests: zero bursts, then map bursts

  always_comb begin
    dram_req_valid_o = 1'b0;
    dram_req_o       = '0;
    if (zero_issue) begin
      dram_req_valid_o = 1'b1;
      dram_req_o.write = 1'b1;
      dram_req_o.addr  = bitmap_base_i + (dram_addr_t'(sb_q) << BitmapSbShift) + (dram_addr_t'(row_sent_q) << 5);
      dram_req_o.len   = 8'(zero_len - 1'b1);
    end else if (map_issue) begin
      dram_req_valid_o = 1'b1;
      dram_req_o.addr  = map_base_i + (dram_addr_t'(asked_q) << 5);
      dram_req_o.len   = 8'(Burst - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q     <= '0;
      in_flight_q <= '0;
    end else begin
      if (start_i) asked_q <= '0;
      else if (map_issue && dram_req_ready_i) asked_q <= asked_q + WordCountWidth'(Burst);
      in_flight_q <= in_flight_q + ((map_issue && dram_req_ready_i) ? ($clog2(BufferWords) + 1)'(Burst) : '0) -
                     ($clog2(BufferWords) + 1)'(dram_r_valid_i && (state_q == CntMap));
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= CntIdle;
      sb_q       <= '0;
      row_sent_q <= '0;
      words_q    <= '0;
      drain_q    <= '0;
    end else begin
      if (zero_issue && dram_req_ready_i) row_sent_q <= row_sent_q + zero_len;
      unique case (state_q)
        CntIdle: begin
          if (start_i) begin
            state_q    <= CntClear;
            sb_q       <= '0;
            row_sent_q <= '0;
            words_q    <= WordCountWidth'((33'(lba_count_i) + 33'(EntriesPerWord - 1)) >> 3);
          end
        end

        // The tracker's counter walk runs beside the zero fill
        CntClear: state_q <= CntZero;

        CntZero: begin
          if ((row_left == '0) || ((row_left == zero_len) && zero_issue && dram_req_ready_i)) begin
            if (sb_q + 1'b1 == blocks_i) begin
              state_q <= CntZeroWait;
            end else begin
              sb_q       <= sb_q + 1'b1;
              row_sent_q <= '0;
            end
          end
        end

        CntZeroWait: begin
          if ((outstanding_q == '0) && !w_valid && !clear_busy_i) state_q <= CntMap;
        end

        CntMap: begin
          if ((used_q == words_q) && (in_flight_q == '0)) state_q <= CntDrain;
        end

        // Every record back from the tracker's queue, plus its counter pipeline
        CntDrain: begin
          if (credits_q == CreditWidth'(RecQueueDepth)) drain_q <= drain_q + 1'b1;
          if (drain_q == '1) state_q <= CntDone;
        end

        CntDone: state_q <= CntIdle;

        default: state_q <= CntIdle;
      endcase
      if (state_q == CntIdle) drain_q <= '0;
    end
  end

  assign clear_o   = state_q == CntClear;
  assign recount_o = (state_q == CntMap) || (state_q == CntDrain);
  assign busy_o    = state_q != CntIdle;
  assign done_o    = state_q == CntDone;

  logic unused_count;
  assign unused_count = ^{dram_r_i.id, dram_r_i.resp, dram_r_i.last};

  `HSW_ASSERT(CreditsBounded, credits_q <= CreditWidth'(RecQueueDepth))
  `HSW_ASSERT(RecordWithCredit, rec_valid_o |-> recount_o)
  `HSW_ASSERT(WordRoom, !(dram_r_valid_i && (state_q == CntMap)) || (word_count < ($clog2(BufferWords) + 1)'(BufferWords)))
  `HSW_ASSERT_KNOWN(ReqValidKnown, dram_req_valid_o)

endmodule
