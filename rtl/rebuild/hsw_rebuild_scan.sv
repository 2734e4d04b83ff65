// Page verdicts, anchor candidates and superblock headers of the rebuild scans
//
// Beats of the walker's reads pass through here one at a time. We keep, per channel, whether the page read back
// anything but erased, the first run of checkpoint units in it and the header units seen so far, and give the walker
// its verdict at the last beat of each read. The anchor with the highest generation is kept as it passes, and of the
// headers that planes and dies give for one superblock the link RAM keeps the one with the highest open sequence.
module hsw_rebuild_scan
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Step in progress
    input logic clear_i,
    input logic anchor_i,
    input logic parts_i,
    input logic header_i,

    // Beats, registered by the caller, with the walker's position of their die
    input logic                      walk_beat_i,
    input logic                      beat_unit_i,
    input sysop_beat_t               beat_i,
    input logic [ChannelWidth-1:0]   beat_channel_i,
    input sb_id_t                    beat_sb_i,
    input logic [PageWidth-1:0]      beat_page_i,

    // Checkpoint in use
    input seq_t                  c_i,
    input logic [31:0]           generation_i,
    input logic [3:0][31:0]      part_units_i,
    input dram_addr_t            slot_base_i,

    // Verdict for the walker
    output logic                      live_o,
    output logic                      verdict_stop_o,
    output logic                      verdict_data_o,
    output logic [DiePageUnits-1:0]   verdict_mask_o,
    output dram_addr_t                verdict_base_o,
    output logic [UnitIndexWidth:0]   verdict_resume_o,

    // Best anchor
    output logic        best_valid_o,
    output logic [31:0] best_gen_o,
    output ppa_t        best_ppa_o,
    output logic [PageWidth:0] next_anchor_page_o,

    // Headers for the link RAM, written only over an older one
    output logic     head_read_o,
    output sb_id_t   head_read_sb_o,
    input  sb_link_t head_read_data_i,
    output logic     head_write_o,
    output sb_id_t   head_sb_o,
    output sb_link_t head_data_o
);

  `include "hsw_assert.svh"

  typedef enum logic [1:0] {
    RunNone,
    RunOpen,
    RunClosed
  } run_e;

  // ---------------------------------------------------------------------------
  // Page verdicts, one set of registers per channel

  logic [NumChannels-1:0] live_q;
  run_e [NumChannels-1:0] run_q;
  logic [NumChannels-1:0][1:0] run_part_q;
  logic [NumChannels-1:0][31:0] run_next_q;
  logic [NumChannels-1:0][DiePageUnits-1:0] run_mask_q;
  logic [NumChannels-1:0][UnitIndexWidth:0] run_resume_q;


  logic ckpt_unit;
  logic [1:0] unit_part;
  logic [31:0] unit_index;
  logic live_next;
  run_e run_next;
  logic [1:0] part_next;
  logic [31:0] index_next;
  logic [DiePageUnits-1:0] mask_next;
  logic [UnitIndexWidth:0] resume_next;

  // A part unit must carry the anchored checkpoint's C and generation
  assign unit_part  = beat_i.spare.flags[1:0];
  assign unit_index = 32'(beat_i.spare.lba[CkptIndexWidth-1:0]);
  assign ckpt_unit  = (beat_i.result == FopOk) && (beat_i.spare.stype == SpareCheckpoint) &&
                      (beat_i.spare.seq == c_i) && (beat_i.spare.flags <= 3'(CkptPartBbt)) &&
                      (beat_i.spare.lba[LbaWidth-1:CkptIndexWidth] == generation_i[CkptGenWidth-1:0]) &&
                      (unit_index < part_units_i[unit_part]);

  always_comb begin
    live_next   = live_q[beat_channel_i];
    run_next    = run_q[beat_channel_i];
    part_next   = run_part_q[beat_channel_i];
    index_next  = run_next_q[beat_channel_i];
    mask_next   = run_mask_q[beat_channel_i];
    resume_next = run_resume_q[beat_channel_i];
    if (beat_unit_i && (beat_i.tag == TagSpare)) begin
      if (beat_i.result != FopErased) live_next = 1'b1;
      // First run of consecutive units of one part, in unit order
      if (parts_i) begin
        unique case (run_next)
          RunNone: begin
            if (ckpt_unit) begin
              run_next   = RunOpen;
              part_next  = unit_part;
              index_next = unit_index + 1'b1;
              mask_next  = DiePageUnits'(1) << beat_i.unit;
            end
          end
          RunOpen: begin
            if (ckpt_unit && (unit_part == part_next) && (unit_index == index_next)) begin
              index_next = index_next + 1'b1;
              mask_next[beat_i.unit] = 1'b1;
            end else begin
              run_next    = RunClosed;
              resume_next = {1'b0, beat_i.unit};
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Every page of both anchor superblocks is read, erased or not
  assign verdict_stop_o = !live_next && !anchor_i;
  assign live_o         = live_next;
  assign verdict_data_o = parts_i && (run_next != RunNone);
  assign verdict_mask_o = mask_next;
  assign verdict_base_o = slot_base_i + dram_addr_t'({beat_i.die, RunSlotShift'(0)});
  assign verdict_resume_o = (run_next == RunClosed) ? resume_next : (UnitIndexWidth + 1)'(DiePageUnits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      run_q        <= {NumChannels{RunNone}};
      run_part_q   <= '0;
      run_next_q   <= '0;
      run_mask_q   <= '0;
      run_resume_q <= '0;
    end else if (walk_beat_i) begin
      if (beat_i.last) begin
        live_q[beat_channel_i] <= 1'b0;
        run_q[beat_channel_i]  <= RunNone;
      end else begin
        live_q[beat_channel_i]       <= live_next;
        run_q[beat_channel_i]        <= run_next;
        run_part_q[beat_channel_i]   <= part_next;
        run_next_q[beat_channel_i]   <= index_next;
        run_mask_q[beat_channel_i]   <= mask_next;
        run_resume_q[beat_channel_i] <= resume_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Anchor candidates: the readable anchor unit with the highest generation

  logic best_valid_q;
  logic [31:0] best_gen_q;
  ppa_t best_ppa_q;
  logic anchor_better;

  assign anchor_better = anchor_i && beat_unit_i && (beat_i.tag == TagSpare) &&
                         (beat_i.result == FopOk) && (beat_i.spare.stype == SpareAnchor) &&
                         (!best_valid_q || (beat_i.spare.lba > best_gen_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
      best_gen_q   <= '0;
      best_ppa_q   <= '0;
    end else if (clear_i) begin
      best_valid_q <= 1'b0;
    end else if (anchor_better) begin
      best_valid_q <= 1'b1;
      best_gen_q   <= beat_i.spare.lba;
      best_ppa_q   <= {beat_sb_i, beat_page_i, beat_i.die, beat_i.unit};
    end
  end

  // Next anchor page: one above the highest page of the best anchor's superblock whose unit 0 on some plane of some
  // die holds an anchor or reads torn. A failed anchor program reads back torn and uses up its page. We do not count
  // any other unreadable unit, because a bad plane can read that way on every page.
  logic [AnchorSuperblocks-1:0] used_valid_q;
  logic [AnchorSuperblocks-1:0][PageWidth-1:0] used_page_q;
  logic anchor_used;
  logic best_sb;

  assign anchor_used = anchor_i && beat_unit_i && (beat_i.tag == TagSpare) &&
                       (((beat_i.result == FopOk) && (beat_i.spare.stype == SpareAnchor)) ||
                        ((beat_i.result != FopErased) && (beat_i.spare.stype == SpareTorn))) &&
                       (beat_sb_i < sb_id_t'(AnchorSuperblocks));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_valid_q <= '0;
      used_page_q  <= '0;
    end else if (clear_i) begin
      used_valid_q <= '0;
    end else if (anchor_used && (!used_valid_q[beat_sb_i[0]] || (beat_page_i > used_page_q[beat_sb_i[0]]))) begin
      used_valid_q[beat_sb_i[0]] <= 1'b1;
      used_page_q[beat_sb_i[0]]  <= beat_page_i;
    end
  end

  assign best_sb          = best_ppa_q[SbOffsetWidth];
  assign next_anchor_page_o = {1'b0, used_page_q[best_sb]} + (PageWidth + 1)'(1);

  // ---------------------------------------------------------------------------
  // Superblock headers: unit u of a plane holds header bits [24u+23:24u]

  logic [NumChannels-1:0][2:0][SpareAuxWidth-1:0] head_aux_q;
  logic [NumChannels-1:0][2:0] head_seen_q;
  logic head_unit;
  logic head_done;
  logic [1:0] unit_in_plane;
  sb_header_t header;

  assign unit_in_plane = beat_i.unit[1:0];
  assign head_unit = header_i && beat_unit_i && (beat_i.tag == TagSpare) &&
                     (beat_i.result == FopOk) && (beat_i.spare.stype != SpareTorn) &&
                     (beat_i.spare.stype != SpareAnchor) && (beat_sb_i >= sb_id_t'(AnchorSuperblocks));
  assign head_done = head_unit && (unit_in_plane == 2'd3) && (&head_seen_q[beat_channel_i]);
  assign header = sb_header_t'({beat_i.spare.aux, head_aux_q[beat_channel_i][2], head_aux_q[beat_channel_i][1],
                                head_aux_q[beat_channel_i][0]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_aux_q  <= '0;
      head_seen_q <= '0;
    end else if (beat_unit_i) begin
      if (head_unit && (unit_in_plane != 2'd3)) begin
        head_aux_q[beat_channel_i][unit_in_plane]  <= beat_i.spare.aux;
        head_seen_q[beat_channel_i][unit_in_plane] <= 1'b1;
      end else begin
        head_seen_q[beat_channel_i] <= '0;
      end
    end
  end

  sb_link_t header_link;

  always_comb begin
    header_link             = '0;
    header_link.valid       = 1'b1;
    header_link.stream      = beat_i.spare.stream;
    header_link.erase_count = header.erase_count;
    header_link.prev_sb     = header.prev_sb;
    header_link.open_seq    = header.open_seq;
    header_link.next_sb     = SbNone;
  end

  // Keep the newest header
  //
  // A plane retired in an earlier life of the superblock still holds that life's page 0, so dies can disagree. We read
  // the entry back, compare a cycle later and write only a higher open sequence. Headers can arrive in consecutive
  // cycles from different channels, and the RAM returns old data on a read beside a write, so the last write is
  // bypassed.
  logic     cand_valid_q;
  sb_id_t   cand_sb_q;
  sb_link_t cand_q;
  logic     last_valid_q;
  sb_id_t   last_sb_q;
  sb_link_t last_q;
  sb_link_t stored;
  logic     cand_newer;

  assign stored     = (last_valid_q && (last_sb_q == cand_sb_q)) ? last_q : head_read_data_i;
  assign cand_newer = cand_valid_q && (!stored.valid || (cand_q.open_seq > stored.open_seq));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_sb_q    <= '0;
      cand_q       <= '0;
      last_valid_q <= 1'b0;
      last_sb_q    <= '0;
      last_q       <= '0;
    end else begin
      cand_valid_q <= head_done;
      if (head_done) begin
        cand_sb_q <= beat_sb_i;
        cand_q    <= header_link;
      end
      last_valid_q <= cand_newer;
      if (cand_newer) begin
        last_sb_q <= cand_sb_q;
        last_q    <= cand_q;
      end
    end
  end

  assign head_read_o    = head_done;
  assign head_read_sb_o = beat_sb_i;
  assign head_write_o   = cand_newer;
  assign head_sb_o      = cand_sb_q;
  assign head_data_o    = cand_q;

  assign best_valid_o = best_valid_q;
  assign best_gen_o   = best_gen_q;
  assign best_ppa_o   = best_ppa_q;

  logic unused_scan;
  assign unused_scan = ^{header.zero, beat_i.plane_result, beat_i.header, stored, generation_i[31:CkptGenWidth]};

  `HSW_ASSERT(HeadersOnlyInHeaderStep, head_done |-> header_i)

endmodule
