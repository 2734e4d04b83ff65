// Checkpoint engine
//
// A checkpoint fixes C, has the map cache cleaned, copies the superblock table to its DRAM image and hands two copies
// of the map table, the image and the bad-block table to the system stream. Once everything up to C_end is durable
// it programs two copies of the checkpoint record and then an anchor record that points at both (hsw_ckpt_anchor),
// and finally releases the system superblocks that closed at or before C. Host traffic keeps running throughout, and
// only one checkpoint runs at a time.
module hsw_checkpoint
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Triggers
    input  logic        format_start_i,
    input  logic [31:0] gen_floor_i,
    input  logic        format_busy_i,
    output logic        format_busy_o,
    input  logic        request_i,
    input  logic        host_write_i,
    input  logic        rebuild_start_i,
    input  logic        anchor_load_valid_i,
    input  anchor_pos_t anchor_load_i,

    // Plane retirements, as the journal takes them
    input  logic        retire_valid_i,
    input  retire_rec_t retire_i,

    // Status
    output logic        busy_o,
    output logic        done_o,
    output logic [15:0] count_o,
    output seq_t        last_c_o,
    output logic [31:0] anchor_gen_o,
    output logic        anchor_pair_o,

    // Sequences and durability
    input  seq_t seq_cur_i,
    input  logic trim_walk_valid_i,
    input  seq_t trim_walk_seq_i,
    input  seq_t all_durable_i,
    output logic pad_req_o,

    // Map clean
    output logic           clean_valid_o,
    input  logic           clean_ready_i,
    output map_clean_req_t clean_o,
    input  logic           clean_done_i,

    // Superblock table
    output logic      dump_valid_o,
    output sb_id_t    dump_sb_o,
    input  logic      dump_rsp_valid_i,
    input  sb_entry_t dump_rsp_i,
    output logic      release_valid_o,
    input  logic      release_ready_i,
    output sb_id_t    release_sb_o,

    // System stream
    output logic          sys_req_valid_o,
    input  logic          sys_req_ready_i,
    output sys_unit_req_t sys_req_o,
    input  logic          sys_cpl_valid_i,
    input  sys_unit_cpl_t sys_cpl_i,

    // System ops
    output logic        sysop_valid_o,
    input  logic        sysop_ready_i,
    output sysop_req_t  sysop_o,
    input  logic        sysop_beat_valid_i,
    input  sysop_beat_t sysop_beat_i,

    // DRAM client
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i,
    input  axi_b_t    dram_b_i,

    // Anchor superblock with no good plane left
    output logic exc_valid_o,
    output exc_t exc_o
);

  `include "hsw_assert.svh"

  // Staging layout under CKPT_BASE: table image, record unit, anchor unit. The image area holds the largest table.
  localparam int unsigned SbtUnits = 32;
  localparam int unsigned UnitBytes = 4096;
  localparam int unsigned UnitBursts = 8;
  localparam int unsigned TableUnitWidth = $clog2(SbtUnits + 1);
  localparam dram_addr_t RecordOffset = dram_addr_t'(SbtUnits) * dram_addr_t'(UnitBytes);
  localparam dram_addr_t AnchorOffset = RecordOffset + dram_addr_t'(UnitBytes);
  localparam int unsigned MaxSbs = 48;
  localparam int unsigned SbCountOutWidth = $clog2(MaxSbs + 1);
  localparam int unsigned DumpDepth = 8;
  localparam int unsigned ReleaseDepth = 64;
  localparam logic [31:0] RecordMagic = 32'h4853_5743;
  localparam logic [31:0] AnchorMagic = 32'h4853_5741;
  localparam int unsigned WindowMax = 16;
  localparam int unsigned WindowCountWidth = $clog2(WindowMax + 1);
  localparam int unsigned WindowEntryWidth = SbIdWidth + DieWidth + PlaneWidth;

  typedef enum logic [4:0] {
    CkptIdle,
    CkptSeq,
    CkptClean,
    CkptCleanWait,
    CkptDump,
    CkptUnits,
    CkptDurable,
    CkptRecordWrite,
    CkptRecordUnit,
    CkptAnchorWrite,
    CkptAnchor,
    CkptRelease
  } ckpt_state_e;

  ckpt_state_e state_q;
  logic        enter;

  // Generation of the checkpoint in progress, and the anchor step's end
  logic [31:0] gen_next;
  logic        anchor_done;
  logic        anchor_placed;

  // Superblock table and bad-block table units, 128 superblocks each, for the configured geometry only
  logic [TableUnitWidth-1:0] table_units;

  assign table_units = TableUnitWidth'(({1'b0, cfg_i.blocks_per_plane} + (BlockWidth + 2)'(127)) >> 7);

  // ---------------------------------------------------------------------------
  // Triggers
  logic                  format_armed_q;
  logic                  format_seen_q;
  logic                  pend_format_q;
  logic                  pend_other_q;
  logic                  run_format_q;
  logic [CountWidth-1:0] writes_q;
  logic                  periodic_due;
  logic                  start;

  assign periodic_due = cfg_i.ckpt_periodic && (cfg_i.ckpt_interval != '0) && (writes_q >= cfg_i.ckpt_interval);
  assign start = (state_q == CkptIdle) && (pend_format_q || pend_other_q) && !format_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_armed_q <= 1'b0;
      format_seen_q  <= 1'b0;
      pend_format_q  <= 1'b0;
      pend_other_q   <= 1'b0;
      run_format_q   <= 1'b0;
      writes_q       <= '0;
    end else begin
      if (format_start_i) begin
        format_armed_q <= 1'b1;
        format_seen_q  <= 1'b0;
      end else if (format_armed_q) begin
        if (format_busy_i) begin
          format_seen_q <= 1'b1;
        end else if (format_seen_q) begin
          format_armed_q <= 1'b0;
          pend_format_q  <= 1'b1;
        end
      end

      if (start) begin
        pend_format_q <= 1'b0;
        pend_other_q  <= 1'b0;
        run_format_q  <= pend_format_q;
        writes_q      <= '0;
      end else begin
        if (request_i || rebuild_start_i || periodic_due) pend_other_q <= 1'b1;
        if (host_write_i && writes_q != '1) writes_q <= writes_q + 1'b1;
      end
      if (format_start_i) pend_other_q <= 1'b0;
    end
  end

  assign format_busy_o = format_armed_q || pend_format_q || (run_format_q && state_q != CkptIdle);

  // ---------------------------------------------------------------------------
  // C, C_end and the durability wait, with 64-bit compares split over two cycles
  seq_t       seq_snap_q;
  seq_t       trim_snap_q;
  logic       trim_snap_valid_q;
  logic [1:0] step_q;
  logic       trim_hi_lt_q;
  logic       trim_hi_eq_q;
  logic       trim_lo_lt_q;
  seq_t       c_q;
  seq_t       c_end_q;
  logic       durable_hi_gt_q;
  logic       durable_hi_eq_q;
  logic       durable_lo_ge_q;
  logic       durable_q;
  logic       restart;

  always_ff @(posedge clk_i) begin
    if (start || restart) begin
      seq_snap_q        <= seq_cur_i;
      trim_snap_q       <= trim_walk_seq_i - 1'b1;
      trim_snap_valid_q <= trim_walk_valid_i;
    end
    trim_hi_lt_q <= trim_snap_q[SeqWidth-1:32] < seq_snap_q[SeqWidth-1:32];
    trim_hi_eq_q <= trim_snap_q[SeqWidth-1:32] == seq_snap_q[SeqWidth-1:32];
    trim_lo_lt_q <= trim_snap_q[31:0] < seq_snap_q[31:0];
    if (state_q == CkptSeq && step_q == 2'd2) begin
      c_q <= (trim_snap_valid_q && (trim_hi_lt_q || (trim_hi_eq_q && trim_lo_lt_q))) ? trim_snap_q : seq_snap_q;
    end
    durable_hi_gt_q <= all_durable_i[SeqWidth-1:32] > c_end_q[SeqWidth-1:32];
    durable_hi_eq_q <= all_durable_i[SeqWidth-1:32] == c_end_q[SeqWidth-1:32];
    durable_lo_ge_q <= all_durable_i[31:0] >= c_end_q[31:0];
    durable_q       <= durable_hi_gt_q || (durable_hi_eq_q && durable_lo_ge_q);
  end

  assign pad_req_o = (state_q == CkptDurable) && !durable_q;

  // ---------------------------------------------------------------------------
  // Planes retired from C until the record is written. The bad-block units can copy their bits although the planes
  // were good at C and may hold newer data below the failure, so the record lists them and rebuild still reads
  // them. A longer list than the record holds starts the checkpoint over with a new C.
  logic                                          window_open;
  logic [WindowCountWidth-1:0]                   window_count_q;
  logic [WindowMax-1:0][WindowEntryWidth-1:0]    window_q;
  logic                                          window_over_q;

  assign window_open = state_q inside {CkptSeq, CkptClean, CkptCleanWait, CkptDump, CkptUnits, CkptDurable};
  assign restart     = (state_q == CkptDurable) && (step_q == 2'd3) && durable_q && window_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
      window_over_q  <= 1'b0;
      window_q       <= '0;
    end else if (enter && state_q == CkptSeq) begin
      window_count_q <= '0;
      window_over_q  <= 1'b0;
    end else if (window_open && retire_valid_i) begin
      if (window_count_q == WindowCountWidth'(WindowMax)) begin
        window_over_q <= 1'b1;
      end else begin
        window_q[window_count_q[WindowCountWidth-2:0]] <= {retire_i.sb, retire_i.die, retire_i.plane};
        window_count_q <= window_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map clean of the whole LBA range
  // The taken request is registered before the step moves on, because the ready comes through the top's clean
  // arbiter late in the cycle. Valid drops with it, so the clean is asked for once.
  logic clean_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_taken_q <= 1'b0;
    end else begin
      clean_taken_q <= clean_valid_o && clean_ready_i;
    end
  end

  assign clean_valid_o = (state_q == CkptClean) && !clean_taken_q;
  assign clean_o = '{first: '0, last: cfg_i.lba_count - 1'b1};

  // ---------------------------------------------------------------------------
  // DRAM staging
  logic                    write_start;
  dram_addr_t              write_base;
  logic [8:0]              write_bursts;
  logic [11:0]             word_index;
  logic                    word_valid;
  logic                    word_ready;
  logic [AxiDataWidth-1:0] word;
  logic                    write_done;
  logic                    write_single;
  logic                    row_read;
  dram_addr_t              row_addr;
  logic                    row_valid;
  logic [AxiDataWidth-1:0] row_data;
  logic                    row_write;
  logic [AxiDataWidth-1:0] row_word;

  hsw_ckpt_dram u_dram (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_start_i   (write_start),
      .write_single_i  (write_single),
      .write_base_i    (write_base),
      .write_bursts_i  (write_bursts),
      .word_index_o    (word_index),
      .word_valid_i    (word_valid),
      .word_ready_o    (word_ready),
      .word_i          (word),
      .write_done_o    (write_done),
      .read_start_i    (row_read),
      .read_addr_i     (row_addr),
      .read_valid_o    (row_valid),
      .read_data_o     (row_data),
      .dram_req_valid_o(dram_req_valid_o),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (dram_req_o),
      .dram_w_valid_o  (dram_w_valid_o),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (dram_w_o),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i),
      .dram_b_i        (dram_b_i)
  );

  always_comb begin
    write_base   = cfg_i.ckpt_base;
    write_bursts = 9'(table_units) << 3;
    if (state_q == CkptRecordWrite) begin
      write_base   = cfg_i.ckpt_base + RecordOffset;
      write_bursts = 9'(UnitBursts);
    end else if (state_q == CkptAnchorWrite) begin
      write_base   = cfg_i.ckpt_base + AnchorOffset;
      write_bursts = 9'(UnitBursts);
    end else if (state_q == CkptAnchor) begin
      write_base   = row_addr;
      write_bursts = 9'd1;
    end
  end

  assign write_single = state_q == CkptAnchor;
  assign write_start = (enter && (state_q == CkptDump || state_q == CkptRecordWrite || state_q == CkptAnchorWrite)) ||
                       row_write;

  // ---------------------------------------------------------------------------
  // Superblock table dump, with system superblocks closed at or before C picked out for release
  logic                      dump_more_q;
  sb_id_t                    dump_next_q;
  logic [2:0]                dump_flight_q;
  logic                      dump_req_q;
  sb_id_t                    dump_req_sb_q;
  logic                      entry_valid;
  sb_entry_t                 entry;
  logic                      entry_pop;
  logic [$clog2(DumpDepth):0] entry_count;
  logic                      entry_ready;
  logic                      dump_issue;
  sb_id_t                    dump_last;

  assign dump_last  = sb_id_t'({table_units, 7'd0} - 1'b1);
  assign dump_issue = (state_q == CkptDump) && dump_more_q &&
      ((($clog2(DumpDepth) + 1)'(dump_flight_q) + entry_count) < ($clog2(DumpDepth) + 1)'(DumpDepth - 1));

  // The table read is registered, because the issue decision is too deep to reach the table RAMs in the same cycle
  assign dump_valid_o = dump_req_q;
  assign dump_sb_o = dump_req_sb_q;

  always_ff @(posedge clk_i) begin
    if (dump_issue) dump_req_sb_q <= dump_next_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_more_q   <= 1'b0;
      dump_next_q   <= '0;
      dump_flight_q <= '0;
      dump_req_q    <= 1'b0;
    end else begin
      dump_req_q <= dump_issue;
      if (enter && state_q == CkptDump) begin
        dump_more_q <= 1'b1;
        dump_next_q <= '0;
      end else if (dump_issue) begin
        dump_next_q <= dump_next_q + 1'b1;
        if (dump_next_q == dump_last) dump_more_q <= 1'b0;
      end
      dump_flight_q <= dump_flight_q + 3'(dump_issue) - 3'(dump_rsp_valid_i);
    end
  end

  hsw_fifo #(
      .Width($bits(sb_entry_t)),
      .Depth(DumpDepth)
  ) u_dump_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(dump_rsp_valid_i),
      .push_ready_o(entry_ready),
      .push_data_i (dump_rsp_i),
      .pop_valid_o (entry_valid),
      .pop_ready_i (entry_pop),
      .pop_data_o  (entry),
      .count_o     (entry_count)
  );

  assign entry_pop = (state_q == CkptDump) && word_ready && entry_valid;

  // Release candidates
  logic   cand_q;
  sb_id_t cand_sb_q;
  logic   cand_hi_lt_q;
  logic   cand_hi_eq_q;
  logic   cand_lo_le_q;
  logic   release_push;
  logic   release_push_ready;
  logic   release_q_valid;
  logic [$clog2(ReleaseDepth):0] release_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= 1'b0;
    end else begin
      cand_q <= dump_rsp_valid_i && (state_q == CkptDump) && dump_rsp_i.stream == StreamSys &&
          dump_rsp_i.state == SbClosed;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_sb_q    <= dump_rsp_i.sb;
    cand_hi_lt_q <= dump_rsp_i.close_seq[SeqWidth-1:32] < c_q[SeqWidth-1:32];
    cand_hi_eq_q <= dump_rsp_i.close_seq[SeqWidth-1:32] == c_q[SeqWidth-1:32];
    cand_lo_le_q <= dump_rsp_i.close_seq[31:0] <= c_q[31:0];
  end

  // A full queue drops the candidate, which the next checkpoint finds again. A checkpoint that starts over dumps
  // the table again, so the queue is emptied then too.
  assign release_push = cand_q && (cand_hi_lt_q || (cand_hi_eq_q && cand_lo_le_q)) && release_push_ready;

  hsw_fifo #(
      .Width(SbIdWidth),
      .Depth(ReleaseDepth)
  ) u_release_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start || restart),
      .push_valid_i(release_push),
      .push_ready_o(release_push_ready),
      .push_data_i (cand_sb_q),
      .pop_valid_o (release_q_valid),
      .pop_ready_i (release_valid_o && release_ready_i),
      .pop_data_o  (release_sb_o),
      .count_o     (release_count)
  );

  assign release_valid_o = (state_q == CkptRelease) && release_q_valid;

  // ---------------------------------------------------------------------------
  // Units to the system stream
  logic                                units_start;
  logic                                units_record;
  logic                                units_busy;
  logic                                units_done;
  ppa_t          [1:0]                 record_ppa;
  logic          [SbCountOutWidth-1:0] sb_count;
  sb_id_t        [MaxSbs-1:0]          sb_list;
  logic          [CountWidth-1:0]      map_units;

  assign map_units = CountWidth'(({1'b0, cfg_i.lba_count} + 33'd1023) >> 10);
  assign units_start = enter && (state_q == CkptUnits || state_q == CkptRecordUnit);
  assign units_record = state_q == CkptRecordUnit;

  hsw_ckpt_units #(
      .MaxSbs(MaxSbs)
  ) u_units (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (units_start),
      .record_i       (units_record),
      .map_units_i    (map_units),
      .table_units_i  (CountWidth'(table_units)),
      .map_base_i     (cfg_i.map_base),
      .sbt_base_i     (cfg_i.ckpt_base),
      .bbt_base_i     (cfg_i.bbt_base),
      .record_base_i  (cfg_i.ckpt_base + RecordOffset),
      .c_i            (c_q),
      .gen_i          (gen_next),
      .busy_o         (units_busy),
      .done_o         (units_done),
      .record_ppa_o   (record_ppa),
      .sb_count_o     (sb_count),
      .sb_list_o      (sb_list),
      .sys_req_valid_o(sys_req_valid_o),
      .sys_req_ready_i(sys_req_ready_i),
      .sys_req_o      (sys_req_o),
      .sys_cpl_valid_i(sys_cpl_valid_i),
      .sys_cpl_i      (sys_cpl_i)
  );

  // ---------------------------------------------------------------------------
  // Anchor placement, which also keeps the generation, LAST_C and the count of checkpoints
  hsw_ckpt_anchor u_anchor (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .format_start_i     (format_start_i),
      .gen_floor_i        (gen_floor_i),
      .anchor_load_valid_i(anchor_load_valid_i),
      .anchor_load_i      (anchor_load_i),
      .start_i            (enter && state_q == CkptAnchor),
      .c_i                (c_q),
      .done_o             (anchor_done),
      .placed_o           (anchor_placed),
      .count_o            (count_o),
      .last_c_o           (last_c_o),
      .gen_o              (anchor_gen_o),
      .gen_next_o         (gen_next),
      .pair_o             (anchor_pair_o),
      .row_read_o         (row_read),
      .row_addr_o         (row_addr),
      .row_valid_i        (row_valid),
      .row_data_i         (row_data),
      .row_write_o        (row_write),
      .row_word_o         (row_word),
      .row_write_done_i   (write_done),
      .sysop_valid_o      (sysop_valid_o),
      .sysop_ready_i      (sysop_ready_i),
      .sysop_o            (sysop_o),
      .sysop_beat_valid_i (sysop_beat_valid_i),
      .sysop_beat_i       (sysop_beat_i),
      .exc_valid_o        (exc_valid_o),
      .exc_o              (exc_o)
  );

  // Record and anchor words
  logic [AxiDataWidth-1:0] record_word;
  logic [AxiDataWidth-1:0] anchor_word;
  logic [2:0][AxiDataWidth-1:0] list_words;
  logic [1:0][AxiDataWidth-1:0] window_words;

  always_comb begin
    list_words = '0;
    for (int k = 0; k < MaxSbs; k++) begin
      if (k < int'(sb_count)) list_words[k/16][(k%16)*16+:16] = 16'(sb_list[k]);
    end
    window_words = '0;
    for (int k = 0; k < WindowMax; k++) begin
      if (k < int'(window_count_q)) window_words[k/8][(k%8)*32+:32] = 32'(window_q[k]);
    end
    unique case (word_index[6:0])
      7'd0: record_word = {c_end_q, c_q, 32'(table_units), 32'(table_units), map_units, RecordMagic};
      7'd1: begin
        record_word = {32'(cfg_i.pages_per_block), 32'(cfg_i.blocks_per_plane), 32'(cfg_i.dies_per_channel),
                       32'(cfg_i.channels), 32'(window_count_q), cfg_i.lba_count, gen_next, 32'(sb_count)};
      end
      7'd2: record_word = list_words[0];
      7'd3: record_word = list_words[1];
      7'd4: record_word = list_words[2];
      7'd5: record_word = window_words[0];
      7'd6: record_word = window_words[1];
      default: record_word = '0;
    endcase
    anchor_word = '0;
    if (word_index[6:0] == 7'd0) begin
      anchor_word = {c_end_q, c_q, record_ppa[1], record_ppa[0], gen_next, AnchorMagic};
    end
  end

  // Image word of one table entry
  logic [AxiDataWidth-1:0] image_word;

  always_comb begin
    image_word = '0;
    image_word[2:0] = entry.state;
    image_word[9:8] = entry.stream;
    image_word[31:16] = entry.erase_count;
    image_word[127:64] = entry.open_seq;
    image_word[191:128] = entry.close_seq;
  end

  always_comb begin
    word_valid = 1'b1;
    word = '0;
    unique case (state_q)
      CkptDump: begin
        word_valid = entry_valid;
        word = image_word;
      end
      CkptRecordWrite: word = record_word;
      CkptAnchor: word = row_word;
      default: word = anchor_word;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Steps
  ckpt_state_e state_d;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CkptIdle: if (start) state_d = CkptSeq;
      CkptSeq: if (step_q == 2'd2) state_d = CkptClean;
      CkptClean: if (clean_taken_q) state_d = CkptCleanWait;
      CkptCleanWait: if (clean_done_i) state_d = CkptDump;
      CkptDump: if (write_done && !dump_more_q) state_d = CkptUnits;
      CkptUnits: if (units_done) state_d = CkptDurable;
      CkptDurable: if (restart) state_d = CkptSeq; else if (step_q == 2'd3 && durable_q) state_d = CkptRecordWrite;
      CkptRecordWrite: if (write_done) state_d = CkptRecordUnit;
      CkptRecordUnit: if (units_done) state_d = CkptAnchorWrite;
      CkptAnchorWrite: if (write_done) state_d = CkptAnchor;
      // Without an anchor the previous checkpoint stays the valid one, so nothing is released
      CkptAnchor: if (anchor_done) state_d = anchor_placed ? CkptRelease : CkptIdle;
      CkptRelease: if (!release_q_valid) state_d = CkptIdle;
      default: state_d = CkptIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CkptIdle;
      enter   <= 1'b0;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      enter   <= state_d != state_q;
      if (state_d != state_q) begin
        step_q <= '0;
      end else if (step_q != 2'd3) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_end_q <= '0;
      done_o  <= 1'b0;
    end else begin
      if (state_q == CkptUnits && units_done) c_end_q <= seq_cur_i;
      done_o <= (state_q == CkptRelease && !release_q_valid) || (state_q == CkptAnchor && anchor_done && !anchor_placed);
    end
  end

  assign busy_o = state_q != CkptIdle;

  logic unused_signals;
  assign unused_signals = ^{units_busy, release_count, entry_ready, cfg_i, word_index[11:7], entry.sb, retire_i.page};

  // Checks
  `HSW_ASSERT(DumpFifoNoOverflow, dump_rsp_valid_i |-> entry_ready)
  `HSW_ASSERT(CandidateFromDump, cand_q |-> $past(dump_rsp_valid_i && state_q == CkptDump))
  `HSW_ASSERT(DumpOnlyWhenDumping, dump_rsp_valid_i |-> state_q == CkptDump)
  `HSW_ASSERT(CleanDoneExpected, clean_done_i |-> state_q == CkptCleanWait)
  `HSW_ASSERT(OpBeatExpected, sysop_beat_valid_i |-> state_q == CkptAnchor)
  `HSW_ASSERT(NoFormatWhileBusy, format_start_i |-> state_q == CkptIdle)
  `HSW_ASSERT(NoLoadWhileBusy, anchor_load_valid_i |-> state_q == CkptIdle)
  `HSW_ASSERT_HANDSHAKE(ReleaseHandshake, release_valid_o, release_ready_i, release_sb_o)
  `HSW_ASSERT_KNOWN(CleanDoneKnown, clean_done_i)

endmodule
