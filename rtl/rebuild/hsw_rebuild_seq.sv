// Rebuild step sequencer
//
// We run the rebuild steps in order and own everything that only the steps themselves touch: the two single-unit
// reads that find the anchor and the checkpoint record, the DRAM reads of their words, the load and presence check
// of the checkpoint parts, the walker settings of each walk, and the status. The units that do the work report done, and we
// start the next step.
module hsw_rebuild_seq
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Control and status
    input  logic        start_i,
    output logic        busy_o,
    output logic        done_o,
    output logic        failed_o,
    output logic [3:0]  info_o,
    output logic [31:0] cycles_o,
    output rebuild_step_e step_o,
    output sb_id_t clear_index_o,
    output logic [NumDies-1:0] dies_o,

    // Checkpoint found
    output seq_t             c_o,
    output seq_t             c_end_o,
    output logic [31:0]      generation_o,
    output logic [3:0][31:0] part_units_o,

    // Walker settings
    output logic                          walk_start_o,
    output logic [NumDies-1:0]            walk_dies_o,
    input  sb_id_t                        image_sb_i,
    input  logic [NumDies-1:0]            image_dies_i,
    output logic                          walk_identity_o,
    output logic [SbIdWidth:0]            walk_count_o,
    output sb_id_t [ListSlots-1:0]        list_o,
    output logic [PageWidth:0]            walk_pages_o,
    output logic [DiePageUnits-1:0]       walk_mask_o,
    input  logic                          walk_finished_i,

    // Bad-block rows for the walker, read from BBT_BASE between the requests of other units
    input  logic                          row_need_i,
    input  sb_id_t                        row_sb_i,
    input  logic                          row_other_i,
    output logic                          row_show_o,
    output logic                          row_valid_o,
    output bad_mask_t                     row_o,

    // Anchor candidate
    input logic        best_valid_i,
    input logic [31:0] best_gen_i,
    input ppa_t        best_ppa_i,

    // Single-unit reads on the system-op port, and their beats
    output logic        direct_valid_o,
    output sysop_req_t  direct_o,
    input  logic        sysop_ready_i,
    input  logic        direct_done_i,
    input  sysop_beat_t beat_i,
    input  logic        beat_valid_i,
    output logic        beat_ready_o,
    output logic [NumDies-1:0] slot_busy_o,

    // Word reads from DRAM
    output logic       dram_busy_o,
    output logic       dram_req_valid_o,
    input  logic       dram_req_ready_i,
    output dram_req_t  dram_req_o,
    output logic       dram_w_valid_o,
    input  logic       dram_w_ready_i,
    output axi_w_t     dram_w_o,
    input  logic       dram_r_valid_i,
    input  axi_r_t     dram_r_i,
    input  logic       dram_b_valid_i,

    // Step ends
    input logic order_done_i,
    input logic footer_busy_i,
    input logic image_done_i,
    input logic merge_done_i,
    input logic set_idle_i,
    input logic count_done_i,
    input logic place_done_i,
    input logic ckpt_done_i,
    input seq_t max_seq_i,

    // Clean of the whole map, the sequence load, the anchor hand-over and the checkpoint start
    output logic           clean_valid_o,
    input  logic           clean_ready_i,
    output map_clean_req_t clean_o,
    input  logic           clean_done_i,
    output logic           seq_load_valid_o,
    output seq_t           seq_load_o,
    output logic           anchor_valid_o,
    output logic           ckpt_start_o
);

  `include "hsw_assert.svh"

  localparam int unsigned UnitShift = 12;
  localparam int unsigned RecordWords = 7;
  localparam int unsigned WindowMax = 16;
  localparam int unsigned WindowEntryWidth = SbIdWidth + DieWidth + PlaneWidth;
  localparam int unsigned WordIndexWidth = 3;

  rebuild_step_e state_q;
  logic [3:0] channels_q;
  logic [3:0] dies_q;
  logic [SbIdWidth:0] clear_q;
  logic walk_start_q;
  logic [NumDies-1:0] walk_dies_q;
  logic walk_identity_q;
  logic [SbIdWidth:0] walk_count_q;
  sb_id_t [ListSlots-1:0] list_q;
  logic [PageWidth:0] walk_pages_q;
  logic [DiePageUnits-1:0] walk_mask_q;
  logic direct_valid_q;
  sysop_req_t direct_q;
  seq_t c_q;
  seq_t c_end_q;
  logic [31:0] generation_q;
  ppa_t record_ppa_q;
  logic record_second_q;
  logic [3:0][31:0] part_units_q;
  ppa_fields_t best_at;

  assign best_at = ppa_fields_t'(best_ppa_i);

  logic presence_ready;
  logic presence_done;
  logic presence_ok;
  logic presence_busy;
  logic presence_req_valid;
  dram_req_t presence_req;
  logic rd_req_valid_q;
  dram_addr_t rd_addr_q;
  logic [7:0] rd_len_q;
  logic rd_busy_q;
  logic [WordIndexWidth-1:0] rd_word_q;
  logic rd_done;
  logic [AxiDataWidth-1:0] word0_q;
  logic [AxiDataWidth-1:0] word1_q;
  logic [1:0][AxiDataWidth-1:0] window_words_q;


  // Row reads use an ID of their own, so their beat is told apart from the others
  localparam logic [DramLocalIdWidth-1:0] RowId = RowDramId;
  localparam int unsigned RowShift = 5;

  logic row_beat;
  logic row_req_q;
  logic row_lock_q;
  dram_addr_t row_addr_q;

  assign row_beat    = dram_r_valid_i && (dram_r_i.id[DramLocalIdWidth-1:0] == RowId);
  assign row_show_o  = row_req_q && (row_lock_q || (!presence_req_valid && !row_other_i));
  assign row_valid_o = row_beat;

  // Planes the record lists as retired after C stay readable, although the loaded table marks them
  bad_mask_t row_keep_q;
  bad_mask_t row_keep;
  logic [31:0] window_count;

  assign window_count = word1_q[127:96];

  always_comb begin
    row_keep = '0;
    for (int k = 0; k < WindowMax; k++) begin
      logic [WindowEntryWidth-1:0] entry;
      entry = window_words_q[k/8][(k%8)*32+:WindowEntryWidth];
      if ((32'(k) < window_count) && (entry[WindowEntryWidth-1-:SbIdWidth] == row_sb_i))
        row_keep[entry[DieWidth+PlaneWidth-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_need_i) row_keep_q <= row_keep;
  end

  assign row_o = bad_mask_t'(dram_r_i.data) & ~row_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_req_q  <= 1'b0;
      row_lock_q <= 1'b0;
      row_addr_q <= '0;
    end else begin
      if (row_need_i) begin
        row_req_q  <= 1'b1;
        row_addr_q <= cfg_i.bbt_base + (dram_addr_t'(row_sb_i) << RowShift);
      end else if (row_show_o && dram_req_ready_i) begin
        row_req_q <= 1'b0;
      end
      row_lock_q <= row_show_o && !dram_req_ready_i;
    end
  end

  assign rd_done          = rd_busy_q && dram_r_valid_i && !row_beat && dram_r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q      <= '0;
      word0_q        <= '0;
      word1_q        <= '0;
      window_words_q <= '0;
      list_q         <= '0;
    end else if (state_q == StClear) begin
      word1_q        <= '0;
      window_words_q <= '0;
    end else if (!rd_busy_q) begin
      rd_word_q <= '0;
    end else if (dram_r_valid_i && !row_beat) begin
      rd_word_q <= rd_word_q + 1'b1;
      unique case (rd_word_q)
        3'd0: word0_q <= dram_r_i.data;
        3'd1: word1_q <= dram_r_i.data;
        3'd5: window_words_q[0] <= dram_r_i.data;
        3'd6: window_words_q[1] <= dram_r_i.data;
        default: begin
          for (int i = 0; i < ListWordEntries; i++) begin
            list_q[{2'(rd_word_q - 3'd2), 4'(i)}] <= dram_r_i.data[16*i+:SbIdWidth];
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequencer

  logic direct_ok_q;
  logic clean_valid_q;
  logic [31:0] list_count;
  logic done_q;
  logic failed_q;
  logic [3:0] info_q;
  logic [31:0] cycles_q;

  logic record_ok;
  ppa_fields_t record_fields;
  ppa_fields_t second_fields;
  logic record_retry;

  assign list_count    = word1_q[31:0];
  assign record_ok     = (word0_q[31:0] == RecordMagic) && (word0_q[191:128] == c_q) &&
                         (list_count <= ListMax) && (window_count <= WindowMax) &&
                         (word1_q[63:32] == generation_q) &&
                         (word1_q[95:64] == cfg_i.lba_count);

  // The drive's geometry as its checkpoint record gives it. Any other one would place the footers, headers and
  // replayed units on other blocks and pages, so we fail before the parts reach DRAM.
  logic geometry_ok;

  assign geometry_ok   = (word1_q[159:128] == 32'(cfg_i.channels)) &&
                         (word1_q[191:160] == 32'(cfg_i.dies_per_channel)) &&
                         (word1_q[223:192] == 32'(cfg_i.blocks_per_plane)) &&
                         (word1_q[255:224] == 32'(cfg_i.pages_per_block));
  assign record_fields = ppa_fields_t'(dram_r_i.data[95:64]);
  assign second_fields = ppa_fields_t'(record_ppa_q);

  // The anchor names both copies of the record, and the second is read when the first fails
  assign record_retry = !record_second_q &&
                        ((state_q == StRecordRead && direct_done_i && !(!beat_i.header && (beat_i.result == FopOk) &&
                          (beat_i.spare.stype == SpareCheckpoint) && (beat_i.spare.flags == 3'(CkptPartRecord)) &&
                          (beat_i.spare.seq == c_q))) ||
                         (state_q == StRecordWords && rd_done && !record_ok));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      clear_q         <= '0;
      walk_start_q    <= 1'b0;
      direct_valid_q  <= 1'b0;
      direct_q        <= '0;
      direct_ok_q     <= 1'b0;
      clean_valid_q   <= 1'b0;
      rd_req_valid_q  <= 1'b0;
      rd_addr_q       <= '0;
      rd_len_q        <= '0;
      rd_busy_q       <= 1'b0;
      walk_dies_q     <= '0;
      walk_identity_q <= 1'b0;
      walk_count_q    <= '0;
      walk_pages_q    <= '0;
      walk_mask_q     <= '0;
      c_q             <= '0;
      c_end_q         <= '0;
      generation_q    <= '0;
      record_ppa_q    <= '0;
      record_second_q <= 1'b0;
      part_units_q    <= '0;
      done_q          <= 1'b0;
      failed_q        <= 1'b0;
      info_q          <= '0;
      cycles_q        <= '0;
      channels_q      <= '0;
      dies_q          <= '0;
    end else begin
      done_q       <= 1'b0;
      failed_q     <= 1'b0;
      walk_start_q <= 1'b0;
      if (state_q != StIdle) cycles_q <= cycles_q + 1'b1;
      if (direct_valid_q && sysop_ready_i) direct_valid_q <= 1'b0;
      if (rd_req_valid_q && dram_req_ready_i) rd_req_valid_q <= 1'b0;
      if (rd_done) rd_busy_q <= 1'b0;
      if (direct_done_i && !beat_i.header) direct_ok_q <= beat_i.result == FopOk;

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q    <= StClear;
            clear_q    <= '0;
            cycles_q   <= '0;
            info_q     <= '0;
            channels_q <= cfg_i.channels;
            dies_q     <= cfg_i.dies_per_channel;
          end
        end

        // Anchor superblocks on every die, unit 0 of each plane, page 0 up to the first erased page
        StClear: begin
          clear_q <= clear_q + 1'b1;
          if (clear_q == (SbIdWidth + 1)'(NumSuperblocks - 1)) begin
            state_q         <= StAnchorWalk;
            walk_start_q    <= 1'b1;
            walk_dies_q     <= dies_in_use(channels_q, dies_q);
            walk_identity_q <= 1'b1;
            walk_count_q    <= (SbIdWidth + 1)'(AnchorSuperblocks);
            walk_pages_q    <= cfg_i.pages_per_block;
            walk_mask_q     <= 16'h1111;
          end
        end

        StAnchorWalk: begin
          if (walk_finished_i) begin
            if (best_valid_i) begin
              state_q        <= StAnchorRead;
              direct_valid_q <= 1'b1;
              direct_q       <= '0;
              direct_q.opcode    <= FopRead;
              direct_q.die       <= best_at.die;
              direct_q.block     <= best_at.block;
              direct_q.page      <= best_at.page;
              direct_q.unit_mask <= DiePageUnits'(1) << best_ppa_i[UnitIndexWidth-1:0];
              direct_q.dram_base <= cfg_i.rebuild_base + (dram_addr_t'(ScratchAnchor) << UnitShift);
              direct_q.tag       <= TagDirect;
            end else begin
              state_q <= StFail;
              info_q  <= InfoNoAnchor;
            end
          end
        end

        StAnchorRead: begin
          if (direct_done_i) begin
            if (!beat_i.header && (beat_i.result == FopOk)) begin
              state_q        <= StAnchorWord;
              rd_req_valid_q <= 1'b1;
              rd_busy_q      <= 1'b1;
              rd_addr_q      <= cfg_i.rebuild_base + (dram_addr_t'(ScratchAnchor) << UnitShift);
              rd_len_q       <= '0;
            end else begin
              state_q <= StFail;
              info_q  <= InfoNoAnchor;
            end
          end
        end

        StAnchorWord: begin
          if (rd_done) begin
            if ((dram_r_i.data[31:0] == AnchorMagic) && (dram_r_i.data[63:32] == best_gen_i)) begin
              state_q      <= StRecordRead;
              generation_q <= dram_r_i.data[63:32];
              record_ppa_q    <= dram_r_i.data[127:96];
              record_second_q <= 1'b0;
              c_q          <= dram_r_i.data[191:128];
              c_end_q      <= dram_r_i.data[255:192];
              direct_valid_q     <= 1'b1;
              direct_q           <= '0;
              direct_q.opcode    <= FopRead;
              direct_q.die       <= record_fields.die;
              direct_q.block     <= record_fields.block;
              direct_q.page      <= record_fields.page;
              direct_q.unit_mask <= DiePageUnits'(1) << dram_r_i.data[64+:UnitIndexWidth];
              direct_q.dram_base <= cfg_i.rebuild_base + (dram_addr_t'(ScratchRecord) << UnitShift);
              direct_q.tag       <= TagDirect;
            end else begin
              state_q <= StFail;
              info_q  <= InfoNoAnchor;
            end
          end
        end

        StRecordRead: begin
          if (record_retry) begin
            record_second_q    <= 1'b1;
            direct_valid_q     <= 1'b1;
            direct_q           <= '0;
            direct_q.opcode    <= FopRead;
            direct_q.die       <= second_fields.die;
            direct_q.block     <= second_fields.block;
            direct_q.page      <= second_fields.page;
            direct_q.unit_mask <= DiePageUnits'(1) << record_ppa_q[UnitIndexWidth-1:0];
            direct_q.dram_base <= cfg_i.rebuild_base + (dram_addr_t'(ScratchRecord) << UnitShift);
            direct_q.tag       <= TagDirect;
          end else if (direct_done_i) begin
            if (!beat_i.header && (beat_i.result == FopOk) && (beat_i.spare.stype == SpareCheckpoint) &&
                (beat_i.spare.flags == 3'(CkptPartRecord)) && (beat_i.spare.seq == c_q)) begin
              state_q        <= StRecordWords;
              rd_req_valid_q <= 1'b1;
              rd_busy_q      <= 1'b1;
              rd_addr_q      <= cfg_i.rebuild_base + (dram_addr_t'(ScratchRecord) << UnitShift);
              rd_len_q       <= 8'(RecordWords - 1);
            end else begin
              state_q <= StFail;
              info_q  <= InfoCheckpoint;
            end
          end
        end

        // Checkpoint units of C in the listed system superblocks, each read into its place
        StRecordWords: begin
          if (record_retry) begin
            state_q            <= StRecordRead;
            record_second_q    <= 1'b1;
            direct_valid_q     <= 1'b1;
            direct_q           <= '0;
            direct_q.opcode    <= FopRead;
            direct_q.die       <= second_fields.die;
            direct_q.block     <= second_fields.block;
            direct_q.page      <= second_fields.page;
            direct_q.unit_mask <= DiePageUnits'(1) << record_ppa_q[UnitIndexWidth-1:0];
            direct_q.dram_base <= cfg_i.rebuild_base + (dram_addr_t'(ScratchRecord) << UnitShift);
            direct_q.tag       <= TagDirect;
          end else if (rd_done && record_ok && geometry_ok) begin
            state_q         <= StPartsClear;
            part_units_q[0] <= word0_q[63:32];
            part_units_q[1] <= word0_q[95:64];
            part_units_q[2] <= word0_q[127:96];
          end else if (rd_done && record_ok) begin
            state_q <= StFail;
            info_q  <= InfoGeometry;
          end else if (rd_done) begin
            state_q <= StFail;
            info_q  <= InfoCheckpoint;
          end
        end

        StPartsClear: begin
          if (presence_ready) begin
            state_q         <= StPartsWalk;
            walk_start_q    <= 1'b1;
            walk_identity_q <= 1'b0;
            walk_count_q    <= (SbIdWidth + 1)'(list_count);
            walk_mask_q     <= '1;
          end
        end

        StPartsWalk: begin
          if (walk_finished_i) state_q <= StPartsCheck;
        end

        // Page 0 of every block of every superblock
        StPartsCheck: begin
          if (presence_done && presence_ok) begin
            state_q         <= StHeaderWalk;
            walk_start_q    <= 1'b1;
            walk_identity_q <= 1'b1;
            walk_count_q    <= cfg_i.blocks_per_plane;
            walk_pages_q    <= (PageWidth + 1)'(1);
          end else if (presence_done) begin
            state_q <= StFail;
            info_q  <= InfoCheckpoint;
          end
        end

        StHeaderWalk: begin
          if (walk_finished_i) state_q <= StOrder;
        end

        // Footer reads, scans and the merge run together from here
        StOrder: begin
          if (order_done_i) begin
            state_q         <= StImage;
            walk_identity_q <= 1'b0;
            walk_count_q    <= (SbIdWidth + 1)'(1);
            walk_pages_q    <= cfg_i.pages_per_block;
            walk_mask_q     <= '1;
          end
        end

        StImage: begin
          if (image_done_i) state_q <= StFooterDrain;
        end

        StFooterDrain: begin
          if (!footer_busy_i) state_q <= StMerge;
        end

        StMerge: begin
          if (merge_done_i) state_q <= StSetDrain;
        end

        // Every SET has landed in the cache; now every dirty line goes back to the map table
        StSetDrain: begin
          if (set_idle_i) begin
            state_q       <= StClean;
            clean_valid_q <= 1'b1;
          end
        end

        StClean: begin
          if (clean_valid_q && clean_ready_i) clean_valid_q <= 1'b0;
          if (clean_done_i) state_q <= StCount;
        end

        StCount: begin
          if (count_done_i) state_q <= StPlace;
        end

        StPlace: begin
          if (place_done_i) state_q <= StSeqLoad;
        end

        StSeqLoad: state_q <= StCkpt;

        StCkpt: state_q <= StCkptWait;

        // Rebuild ends with the end of its checkpoint
        StCkptWait: begin
          if (ckpt_done_i) begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end
        end

        // A scan can fail while footer reads are still out, and a new start must not find them there
        StFail: begin
          if (!footer_busy_i) begin
            state_q  <= StIdle;
            failed_q <= 1'b1;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Sequence numbers continue above every sequence seen and above the checkpoint's end
  assign clean_valid_o    = clean_valid_q;
  assign clean_o.first    = '0;
  assign clean_o.last     = cfg_i.lba_count - 1'b1;
  assign seq_load_valid_o = state_q == StSeqLoad;
  assign anchor_valid_o   = state_q == StSeqLoad;
  assign ckpt_start_o     = state_q == StCkpt;
  assign seq_load_o       = (max_seq_i > c_end_q) ? max_seq_i : c_end_q;

  assign busy_o       = state_q != StIdle;
  assign done_o       = done_q;
  assign failed_o     = failed_q;
  assign info_o       = info_q;
  assign cycles_o     = cycles_q;
  assign c_o          = c_q;
  assign c_end_o      = c_end_q;
  assign generation_o = generation_q;

  assign step_o          = state_q;
  assign clear_index_o   = sb_id_t'(clear_q);
  assign dies_o          = dies_in_use(channels_q, dies_q);
  assign part_units_o    = part_units_q;
  assign walk_start_o    = walk_start_q;
  // The image step walks one superblock at a time, which the image unit picks
  assign walk_dies_o     = (state_q == StImage) ? image_dies_i : walk_dies_q;
  assign walk_identity_o = walk_identity_q;
  assign walk_count_o    = walk_count_q;
  always_comb begin
    list_o = list_q;
    if (state_q == StImage) list_o[0] = image_sb_i;
  end

  assign walk_pages_o    = walk_pages_q;
  assign walk_mask_o     = walk_mask_q;
  assign direct_valid_o  = direct_valid_q;
  assign direct_o        = direct_q;

  // ---------------------------------------------------------------------------
  // Presence of every checkpoint part unit, and the DRAM port shared with it


  hsw_rebuild_presence u_presence (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (state_q == StPartsClear),
      .check_i         (state_q == StPartsCheck),
      .part_units_i    (part_units_q[2:0]),
      .part_base_i     ({cfg_i.bbt_base, cfg_i.ckpt_base, cfg_i.map_base}),
      .c_i             (c_q),
      .generation_i    (generation_q),
      .base_i          (cfg_i.rebuild_base + (dram_addr_t'(1) << PresenceShift)),
      .slot_base_i     (cfg_i.rebuild_base + (dram_addr_t'(1) << RunSlotsShift)),
      .ready_o         (presence_ready),
      .done_o          (presence_done),
      .ok_o            (presence_ok),
      .busy_o          (presence_busy),
      .beat_valid_i    (beat_valid_i),
      .beat_i          (beat_i),
      .beat_ready_o    (beat_ready_o),
      .slot_busy_o     (slot_busy_o),
      .dram_req_valid_o(presence_req_valid),
      .dram_req_ready_i(dram_req_ready_i && !row_show_o),
      .dram_req_o      (presence_req),
      .dram_w_valid_o  (dram_w_valid_o),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (dram_w_o),
      .dram_r_valid_i  (dram_r_valid_i && presence_busy && !row_beat),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i)
  );

  always_comb begin
    dram_req_o      = '0;
    dram_req_o.addr = rd_addr_q;
    dram_req_o.len  = rd_len_q;
    if (presence_busy) dram_req_o = presence_req;
    if (row_show_o) begin
      dram_req_o      = '0;
      dram_req_o.addr = row_addr_q;
      dram_req_o.id   = RowId;
    end
  end

  assign dram_req_valid_o = rd_req_valid_q || presence_req_valid || row_show_o;
  assign dram_busy_o      = rd_busy_q || presence_busy;

  logic unused_seq;
  assign unused_seq = ^{dram_r_i.id, dram_r_i.resp, direct_ok_q, beat_i.plane_result, beat_i.tag,
                        beat_i.unit, beat_i.last, beat_i.die, beat_i.spare.lba, beat_i.spare.stream, beat_i.spare.aux,
                        word0_q[255:192], window_words_q, best_at.plane, best_at.unit, record_fields.plane,
                        record_fields.unit, second_fields.plane, second_fields.unit};

  `HSW_ASSERT(OneDramReadAtATime, rd_req_valid_q |-> rd_busy_q)
  `HSW_ASSERT(PresenceApartFromWordReads, !(presence_busy && rd_busy_q))
  `HSW_ASSERT(RowApartFromWordReads, !(row_req_q && rd_busy_q))
  `HSW_ASSERT(OneRowAtATime, row_need_i |-> !row_req_q)
  `HSW_ASSERT_HANDSHAKE(CleanHandshake, clean_valid_o, clean_ready_i, clean_o)
  `HSW_ASSERT_KNOWN(StepKnown, state_q)

endmodule
