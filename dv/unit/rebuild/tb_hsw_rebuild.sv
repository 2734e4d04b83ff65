// Testbench of hsw_rebuild against a die model behind the system-op port and a DRAM array
module tb_hsw_rebuild;
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int Channels = 2;
  localparam int DiesPerChannelUsed = 2;
  localparam int Pages = 8;
  localparam int Blocks = 64;
  localparam int LbaCount = 4096;
  localparam int MapUnits = LbaCount * 4 / 4096;
  localparam int SbtUnits = 32;
  localparam int BbtUnits = 32;
  localparam logic [39:0] MapBase = 40'h10_0000_0000;
  localparam logic [39:0] CkptBase = 40'h20_0000_0000;
  localparam logic [39:0] BbtBase = 40'h30_0000_0000;
  localparam logic [39:0] RebuildBase = 40'h40_0000_0000;
  localparam logic [39:0] BitmapBase = 40'h50_0000_0000;
  localparam logic [63:0] CheckpointC = 64'h0000_0001_0000_1000;
  localparam logic [63:0] CheckpointCEnd = 64'h0000_0001_0000_1100;
  localparam logic [63:0] OldC = 64'h0000_0001_0000_0500;
  localparam int NewestGeneration = 6;

  typedef struct {
    fop_result_e result;
    spare_t spare;
    logic [255:0] words[128];
  } flash_unit_t;

  typedef struct {
    sysop_req_t req;
    int ready_at;
  } op_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  logic start;
  logic busy;
  logic done;
  logic failed;
  logic [3:0] info;
  logic [31:0] cycles;
  seq_t c_found;
  seq_t c_end_found;
  logic [31:0] generation;
  logic [NumStreams-1:0] chain_valid;
  sb_id_t [NumStreams-1:0] chain_head;
  sb_id_t [NumStreams-1:0] chain_tail;
  logic link_rd_valid;
  sb_id_t link_rd_sb;
  sb_link_t link_rd_data;
  logic sysop_valid;
  logic sysop_ready;
  sysop_req_t sysop;
  logic sysop_beat_valid;
  logic sysop_beat_ready;
  sysop_beat_t sysop_beat;
  logic set_valid;
  logic set_ready;
  map_set_req_t set_req;
  seq_t max_seq;
  logic [31:0] sets;
  logic set_idle;
  logic clean_valid;
  logic clean_ready;
  map_clean_req_t clean;
  logic clean_done;
  logic seq_load_valid;
  seq_t seq_load;
  logic count_clear;
  logic count_clear_busy;
  logic recount;
  logic count_rec_valid;
  commit_rec_t count_rec;
  logic count_rec_credit;
  logic count_close_valid;
  sb_close_evt_t count_close;
  logic sb_load_valid;
  logic sb_load_ready;
  sb_entry_t sb_load;
  sb_load_e sb_load_place;
  anchor_pos_t anchor;
  logic anchor_valid;
  logic ckpt_start;
  logic ckpt_done;
  logic dram_req_valid;
  logic dram_req_ready;
  dram_req_t dram_req;
  logic dram_w_valid;
  logic dram_w_ready;
  axi_w_t dram_w;
  logic dram_r_valid;
  axi_r_t dram_r;
  logic dram_b_valid;
  axi_b_t dram_b;

  hsw_rebuild dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .start_i           (start),
      .busy_o            (busy),
      .done_o            (done),
      .failed_o          (failed),
      .info_o            (info),
      .cycles_o          (cycles),
      .c_o               (c_found),
      .c_end_o           (c_end_found),
      .generation_o      (generation),
      .seen_gen_o        (),
      .chain_valid_o     (chain_valid),
      .chain_head_o      (chain_head),
      .chain_tail_o      (chain_tail),
      .set_valid_o       (set_valid),
      .set_ready_i       (set_ready),
      .set_o             (set_req),
      .max_seq_o         (max_seq),
      .sets_o            (sets),
      .set_idle_i        (set_idle),
      .clean_valid_o     (clean_valid),
      .clean_ready_i     (clean_ready),
      .clean_o           (clean),
      .clean_done_i      (clean_done),
      .seq_load_valid_o  (seq_load_valid),
      .seq_load_o        (seq_load),
      .count_clear_o     (count_clear),
      .count_clear_busy_i(count_clear_busy),
      .recount_o         (recount),
      .count_rec_valid_o (count_rec_valid),
      .count_rec_o       (count_rec),
      .count_rec_credit_i(count_rec_credit),
      .count_close_valid_o(count_close_valid),
      .count_close_o     (count_close),
      .sb_load_valid_o   (sb_load_valid),
      .sb_load_ready_i   (sb_load_ready),
      .sb_load_o         (sb_load),
      .sb_load_place_o   (sb_load_place),
      .anchor_valid_o    (anchor_valid),
      .anchor_o          (anchor),
      .ckpt_start_o      (ckpt_start),
      .ckpt_done_i       (ckpt_done),
      .link_rd_valid_i   (link_rd_valid),
      .link_rd_sb_i      (link_rd_sb),
      .link_rd_data_o    (link_rd_data),
      .sysop_valid_o     (sysop_valid),
      .sysop_ready_i     (sysop_ready),
      .sysop_o           (sysop),
      .sysop_beat_valid_i(sysop_beat_valid),
      .sysop_beat_ready_o(sysop_beat_ready),
      .sysop_beat_i      (sysop_beat),
      .dram_req_valid_o  (dram_req_valid),
      .dram_req_ready_i  (dram_req_ready),
      .dram_req_o        (dram_req),
      .dram_w_valid_o    (dram_w_valid),
      .dram_w_ready_i    (dram_w_ready),
      .dram_w_o          (dram_w),
      .dram_r_valid_i    (dram_r_valid),
      .dram_r_i          (dram_r),
      .dram_b_valid_i    (dram_b_valid),
      .dram_b_i          (dram_b)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle;
  int errors;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Flash and DRAM contents

  flash_unit_t flash[logic [31:0]];  // keyed by PPA
  logic [255:0] dram[logic [39:0]];
  bit bad_plane[logic [31:0]];  // keyed by {block, die, plane}
  bit retired_plane[logic [31:0]];  // marked in the bad-block table, but still readable
  bit after_c_plane[logic [31:0]];  // retired after C, listed in the checkpoint record
  sb_link_t expect_link[Blocks];
  bit footer_whole[int];  // superblocks whose footer reads back whole
  int footer_slots[int];  // their data slots
  int dies_used[$];
  sb_state_e sbt_state[Blocks];
  logic [63:0] sbt_close[Blocks];

  function automatic logic [255:0] sbt_word(int sb);
    logic [255:0] w;
    w = '0;
    w[2:0] = sbt_state[sb];
    w[31:16] = 16'(sb * 3);
    w[191:128] = sbt_close[sb];
    w[255:192] = 64'hDEAD_0000_0000_0000 | 64'(sb);
    return w;
  endfunction

  function automatic logic [255:0] bbt_word(int sb);
    logic [255:0] w;
    w = '0;
    for (int d = 0; d < NumDies; d++)
      for (int p = 0; p < 4; p++)
        if (bad_plane.exists(plane_key(sb, d, p)) || retired_plane.exists(plane_key(sb, d, p))) w[d*4+p] = 1'b1;
    return w;
  endfunction

  // Map table of the checkpoint: unmapped, uncorrectable and mapped entries mixed, stored inverted as in DRAM
  function automatic logic [31:0] map_entry(int lba);
    if (lba % 5 == 0) return 32'hFFFF_FFFF;
    if (lba % 7 == 0) return 32'hFFFF_FFFE;
    return ppa_of(2 + lba % 40, (lba / 40) % Pages, dies_used[lba % 4], lba % 16);
  endfunction

  function automatic logic [255:0] map_word(int index, int word);
    logic [255:0] w;
    for (int k = 0; k < 8; k++) w[32*k+:32] = ~map_entry(index * 1024 + word * 8 + k);
    return w;
  endfunction

  function automatic logic [255:0] expected_word(int part, int index, int word);
    if (part == 0) return map_word(index, word);
    if (part == 1 && index == 0 && word < Blocks) return sbt_word(word);
    if (part == 2 && index == 0 && word < Blocks) return bbt_word(word);
    return part_word(part, index, word, CheckpointC);
  endfunction

  function automatic logic [31:0] ppa_of(int block, int page, int die, int unit);
    return {12'(block), 10'(page), 6'(die), 4'(unit)};
  endfunction

  function automatic logic [31:0] plane_key(int block, int die, int plane);
    return 32'((block << 8) | (die << 2) | plane);
  endfunction

  function automatic logic [255:0] part_word(int part, int index, int word, logic [63:0] c);
    return {c, 64'(part), 64'(index), 64'(word)};
  endfunction

  function automatic flash_unit_t make_cell(spare_type_e stype, stream_e stream, int flags, logic [31:0] lba,
                                      logic [63:0] seq);
    flash_unit_t funit;
    funit.result = FopOk;
    funit.spare = '0;
    funit.spare.stype = stype;
    funit.spare.stream = stream;
    funit.spare.flags = 3'(flags);
    funit.spare.lba = lba;
    funit.spare.seq = seq;
    for (int w = 0; w < 128; w++) funit.words[w] = '0;
    return funit;
  endfunction

  // System superblock writer: units in placement order over the dies in use
  int sys_block;
  int sys_offset;

  function automatic logic [31:0] next_sys_ppa();
    int page;
    int die_index;
    int unit;
    page = sys_offset / (16 * dies_used.size());
    die_index = (sys_offset / 16) % dies_used.size();
    unit = sys_offset % 16;
    sys_offset++;
    return ppa_of(sys_block, page, dies_used[die_index], unit);
  endfunction

  task automatic put_sys(flash_unit_t funit);
    flash[next_sys_ppa()] = funit;
  endtask

  // Part spares hold the generation's low bits above the index; the older checkpoint is one generation back
  function automatic logic [31:0] part_lba(int index, int gen);
    return {10'(gen), 22'(index)};
  endfunction

  task automatic put_part(int part, int index, logic [63:0] c);
    flash_unit_t funit;
    funit = make_cell(SpareCheckpoint, StreamSys, part, part_lba(index, (c == CheckpointC) ? NewestGeneration :
                                                                         NewestGeneration - 1), c);
    for (int w = 0; w < 128; w++) funit.words[w] = part_word(part, index, w, c);
    if (part == 1 && index == 0 && c == CheckpointC) begin
      for (int w = 0; w < Blocks; w++) funit.words[w] = sbt_word(w);
    end
    if (part == 2 && index == 0 && c == CheckpointC) begin
      for (int w = 0; w < Blocks; w++) funit.words[w] = bbt_word(w);
    end
    if (part == 0 && c == CheckpointC) begin
      for (int w = 0; w < 128; w++) funit.words[w] = map_word(index, w);
    end
    put_sys(funit);
  endtask

  task automatic put_journal(int serial);
    put_sys(make_cell(SpareJournal, StreamSys, 0, 32'(serial), 64'(serial)));
  endtask

  // Journal unit: records in sequence order, spare sequence that of the last record
  task automatic put_journal_records(int serial, logic [255:0] records[$]);
    flash_unit_t funit;
    logic [63:0] last_seq;
    last_seq = records[$][191:128];
    funit = make_cell(SpareJournal, StreamSys, 0, 32'(serial), last_seq);
    foreach (records[k]) funit.words[k] = records[k];
    put_sys(funit);
  endtask

  function automatic logic [255:0] journal_record(jrnl_type_e rtype, int a, int b, logic [63:0] seq);
    logic [255:0] w;
    w = '0;
    w[7:0] = rtype;
    w[63:32] = 32'(a);
    w[95:64] = 32'(b);
    w[191:128] = seq;
    return w;
  endfunction

  // Pads up to the end of the die-page, as a flush does
  task automatic pad_die_page();
    while (sys_offset % 16 != 0) put_sys(make_cell(SparePad, StreamSys, 0, 0, 0));
  endtask

  function automatic logic [255:0] anchor_word(int gen, logic [31:0] record_ppa, logic [63:0] c);
    logic [255:0] w;
    w = '0;
    w[31:0] = AnchorMagic;
    w[63:32] = 32'(gen);
    w[95:64] = record_ppa;
    w[191:128] = c;
    w[255:192] = c + 64'h100;
    return w;
  endfunction

  task automatic put_anchor(int block, int page, int die, int plane, int gen, logic [31:0] record_ppa,
                            logic [63:0] c);
    flash_unit_t funit;
    funit = make_cell(SpareAnchor, StreamSys, 0, 32'(gen), c);
    funit.words[0] = anchor_word(gen, record_ppa, c);
    flash[ppa_of(block, page, die, plane * 4)] = funit;
  endtask

  // Sequences rise in placement order within a superblock, and the stream in the low bits keeps streams apart
  function automatic logic [63:0] unit_seq(logic [63:0] open_seq, stream_e stream, int page, int die_index, int unit);
    return open_seq + 64'd4 + (64'(page * 64 + die_index * 16 + unit) << 2) + 64'(stream);
  endfunction

  // Header of a superblock on page 0 of every die, unit u of a plane holding bits [24u+23:24u]
  task automatic put_header(int block, stream_e stream, logic [63:0] open_seq, int prev, int erase_count,
                            bit skip_die3);
    sb_header_t header;
    header = '0;
    header.open_seq = open_seq;
    header.prev_sb = 12'(prev);
    header.erase_count = 16'(erase_count);
    foreach (dies_used[i]) begin
      if (skip_die3 && dies_used[i] == 9) continue;
      for (int u = 0; u < 16; u++) begin
        flash_unit_t funit;
        logic [31:0] ppa;
        ppa = ppa_of(block, 0, dies_used[i], u);
        if (flash.exists(ppa)) begin
          funit = flash[ppa];
        end else begin
          if (stream == StreamSys) funit = make_cell(SparePad, stream, 0, 0, 0);
          else funit = make_cell(SpareData, stream, 0, 32'(block * 100 + i * 16 + u), unit_seq(open_seq, stream, 0, i, u));
        end
        funit.spare.aux = header[24*(u%4)+:24];
        flash[ppa] = funit;
      end
    end
    expect_link[block] = '0;
    expect_link[block].valid = 1'b1;
    expect_link[block].stream = stream;
    expect_link[block].erase_count = 16'(erase_count);
    expect_link[block].prev_sb = 12'(prev);
    expect_link[block].open_seq = open_seq;
  endtask

  // A plane retired in an earlier life of the superblock: page 0 keeps that life's header, and its data runs up to
  // page 2 with sequences above C
  task automatic put_stale_plane(int block, int die, int plane, stream_e stream, logic [63:0] open_seq, int prev,
                                 int erase_count);
    sb_header_t header;
    header = '0;
    header.open_seq = open_seq;
    header.prev_sb = 12'(prev);
    header.erase_count = 16'(erase_count);
    retired_plane[plane_key(block, die, plane)] = 1;
    for (int pg = 0; pg < 3; pg++) begin
      for (int u = 0; u < 4; u++) begin
        flash_unit_t funit;
        funit = make_cell(SpareData, stream, 0, 32'(block * 100 + 60 + u), open_seq + 64'(pg * 16 + u + 1));
        if (pg == 0) funit.spare.aux = header[24*u+:24];
        flash[ppa_of(block, pg, die, plane * 4 + u)] = funit;
      end
    end
  endtask

  // A closed superblock with every plane good: data in every die-page but the last, whose plane 0 holds the two
  // footer units and their pads. A torn footer leaves the superblock to the scan.
  task automatic put_closed(int block, stream_e stream, logic [63:0] open_seq, int prev, int lba_base,
                            bit torn_footer);
    logic [127:0] entries[$];
    flash_unit_t funit;
    int last_die;
    put_header(block, stream, open_seq, prev, 4, 0);
    last_die = dies_used.size() - 1;
    for (int pg = 0; pg < Pages; pg++) begin
      foreach (dies_used[i]) begin
        if (pg == Pages - 1 && i == last_die) continue;
        for (int u = 0; u < 16; u++) begin
          logic [31:0] flags;
          logic [63:0] seq;
          seq = unit_seq(open_seq, stream, pg, i, u);
          if (pg > 0) begin
            funit = make_cell(SpareData, stream, 0, 32'(lba_base + pg * 64 + i * 16 + u), seq);
            flash[ppa_of(block, pg, dies_used[i], u)] = funit;
          end
          funit = flash[ppa_of(block, pg, dies_used[i], u)];
          flags = '0;
          flags[0] = 1'b1;
          flags[10:8] = funit.spare.stype;
          entries.push_back({funit.spare.seq, flags, funit.spare.lba});
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      funit = make_cell(SpareFooter, stream, 0, 32'(k), open_seq + 64'hA00);
      funit.spare.aux = SpareAuxWidth'(entries.size());
      for (int w = 0; w < 128; w++) begin
        int j;
        j = 256 * k + 2 * w;
        funit.words[w] = {(j + 1 < entries.size()) ? entries[j+1] : 128'h0, (j < entries.size()) ? entries[j] : 128'h0};
      end
      if (torn_footer) begin
        funit = make_cell(SpareTorn, stream, 0, 0, 0);
        funit.result = FopUncorrectable;
      end
      flash[ppa_of(block, Pages - 1, dies_used[last_die], k)] = funit;
    end
    for (int u = 2; u < 4; u++) flash[ppa_of(block, Pages - 1, dies_used[last_die], u)] = make_cell(SparePad, stream, 0, 0, 0);
    if (!torn_footer) begin
      footer_whole[block] = 1;
      footer_slots[block] = entries.size();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Die model: one op per die, beats of one op back to back on its channel

  op_t die_op[NumDies];
  bit die_busy[NumDies];
  sysop_beat_t chan_beats[NumChannels][$];
  int ops_seen;
  int spare_only_seen;
  int max_busy;
  int max_busy_dies;

  assign sysop_ready = rst_n && !die_busy[sysop.die];

  function automatic flash_unit_t read_cell(logic [31:0] ppa);
    flash_unit_t funit;
    ppa_fields_t f;
    f = ppa;
    if (bad_plane.exists(plane_key(f.block, f.die, f.plane))) begin
      funit.result = FopUncorrectable;
      funit.spare = '0;
      for (int w = 0; w < 128; w++) funit.words[w] = '0;
      return funit;
    end
    if (flash.exists(ppa)) return flash[ppa];
    funit.result = FopErased;
    funit.spare = '1;
    for (int w = 0; w < 128; w++) funit.words[w] = '1;
    return funit;
  endfunction

  task automatic finish_op(int d);
    sysop_req_t req;
    sysop_beat_t beat;
    int k;
    int n;
    req = die_op[d].req;
    beat = '0;
    beat.tag = req.tag;
    beat.die = 6'(d);
    beat.header = 1'b1;
    beat.result = FopOk;
    beat.last = req.opcode != FopRead;
    chan_beats[d%NumChannels].push_back(beat);
    if (req.opcode != FopRead) fail("rebuild sent an op other than a read");
    n = $countones(req.unit_mask);
    k = 0;
    for (int u = 0; u < 16; u++) begin
      if (req.unit_mask[u]) begin
        flash_unit_t funit;
        funit = read_cell({req.block, req.page, req.die, 4'(u)});
        if (!req.spare_only) begin
          for (int w = 0; w < 128; w++) dram[req.dram_base+40'(k)*40'd4096+40'(w*32)] = funit.words[w];
        end
        beat = '0;
        beat.tag = req.tag;
        beat.die = 6'(d);
        beat.unit = 4'(u);
        beat.result = funit.result;
        beat.spare = funit.spare;
        k++;
        beat.last = k == n;
        chan_beats[d%NumChannels].push_back(beat);
      end
    end
  endtask

  int beat_channel;
  int busy_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      sysop_beat_valid <= 1'b0;
      for (int d = 0; d < NumDies; d++) die_busy[d] <= 0;
      for (int c = 0; c < NumChannels; c++) chan_beats[c].delete();
      beat_channel = -1;
    end else begin
      if (sysop_valid && sysop_ready) begin
        int d;
        d = int'(sysop.die);
        if (d % NumChannels >= Channels || d / NumChannels >= DiesPerChannelUsed)
          fail($sformatf("system op to die %0d, which is not in use", d));
        if (sysop.tag[5]) fail("rebuild used a checkpoint tag");
        if (sysop.opcode == FopRead && sysop.unit_mask == '0) fail("read with no units");
        if (!sysop.spare_only && sysop.dram_base[11:0] != 0) fail("DRAM base not unit aligned");
        die_busy[d] <= 1;
        die_op[d].req = sysop;
        die_op[d].ready_at = cycle + $urandom_range(20, 120);
        ops_seen++;
        if (sysop.spare_only) spare_only_seen++;
      end
      busy_now = 0;
      for (int d = 0; d < NumDies; d++) begin
        if (die_busy[d]) busy_now++;
        if (die_busy[d] && die_op[d].ready_at == cycle) finish_op(d);
      end
      if (busy_now > max_busy_dies) max_busy_dies = busy_now;

      // Channels take turns beat by beat; a channel sends its current op's beats in order
      sysop_beat_valid <= 1'b0;
      begin
        int start_c;
        int chosen;
        start_c = $urandom_range(0, NumChannels - 1);
        chosen = -1;
        for (int i = 0; i < NumChannels && chosen < 0; i++) begin
          if (chan_beats[(start_c+i)%NumChannels].size() > 0) chosen = (start_c + i) % NumChannels;
        end
        if (chosen >= 0 && sysop_beat_ready && $urandom_range(0, 9) != 0) begin
          sysop_beat_t b;
          b = chan_beats[chosen].pop_front();
          sysop_beat_valid <= 1'b1;
          sysop_beat <= b;
          if (b.last) die_busy[b.die] <= 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map engine's SET port with backpressure

  map_set_req_t sets_seen[$];
  int set_done_at[$];
  int cleans_seen;
  int clean_done_at;
  int sets_at_clean;
  seq_t loads_seen[$];

  // Checkpoint engine: takes the anchor, then runs the final checkpoint some cycles after its start
  int ckpt_starts;
  int anchors_taken;
  int ckpt_done_at;
  anchor_pos_t anchor_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      ckpt_done <= 1'b0;
      ckpt_done_at = -1;
    end else begin
      ckpt_done <= 1'b0;
      if (anchor_valid) begin
        anchors_taken++;
        anchor_taken = anchor;
      end
      if (ckpt_start) begin
        ckpt_starts++;
        if (anchors_taken != 1) fail("checkpoint started without the anchor handed over");
        if (loads_seen.size() != 1) fail("checkpoint started before the sequence load");
        ckpt_done_at = cycle + 200;
      end
      if (cycle == ckpt_done_at) ckpt_done <= 1'b1;
    end
  end

  // Superblock table load port and the close events that announce recounted superblocks
  typedef struct {
    sb_entry_t entry;
    sb_load_e place;
  } load_t;
  load_t placed_seen[$];
  sb_close_evt_t closes_seen[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_load_ready <= 1'b0;
    end else begin
      if (sb_load_valid && sb_load_ready) placed_seen.push_back('{entry: sb_load, place: sb_load_place});
      if (count_close_valid) begin
        if (!recount) fail("close event to the tracker outside recount");
        closes_seen.push_back(count_close);
      end
      sb_load_ready <= $urandom_range(0, 2) != 0;
    end
  end

  // Validity tracker: a counter walk after the clear pulse, and one queue credit back per record some cycles later
  commit_rec_t recs_seen[$];
  int credit_at[$];
  int clear_left;
  int clears_seen;

  assign count_clear_busy = clear_left > 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_rec_credit <= 1'b0;
      credit_at.delete();
      clear_left = 0;
    end else begin
      if (clear_left > 0) clear_left--;
      if (count_clear) begin
        clears_seen++;
        clear_left = 300;
      end
      if (count_rec_valid) begin
        if (!recount) fail("record to the tracker outside recount");
        if (clear_left > 0) fail("record while the counters are being cleared");
        recs_seen.push_back(count_rec);
        credit_at.push_back(cycle + $urandom_range(2, 30));
        if (credit_at.size() > 32) fail("more records outstanding than the tracker's queue holds");
      end
      count_rec_credit <= 1'b0;
      if (credit_at.size() > 0 && credit_at[0] <= cycle) begin
        count_rec_credit <= 1'b1;
        void'(credit_at.pop_front());
      end
    end
  end

  // SETs land some cycles after they are taken; the clean must come after the last one landed
  assign set_idle = set_done_at.size() == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      set_ready <= 1'b0;
      clean_ready <= 1'b0;
      clean_done <= 1'b0;
      set_done_at.delete();
      clean_done_at = -1;
    end else begin
      if (set_valid && set_ready) begin
        sets_seen.push_back(set_req);
        set_done_at.push_back(cycle + $urandom_range(5, 40));
      end
      while (set_done_at.size() > 0 && set_done_at[0] <= cycle) void'(set_done_at.pop_front());
      set_ready <= $urandom_range(0, 3) != 0;
      clean_ready <= $urandom_range(0, 1) != 0;
      clean_done <= 1'b0;
      if (clean_valid && clean_ready) begin
        cleans_seen++;
        sets_at_clean = sets_seen.size();
        if (!set_idle) fail("clean asked while SETs are still landing");
        if (clean.first != 0 || clean.last != LbaCount - 1) fail("clean range is not the whole map");
        clean_done_at = cycle + 50;
      end
      if (clean_done_at == cycle) clean_done <= 1'b1;
      if (seq_load_valid) begin
        loads_seen.push_back(seq_load);
        if (clean_done_at < 0 || cycle <= clean_done_at) fail("sequence loaded before the clean finished");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM model

  typedef struct {
    dram_req_t req;
    int at;
  } dram_pending_t;
  dram_pending_t dram_q[$];
  int dram_beat;

  dram_req_t write_q[$];
  int write_beat;
  int b_due[$];
  logic [DramLocalIdWidth-1:0] b_id[$];
  int writes_seen;
  int table_writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_req_ready <= 1'b0;
      dram_w_ready <= 1'b0;
      dram_r_valid <= 1'b0;
      dram_b_valid <= 1'b0;
      dram_b <= '0;
      dram_q.delete();
      write_q.delete();
      b_due.delete();
      b_id.delete();
      dram_beat = 0;
      write_beat = 0;
    end else begin
      dram_req_ready <= $urandom_range(0, 3) != 0;
      dram_w_ready <= $urandom_range(0, 3) != 0;
      if (dram_req_valid && dram_req_ready) begin
        if (dram_req.write) write_q.push_back(dram_req);
        else dram_q.push_back('{req: dram_req, at: cycle + 40});
      end
      if (dram_w_valid && dram_w_ready) begin
        if (write_q.size() == 0) begin
          fail("write beat ahead of its request");
        end else begin
          logic [39:0] addr;
          logic [255:0] word;
          addr = write_q[0].addr + 40'(write_beat * 32);
          if (addr[4:0] != 0) fail("write address not word aligned");
          word = dram.exists(addr) ? dram[addr] : 'x;
          for (int b = 0; b < 32; b++) if (dram_w.strb[b]) word[b*8+:8] = dram_w.data[b*8+:8];
          dram[addr] = word;
          writes_seen++;
          if (addr >= MapBase && addr < RebuildBase) table_writes++;
          if ((write_beat == int'(write_q[0].len)) != dram_w.last) fail("write burst length and last differ");
          if (dram_w.last) begin
            write_beat = 0;
            b_id.push_back(write_q[0].id);
            void'(write_q.pop_front());
            b_due.push_back(cycle + $urandom_range(10, 60));
          end else begin
            write_beat++;
          end
        end
      end
      dram_b_valid <= 1'b0;
      if (b_due.size() > 0 && cycle >= b_due[0]) begin
        dram_b_valid <= 1'b1;
        dram_b.id <= {3'(DramClientRebuild), b_id[0]};
        dram_b.resp <= '0;
        void'(b_due.pop_front());
        void'(b_id.pop_front());
      end
      dram_r_valid <= 1'b0;
      if (dram_q.size() > 0 && cycle >= dram_q[0].at) begin
        logic [39:0] addr;
        addr = dram_q[0].req.addr + 40'(dram_beat * 32);
        dram_r_valid <= 1'b1;
        dram_r.id <= {3'(DramClientRebuild), dram_q[0].req.id};
        dram_r.resp <= '0;
        dram_r.data <= dram.exists(addr) ? dram[addr] : '0;
        dram_r.last <= dram_beat == int'(dram_q[0].req.len);
        if (dram_beat == int'(dram_q[0].req.len)) begin
          dram_beat = 0;
          void'(dram_q.pop_front());
        end else begin
          dram_beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios

  logic [31:0] record_ppa;

  // Replay set and chains by the rules of the rebuild steps, from the bench's own tables
  bit expect_chain_valid[NumStreams];
  int expect_head[NumStreams];
  int expect_tail[NumStreams];
  int expect_chained;

  task automatic compute_order();
    expect_chained = 0;
    for (int sb = 0; sb < Blocks; sb++) begin
      expect_link[sb].replay = (expect_link[sb].valid && expect_link[sb].open_seq >= CheckpointC) ||
                               sbt_state[sb] == SbOpen ||
                               ((sbt_state[sb] == SbClosed || sbt_state[sb] == SbVictim) &&
                                sbt_close[sb] > CheckpointC);
      expect_link[sb].chained = 0;
      expect_link[sb].next_sb = 12'hFFF;
    end
    // Segments: the untaken replayed superblock with the highest open sequence heads the next one, which is older
    // than every segment before it and links forward to the oldest of them
    for (int st = 0; st < NumStreams; st++) begin
      expect_chain_valid[st] = 0;
      forever begin
        int head;
        int cur;
        head = -1;
        for (int sb = 0; sb < Blocks; sb++) begin
          if (expect_link[sb].valid && expect_link[sb].replay && !expect_link[sb].chained &&
              int'(expect_link[sb].stream) == st &&
              (head < 0 || expect_link[sb].open_seq > expect_link[head].open_seq ||
               (expect_link[sb].open_seq == expect_link[head].open_seq && int'(expect_link[sb].prev_sb) == head)))
            head = sb;
        end
        if (head < 0) break;
        if (expect_chain_valid[st]) begin
          expect_link[head].next_sb = 12'(expect_tail[st]);
        end else begin
          expect_chain_valid[st] = 1;
          expect_head[st] = head;
        end
        cur = head;
        expect_link[cur].chained = 1;
        expect_chained++;
        forever begin
          int p;
          p = int'(expect_link[cur].prev_sb);
          if (p == 4095 || p >= Blocks) break;
          if (!expect_link[p].valid || !expect_link[p].replay || expect_link[p].chained ||
              int'(expect_link[p].stream) != st || expect_link[p].open_seq > expect_link[cur].open_seq)
            break;
          expect_link[p].chained = 1;
          expect_link[p].next_sb = 12'(cur);
          expect_chained++;
          cur = p;
        end
        expect_tail[st] = cur;
      end
    end
  endtask

  // Footer images: the areas are reused, so each image is copied out in the cycle the scan reports it built
  localparam int unsigned SnapWords = Pages * 64 / 2;
  // Keyed by superblock x SnapWords + word
  logic [255:0] snap_words[int];
  bit snap_found[int];
  int snap_area[int];
  int snap_count[NumStreams];

  always @(posedge clk) begin
    if (rst_n && dut.u_replay.u_collect.u_image.built) begin
      int sb;
      logic [39:0] area;
      sb = int'(dut.u_replay.u_collect.u_image.cur_q);
      area = RebuildBase + (40'(dut.u_replay.u_collect.u_image.image_q + 1) << 24);
      if (snap_found.exists(sb)) fail($sformatf("superblock %0d imaged twice", sb));
      for (int k = 0; k < SnapWords; k++) begin
        logic [39:0] addr;
        addr = area + 40'(k * 32);
        snap_words[sb*SnapWords+k] = dram.exists(addr) ? dram[addr] : 'x;
      end
      snap_found[sb] = dut.u_replay.u_collect.u_footer.found_o[dut.u_replay.u_collect.u_image.image_q];
      snap_area[sb] = int'(dut.u_replay.u_collect.u_image.image_q);
      snap_count[dut.u_replay.u_collect.u_image.stream_q]++;
    end
  end

  // Every replayed superblock in chain order, oldest first, stream by stream
  typedef struct {
    logic [63:0] seq;
    logic [31:0] lba;
    logic [31:0] ppa;
  } set_t;
  set_t expect_sets[$];
  logic [63:0] expect_max_seq;
  // Erase counts of the journal's erase records above C, the highest one per superblock
  int unsigned expect_erased[int];

  // Records of a journal unit above C, one SET per LBA
  task automatic expect_journal(flash_unit_t funit);
    if (funit.spare.seq <= CheckpointC) return;
    for (int k = 0; k < 128; k++) begin
      logic [255:0] w;
      w = funit.words[k];
      if (w[191:128] <= CheckpointC) continue;
      if (w[7:0] == JrnlTrim) begin
        for (int i = 0; i < int'(w[95:64]); i++)
          expect_sets.push_back('{seq: w[191:128], lba: w[63:32] + 32'(i), ppa: 32'hFFFF_FFFF});
      end else if (w[7:0] == JrnlUncorr) begin
        expect_sets.push_back('{seq: w[191:128], lba: w[63:32], ppa: 32'hFFFF_FFFE});
      end else if (w[7:0] == JrnlErase) begin
        if (!expect_erased.exists(int'(w[63:32])) || expect_erased[int'(w[63:32])] < w[95:64])
          expect_erased[int'(w[63:32])] = w[95:64];
      end
    end
  endtask

  function automatic bit row_bad(int sb, int die, int plane);
    return bad_plane.exists(plane_key(sb, die, plane)) || retired_plane.exists(plane_key(sb, die, plane));
  endfunction

  // A scan reads the planes that the loaded row leaves good, and those the record lists as retired after C
  function automatic bit scan_reads(int sb, int die, int plane);
    return !row_bad(sb, die, plane) || after_c_plane.exists(plane_key(sb, die, plane));
  endfunction

  // Page 0 of a scanned plane must carry the header that the link RAM kept, or the plane is left out
  function automatic bit header_matches(int sb, flash_unit_t funit, int u);
    sb_header_t header;
    header = '0;
    header.open_seq = expect_link[sb].open_seq;
    header.prev_sb = expect_link[sb].prev_sb;
    header.erase_count = expect_link[sb].erase_count;
    return funit.spare.aux == header[24*u+:24] && funit.spare.stream == expect_link[sb].stream;
  endfunction

  task automatic check_images();
    int image;
    int bad;
    int entries;
    expect_sets.delete();
    expect_max_seq = 0;
    image = 0;
    bad = 0;
    entries = 0;
    for (int st = 0; st < NumStreams; st++) begin
      int sb;
      int nth;
      if (!expect_chain_valid[st]) continue;
      sb = expect_tail[st];
      nth = 0;
      forever begin
        int g;
        int offset[NumDies];
        logic [127:0] entry[];
        logic [39:0] area;
        // A footer numbers its slots over the loaded bad-block row, a scan over every plane of the dies in use
        g = 0;
        foreach (dies_used[i]) begin
          offset[dies_used[i]] = g;
          for (int pl = 0; pl < 4; pl++) if (!footer_whole.exists(sb) ? 1 : !row_bad(sb, dies_used[i], pl)) g += 4;
        end
        entry = new[Pages * g];
        foreach (entry[k]) entry[k] = '0;
        foreach (dies_used[i]) begin
          int d;
          int rank;
          d = dies_used[i];
          rank = 0;
          for (int pl = 0; pl < 4; pl++) begin
            if (footer_whole.exists(sb) ? row_bad(sb, d, pl) : 0) continue;
            if (!footer_whole.exists(sb) && !scan_reads(sb, d, pl)) begin
              rank++;
              continue;
            end
            for (int pg = 0; pg < Pages; pg++) begin
              bit dead;
              dead = 0;
              for (int u = 0; u < 4; u++) begin
                flash_unit_t funit;
                funit = read_cell(ppa_of(sb, pg, d, pl * 4 + u));
                if (footer_whole.exists(sb) && pg * g + offset[d] + rank * 4 + u >= footer_slots[sb]) begin
                  // A footer image holds zero past the data slots
                end else if (dead) begin
                  // The plane ended at an earlier unit of this page
                end else if (funit.result == FopErased || funit.spare.stype == SpareTorn ||
                             (!footer_whole.exists(sb) && pg == 0 && !header_matches(sb, funit, u))) begin
                  dead = 1;
                end else begin
                  logic [31:0] flags;
                  flags = '0;
                  flags[0] = funit.spare.stype inside {SpareData, SpareJournal, SpareCheckpoint};
                  flags[2] = funit.spare.stype == SparePad;
                  flags[10:8] = funit.spare.stype;
                  flags[14:12] = funit.spare.flags;
                  entry[pg*g+offset[d]+rank*4+u] = {funit.spare.seq, flags, funit.spare.lba};
                  entries++;
                  if (funit.spare.seq > expect_max_seq) expect_max_seq = funit.spare.seq;
                  if (funit.spare.stype == SpareJournal && funit.result == FopOk) expect_journal(funit);
                  if (funit.spare.stype == SpareData && funit.spare.seq > CheckpointC)
                    expect_sets.push_back('{seq: funit.spare.seq, lba: funit.spare.lba,
                                            ppa: ppa_of(sb, pg, d, pl * 4 + u)});
                end
              end
              if (dead) break;
            end
            rank++;
          end
        end
        if (!snap_found.exists(sb)) begin
          fail($sformatf("image %0d (superblock %0d): never built", image, sb));
        end else begin
          if (snap_found[sb] != footer_whole.exists(sb)) begin
            fail($sformatf("image %0d (superblock %0d): footer %s", image, sb,
                           footer_whole.exists(sb) ? "not read, expected whole" : "taken, expected a scan"));
          end
          // The n-th superblock of a stream goes into area n mod 4 of the stream's ring
          if (snap_area[sb] != st * 4 + nth % 4) begin
            fail($sformatf("image %0d (superblock %0d): area %0d, expected %0d", image, sb, snap_area[sb],
                           st * 4 + nth % 4));
          end
          for (int k = 0; k < Pages * g / 2; k++) begin
            logic [255:0] word;
            word = snap_words[sb*SnapWords+k];
            if (word !== {entry[2*k+1], entry[2*k]}) begin
              if (bad < 5) $display("image %0d (superblock %0d) word %0d: %h, expected %h", image, sb, k, word,
                                    {entry[2*k+1], entry[2*k]});
              bad++;
            end
          end
        end
        image++;
        nth++;
        if (expect_link[sb].next_sb == 12'hFFF) break;
        sb = int'(expect_link[sb].next_sb);
      end
    end
    if (bad != 0) fail($sformatf("%0d footer image words wrong", bad));
    if (snap_found.num() != image) fail($sformatf("%0d superblocks imaged, %0d replayed", snap_found.num(), image));
    // The GC stream replays more superblocks than its ring holds, so its areas must have been reused
    if (snap_count[StreamGc] <= 4) fail($sformatf("GC stream imaged only %0d superblocks", snap_count[StreamGc]));
    $display("footer images: %0d superblocks (%0d host, %0d GC, %0d cold, %0d system), %0d entries", image,
             snap_count[StreamHost], snap_count[StreamGc], snap_count[StreamCold], snap_count[StreamSys], entries);
  endtask

  // Recount: bitmap rows zeroed, and one record per mapped LBA of the map table, in LBA order
  task automatic check_recount();
    int want;
    int bad;
    int zero_bad;
    want = 0;
    bad = 0;
    zero_bad = 0;
    if (clears_seen != 1) fail($sformatf("%0d counter clears, expected 1", clears_seen));
    for (int lba = 0; lba < LbaCount; lba++) begin
      logic [31:0] e;
      e = map_entry(lba);
      if (e == 32'hFFFF_FFFF || e == 32'hFFFF_FFFE) continue;
      if (want >= recs_seen.size() || recs_seen[want].lba != 32'(lba) || recs_seen[want].new_ppa != e ||
          recs_seen[want].old_ppa != 32'hFFFF_FFFF || recs_seen[want].kind != CommitWrite)
        bad++;
      want++;
    end
    if (recs_seen.size() != want) fail($sformatf("%0d recount records, expected %0d", recs_seen.size(), want));
    if (bad != 0) fail($sformatf("%0d recount records wrong", bad));
    for (int sb = 0; sb < Blocks; sb++) begin
      for (int k = 0; k < Pages * 4; k++) begin
        logic [39:0] addr;
        addr = BitmapBase + (40'(sb) << 17) + 40'(k * 32);
        if (!dram.exists(addr) || dram[addr] != '0) zero_bad++;
      end
    end
    if (zero_bad != 0) fail($sformatf("%0d bitmap words not zeroed", zero_bad));
    $display("recount: %0d records, bitmap rows of %0d superblocks zeroed", recs_seen.size(), Blocks);
  endtask

  // Placement: every superblock loaded once, in order, where the rebuild steps put it
  task automatic check_place();
    int bad;
    int closes;
    int free_count;
    int erase_count;
    int from_record;
    bad = 0;
    from_record = 0;
    closes = 0;
    free_count = 0;
    erase_count = 0;
    if (placed_seen.size() != Blocks) fail($sformatf("%0d superblocks loaded, expected %0d", placed_seen.size(), Blocks));
    for (int sb = 0; sb < Blocks && sb < placed_seen.size(); sb++) begin
      sb_entry_t want;
      sb_load_e want_place;
      bit dirty;
      dirty = 0;
      foreach (dies_used[i])
        for (int u = 0; u < 16; u++) if (read_cell(ppa_of(sb, 0, dies_used[i], u)).result != FopErased) dirty = 1;
      want = '0;
      want.sb = 12'(sb);
      want.erase_count = 16'(sb * 3);
      want_place = SbLoadKeep;
      if (sb < 2) begin
        want.state = SbReserved;
      end else if (sbt_state[sb] == SbRetired) begin
        want.state = SbRetired;
      end else if (expect_link[sb].valid) begin
        want.state = SbClosed;
        want.stream = expect_link[sb].stream;
        want.erase_count = expect_link[sb].erase_count;
        want.open_seq = expect_link[sb].open_seq;
        want.close_seq = expect_max_seq;
        if (expect_link[sb].stream != StreamSys) begin
          sb_close_evt_t want_close;
          want_close.sb = 12'(sb);
          want_close.seq = expect_max_seq;
          want_close.stream = expect_link[sb].stream;
          if (closes >= closes_seen.size() || closes_seen[closes] != want_close) bad++;
          closes++;
        end
      end else begin
        // Never opened since its last erase: the count of its newest erase record above C, else the table's
        if (expect_erased.exists(sb)) begin
          want.erase_count = 16'(expect_erased[sb]);
          from_record++;
        end
        if (dirty) begin
          // queued for erase, and the superblock manager raises the count
          want.state = SbClosed;
          want_place = SbLoadErase;
          erase_count++;
        end else begin
          want.state = SbFree;
          want_place = SbLoadFree;
          free_count++;
        end
      end
      if (placed_seen[sb].entry != want || placed_seen[sb].place != want_place) begin
        if (bad < 5) $display("load of superblock %0d: %p %s, expected %p %s", sb, placed_seen[sb].entry,
                              placed_seen[sb].place.name(), want, want_place.name());
        bad++;
      end
    end
    if (closes_seen.size() != closes) fail($sformatf("%0d close events, expected %0d", closes_seen.size(), closes));
    if (bad != 0) fail($sformatf("%0d placements wrong", bad));
    if (from_record == 0) fail("no superblock placed without a header took its count from an erase record");
    if (anchor_taken.sb != 1'b1 || anchor_taken.next_page != 11'd2 || anchor_taken.generation != NewestGeneration ||
        anchor_taken.c != CheckpointC)
      fail($sformatf("anchor handed on as %p", anchor_taken));
    $display("placement: %0d loaded, %0d free, %0d to erase, %0d announced to the victim selector", placed_seen.size(),
             free_count, erase_count, closes_seen.size());
  endtask

  // Every data record above C, in sequence order, as SETs
  task automatic check_sets();
    int bad;
    bad = 0;
    expect_sets.sort() with ({item.seq, item.lba});
    if (sets_seen.size() != expect_sets.size())
      fail($sformatf("%0d SETs, expected %0d", sets_seen.size(), expect_sets.size()));
    foreach (expect_sets[i]) begin
      if (i >= sets_seen.size()) break;
      if (sets_seen[i].lba != expect_sets[i].lba || sets_seen[i].ppa != expect_sets[i].ppa) begin
        if (bad < 5) $display("SET %0d: lba %h ppa %h, expected lba %h ppa %h (seq %h)", i, sets_seen[i].lba,
                              sets_seen[i].ppa, expect_sets[i].lba, expect_sets[i].ppa, expect_sets[i].seq);
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%0d SETs out of order or wrong", bad));
    if (max_seq != expect_max_seq) fail($sformatf("highest sequence %h, expected %h", max_seq, expect_max_seq));
    if (cleans_seen != 1 || sets_at_clean != sets_seen.size()) fail("no single clean after the last SET");
    if (loads_seen.size() != 1 || loads_seen[0] != expect_max_seq)
      fail($sformatf("%0d sequence loads, expected one of %h", loads_seen.size(), expect_max_seq));
    $display("merge: %0d SETs in sequence order, highest sequence %h", sets_seen.size(), max_seq);
  endtask

  task automatic check_chains();
    for (int st = 0; st < NumStreams; st++) begin
      if (chain_valid[st] != expect_chain_valid[st]) begin
        fail($sformatf("stream %0d chain valid %0b", st, chain_valid[st]));
      end else if (expect_chain_valid[st]) begin
        if (int'(chain_head[st]) != expect_head[st] || int'(chain_tail[st]) != expect_tail[st])
          fail($sformatf("stream %0d chain %0d..%0d, expected %0d..%0d", st, chain_tail[st], chain_head[st],
                         expect_tail[st], expect_head[st]));
      end
    end
  endtask

  task automatic build_drive(bit with_record);
    flash_unit_t funit;
    flash.delete();
    dram.delete();
    bad_plane.delete();
    retired_plane.delete();
    after_c_plane.delete();
    for (int s = 0; s < Blocks; s++) begin
      expect_link[s] = '0;
      sbt_state[s] = SbFree;
      sbt_close[s] = '0;
    end
    // Table at the checkpoint: 21 and 24 closed after C, 22 open, the others closed at or before C
    for (int s = 10; s < 35; s++) sbt_state[s] = SbClosed;
    sbt_close[10] = CheckpointC - 64'h100;
    sbt_close[11] = 0;
    sbt_state[11] = SbFree;
    for (int s = 20; s < 30; s++) sbt_close[s] = CheckpointC - 64'h80;
    sbt_close[20] = CheckpointC;
    sbt_close[21] = CheckpointC + 64'h10;
    sbt_state[22] = SbOpen;
    sbt_state[24] = SbVictim;
    sbt_close[24] = CheckpointC + 64'h20;
    sbt_state[33] = SbFree;
    sbt_state[34] = SbFree;
    sbt_state[35] = SbFree;
    sbt_state[40] = SbRetired;
    sbt_state[37] = SbFree;
    sbt_state[38] = SbFree;

    // Bad planes, known to the bad-block table of the checkpoint: plane 0 of die 0 in both anchor superblocks and in
    // a data superblock, whose header then comes from another plane
    bad_plane[plane_key(0, 0, 0)] = 1;
    bad_plane[plane_key(1, 0, 0)] = 1;
    bad_plane[plane_key(27, 0, 0)] = 1;
    // Plane 3 of superblock 33 on every die, retired in an earlier life of 33 (put_stale_plane)
    foreach (dies_used[i]) retired_plane[plane_key(33, dies_used[i], 3)] = 1;
    // Plane 2 of die 1 in the open host superblock 32 failed at page 2 of this life, after C and before the checkpoint
    // copied its row: its pages 0 and 1 still hold flushed data, and the record lists the plane
    retired_plane[plane_key(32, 1, 2)] = 1;
    after_c_plane[plane_key(32, 1, 2)] = 1;

    // Older checkpoint, partly in superblock 10, then journal units
    sys_block = 10;
    sys_offset = 0;
    for (int i = 0; i < MapUnits; i++) put_part(0, i, OldC);
    put_journal(1);
    put_journal(2);
    // Current checkpoint: map, superblock table with a journal unit inside, bad-block table over two superblocks
    for (int i = 0; i < MapUnits; i++) put_part(0, i, CheckpointC);
    for (int i = 0; i < SbtUnits; i++) begin
      put_part(1, i, CheckpointC);
      if (i == 9) put_journal(3);
    end
    for (int i = 0; i < 12; i++) put_part(2, i, CheckpointC);
    pad_die_page();
    sys_block = 11;
    sys_offset = 0;
    for (int i = 12; i < BbtUnits; i++) put_part(2, i, CheckpointC);
    // Checkpoint record
    record_ppa = next_sys_ppa();
    funit = make_cell(SpareCheckpoint, StreamSys, 3, part_lba(0, NewestGeneration), CheckpointC);
    funit.words[0] = {CheckpointCEnd, CheckpointC, 32'(BbtUnits), 32'(SbtUnits), 32'(MapUnits), RecordMagic};
    funit.words[1] = {32'(Pages), 32'(Blocks), 32'(DiesPerChannelUsed), 32'(Channels), 32'd1, 32'(LbaCount),
                      32'(NewestGeneration), 32'd2};
    funit.words[2] = {224'h0, 16'd11, 16'd10};
    funit.words[5] = {224'h0, 12'd0, 12'd32, 6'd1, 2'd2};
    if (with_record) flash[record_ppa] = funit;
    // Journal units after the checkpoint: trims and uncorrectable marks between the data records, records at or
    // below C that replay leaves alone, and erase records (three of superblock 60, one of superblock 12 with a header)
    begin
      logic [255:0] records[$];
      records.push_back(journal_record(JrnlTrim, 300, 4, CheckpointC - 64'd5));
      records.push_back(journal_record(JrnlRetire, 21, 8 * 4 + 2, CheckpointC - 64'd4));
      records.push_back(journal_record(JrnlErase, 61, 700, CheckpointC - 64'd3));
      records.push_back(journal_record(JrnlTrim, 100, 10, CheckpointC + 64'h13));
      records.push_back(journal_record(JrnlUncorr, 7, 0, CheckpointC + 64'h523));
      records.push_back(journal_record(JrnlRetire, 20, 1, CheckpointC + 64'h527));
      records.push_back(journal_record(JrnlErase, 60, 500, CheckpointC + 64'h528));
      put_journal_records(4, records);
      records.delete();
      records.push_back(journal_record(JrnlTrim, 200, 3, CheckpointC + 64'h1103));
      records.push_back(journal_record(JrnlUncorr, 9, 0, CheckpointC + 64'h1203));
      records.push_back(journal_record(JrnlErase, 60, 501, CheckpointC + 64'h1204));
      records.push_back(journal_record(JrnlErase, 12, 600, CheckpointC + 64'h1205));
      // A lower count folded after a higher one, as two records of one sequence can arrive, must not win
      records.push_back(journal_record(JrnlErase, 60, 499, CheckpointC + 64'h1206));
      put_journal_records(5, records);
    end
    pad_die_page();

    // Anchors: generations 1 to 5 in superblock 0 pointing at an old record, 6 in superblock 1, then a torn page.
    // Plane 0 of die 0 is bad in both, so the anchor sits on plane 1.
    for (int g = 1; g <= 5; g++) put_anchor(0, g - 1, 0, 1, g, ppa_of(10, 0, 0, 0), OldC);
    put_anchor(1, 0, 0, 1, NewestGeneration, record_ppa, CheckpointC);
    funit = make_cell(SpareTorn, StreamSys, 0, 0, 0);
    funit.result = FopUncorrectable;
    flash[ppa_of(1, 1, 0, 4)] = funit;

    // Headers of the system superblocks and of data superblocks, one of them with die 3 not yet programmed
    put_header(10, StreamSys, 64'h1_0000_0400, 4095, 7, 0);
    put_header(11, StreamSys, 64'h1_0000_1050, 10, 3, 0);
    // Data superblocks in three streams, each linked to the previous one of its stream; 24 opened exactly at C
    for (int s = 20; s < 30; s++) begin
      put_header(s, stream_e'(s % 3), CheckpointC - 64'h200 + 64'((s - 20) * 'h80), (s < 23) ? 4095 : s - 3, s,
                 s == 25);
    end
    // The newest host superblock, and GC superblocks in two segments: 34 links to 33, which links to 36, erased
    // since. 35 is older and still holds data, and its stale header links to an earlier life of 33, so the second
    // pass takes 35 alone and links it in front of 33
    put_header(32, StreamHost, CheckpointC + 64'h500, 27, 5, 0);
    put_header(33, StreamGc, CheckpointC + 64'h600, 36, 5, 0);
    put_header(34, StreamGc, CheckpointC + 64'h700, 33, 5, 0);
    put_header(35, StreamGc, CheckpointC + 64'h480, 33, 5, 0);
    // Plane 3 of 33 was retired in an earlier life and still shows that life's header, which every die reads last
    foreach (dies_used[i]) put_stale_plane(33, dies_used[i], 3, StreamGc, CheckpointC + 64'h100, 20, 4);
    // Opened at exactly C: replayed. And a GC superblock pre-opened with the same open sequence as 34, which it
    // links to, so it heads the chain; it holds only pads
    put_header(37, StreamCold, CheckpointC, 4095, 6, 0);
    put_header(38, StreamGc, CheckpointC + 64'h700, 34, 6, 0);
    // Two closed cold superblocks after 29: 40 is read from its footer, the footer of 41 was torn by the cut
    put_closed(40, StreamCold, CheckpointC + 64'h1000, 29, 100, 0);
    put_closed(41, StreamCold, CheckpointC + 64'h2000, 40, 700, 1);
    foreach (dies_used[i]) for (int u = 0; u < 16; u++) flash[ppa_of(38, 0, dies_used[i], u)].spare.stype = SparePad;
    // The newest host superblock holds data past page 0: die 0 up to page 5 with pads at its end, die 1 up to
    // page 3 but plane 2 only up to page 1, die 8 up to page 2 with page 3 torn and page 4 behind it, die 9 only
    // page 0
    for (int pg = 1; pg < Pages; pg++) begin
      foreach (dies_used[i]) begin
        int d;
        int last;
        d = dies_used[i];
        last = (d == 0) ? 5 : (d == 1) ? 3 : (d == 8) ? 4 : 0;
        for (int u = 0; u < 16; u++) begin
          int pl;
          pl = u / 4;
          if (pg > last || (d == 1 && pl == 2 && pg > 1)) continue;
          if (d == 8 && pg == 3) begin
            funit = make_cell(SpareTorn, StreamHost, 0, 0, 0);
            funit.result = FopUncorrectable;
          end else if (d == 0 && pg == 5 && u >= 12) begin
            funit = make_cell(SparePad, StreamHost, 0, 0, 0);
          end else begin
            funit = make_cell(SpareData, StreamHost, 0, 32'(1000 + pg * 100 + d * 16 + u),
                              unit_seq(CheckpointC + 64'h500, StreamHost, pg, i, u));
          end
          flash[ppa_of(32, pg, d, u)] = funit;
        end
      end
    end
    compute_order();
    // A torn header page on every die hides nothing else
    for (int u = 0; u < 16; u++) begin
      foreach (dies_used[i]) begin
        funit = make_cell(SpareTorn, StreamHost, 0, 0, 0);
        funit.result = FopUncorrectable;
        funit.spare.aux = '1;
        flash[ppa_of(31, 0, dies_used[i], u)] = funit;
      end
    end
  endtask

  task automatic run_rebuild(string name, bit want_done, logic [3:0] want_info);
    int started;
    bit was_done;
    started = cycle;
    sets_seen.delete();
    recs_seen.delete();
    ckpt_starts = 0;
    anchors_taken = 0;
    snap_words.delete();
    snap_found.delete();
    snap_area.delete();
    foreach (snap_count[i]) snap_count[i] = 0;
    placed_seen.delete();
    closes_seen.delete();
    clears_seen = 0;
    loads_seen.delete();
    cleans_seen = 0;
    ops_seen = 0;
    spare_only_seen = 0;
    max_busy_dies = 0;
    table_writes = 0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    while (!failed && !done && cycle - started < MaxCycles / 2) @(posedge clk);
    was_done = done;
    if (!failed && !done) begin
      $display("stuck: rebuild state %0d, image state %0d superblock %0d image %0d zero %0d/%0d outstanding %0d walk busy %0b",
               dut.step, dut.u_replay.u_collect.u_image.state_q, dut.u_replay.u_collect.u_image.cur_q, dut.u_replay.u_collect.u_image.image_q,
               dut.u_replay.u_collect.u_image.zero_sent_q, dut.u_replay.u_collect.u_image.zero_words_q,
               dut.u_replay.u_collect.u_image.outstanding_q, dut.u_walk.busy_q);
      $display("merge streams: %0d %0d %0d %0d, heads %b exhausted %b, slots left %0d asked %0d/%0d in flight %0d words %0d",
               dut.u_replay.u_merge.g_stream[0].u_stream.state_q, dut.u_replay.u_merge.g_stream[1].u_stream.state_q,
               dut.u_replay.u_merge.g_stream[2].u_stream.state_q, dut.u_replay.u_merge.g_stream[3].u_stream.state_q,
               dut.u_replay.u_merge.head_valid, dut.u_replay.u_merge.exhausted, dut.u_replay.u_merge.g_stream[0].u_stream.slots_left_q,
               dut.u_replay.u_merge.g_stream[0].u_stream.asked_q, dut.u_replay.u_merge.g_stream[0].u_stream.words_q,
               dut.u_replay.u_merge.g_stream[0].u_stream.in_flight_q, dut.u_replay.u_merge.g_stream[0].u_stream.word_count);
      fail($sformatf("%s: rebuild did not end", name));
      return;
    end
    if (want_done) begin
      if (!done) fail($sformatf("%s: rebuild failed with info %0d", name, info));
      if (ckpt_starts != 1) fail($sformatf("%s: %0d checkpoint starts", name, ckpt_starts));
      if (cycle < ckpt_done_at) fail($sformatf("%s: rebuild ended before its checkpoint", name));
    end else begin
      if (done) fail($sformatf("%s: rebuild reported done", name));
      if (info != want_info) fail($sformatf("%s: failure info %0d, expected %0d", name, info, want_info));
      if (ckpt_starts != 0) fail($sformatf("%s: a failed rebuild started a checkpoint", name));
    end
    @(posedge clk);
    if (busy) fail($sformatf("%s: still busy after its end", name));
    $display("%s: %s after %0d cycles, %0d system ops (%0d spare only), %0d dies busy at most", name,
             was_done ? "done" : $sformatf("failed with info %0d", info), cycles, ops_seen, spare_only_seen, max_busy_dies);
  endtask

  task automatic check_untouched(string name);
    if (table_writes != 0) fail($sformatf("%s: %0d writes to the map or checkpoint tables", name, table_writes));
    if (sets_seen.size() != 0) fail($sformatf("%s: %0d map sets", name, sets_seen.size()));
    if (placed_seen.size() != 0) fail($sformatf("%s: %0d superblocks placed", name, placed_seen.size()));
  endtask

  task automatic check_loaded();
    int bad;
    bad = 0;
    if (c_found != CheckpointC) fail($sformatf("C %h, expected %h", c_found, CheckpointC));
    if (c_end_found != CheckpointCEnd) fail("C_end");
    if (generation != NewestGeneration) fail($sformatf("generation %0d", generation));
    for (int part = 0; part < 3; part++) begin
      int units;
      logic [39:0] base;
      units = (part == 0) ? MapUnits : (part == 1) ? SbtUnits : BbtUnits;
      base = (part == 0) ? MapBase : (part == 1) ? CkptBase : BbtBase;
      for (int i = 0; i < units; i++) begin
        for (int w = 0; w < 5; w++) begin
          logic [39:0] addr;
          addr = base + 40'(i) * 40'd4096 + 40'(w * 32);
          if (!dram.exists(addr) || dram[addr] != expected_word(part, i, w)) bad++;
        end
      end
    end
    if (bad != 0) fail($sformatf("%0d checkpoint words missing or wrong in DRAM", bad));
  endtask

  // The retirement record above C (superblock 20, die 0 plane 1) sets its bit in the loaded bad-block row, and the
  // one at or below C (superblock 21, die 8 plane 2) changes nothing. A torn anchor unit changes nothing either: it
  // only moves the next anchor page past it, so the anchor superblocks keep their loaded rows.
  task automatic check_retire();
    logic [255:0] want;
    logic [39:0] addr;
    for (int sb = 0; sb < Blocks; sb++) begin
      want = bbt_word(sb);
      if (sb == 20) want[1] = 1'b1;
      addr = BbtBase + 40'(sb * 32);
      if (!dram.exists(addr) || dram[addr] !== want)
        fail($sformatf("bad-block row %0d after rebuild: %h, expected %h", sb, dram.exists(addr) ? dram[addr] : 'x,
                       want));
    end
  endtask

  task automatic check_links();
    int bad;
    int valid;
    bad = 0;
    valid = 0;
    for (int s = 0; s < Blocks; s++) begin
      @(posedge clk);
      link_rd_valid <= 1'b1;
      link_rd_sb <= 12'(s);
      @(posedge clk);
      link_rd_valid <= 1'b0;
      #1;
      if (link_rd_data.valid) valid++;
      if (link_rd_data != expect_link[s]) begin
        bad++;
        $display("superblock %0d: header %p, expected %p", s, link_rd_data, expect_link[s]);
      end
    end
    if (bad != 0) fail($sformatf("%0d superblock headers or replay links wrong", bad));
    $display("header scan: %0d superblocks with a header, %0d on a replay chain", valid, expect_chained);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    start = 1'b0;
    link_rd_valid = 1'b0;
    link_rd_sb = '0;
    for (int j = 0; j < DiesPerChannelUsed; j++)
      for (int c = 0; c < Channels; c++) dies_used.push_back(j * NumChannels + c);
    dies_used.sort();
    cfg = '0;
    cfg.channels = 4'(Channels);
    cfg.dies_per_channel = 4'(DiesPerChannelUsed);
    cfg.blocks_per_plane = 13'(Blocks);
    cfg.pages_per_block = 11'(Pages);
    cfg.lba_count = 32'(LbaCount);
    cfg.map_base = MapBase;
    cfg.ckpt_base = CkptBase;
    cfg.bbt_base = BbtBase;
    cfg.rebuild_base = RebuildBase;
    cfg.bitmap_base = BitmapBase;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Whole drive: anchor, record, parts and headers, then the end of what is built
    build_drive(1);
    run_rebuild("full", 1, 0);
    check_loaded();
    check_retire();
    check_links();
    check_chains();
    check_images();
    check_sets();
    check_recount();
    check_place();
    if (max_busy_dies < 4) fail($sformatf("only %0d dies were busy at once", max_busy_dies));

    // No anchor anywhere
    build_drive(1);
    for (int b = 0; b < 2; b++)
      for (int p = 0; p < Pages; p++)
        for (int u = 0; u < 16; u++) flash.delete(ppa_of(b, p, 0, u));
    run_rebuild("no anchor", 0, InfoNoAnchor);

    // Newest anchor's record missing, and a record with a wrong magic
    build_drive(0);
    run_rebuild("no record", 0, InfoCheckpoint);
    build_drive(1);
    flash[record_ppa].words[0][31:0] = 32'h1234_5678;
    run_rebuild("bad record magic", 0, InfoCheckpoint);

    // One superblock-table unit replaced by a journal unit: the part is short
    build_drive(1);
    foreach (flash[ppa]) begin
      if (flash[ppa].spare.stype == SpareCheckpoint && flash[ppa].spare.flags == 1 &&
          flash[ppa].spare.lba == part_lba(17, NewestGeneration) && flash[ppa].spare.seq == CheckpointC)
        flash[ppa].spare.stype = SpareJournal;
    end
    run_rebuild("missing part unit", 0, InfoCheckpoint);

    // A second readable copy of unit 16 in place of unit 17: as many units as listed, but one index absent
    build_drive(1);
    foreach (flash[ppa]) begin
      if (flash[ppa].spare.stype == SpareCheckpoint && flash[ppa].spare.flags == 1 &&
          flash[ppa].spare.lba == part_lba(17, NewestGeneration) && flash[ppa].spare.seq == CheckpointC)
        flash[ppa].spare.lba = part_lba(16, NewestGeneration);
    end
    run_rebuild("duplicate part unit", 0, InfoCheckpoint);

    // Each geometry field of the record off by one from the registers, then the registers off from the record.
    // Nothing may reach the tables in DRAM, the map or the superblock manager.
    for (int field = 0; field < 4; field++) begin
      build_drive(1);
      flash[record_ppa].words[1][128+32*field+:32] += 32'd1;
      run_rebuild($sformatf("record geometry field %0d", field), 0, InfoGeometry);
      check_untouched($sformatf("record geometry field %0d", field));
    end
    build_drive(1);
    cfg.blocks_per_plane = 13'(Blocks - 8);
    run_rebuild("fewer blocks configured", 0, InfoGeometry);
    check_untouched("fewer blocks configured");
    cfg.blocks_per_plane = 13'(Blocks);
    cfg.channels = 4'(Channels - 1);
    run_rebuild("fewer channels configured", 0, InfoGeometry);
    check_untouched("fewer channels configured");
    cfg.channels = 4'(Channels);

    // A failed anchor program two pages above the newest anchor, on another die and plane, with an erased page
    // between: the next anchor page is the one above it
    build_drive(1);
    begin
      flash_unit_t torn;
      torn = make_cell(SpareTorn, StreamSys, 0, 0, 0);
      torn.result = FopUncorrectable;
      flash[ppa_of(1, 3, 1, 8)] = torn;
    end
    run_rebuild("torn anchor page", 1, 0);
    if (anchor_taken.sb != 1'b1 || anchor_taken.next_page != 11'd4 || anchor_taken.generation != NewestGeneration)
      fail($sformatf("torn anchor page: anchor handed on as %p, expected next page 4", anchor_taken));
    check_retire();

    // A later checkpoint with the same C (a trim walking across both starts) that never got its anchor: its map
    // units behind the record carry the next generation and other contents, and must not be loaded
    build_drive(1);
    for (int i = 0; i < 2; i++) begin
      flash_unit_t later;
      later = make_cell(SpareCheckpoint, StreamSys, 0, part_lba(i, NewestGeneration + 1), CheckpointC);
      for (int w = 0; w < 128; w++) later.words[w] = part_word(0, i, w, OldC);
      put_sys(later);
    end
    run_rebuild("later checkpoint with the same C", 1, 0);
    check_loaded();

    // Reset in mid-walk, then a clean run
    build_drive(1);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (6000) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (busy) fail("busy after reset");
    run_rebuild("after reset", 1, 0);
    check_loaded();

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(MaxCycles * 10);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
