// Merge of the stream images by sequence
//
// Each stream reader offers its next data entry newer than the checkpoint. Once every stream that is not exhausted
// has one, we send the lowest sequence to the map engine as a SET and take the next from that stream. Within a
// stream placement order is sequence order, so this applies every record in sequence order. A reader that waits for
// its next image offers nothing, so the merge waits with it.
module hsw_rebuild_merge
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                          start_i,
    input  logic [NumStreams-1:0]         chain_valid_i,
    input  sb_id_t [NumStreams-1:0]       chain_tail_i,
    input  logic [NumStreams-1:0]         built_i,
    output logic [NumStreams-1:0]         freed_o,
    input  logic [AreaCount-1:0]          footer_found_i,
    input  seq_t                          c_i,
    input  logic [PageWidth:0]            pages_i,
    input  logic [NumDies-1:0]            dies_i,
    input  dram_addr_t                    scratch_base_i,
    input  dram_addr_t                    bbt_base_i,
    input  dram_addr_t                    table_base_i,
    input  dram_addr_t                    journal_base_i,
    output logic                          busy_o,
    output logic                          done_o,
    output seq_t                          max_seq_o,
    output logic [31:0]                   sets_o,

    // Map engine
    output logic         set_valid_o,
    input  logic         set_ready_i,
    output map_set_req_t set_o,

    // Journal unit reads
    output logic        sysop_valid_o,
    input  logic        sysop_ready_i,
    output sysop_req_t  sysop_o,
    input  logic        beat_valid_i,
    input  sysop_beat_t beat_i,

    // Link RAM
    output logic     link_rd_valid_o,
    input  logic     link_gnt_i,
    output sb_id_t   link_rd_sb_o,
    input  sb_link_t link_rd_data_i,

    // DRAM reads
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

  logic running_q;
  logic [NumStreams-1:0] exhausted;
  logic [NumStreams-1:0] head_valid;
  logic [NumStreams-1:0] pop;
  lba_t [NumStreams-1:0] head_lba;
  ppa_t [NumStreams-1:0] head_ppa;
  seq_t [NumStreams-1:0] head_seq;
  seq_t [NumStreams-1:0] stream_max;
  logic [NumStreams-1:0] link_req;
  logic [NumStreams-1:0] link_gnt;
  sb_id_t [NumStreams-1:0] link_sb;
  localparam int unsigned Readers = NumStreams + 2;
  localparam int unsigned ReaderJournal = NumStreams;
  localparam int unsigned ReaderRetire = NumStreams + 1;

  logic [Readers-1:0] req_valid;
  logic [Readers-1:0] req_ready;
  dram_req_t [Readers-1:0] req;

  // The system stream's heads are journal units, which the journal reader turns into records
  logic [NumStreams-1:0] stream_exhausted;
  logic [NumStreams-1:0] stream_valid;
  logic [NumStreams-1:0] stream_pop;
  lba_t [NumStreams-1:0] stream_lba;
  ppa_t [NumStreams-1:0] stream_ppa;
  seq_t [NumStreams-1:0] stream_seq;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    hsw_rebuild_stream #(
        .ReadId (DramLocalIdWidth'(s + 1)),
        .Stream (2'(s)),
        .Journal(s == int'(StreamSys))
    ) u_stream (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (start_i),
        .chain_valid_i   (chain_valid_i[s]),
        .chain_tail_i    (chain_tail_i[s]),
        .built_i         (built_i[s]),
        .freed_o         (freed_o[s]),
        .footer_found_i  (footer_found_i),
        .c_i             (c_i),
        .pages_i         (pages_i),
        .dies_i          (dies_i),
        .scratch_base_i  (scratch_base_i),
        .bbt_base_i      (bbt_base_i),
        .exhausted_o     (stream_exhausted[s]),
        .valid_o         (stream_valid[s]),
        .pop_i           (stream_pop[s]),
        .lba_o           (stream_lba[s]),
        .ppa_o           (stream_ppa[s]),
        .seq_o           (stream_seq[s]),
        .max_seq_o       (stream_max[s]),
        .link_req_o      (link_req[s]),
        .link_gnt_i      (link_gnt[s]),
        .link_sb_o       (link_sb[s]),
        .link_data_i     (link_rd_data_i),
        .dram_req_valid_o(req_valid[s]),
        .dram_req_ready_i(req_ready[s]),
        .dram_req_o      (req[s]),
        .dram_r_valid_i  (dram_r_valid_i),
        .dram_r_i        (dram_r_i)
    );
  end

  for (genvar s = 0; s < int'(StreamSys); s++) begin : g_data_head
    assign exhausted[s]  = stream_exhausted[s];
    assign head_valid[s] = stream_valid[s];
    assign head_lba[s]   = stream_lba[s];
    assign head_ppa[s]   = stream_ppa[s];
    assign head_seq[s]   = stream_seq[s];
    assign stream_pop[s] = pop[s];
  end

  logic journal_unit_pop;
  logic retire_head;
  logic retire_valid;
  logic retire_ready;
  sb_id_t retire_sb;
  logic [DieWidth+PlaneWidth-1:0] retire_plane;
  logic retire_erase;
  erase_count_t retire_count;
  logic retire_idle;

  hsw_rebuild_journal u_journal (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .c_i             (c_i),
      .unit_base_i     (journal_base_i),
      .exhausted_o     (exhausted[StreamSys]),
      .unit_valid_i    (stream_valid[StreamSys]),
      .unit_ppa_i      (stream_ppa[StreamSys]),
      .unit_pop_o      (journal_unit_pop),
      .units_done_i    (stream_exhausted[StreamSys]),
      .valid_o         (head_valid[StreamSys]),
      .pop_i           (pop[StreamSys]),
      .lba_o           (head_lba[StreamSys]),
      .ppa_o           (head_ppa[StreamSys]),
      .seq_o           (head_seq[StreamSys]),
      .retire_head_o   (retire_head),
      .retire_valid_o  (retire_valid),
      .retire_sb_o     (retire_sb),
      .retire_plane_o  (retire_plane),
      .retire_erase_o  (retire_erase),
      .retire_count_o  (retire_count),
      .sysop_valid_o   (sysop_valid_o),
      .sysop_ready_i   (sysop_ready_i),
      .sysop_o         (sysop_o),
      .beat_valid_i    (beat_valid_i),
      .beat_i          (beat_i),
      .dram_req_valid_o(req_valid[ReaderJournal]),
      .dram_req_ready_i(req_ready[ReaderJournal]),
      .dram_req_o      (req[ReaderJournal]),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i)
  );

  assign stream_pop[StreamSys] = journal_unit_pop;

  // Retirements above C set their bits in the loaded bad-block table, and erases their counts in the loaded
  // superblock table

  hsw_rebuild_retire #(
      .ReadId(RetireDramId)
  ) u_retire (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bbt_base_i      (bbt_base_i),
      .table_base_i    (table_base_i),
      .rec_valid_i     (retire_valid),
      .rec_ready_o     (retire_ready),
      .rec_sb_i        (retire_sb),
      .rec_plane_i     (retire_plane),
      .rec_erase_i     (retire_erase),
      .rec_count_i     (retire_count),
      .idle_o          (retire_idle),
      .dram_req_valid_o(req_valid[ReaderRetire]),
      .dram_req_ready_i(req_ready[ReaderRetire]),
      .dram_req_o      (req[ReaderRetire]),
      .dram_w_valid_o  (dram_w_valid_o),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (dram_w_o),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i)
  );

  logic unused_units;
  assign unused_units = ^{stream_lba[StreamSys], stream_seq[StreamSys]};

  // ---------------------------------------------------------------------------
  // Shared ports: the lowest reader asking wins; requests are held until taken, so none is lost

  logic [2:0] req_pick;
  logic [1:0] link_pick;

  always_comb begin
    req_pick  = '0;
    link_pick = '0;
    for (int s = Readers - 1; s >= 0; s--) begin
      if (req_valid[s]) req_pick = 3'(s);
    end
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (link_req[s]) link_pick = 2'(s);
    end
  end

  // A request once shown stays on the port until taken
  logic req_lock_q;
  logic [2:0] req_owner_q;
  logic [2:0] req_owner;

  assign req_owner        = req_lock_q ? req_owner_q : req_pick;
  assign dram_req_valid_o = req_valid != '0;

  always_comb begin
    dram_req_o = '0;
    for (int s = 0; s < Readers; s++) begin
      if (req_owner == 3'(s)) dram_req_o = req[s];
    end
  end

  always_comb begin
    req_ready = '0;
    req_ready[req_owner] = dram_req_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_lock_q  <= 1'b0;
      req_owner_q <= '0;
    end else begin
      req_lock_q  <= dram_req_valid_o && !dram_req_ready_i;
      req_owner_q <= req_owner;
    end
  end

  always_comb begin
    link_gnt = '0;
    link_gnt[link_pick] = (link_req != '0) && link_gnt_i;
  end

  assign link_rd_valid_o = link_req != '0;
  assign link_rd_sb_o    = link_sb[link_pick];

  // ---------------------------------------------------------------------------
  // Lowest sequence of the four heads, in two rounds

  seq_t max_all;

  always_comb begin
    max_all = stream_max[0];
    for (int s = 1; s < NumStreams; s++) begin
      if (stream_max[s] > max_all) max_all = stream_max[s];
    end
  end

  logic decide;
  logic retire_win;
  logic [1:0] low_a;
  logic [1:0] low_b;
  logic [1:0] winner;

  always_comb begin
    low_a = (!head_valid[1] || (head_valid[0] && (head_seq[0] < head_seq[1]))) ? 2'd0 : 2'd1;
    low_b = (!head_valid[3] || (head_valid[2] && (head_seq[2] < head_seq[3]))) ? 2'd2 : 2'd3;
    if (!head_valid[low_b]) begin
      winner = low_a;
    end else if (!head_valid[low_a]) begin
      winner = low_b;
    end else begin
      winner = (head_seq[low_a] < head_seq[low_b]) ? low_a : low_b;
    end
  end

  // A retirement at the head of the system stream goes to the fold, and only once it is the lowest
  assign retire_win = (winner == 2'(StreamSys)) && retire_head;
  assign decide     = running_q && ((head_valid | exhausted) == '1) && (head_valid != '0) &&
                      (!set_valid_o || set_ready_i) && (!retire_win || retire_ready);

  always_comb begin
    pop = '0;
    pop[winner] = decide;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      set_valid_o <= 1'b0;
      set_o       <= '0;
      sets_o      <= '0;
      done_o      <= 1'b0;
      max_seq_o   <= '0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        running_q <= 1'b1;
        sets_o    <= '0;
      end
      if (set_valid_o && set_ready_i) set_valid_o <= 1'b0;
      if (decide && !retire_win) begin
        set_valid_o <= 1'b1;
        set_o.lba   <= head_lba[winner];
        set_o.ppa   <= head_ppa[winner];
        sets_o      <= sets_o + 1'b1;
      end
      if (running_q && !start_i && (exhausted == '1) && !set_valid_o && retire_idle) begin
        running_q <= 1'b0;
        done_o    <= 1'b1;
        max_seq_o <= max_all;
      end
    end
  end

  assign busy_o = running_q;

  `HSW_ASSERT_HANDSHAKE(SetHandshake, set_valid_o, set_ready_i, set_o)
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT(OnePop, $onehot0(pop))
  `HSW_ASSERT(PopOnlyHead, (pop & ~head_valid) == '0)
  `HSW_ASSERT(FoldTakesRetirement, retire_valid |-> retire_ready)

endmodule
