// Journal records for the rebuild merge
//
// The system stream's reader hands us its journal units newer than the checkpoint, in order. We read each unit into
// rebuild scratch with a system op, then its 128 records from DRAM, and offer the trims and uncorrectable marks
// above C to the merge one LBA at a time: a trim sets every LBA of its range to unmapped at its own sequence.
// Retirements above C are offered to the merge as well, and when the merge takes one it goes to the bad-block fold
// instead of the map. The walker reads a superblock only on the planes good at C, so a retirement must not reach the
// table before every scan of records below it has read its row.
module hsw_rebuild_journal
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  seq_t       c_i,
    input  dram_addr_t unit_base_i,
    output logic       exhausted_o,

    // Journal units from the system stream's reader
    input  logic unit_valid_i,
    input  ppa_t unit_ppa_i,
    output logic unit_pop_o,
    input  logic units_done_i,

    // Next record for the merge
    output logic valid_o,
    input  logic pop_i,
    output lba_t lba_o,
    output ppa_t ppa_o,
    output seq_t seq_o,

    // Retirements newer than the checkpoint
    output logic                           retire_head_o,
    output logic                           retire_valid_o,
    output sb_id_t                         retire_sb_o,
    output logic [DieWidth+PlaneWidth-1:0] retire_plane_o,

    // Unit reads
    output logic        sysop_valid_o,
    input  logic        sysop_ready_i,
    output sysop_req_t  sysop_o,
    input  logic        beat_valid_i,
    input  sysop_beat_t beat_i,

    // Record reads
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i
);

  `include "hsw_assert.svh"

  localparam int unsigned Records = 128;
  localparam int unsigned Burst = 16;
  localparam int unsigned RecordWidth = $clog2(Records);

  typedef enum logic [2:0] {
    JrIdle,
    JrUnit,
    JrFlash,
    JrRecords,
    JrDone
  } journal_e;

  journal_e state_q;
  logic [RecordWidth:0] asked_q;
  logic [RecordWidth:0] taken_q;
  logic [$clog2(Burst):0] in_flight_q;
  logic head_valid_q;
  logic head_retire_q;
  logic [CountWidth-1:0] left_q;
  sb_id_t retire_sb_q;
  logic [DieWidth+PlaneWidth-1:0] retire_plane_q;

  // ---------------------------------------------------------------------------
  // Records: one word each, sixteen per burst

  logic word_valid;
  logic word_pop;
  jrnl_rec_t record;
  logic [$clog2(2 * Burst):0] word_count;
  logic take;
  logic applies;
  logic retire;
  logic ask;
  logic my_word;

  assign my_word = dram_r_valid_i && (state_q == JrRecords) &&
                   (dram_r_i.id[DramLocalIdWidth-1:0] == DramLocalIdWidth'(NumStreams + 1));

  hsw_fifo #(
      .Width(AxiDataWidth),
      .Depth(2 * Burst)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start_i),
      .push_valid_i(my_word),
      .push_ready_o(),
      .push_data_i (dram_r_i.data),
      .pop_valid_o (word_valid),
      .pop_ready_i (word_pop),
      .pop_data_o  (record),
      .count_o     (word_count)
  );

  assign ask      = (state_q == JrRecords) && (asked_q < (RecordWidth + 1)'(Records)) && (word_count == '0) &&
                    (in_flight_q == '0);
  assign applies  = (record.seq > c_i) && (((record.rtype == JrnlTrim) && (record.b != '0)) ||
                                           (record.rtype == JrnlUncorr));
  assign retire   = (record.seq > c_i) && (record.rtype == JrnlRetire);
  assign take     = (state_q == JrRecords) && word_valid && !head_valid_q;
  assign word_pop = take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      head_retire_q  <= 1'b0;
      left_q         <= '0;
      retire_sb_q    <= '0;
      retire_plane_q <= '0;
      lba_o          <= '0;
      ppa_o          <= '0;
      seq_o          <= '0;
      taken_q        <= '0;
    end else begin
      if (state_q == JrFlash) taken_q <= '0;
      if (take) taken_q <= taken_q + 1'b1;
      if (take && applies) begin
        head_valid_q  <= 1'b1;
        head_retire_q <= 1'b0;
        lba_o         <= record.a;
        ppa_o         <= (record.rtype == JrnlTrim) ? PpaUnmapped : PpaUncorrectable;
        seq_o         <= record.seq;
        left_q        <= (record.rtype == JrnlTrim) ? record.b : CountWidth'(1);
      end else if (take && retire) begin
        head_valid_q   <= 1'b1;
        head_retire_q  <= 1'b1;
        seq_o          <= record.seq;
        left_q         <= CountWidth'(1);
        retire_sb_q    <= sb_id_t'(record.a);
        retire_plane_q <= record.b[DieWidth+PlaneWidth-1:0];
      end else if (pop_i) begin
        lba_o  <= lba_o + 1'b1;
        left_q <= left_q - 1'b1;
        if (left_q == CountWidth'(1)) head_valid_q <= 1'b0;
      end
    end
  end

  assign valid_o = head_valid_q;

  assign retire_head_o  = head_valid_q && head_retire_q;
  assign retire_valid_o = pop_i && head_retire_q;
  assign retire_sb_o    = retire_sb_q;
  assign retire_plane_o = retire_plane_q;

  // ---------------------------------------------------------------------------
  // Units, one at a time

  ppa_fields_t unit_at;
  logic unit_ok_q;

  assign unit_at = ppa_fields_t'(unit_ppa_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= JrIdle;
      sysop_valid_o <= 1'b0;
      sysop_o       <= '0;
      asked_q       <= '0;
      in_flight_q   <= '0;
      unit_ok_q     <= 1'b0;
    end else begin
      if (sysop_valid_o && sysop_ready_i) sysop_valid_o <= 1'b0;
      in_flight_q <= in_flight_q + ((ask && dram_req_ready_i) ? ($clog2(Burst) + 1)'(Burst) : '0) -
                     ($clog2(Burst) + 1)'(my_word);
      if (ask && dram_req_ready_i) asked_q <= asked_q + (RecordWidth + 1)'(Burst);
      unique case (state_q)
        JrIdle: begin
          if (start_i) state_q <= JrUnit;
        end

        JrUnit: begin
          if (unit_valid_i) begin
            sysop_valid_o      <= 1'b1;
            sysop_o            <= '0;
            sysop_o.opcode     <= FopRead;
            sysop_o.die        <= unit_at.die;
            sysop_o.block      <= unit_at.block;
            sysop_o.page       <= unit_at.page;
            sysop_o.unit_mask  <= DiePageUnits'(1) << {unit_at.plane, unit_at.unit};
            sysop_o.dram_base  <= unit_base_i;
            sysop_o.tag        <= TagJournal;
            state_q            <= JrFlash;
          end else if (units_done_i) begin
            state_q <= JrDone;
          end
        end

        // A unit that does not read OK gives no records
        JrFlash: begin
          if (beat_valid_i && (beat_i.tag == TagJournal) && !beat_i.header) begin
            unit_ok_q <= beat_i.result == FopOk;
            asked_q   <= '0;
            state_q   <= (beat_i.result == FopOk) ? JrRecords : JrUnit;
          end
        end

        JrRecords: begin
          if ((taken_q == (RecordWidth + 1)'(Records)) && !head_valid_q) state_q <= JrUnit;
        end

        JrDone: begin
          if (start_i) state_q <= JrUnit;
        end

        default: state_q <= JrIdle;
      endcase
    end
  end

  assign unit_pop_o = (state_q == JrUnit) && unit_valid_i;
  assign exhausted_o = (state_q == JrDone) && !head_valid_q;

  always_comb begin
    dram_req_o      = '0;
    dram_req_o.addr = unit_base_i + (dram_addr_t'(asked_q) << 5);
    dram_req_o.len  = 8'(Burst - 1);
    dram_req_o.id   = DramLocalIdWidth'(NumStreams + 1);
  end

  assign dram_req_valid_o = ask;

  logic unused_journal;
  assign unused_journal = ^{dram_r_i.id, dram_r_i.resp, dram_r_i.last, record.zero_high, record.zero_low,
                            record.c, record.a[31:SbIdWidth], record.b[31:DieWidth+PlaneWidth], unit_ok_q, beat_i.unit, beat_i.last, beat_i.plane_result, beat_i.spare,
                            beat_i.die};

  `HSW_ASSERT(PopOnlyHead, pop_i |-> head_valid_q)
  `HSW_ASSERT_HANDSHAKE(SysopHandshake, sysop_valid_o, sysop_ready_i, sysop_o)

endmodule
