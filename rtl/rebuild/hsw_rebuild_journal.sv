// Journal records for the rebuild merge
//
// The system stream's reader hands us its journal units newer than the checkpoint in flash order. A unit whose
// program failed is programmed again behind up to 31 newer units, so flash order is not sequence order. We read up to
// 32 units ahead into their own 4 KiB slots of rebuild scratch, and always replay the buffered unit with the lowest
// spare sequence, which restores sequence order. A replayed unit's 128 records are read from DRAM, and the trims and
// uncorrectable marks above C go to the merge one LBA at a time. Retirements and erases above C are offered to the
// merge as well, and when the merge takes one it goes to the fold of the loaded tables instead of the map. The walker
// reads a superblock only on the planes good at C, so a retirement must not reach the table before every scan of
// records below it has read its row.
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

    // Retirements and erases newer than the checkpoint
    output logic                           retire_head_o,
    output logic                           retire_valid_o,
    output sb_id_t                         retire_sb_o,
    output logic [DieWidth+PlaneWidth-1:0] retire_plane_o,
    output logic                           retire_erase_o,
    output erase_count_t                   retire_count_o,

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
  localparam int unsigned Window = 32;
  localparam int unsigned WindowWidth = $clog2(Window);
  localparam int unsigned UnitShift = 12;
  localparam int unsigned ZeroHighWidth = 64;
  localparam int unsigned KeptWidth = $bits(jrnl_rec_t) - ZeroHighWidth;

  typedef enum logic [2:0] {
    JrIdle,
    JrUnit,
    JrFlash,
    JrPick,
    JrRecords,
    JrDone
  } journal_e;

  typedef logic [WindowWidth-1:0] window_t;

  journal_e state_q;
  logic [RecordWidth:0] asked_q;
  logic [RecordWidth:0] taken_q;
  logic [$clog2(Burst):0] in_flight_q;
  logic head_valid_q;
  logic head_retire_q;
  logic [CountWidth-1:0] left_q;
  logic repeat_unit;
  window_t pick_last;
  sb_id_t retire_sb_q;
  logic [DieWidth+PlaneWidth-1:0] retire_plane_q;
  logic retire_erase_q;
  erase_count_t retire_count_q;

  // ---------------------------------------------------------------------------
  // Records: one word each, sixteen per burst

  logic word_valid;
  logic word_pop;
  jrnl_rec_t record;
  logic [KeptWidth-1:0] record_kept;
  logic [$clog2(2 * Burst):0] word_count;
  logic take;
  logic applies;
  logic retire;
  logic ask;
  logic my_word;

  assign my_word = dram_r_valid_i && (state_q == JrRecords) &&
                   (dram_r_i.id[DramLocalIdWidth-1:0] == DramLocalIdWidth'(NumStreams + 1));

  // The zero top of a record is never read, so the FIFO leaves it out and spares a RAM macro column
  hsw_fifo #(
      .Width(KeptWidth),
      .Depth(2 * Burst)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start_i),
      .push_valid_i(my_word),
      .push_ready_o(),
      .push_data_i (dram_r_i.data[KeptWidth-1:0]),
      .pop_valid_o (word_valid),
      .pop_ready_i (word_pop),
      .pop_data_o  (record_kept),
      .count_o     (word_count)
  );

  assign record = jrnl_rec_t'({ZeroHighWidth'(0), record_kept});

  assign ask      = (state_q == JrRecords) && !repeat_unit && (asked_q < (RecordWidth + 1)'(Records)) &&
                    (word_count == '0) && (in_flight_q == '0);
  assign applies  = (record.seq > c_i) && (((record.rtype == JrnlTrim) && (record.b != '0)) ||
                                           (record.rtype == JrnlUncorr));
  assign retire   = (record.seq > c_i) && ((record.rtype == JrnlRetire) || (record.rtype == JrnlErase));
  assign take     = (state_q == JrRecords) && word_valid && !head_valid_q;
  assign word_pop = take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      head_retire_q  <= 1'b0;
      left_q         <= '0;
      retire_sb_q    <= '0;
      retire_plane_q <= '0;
      retire_erase_q <= 1'b0;
      retire_count_q <= '0;
      lba_o          <= '0;
      ppa_o          <= '0;
      seq_o          <= '0;
      taken_q        <= '0;
    end else begin
      if (state_q == JrPick) taken_q <= '0;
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
        retire_erase_q <= record.rtype == JrnlErase;
        retire_count_q <= record.b[EraseCountWidth-1:0];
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
  assign retire_erase_o = retire_erase_q;
  assign retire_count_o = retire_count_q;

  // ---------------------------------------------------------------------------
  // Window of units read ahead, each in its own scratch slot

  logic [Window-1:0] slot_full_q;
  seq_t              slot_key_q[Window];
  lba_t              slot_serial_q[Window];
  window_t           load_slot_q;
  window_t           scan_q;
  logic              best_valid_q;
  window_t           best_q;
  seq_t              best_key_q;
  logic              replayed_q;
  lba_t              last_serial_q;
  seq_t              last_key_q;
  dram_addr_t        records_base_q;

  ppa_fields_t unit_at;
  logic window_full;
  logic window_empty;
  logic free_any;
  window_t free_slot;
  logic drain;
  logic better;

  assign unit_at      = ppa_fields_t'(unit_ppa_i);
  assign window_full  = slot_full_q == '1;
  assign window_empty = slot_full_q == '0;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int k = Window - 1; k >= 0; k--) begin
      if (!slot_full_q[k]) begin
        free_any  = 1'b1;
        free_slot = window_t'(k);
      end
    end
  end

  // Replay starts when the window is full or no unit is left to read
  assign drain  = !unit_valid_i && units_done_i;
  assign pick_last = better ? scan_q : best_q;
  assign better = slot_full_q[scan_q] && (!best_valid_q || (slot_key_q[scan_q] < best_key_q));

  // The copy of a failed program that still reads OK repeats its spare and is not replayed twice. Serials start
  // again from 0 after a reset, so the sequence must match too.
  assign repeat_unit = replayed_q && (slot_serial_q[best_q] == last_serial_q) && (best_key_q == last_key_q);

  always_ff @(posedge clk_i) begin
    if ((state_q == JrFlash) && beat_valid_i && (beat_i.tag == TagJournal) && !beat_i.header) begin
      slot_key_q[load_slot_q]    <= beat_i.spare.seq;
      slot_serial_q[load_slot_q] <= beat_i.spare.lba;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= JrIdle;
      sysop_valid_o  <= 1'b0;
      sysop_o        <= '0;
      asked_q        <= '0;
      in_flight_q    <= '0;
      slot_full_q    <= '0;
      load_slot_q    <= '0;
      scan_q         <= '0;
      best_valid_q   <= 1'b0;
      best_q         <= '0;
      best_key_q     <= '0;
      replayed_q     <= 1'b0;
      last_serial_q  <= '0;
      last_key_q     <= '0;
      records_base_q <= '0;
    end else begin
      if (sysop_valid_o && sysop_ready_i) sysop_valid_o <= 1'b0;
      in_flight_q <= in_flight_q + ((ask && dram_req_ready_i) ? ($clog2(Burst) + 1)'(Burst) : '0) -
                     ($clog2(Burst) + 1)'(my_word);
      if (ask && dram_req_ready_i) asked_q <= asked_q + (RecordWidth + 1)'(Burst);
      unique case (state_q)
        JrIdle: begin
          if (start_i) begin
            state_q     <= JrUnit;
            slot_full_q <= '0;
            replayed_q  <= 1'b0;
          end
        end

        JrUnit: begin
          if (unit_valid_i && free_any) begin
            sysop_valid_o      <= 1'b1;
            sysop_o            <= '0;
            sysop_o.opcode     <= FopRead;
            sysop_o.die        <= unit_at.die;
            sysop_o.block      <= unit_at.block;
            sysop_o.page       <= unit_at.page;
            sysop_o.unit_mask  <= DiePageUnits'(1) << {unit_at.plane, unit_at.unit};
            sysop_o.dram_base  <= unit_base_i + (dram_addr_t'(free_slot) << UnitShift);
            sysop_o.tag        <= TagJournal;
            load_slot_q        <= free_slot;
            state_q            <= JrFlash;
          end else if (window_full || (drain && !window_empty)) begin
            scan_q       <= '0;
            best_valid_q <= 1'b0;
            state_q      <= JrPick;
          end else if (drain) begin
            state_q <= JrDone;
          end
        end

        // A unit that does not read OK gives no records and takes no slot
        JrFlash: begin
          if (beat_valid_i && (beat_i.tag == TagJournal) && !beat_i.header) begin
            slot_full_q[load_slot_q] <= beat_i.result == FopOk;
            state_q                  <= JrUnit;
          end
        end

        // One slot a cycle, lowest spare sequence wins
        JrPick: begin
          if (better) begin
            best_valid_q <= 1'b1;
            best_q       <= scan_q;
            best_key_q   <= slot_key_q[scan_q];
          end
          scan_q <= scan_q + 1'b1;
          if (scan_q == window_t'(Window - 1)) begin
            asked_q        <= '0;
            records_base_q <= unit_base_i + (dram_addr_t'(pick_last) << UnitShift);
            state_q        <= JrRecords;
          end
        end

        JrRecords: begin
          if (repeat_unit || ((taken_q == (RecordWidth + 1)'(Records)) && !head_valid_q)) begin
            slot_full_q[best_q] <= 1'b0;
            replayed_q          <= 1'b1;
            last_serial_q       <= slot_serial_q[best_q];
            last_key_q          <= best_key_q;
            state_q             <= JrUnit;
          end
        end

        JrDone: begin
          if (start_i) begin
            state_q     <= JrUnit;
            slot_full_q <= '0;
            replayed_q  <= 1'b0;
          end
        end

        default: state_q <= JrIdle;
      endcase
    end
  end

  assign unit_pop_o = (state_q == JrUnit) && unit_valid_i && free_any;
  assign exhausted_o = (state_q == JrDone) && !head_valid_q;

  always_comb begin
    dram_req_o      = '0;
    dram_req_o.addr = records_base_q + (dram_addr_t'(asked_q) << 5);
    dram_req_o.len  = 8'(Burst - 1);
    dram_req_o.id   = DramLocalIdWidth'(NumStreams + 1);
  end

  assign dram_req_valid_o = ask;

  logic unused_journal;
  assign unused_journal = ^{dram_r_i.id, dram_r_i.resp, dram_r_i.last, record.zero_high, record.zero_low,
                            record.c, record.a[31:SbIdWidth], record.b[31:DieWidth+PlaneWidth], beat_i.unit,
                            beat_i.last, beat_i.plane_result, beat_i.spare.stype, beat_i.spare.stream,
                            beat_i.spare.flags, beat_i.spare.aux, beat_i.die};

  `HSW_ASSERT(PopOnlyHead, pop_i |-> head_valid_q)
  `HSW_ASSERT(PickFromFullWindow, (state_q == JrPick) |-> (slot_full_q != '0))
  `HSW_ASSERT(LoadIntoFreeSlot, (state_q == JrFlash) |-> !slot_full_q[load_slot_q])
  `HSW_ASSERT_HANDSHAKE(SysopHandshake, sysop_valid_o, sysop_ready_i, sysop_o)

endmodule
