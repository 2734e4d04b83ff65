// Channel controllers and NAND dies behind the flash-op ports
module hsw_tb_flash
  import hsw_pkg::*;
  import hsw_tb_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic          [NumChannels-1:0]       fop_req_valid_i,
  output logic          [NumChannels-1:0]       fop_req_ready_o,
  input  fop_req_beat_t [NumChannels-1:0]       fop_req_i,
  output logic          [NumChannels-1:0]       fop_sts_valid_o,
  input  logic          [NumChannels-1:0]       fop_sts_ready_i,
  output fop_sts_beat_t [NumChannels-1:0]       fop_sts_o
);

  localparam int unsigned MaxBeats = DiePageUnits + 1;

  // Busy times in cycles, fast set by default
  int unsigned t_read = 40;
  int unsigned t_prog = 200;
  int unsigned t_erase = 400;
  int unsigned req_stall_pct = 20;
  int unsigned sts_gap_pct = 20;
  int unsigned prog_fail_rate = 0;
  int unsigned erase_fail_rate = 0;
  int unsigned uncorr_rate = 0;
  // +uncorr_data_only keeps the drawn UNCORRECTABLE units to data units, so no checkpoint or journal unit is lost
  bit uncorr_data_only = 0;
  // +uncorr_ckpt_copy=1 (or 2) makes the first (or second) programmed copy of every checkpoint unit UNCORRECTABLE
  int unsigned uncorr_ckpt_copy = 0;
  // +uncorr_ckpt_data=1 (or 2) does the same to the data of that copy only, so its spare-only reads still return OK
  int unsigned uncorr_ckpt_data = 0;
  bit data_uncorrectable[int unsigned];
  bit ckpt_copy_seen[logic [98:0]];
  // One copy of one part unit, chosen by spoil_ckpt_copy: +ckpt_bad_part=map, sbt or bbt names the part, and every
  // data read of the bad copy (+ckpt_bad_delay=N) or of the good one (+ckpt_good_delay=N) finishes N cycles late, its
  // DRAM data and its status with it. The finish and status cycles of both copies' data reads are kept.
  string ckpt_bad_part = "";
  int unsigned ckpt_bad_delay = 0;
  int unsigned ckpt_good_delay = 0;
  int unsigned read_delay[int unsigned];
  int unsigned ckpt_bad_ppa = 0;
  int unsigned ckpt_good_ppa = 0;
  bit ckpt_watch[int unsigned];
  longint unsigned ckpt_read_at[int unsigned];
  longint unsigned ckpt_sts_at[int unsigned];
  // +uncorr_journal makes every journal unit that holds a record UNCORRECTABLE
  bit uncorr_journal = 0;
  longint unsigned journal_units_lost = 0;
  longint unsigned ckpt_copies_lost = 0;
  int unsigned fail_seed = 1;
  // Program failures aimed at one kind of die-page (any, host, gc, pad, footer, sys), every fail_every-th of them
  // on one plane or, with fail_all_planes, on every plane of the op
  string fail_kind = "any";
  int unsigned fail_every = 0;
  bit fail_all_planes = 0;
  longint unsigned fail_kind_seen = 0;
  // Failed operations as their exceptions name them: {die, block, page} and {die, block, 10'b0}
  logic [27:0] prog_fail_ops[$];
  logic [27:0] erase_fail_ops[$];
  int unsigned t_host_read = 0;
  int unsigned req_burst = 0;
  longint unsigned req_hold_until[NumChannels];
  logic [63:0] slow_dies = '0;
  int unsigned slow_factor = 1;

  typedef struct {
    bit                                  active;
    fop_hdr_t                            hdr;
    fop_unit_t [DiePageUnits-1:0]        units;
    logic      [DiePageUnits-1:0][63:0]  tags;
    int unsigned                         nunits;
    longint unsigned                     end_cycle;
    int unsigned                         channel;
    bit                                  data_page;
  } die_op_t;

  typedef struct {
    int unsigned                          die;
    int unsigned                          block;
    bit                                   host_read;
    bit                                   is_erase;
    bit                                   is_prog;
    bit                                   data_page;
    bit                                   anchor;
    bit                                   ckpt_record;
    bit                                   footer;
    // units programmed, counted once the block takes the status, as the statistics count them
    int unsigned                          n_host;
    int unsigned                          n_gc;
    int unsigned                          n_cold;
    int unsigned                          n_pad;
    int unsigned                          n_other;
    fop_result_e                          result;
    int unsigned                          nbeats;
    fop_sts_beat_t [MaxBeats-1:0]         beats;
    bit                                   watched;
    int unsigned                          watched_ppa;
  } sts_pkt_t;

  typedef struct {
    fop_unit_t spare_unit;
    logic [63:0] tag;
  } cell_t;

  // Die state
  die_op_t main_op[NumDies];
  die_op_t suspend_op[NumDies];
  die_op_t wait_q[NumDies][$];
  int unsigned outstanding[NumDies];
  bit outstanding_erase[NumDies];

  // NAND contents: key is the PPA
  fop_unit_t cell_spare[int unsigned];
  logic [63:0] cell_tag[int unsigned];
  bit cell_uncorrectable[int unsigned];
  int last_page[int unsigned];
  bit retired[int unsigned];
  int unsigned erase_number[int unsigned];

  // Units sourced from DRAM (footer, journal, checkpoint, anchor) beat by beat, and their snapshots while the die
  // is busy. Keys are {PPA, beat}.
  logic [AxiDataWidth-1:0] cell_beats[longint unsigned];
  logic [AxiDataWidth-1:0] prog_beats[longint unsigned];
  bit cell_dram[int unsigned];
  bit prog_dram[int unsigned];

  // Blocks (key as bad_block) whose erase a power cut interrupted, and planes lost to erase failures
  bit erase_torn[int unsigned];
  bit erase_bad[int unsigned];
  bit prog_bad[int unsigned];
  longint unsigned torn_programs = 0;
  longint unsigned torn_erases = 0;
  longint unsigned kept_unreported = 0;

  // Footer order per superblock: data die-pages accepted without status, and data die-pages completed
  int unsigned data_open[int unsigned];
  int unsigned data_done[int unsigned];
  longint unsigned footers_checked = 0;

  // Program failures: the spare each failed unit carried, superblocks hit by a failure, and superblocks whose
  // footer has started. A footer entry of a failed slot is that spare with the void flag.
  fop_unit_t fail_spare[int unsigned];
  bit fail_hit_sb[int unsigned];
  // A plane whose program failed at page p leaves its open superblock's slot numbering at page p + 2, while the
  // data die-pages and the footer size stay as at open (key as bad_block)
  int unsigned drop_page[int unsigned];
  bit footer_started[int unsigned];
  longint unsigned void_checked = 0;
  longint unsigned void_unchecked = 0;

  // Superblock header seen in page 0 since the block's last erase, the stream of the superblock's last use, and the
  // counts of checked headers and anchors
  sb_header_t sb_header[int unsigned];
  stream_e block_stream[int unsigned];
  longint unsigned headers_checked = 0;
  longint unsigned anchors_checked = 0;

  // Units that GC read uncorrectable, and how many of them were erased and programmed again
  bit uncorr_unit[int unsigned];
  bit uncorr_erased[int unsigned];
  longint unsigned uncorr_reused = 0;

  // Directed faults of the power-cut tests: the next program of a data unit of a listed LBA fails on that unit's
  // plane, or stores the unit uncorrectable. Each entry is used once.
  bit force_fail_lba[int unsigned];
  bit force_uncorr_lba[int unsigned];

  // Durability faults of the review cases. Every program and erase of a listed block plane fails (key as
  // bad_block), the next anchor_fail_next anchor programs fail, and a read of a listed PPA returns the unit stored
  // at another PPA or UNCORRECTABLE. A failed anchor plane counts as retired, since its bad-block bit is set.
  bit fail_always[int unsigned];
  int unsigned anchor_fail_next = 0;
  int unsigned read_alias[int unsigned];
  bit read_uncorr[int unsigned];
  bit torn_blocks[int unsigned];

  // Journal units that reach the flash tell the reference model which trims are durable
  import "DPI-C" function void ref_trim_journaled(input int unsigned lba, input int unsigned count);

  // Checkpoint record list (check_record_list): words 2 to 4 must name exactly the superblocks that took part
  // units of this checkpoint. Blocks are collected from the part units programmed since the last record.
  bit check_record_list = 0;

  // Anchor planes retired by a failure that no checkpoint has copied yet. The bad-block row in DRAM is lost at a
  // cut and the anchor may go there again after the rebuild (durability.rst, Anchor), so a cut forgets them. A
  // failure becomes durable with the first checkpoint whose bad-block units start after it.
  longint unsigned anchor_fail_at[int unsigned];
  // Planes of other superblocks retired by a program or erase failure, and the journal unit that took each one's
  // retirement record. A cut before a checkpoint copied the row and before that unit was programmed leaves the block
  // without a record of the failure, so the plane is not flagged when it is used again. It stays physically bad
  // instead and fails every later program and erase, which the block must handle as a new failure.
  longint unsigned plane_fail_at[int unsigned];
  int unsigned retire_unit[int unsigned];
  longint unsigned failures_forgotten = 0;
  longint unsigned bbt_first_at = 0;
  // The two copies of the bad-block table are read from DRAM at different times, so a row written between them is in
  // one copy only, and rebuild may load either. A plane that failed in that window and has no journaled retirement
  // stays undecided over a cut until the testbench reads the row that rebuild loaded.
  longint unsigned bbt_last_at = 0;
  longint unsigned ckpt_bbt_last_at = 0;
  bit bbt_undecided[int unsigned];
  longint unsigned ckpt_bbt_at = 0;
  bit ckpt_part_blocks[int unsigned];
  // part superblocks of the last checkpoint whose record copy was programmed, for the copy that follows it
  bit ckpt_done_blocks[int unsigned];
  logic [95:0] ckpt_done_key = '1;
  bit ckpt_map_blocks[int unsigned];
  longint unsigned records_checked = 0;
  longint unsigned records_bad = 0;
  // Directed faults of the failure tests: the next program of each listed kind (as program_kind_is names them) fails
  // on its lowest plane, and the next force_erase_fail erases of blocks 2 and up fail on their lowest plane
  string force_fail_kind[$];
  int unsigned force_erase_fail = 0;
  // Programs sent to each block, for tests that wait until a superblock is used again
  longint unsigned block_programs[int unsigned];
  // Host reads and programs holding host data that each die took, for tests that must reach every die
  longint unsigned die_host_reads[NumDies];
  longint unsigned die_host_programs[NumDies];
  longint unsigned die_gc_programs[NumDies];

  // Named events for directed power cuts, and the highest data sequence number programmed
  longint unsigned events[string];
  int unsigned last_full_block;
  logic [63:0] seq_max = '0;

  // Read-latency monitor: cycles at which GC programs started, per die
  longint unsigned gc_start[NumDies][$];

  // Request parsing per channel
  bit in_packet[NumChannels];
  fop_hdr_t pkt_hdr[NumChannels];
  fop_unit_t pkt_units[NumChannels][DiePageUnits];
  int unsigned pkt_count[NumChannels];
  logic prev_req_valid[NumChannels];
  logic prev_req_ready[NumChannels];
  fop_req_beat_t prev_req[NumChannels];

  // Status return per channel
  sts_pkt_t sts_q[NumChannels][$];
  bit sending[NumChannels];
  sts_pkt_t cur_sts[NumChannels];
  int unsigned beat_idx[NumChannels];

  initial begin
    string speed;
    if ($value$plusargs("die_speed=%s", speed)) begin
      if (speed == "slow") begin
        t_read = 300;
        t_prog = 2400;
        t_erase = 6000;
      end
    end
    void'($value$plusargs("t_read=%d", t_read));
    void'($value$plusargs("t_prog=%d", t_prog));
    void'($value$plusargs("t_erase=%d", t_erase));
    void'($value$plusargs("fop_stall=%d", req_stall_pct));
    void'($value$plusargs("fop_gap=%d", sts_gap_pct));
    void'($value$plusargs("prog_fail_rate=%d", prog_fail_rate));
    void'($value$plusargs("erase_fail_rate=%d", erase_fail_rate));
    void'($value$plusargs("uncorr_rate=%d", uncorr_rate));
    if ($test$plusargs("uncorr_data_only")) uncorr_data_only = 1;
    void'($value$plusargs("uncorr_ckpt_copy=%d", uncorr_ckpt_copy));
    void'($value$plusargs("uncorr_ckpt_data=%d", uncorr_ckpt_data));
    void'($value$plusargs("ckpt_bad_part=%s", ckpt_bad_part));
    void'($value$plusargs("ckpt_bad_delay=%d", ckpt_bad_delay));
    void'($value$plusargs("ckpt_good_delay=%d", ckpt_good_delay));
    if ($test$plusargs("uncorr_journal")) uncorr_journal = 1;
    void'($value$plusargs("fail_seed=%d", fail_seed));
    void'($value$plusargs("fail_kind=%s", fail_kind));
    void'($value$plusargs("fail_every=%d", fail_every));
    if ($test$plusargs("fail_all_planes")) fail_all_planes = 1;
    void'($value$plusargs("t_host_read=%d", t_host_read));
    void'($value$plusargs("req_burst=%d", req_burst));
    void'($value$plusargs("slow_dies=%h", slow_dies));
    void'($value$plusargs("slow_factor=%d", slow_factor));
  end

  function automatic longint unsigned beat_key(int unsigned ppa, int unsigned beat);
    return (64'(ppa) << 8) | 64'(beat);
  endfunction

  function automatic void drop_unit_data(int unsigned ppa, bit staged);
    if (staged ? !prog_dram.exists(ppa) : !cell_dram.exists(ppa)) return;
    for (int i = 0; i < int'(UnitBeats); i++) begin
      if (staged) prog_beats.delete(beat_key(ppa, i));
      else cell_beats.delete(beat_key(ppa, i));
    end
    if (staged) prog_dram.delete(ppa);
    else cell_dram.delete(ppa);
  endfunction

  function automatic void note(string name);
    if (!events.exists(name)) events[name] = 0;
    events[name]++;
  endfunction

  function automatic longint unsigned event_count(string name);
    return events.exists(name) ? events[name] : 0;
  endfunction

  // Superblock layout: good units, the footer set aside at the end, and the data die-pages before it
  function automatic bit good_plane(int unsigned block, int unsigned die, int unsigned plane);
    int unsigned key = block_key(block, die, plane);
    return !bad_block.exists(key) && !erase_bad.exists(key) && !prog_bad.exists(key);
  endfunction

  // A plane retired by a program failure leaves the superblock's layout at its next erase, since the open
  // superblock keeps its slots (interface.rst, Program failures)
  function automatic void retire_at_erase(int unsigned block);
    bit changed = 0;
    for (int d = 0; d < NumDies; d++)
      for (int p = 0; p < NumPlanes; p++) begin
        int unsigned key = block_key(block, d, p);
        if (retired.exists(key) && !erase_bad.exists(key) && !prog_bad.exists(key)) begin
          prog_bad[key] = 1;
          changed = 1;
        end
      end
    if (changed) layout_forget();
  endfunction

  function automatic bit die_in_use(int unsigned die);
    return die[2:0] < geo_channels && die[5:3] < geo_dies_per_channel;
  endfunction

  function automatic int unsigned diepage_units(int unsigned block, int unsigned die);
    int unsigned n = 0;
    for (int p = 0; p < NumPlanes; p++) if (good_plane(block, die, p)) n += UnitsPerPage;
    return n;
  endfunction

  // Per block: units of a page row, units up to each die in a row, the data limit and the data die-page count.
  // Cached, and dropped at reset and when an erase failure takes a plane away.
  int unsigned lay_row[int unsigned];
  int unsigned lay_limit[int unsigned];
  int unsigned lay_pages[int unsigned];
  int unsigned lay_upto[int unsigned][NumDies];

  function automatic void layout(int unsigned block);
    int unsigned n = 0;
    int unsigned total, limit, pages = 0;
    if (lay_row.exists(block)) return;
    for (int d = 0; d < NumDies; d++) begin
      if (die_in_use(d)) n += diepage_units(block, d);
      lay_upto[block][d] = n;
    end
    total = n * geo_pages;
    limit = total - (total + 255) / 256;
    for (int pg = 0; pg < int'(geo_pages); pg++)
      for (int d = 0; d < NumDies; d++)
        if (die_in_use(d) && diepage_units(block, d) != 0 && pg * n + lay_upto[block][d] <= limit) pages++;
    lay_row[block] = n;
    lay_limit[block] = limit;
    lay_pages[block] = pages;
  endfunction

  function automatic void layout_forget();
    lay_row.delete();
    lay_limit.delete();
    lay_pages.delete();
    lay_upto.delete();
  endfunction

  function automatic bit is_data_diepage(int unsigned block, int unsigned die, int unsigned page);
    layout(block);
    return page * lay_row[block] + lay_upto[block][die] <= lay_limit[block];
  endfunction

  function automatic int unsigned row_units_of(int unsigned block);
    layout(block);
    return lay_row[block];
  endfunction

  function automatic int unsigned data_diepages(int unsigned block);
    layout(block);
    return lay_pages[block];
  endfunction

  // Anchor superblocks hold single records and no footer
  function automatic bit has_footer(int unsigned block);
    return block >= 2;
  endfunction

  // Footer entries against the spares of the slots they describe
  function automatic void check_footer_unit(int unsigned block, int unsigned k, int unsigned footer_ppa,
                                            spare_t sp);
    int unsigned slot = 0;
    int unsigned bad = 0;
    logic [63:0] seq_top = '0;
    for (int pg = 0; pg < int'(geo_pages); pg++)
      for (int d = 0; d < NumDies; d++) begin
        if (!die_in_use(d) || !is_data_diepage(block, d, pg)) continue;
        for (int p = 0; p < NumPlanes; p++) begin
          if (!good_plane(block, d, p)) continue;
          if (drop_page.exists(block_key(block, d, p)) && pg >= drop_page[block_key(block, d, p)]) continue;
          for (int un = 0; un < UnitsPerPage; un++) begin
            int unsigned ppa = make_ppa(block, pg, d, p, un);
            if (slot >= 256 * k && slot < 256 * (k + 1)) begin
              int unsigned off = (slot - 256 * k) * 16;
              logic [AxiDataWidth-1:0] beat = prog_beats[beat_key(footer_ppa, off / 32)];
              logic [127:0] entry = beat[(off%32)*8+:128];
              logic [127:0] want = '0;
              bit free_void = 0;
              // a failed slot holds a torn unit, so its void entry is judged first
              if (fail_spare.exists(ppa)) begin
                // void entry: the spare of the failed program with bit 1 set
                spare_t sp_slot = fail_spare[ppa].spare;
                logic [31:0] flags = {17'h0, sp_slot.flags, 1'b0, sp_slot.stype, 5'h0, sp_slot.stype == SparePad, 1'b1,
                                      sp_slot.stype != SparePad};
                want = {sp_slot.seq, flags, sp_slot.lba};
                void_checked++;
              end else if (cell_spare.exists(ppa)) begin
                spare_t sp_slot = cell_spare[ppa].spare;
                logic [31:0] flags = {17'h0, sp_slot.flags, 1'b0, sp_slot.stype, 5'h0, sp_slot.stype == SparePad, 1'b0,
                                      sp_slot.stype != SparePad};
                want = {sp_slot.seq, flags, sp_slot.lba};
                if (sp_slot.stype == SpareData && sp_slot.seq > seq_top) seq_top = sp_slot.seq;
              end else if (drop_page.exists(block_key(block, d, p)) && pg + 1 == drop_page[block_key(block, d, p)]) begin
                // the page after a failure is never programmed on the failed plane: the unit or pad bound there,
                // with the void flag
                free_void = 1;
              end
              if (free_void) begin
                if (!entry[33] || entry[32] == entry[34]) begin
                  bad++;
                  if (bad <= 3)
                    tb_error($sformatf("flash: footer unit %0d of superblock %0d, entry %0d (PPA 0x%h) on a dropped plane is lba 0x%h flags 0x%h, not a void unit or pad",
                                       k, block, slot, ppa, entry[31:0], entry[63:32]));
                end
                void_unchecked++;
              end else if (entry != want) begin
                bad++;
                if (bad <= 3)
                  tb_error($sformatf("flash: footer unit %0d of superblock %0d, entry %0d (PPA 0x%h) is lba 0x%h flags 0x%h seq 0x%h, the slot holds lba 0x%h flags 0x%h seq 0x%h",
                                     k, block, slot, ppa, entry[31:0], entry[63:32], entry[127:64], want[31:0],
                                     want[63:32], want[127:64]));
              end
            end
            slot++;
          end
        end
      end
    for (int e = 0; e < 256; e++) begin
      int unsigned j = 256 * k + e;
      logic [AxiDataWidth-1:0] beat = prog_beats[beat_key(footer_ppa, e / 2)];
      if (j >= slot && beat[(e%2)*128+:128] != '0) begin
        bad++;
        if (bad <= 3) tb_error($sformatf("flash: footer unit %0d of superblock %0d, entry %0d past the last slot %0d is not zero",
                                         k, block, j, slot));
      end
    end
    if (sp.seq < seq_top)
      tb_error($sformatf("flash: footer unit %0d of superblock %0d carries close sequence 0x%h, below data sequence 0x%h",
                         k, block, sp.seq, seq_top));
    // aux holds the slot count (durability.rst, Spares), except in page 0 of a one-page block, where the header goes
    if (geo_pages > 1 && int'(sp.aux) != slot)
      tb_error($sformatf("flash: footer unit %0d of superblock %0d carries slot count %0d in aux, the superblock has %0d slots",
                         k, block, sp.aux, slot));
    footers_checked++;
  endfunction

  // Previous-superblock links: each stream's page-0 headers come in grant order, so a new header must name the
  // superblock whose header the same stream wrote last since reset, or 0xFFF for its first one. Checked only where
  // check_links is set (power_header_links).
  bit check_links = 0;
  int unsigned link_last[4];
  bit link_seen[4];
  longint unsigned links_checked = 0;
  longint unsigned links_bad = 0;

  function automatic void chain_restart();
    for (int i = 0; i < 4; i++) link_seen[i] = 0;
  endfunction

  function automatic void check_link(int unsigned block, stream_e stream, sb_header_t hdr);
    int unsigned want = link_seen[stream] ? link_last[stream] : 12'hFFF;
    links_checked++;
    if (check_links && hdr.prev_sb != want) begin
      links_bad++;
      tb_error($sformatf("flash: header of superblock %0d (stream %s, open 0x%h) names previous superblock %0d, the stream's last header was in %0d",
                         block, stream.name(), hdr.open_seq, hdr.prev_sb, want));
    end
    link_seen[stream] = 1;
    link_last[stream] = block;
  endfunction

  // Header slices in page 0 agree across planes, dies and programs of one superblock; aux is zero elsewhere; data
  // sequence numbers lie above the open sequence
  function automatic void check_header_slices(fop_hdr_t h, const ref die_op_t op);
    if (!has_footer(h.block)) return;
    for (int p = 0; p < NumPlanes; p++) begin
      logic [HeaderWidth-1:0] bits = '0;
      sb_header_t seen;
      if (!h.plane_mask[p]) continue;
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned u = unit_index(h.unit_mask, k);
        if (u / 4 != p) continue;
        if (h.page != 0 && op.units[k].spare.aux != '0 && op.units[k].spare.stype != SpareFooter)
          tb_error($sformatf("flash: unit %0d outside page 0 carries aux 0x%h (%s)", u, op.units[k].spare.aux, hdr_str(h)));
        bits[24*(u%4)+:24] = op.units[k].spare.aux;
      end
      if (h.page != 0) continue;
      headers_checked++;
      seen = sb_header_t'(bits);
      if (seen.zero != '0)
        tb_error($sformatf("flash: header of superblock %0d on die %0d plane %0d has bits 95:92 set (%s)", h.block, h.die,
                           p, hdr_str(h)));
      if (!sb_header.exists(h.block)) begin
        sb_header[h.block] = seen;
        note("header_new");
        for (int k = 0; k < op.nunits; k++)
          if (unit_index(h.unit_mask, k) / 4 == p) begin
            check_link(h.block, op.units[k].spare.stream, seen);
            break;
          end
      end else if (sb_header[h.block] != seen)
        tb_error($sformatf("flash: header of superblock %0d on die %0d plane %0d is 0x%h, an earlier page 0 of it carried 0x%h",
                           h.block, h.die, p, bits, sb_header[h.block]));
    end
    if (!sb_header.exists(h.block)) return;
    for (int k = 0; k < op.nunits; k++)
      if (op.units[k].spare.stype == SpareData && op.units[k].spare.seq <= sb_header[h.block].open_seq)
        tb_error($sformatf("flash: data unit of LBA 0x%h has sequence 0x%h, not above its superblock's open sequence 0x%h (%s)",
                           op.units[k].spare.lba, op.units[k].spare.seq, sb_header[h.block].open_seq, hdr_str(h)));
  endfunction

  // Journal unit: known record types in sequence order, empty words only at the end, the spare sequence that of the
  // last record, trims that the front end sent and uncorrectable marks of LBAs that GC read uncorrectable
  longint unsigned journals_checked = 0;
  longint unsigned journal_records = 0;

  // Journal units in the order the dies took them, for the journal tests
  typedef struct {
    int unsigned     serial;
    longint unsigned addr;
    int unsigned     records;
    longint unsigned at;
  } journal_seen_t;
  journal_seen_t journal_seen[$];
  int unsigned journal_unit_records;

  function automatic void check_journal(int unsigned ppa, spare_t sp);
    logic [63:0] last_seq = '0;
    bit ended = 0;
    int unsigned bad = 0;
    journals_checked++;
    journal_unit_records = 0;
    for (int w = 0; w < int'(UnitBeats); w++) begin
      jrnl_rec_t rec = jrnl_rec_t'(prog_beats[beat_key(ppa, w)]);
      string why = "";
      if (rec.rtype == JrnlEmpty) begin
        if (prog_beats[beat_key(ppa, w)] != '0) why = "an empty word that is not zero";
        ended = 1;
      end else begin
        journal_records++;
        journal_unit_records++;
        if (ended) why = "a record after an empty word";
        else if (rec.rtype > JrnlErase) why = "an unknown record type";
        else if (rec.zero_low != '0 || rec.zero_high != '0) why = "nonzero reserved bits";
        else if (rec.seq < last_seq) why = "a sequence below the record before it";
        else if (rec.rtype == JrnlTrim && !trim_accepted.exists({rec.a, rec.b})) why = "a trim the front end never sent";
        else if (rec.rtype == JrnlUncorr && !gc_uncorr_tag.exists(rec.a)) why = "an uncorrectable mark GC never met";
        else if (rec.rtype == JrnlErase && (rec.a < 2 || rec.a >= geo_blocks || rec.b == 0 || rec.c != 0))
          why = "an erase record of an anchor or missing superblock, or with count 0";
        if (rec.rtype == JrnlRetire) retire_unit[block_key(rec.a, rec.b[31:2], rec.b[1:0])] = ppa;
        last_seq = rec.seq;
      end
      if (why != "") begin
        bad++;
        if (bad <= 3)
          tb_error($sformatf("flash: journal unit %0d at PPA 0x%h, word %0d (type %0d a 0x%h b 0x%h seq 0x%h) is %s",
                             sp.lba, ppa, w, rec.rtype, rec.a, rec.b, rec.seq, why));
      end
    end
    if (sp.seq != last_seq)
      tb_error($sformatf("flash: journal unit %0d at PPA 0x%h carries sequence 0x%h, its last record has 0x%h", sp.lba,
                         ppa, sp.seq, last_seq));
  endfunction

  // Anchor: magic, generation and C as in its spare, and two programmed copies of a checkpoint record of the same
  // C and C_end in different die-pages
  function automatic void check_anchor(int unsigned ppa, spare_t sp);
    logic [AxiDataWidth-1:0] word = prog_beats[beat_key(ppa, 0)];
    anchors_checked++;
    if (word[31:0] != 32'h4853_5741 || word[63:32] != sp.lba || word[191:128] != sp.seq || word[255:192] < word[191:128])
      tb_error($sformatf("flash: anchor at PPA 0x%h reads magic 0x%h generation %0d C 0x%h C_end 0x%h, its spare has generation %0d C 0x%h",
                         ppa, word[31:0], word[63:32], word[191:128], word[255:192], sp.lba, sp.seq));
    if (word[95:68] == word[127:100])
      tb_error($sformatf("flash: anchor at PPA 0x%h names record copies 0x%h and 0x%h in one die-page", ppa, word[95:64],
                         word[127:96]));
    for (int copy = 0; copy < 2; copy++) check_anchor_record(ppa, word, copy == 0 ? word[95:64] : word[127:96]);
  endfunction

  function automatic void check_anchor_record(int unsigned ppa, logic [AxiDataWidth-1:0] word, logic [31:0] record);
    if (!cell_spare.exists(record) || cell_spare[record].spare.stype != SpareCheckpoint ||
        cell_spare[record].spare.flags != 3'(CkptPartRecord) || !cell_dram.exists(record)) begin
      tb_error($sformatf("flash: anchor at PPA 0x%h points at PPA 0x%h, which holds no programmed checkpoint record", ppa,
                         record));
    end else begin
      logic [AxiDataWidth-1:0] rec = cell_beats[beat_key(record, 0)];
      if (rec[31:0] != 32'h4853_5743 || rec[191:128] != word[191:128] || rec[255:192] != word[255:192] ||
          cell_spare[record].spare.seq != word[191:128])
        tb_error($sformatf("flash: checkpoint record at PPA 0x%h reads magic 0x%h C 0x%h C_end 0x%h (spare C 0x%h), its anchor says C 0x%h C_end 0x%h",
                           record, rec[31:0], rec[191:128], rec[255:192], cell_spare[record].spare.seq, word[191:128],
                           word[255:192]));
    end
  endfunction

  // Checkpoint record: the superblocks listed in words 2 to 4 against those that took this checkpoint's part units
  function automatic void check_record(int unsigned block, int unsigned ppa, spare_t sp);
    logic [AxiDataWidth-1:0] word1 = prog_beats[beat_key(ppa, 1)];
    int unsigned listed_count = word1[31:0];
    bit listed[int unsigned];
    string missing = "", extra = "";
    logic [AxiDataWidth-1:0] word0 = prog_beats[beat_key(ppa, 0)];
    int unsigned table_units = (int'(geo_blocks) + 127) / 128;
    bit parts[int unsigned] = ckpt_part_blocks;
    // the second copy of a record can come after the first has completed
    if ({sp.lba, sp.seq} == ckpt_done_key) parts = ckpt_done_blocks;
    if (ckpt_map_blocks.exists(block)) note("record_with_map");
    if (parts.exists(block)) note("record_with_parts");
    // One superblock-table unit and one bad-block unit per 128 superblocks of the geometry (durability.rst)
    if (int'(word0[95:64]) != table_units || int'(word0[127:96]) != table_units)
      tb_error($sformatf("flash: checkpoint record at PPA 0x%h gives %0d superblock-table and %0d bad-block units, expected %0d each",
                         ppa, word0[95:64], word0[127:96], table_units));
    if (!check_record_list) return;
    records_checked++;
    for (int k = 0; k < 48 && k < int'(listed_count); k++) begin
      logic [AxiDataWidth-1:0] word = prog_beats[beat_key(ppa, 2 + k / 16)];
      listed[word[(k%16)*16+:16]] = 1;
    end
    foreach (parts[b]) if (!listed.exists(b)) missing = {missing, $sformatf(" %0d", b)};
    foreach (listed[b]) if (!parts.exists(b)) extra = {extra, $sformatf(" %0d", b)};
    if (listed_count > 48 || missing != "" || extra != "") begin
      records_bad++;
      tb_error($sformatf("flash: checkpoint record at PPA 0x%h (superblock %0d) lists %0d superblocks, leaves out%s%s and names%s, which hold no part unit of it",
                         ppa, block, listed_count, missing == "" ? " none" : missing,
                         parts.exists(block) ? " (the record's own superblock holds part units)" : "",
                         extra == "" ? " none" : extra));
    end
  endfunction

  function automatic spare_t torn_spare(int unsigned ppa, int unsigned salt);
    spare_t sp;
    logic [63:0] x = {fail_hash(salt, ppa, 1), fail_hash(salt, ppa, 2)};
    sp = {x, x};
    sp.stype = SpareTorn;
    return sp;
  endfunction

  // Power cut: a program or erase still running on its die is torn. A program whose die has finished stays
  // programmed even when the block never saw its status, as a real die would leave it.
  function automatic void tear_in_flight();
    for (int d = 0; d < NumDies; d++) begin
      fop_hdr_t h = main_op[d].hdr;
      if (!main_op[d].active) continue;
      if (h.opcode == FopProgram || h.opcode == FopErase) torn_blocks[h.block] = 1;
      if (h.opcode == FopProgram) begin
        torn_programs++;
        for (int k = 0; k < main_op[d].nunits; k++) begin
          int unsigned u = unit_index(h.unit_mask, k);
          int unsigned ppa = make_ppa(h.block, h.page, h.die, u / 4, u % 4);
          cell_spare[ppa] = '{data_ref: main_op[d].units[k].data_ref, spare: torn_spare(ppa, 17)};
          cell_tag[ppa] = 64'hDEAD_DEAD_DEAD_DEAD;
          cell_uncorrectable[ppa] = 1;
          drop_unit_data(ppa, 1);
        end
      end
      if (h.opcode == FopErase) begin
        torn_erases++;
        for (int p = 0; p < NumPlanes; p++) begin
          if (!h.plane_mask[p]) continue;
          erase_torn[block_key(h.block, h.die, p)] = 1;
          for (int pg = 0; pg < int'(geo_pages); pg++)
            for (int un = 0; un < UnitsPerPage; un++) begin
              int unsigned ppa = make_ppa(h.block, pg, h.die, p, un);
              cell_spare[ppa] = '{data_ref: '0, spare: torn_spare(ppa, 19)};
              cell_tag[ppa] = 64'hDEAD_DEAD_DEAD_DEAD;
              cell_uncorrectable[ppa] = 1;
              drop_unit_data(ppa, 0);
            end
        end
      end
    end
    for (int c = 0; c < NumChannels; c++)
      for (int i = 0; i < sts_q[c].size(); i++) if (sts_q[c][i].is_prog) kept_unreported++;
    if (sending_any()) kept_unreported++;
    data_open.delete();
  endfunction

  function automatic bit sending_any();
    for (int c = 0; c < NumChannels; c++) if (sending[c] && cur_sts[c].is_prog) return 1;
    return 0;
  endfunction

  function automatic int unsigned popcount16(logic [DiePageUnits-1:0] mask);
    int unsigned n = 0;
    for (int i = 0; i < DiePageUnits; i++) n += mask[i];
    return n;
  endfunction

  function automatic int unsigned unit_index(logic [DiePageUnits-1:0] mask, int unsigned k);
    int unsigned n = 0;
    for (int i = 0; i < DiePageUnits; i++) begin
      if (mask[i]) begin
        if (n == k) return i;
        n++;
      end
    end
    return 0;
  endfunction

  function automatic bit is_host_read(fop_hdr_t h);
    return h.opcode == FopRead && h.op_id >= HostReadOpBase && h.op_id < SysOpBase;
  endfunction

  function automatic string hdr_str(fop_hdr_t h);
    return $sformatf("op_id %0d opcode %0d die %0d planes %b block %0d page %0d units %h", h.op_id, h.opcode,
                     h.die, h.plane_mask, h.block, h.page, h.unit_mask);
  endfunction

  // Header rules of the flash-op port
  function automatic void check_header(int unsigned ch, fop_hdr_t h);
    logic [NumPlanes-1:0] planes_of_units;
    int unsigned die_in_ch = h.die[5:3];
    for (int p = 0; p < NumPlanes; p++) planes_of_units[p] = |h.unit_mask[p*4+:4];
    if (h.die[2:0] != ch[2:0]) tb_error($sformatf("flash ch %0d: die %0d belongs to another channel", ch, h.die));
    if (ch >= geo_channels || die_in_ch >= geo_dies_per_channel)
      tb_error($sformatf("flash ch %0d: die %0d is not in use (%s)", ch, h.die, hdr_str(h)));
    if (h.block >= geo_blocks) tb_error($sformatf("flash ch %0d: block out of range (%s)", ch, hdr_str(h)));
    if (h.opcode == FopErase) begin
      if (h.unit_mask != '0 || h.plane_mask == '0)
        tb_error($sformatf("flash ch %0d: malformed erase (%s)", ch, hdr_str(h)));
    end else if (h.opcode == FopRead || h.opcode == FopProgram) begin
      if (h.unit_mask == '0 || planes_of_units != h.plane_mask)
        tb_error($sformatf("flash ch %0d: plane_mask does not match unit_mask (%s)", ch, hdr_str(h)));
      if (h.page >= geo_pages) tb_error($sformatf("flash ch %0d: page out of range (%s)", ch, hdr_str(h)));
    end else begin
      tb_error($sformatf("flash ch %0d: unknown opcode (%s)", ch, hdr_str(h)));
    end
    // the anchor is a one-unit program in an anchor superblock
    if (h.opcode == FopProgram && (h.block >= 2 || h.op_id < SysOpBase)) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (h.plane_mask[p] && h.unit_mask[p*4+:4] != 4'hF)
          tb_error($sformatf("flash ch %0d: program of a partial NAND page (%s)", ch, hdr_str(h)));
      end
    end
    if (h.suspend_ok && h.opcode != FopRead)
      tb_error($sformatf("flash ch %0d: suspend_ok on a non-read (%s)", ch, hdr_str(h)));
    if (h.op_id >= HostReadOpBase && h.op_id < SysOpBase) begin
      if (h.op_id != HostReadOpBase + h.die || h.opcode != FopRead)
        tb_error($sformatf("flash ch %0d: host-read op_id does not match its die (%s)", ch, hdr_str(h)));
    end
    if (h.op_id >= SysOpBase && h.op_id != SysOpBase + h.die)
      tb_error($sformatf("flash ch %0d: system-op op_id does not match its die (%s)", ch, hdr_str(h)));
    for (int p = 0; p < NumPlanes; p++) begin
      if (h.plane_mask[p] && bad_block.exists(block_key(h.block, h.die, p)))
        tb_error($sformatf("flash ch %0d: op on a bad block, plane %0d (%s)", ch, p, hdr_str(h)));
      if (h.plane_mask[p] && h.opcode != FopRead && retired.exists(block_key(h.block, h.die, p)))
        tb_error($sformatf("flash ch %0d: program or erase of a failed block, plane %0d (%s)", ch, p, hdr_str(h)));
      if (h.plane_mask[p] && h.opcode == FopProgram && erase_torn.exists(block_key(h.block, h.die, p)))
        tb_error($sformatf("flash ch %0d: program of a block whose erase was cut by power loss, plane %0d (%s)", ch, p,
                           hdr_str(h)));
    end
  endfunction

  // LBAs whose latest data sits in a block, for reads aimed at a victim
  function automatic void current_lbas(input int unsigned block, ref logic [31:0] lbas[$]);
    for (int pg = 0; pg < int'(geo_pages); pg++)
      for (int d = 0; d < NumDies; d++) begin
        if (d[2:0] >= geo_channels || d[5:3] >= geo_dies_per_channel) continue;
        for (int u = 0; u < DiePageUnits; u++) begin
          int unsigned ppa = make_ppa(block, pg, d, u / 4, u % 4);
          if (!cell_spare.exists(ppa) || cell_spare[ppa].spare.stype != SpareData) continue;
          if (ref_current_mapped(cell_spare[ppa].spare.lba) &&
              ref_current_value(cell_spare[ppa].spare.lba) == cell_tag[ppa])
            lbas.push_back(cell_spare[ppa].spare.lba);
        end
      end
  endfunction

  // Requests checked at acceptance: GC buffer pins, and erases against host reads of the same block
  function automatic void check_order(input die_op_t op);
    fop_hdr_t h = op.hdr;
    if (h.opcode != FopRead || !is_host_read(h)) last_gc_op = cycle;
    if (h.opcode == FopRead && h.op_id < HostReadOpBase) begin
      if (!victim_block.exists(h.block) && gc_read_watch) victim_new.push_back(h.block);
      victim_block[h.block] = 1;
      gc_last_read_at[h.block] = cycle;
      if (pin_trace) $display("[%0d] GC read die %0d block %0d page %0d, %0d GC buffers pinned", cycle, h.die, h.block,
                              h.page, gc_pin.num());
      if (gc_pin.num() != 0) gc_reads_while_pinned++;
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned hd = 32'(op.units[k].data_ref.addr);
        if (op.units[k].data_ref.kind != DataRefGc) continue;
        gc_units_read++;
        gc_handle_used[hd] = 1;
        if (gc_pin.exists(hd))
          tb_error($sformatf("flash: GC read into buffer 0x%h, which a BUFFER_HIT of LBA 0x%h pins until its copy-done (%s)",
                             hd, gc_pin_lba[hd], hdr_str(h)));
      end
    end
    if (is_host_read(h)) begin
      if (!host_reads_at_die.exists(h.block)) host_reads_at_die[h.block] = 0;
      host_reads_at_die[h.block]++;
      if (victim_block.exists(h.block)) victim_block_reads++;
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned hd = 32'(op.units[k].data_ref.addr);
        int unsigned u = unit_index(h.unit_mask, k);
        int unsigned ppa = make_ppa(h.block, h.page, h.die, u / 4, u % 4);
        if (read_accept_cycle.exists(hd) && erase_cycle.exists(h.block) &&
            erase_cycle[h.block] > read_accept_cycle[hd] && !cell_spare.exists(ppa))
          tb_error($sformatf("flash: host read of PPA 0x%h (accepted at %0d) reaches the die after block %0d was erased at %0d",
                             ppa, read_accept_cycle[hd], h.block, erase_cycle[h.block]));
      end
    end
    if (h.opcode == FopErase) begin
      erase_cycle[h.block] = cycle;
      // a host read of the victim that returned after GC had read its last unit there
      if (victim_block.exists(h.block) && host_read_done_at.exists(h.block) && gc_last_read_at.exists(h.block) &&
          host_read_done_at[h.block] > gc_last_read_at[h.block]) begin
        erase_after_late_read++;
        if (erase_read_gap_min == 0 || cycle - host_read_done_at[h.block] < erase_read_gap_min)
          erase_read_gap_min = cycle - host_read_done_at[h.block];
      end
      victim_block.delete(h.block);
      if (host_reads_at_die.exists(h.block) && host_reads_at_die[h.block] != 0)
        tb_error($sformatf("flash: erase of block %0d while %0d host reads of that block have not returned status (%s)",
                           h.block, host_reads_at_die[h.block], hdr_str(h)));
    end
  endfunction

  // Work done when the die accepts the op
  function automatic void start_op(inout die_op_t op);
    fop_hdr_t h = op.hdr;
    longint unsigned busy;
    case (h.opcode)
      FopRead: busy = (is_host_read(h) && t_host_read != 0) ? t_host_read : t_read;
      FopProgram: busy = slow_dies[h.die] ? t_prog * slow_factor : t_prog;
      default: busy = t_erase;
    endcase
    op.end_cycle = cycle + busy;
    op.active = 1;

    if (h.opcode == FopProgram) begin
      bit gc_prog = 0;
      bit host_prog = 0;
      bit footer_op = 0;
      bit data_op = 0;
      st_programs++;
      note("program");
      block_programs[h.block] = (block_programs.exists(h.block) ? block_programs[h.block] : 0) + 1;
      for (int p = 0; p < NumPlanes; p++) begin
        int unsigned key = block_key(h.block, h.die, p);
        if (!h.plane_mask[p]) continue;
        if (last_page.exists(key) && int'(h.page) <= last_page[key])
          tb_error($sformatf("flash: page %0d programmed after page %0d in die %0d plane %0d block %0d",
                             h.page, last_page[key], h.die, p, h.block));
        last_page[key] = h.page;
      end
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned u = unit_index(h.unit_mask, k);
        fop_unit_t b = op.units[k];
        spare_t sp = b.spare;
        logic [63:0] tag;
        int unsigned ppa = make_ppa(h.block, h.page, h.die, u / 4, u % 4);
        case (b.data_ref.kind)
          DataRefHost: begin
            int unsigned hd = 32'(b.data_ref.addr);
            if (!is_write_handle(hd) || !host_buf.exists(hd)) begin
              tb_error($sformatf("flash: program names host buffer 0x%h, which holds no write data", hd));
              tag = '0;
            end else begin
              tag = host_buf[hd];
            end
            if (host_released.exists(hd))
              tb_error($sformatf("flash: program from host buffer 0x%h after its release", hd));
          end
          DataRefGc: begin
            int unsigned hd = 32'(b.data_ref.addr);
            if (!is_gc_handle(hd) || !gc_buf.exists(hd)) begin
              tb_error($sformatf("flash: program names GC buffer 0x%h, which holds no data", hd));
              tag = '0;
            end else begin
              tag = gc_buf[hd];
            end
            if (gc_pin.exists(hd) && sp.lba != gc_pin_lba[hd])
              tb_error($sformatf("flash: program of LBA 0x%h from GC buffer 0x%h, which a BUFFER_HIT of LBA 0x%h still pins",
                                 sp.lba, hd, gc_pin_lba[hd]));
          end
          DataRefPad: tag = PadTag;
          default: begin
            longint unsigned a = 64'(b.data_ref.addr);
            tag = 64'(b.data_ref.addr);
            if (a[11:0] != 0) tb_error($sformatf("flash: program of PPA 0x%h from DRAM 0x%h, not 4 KiB aligned", ppa, a));
            for (int i = 0; i < int'(UnitBeats); i++) prog_beats[beat_key(ppa, i)] = dram_peek(a + 64'(i) * 32);
            prog_dram[ppa] = 1;
            if (sp.stype == SpareFooter && has_footer(h.block)) check_footer_unit(h.block, sp.lba, ppa, sp);
            if (sp.stype == SpareCheckpoint && sp.flags == 3'(CkptPartRecord)) check_record(h.block, ppa, sp);
          end
        endcase
        if (b.data_ref.kind != DataRefDram && (sp.stype == SpareFooter || sp.stype == SpareJournal ||
                                               sp.stype == SpareCheckpoint || sp.stype == SpareAnchor))
          tb_error($sformatf("flash: %s unit at PPA 0x%h not sourced from DRAM", sp.stype.name(), ppa));
        if (sp.stype == SpareFooter) footer_op = 1;
        if (sp.stype == SpareAnchor) note("anchor_accept");
        if (sp.stype == SpareCheckpoint && sp.flags == 3'(CkptPartRecord)) note("ckpt_record_accept");
        if (sp.stype == SpareCheckpoint) note("ckpt_unit_accept");
        if (sp.stype == SpareCheckpoint && sp.flags == 3'(CkptPartBbt) && bbt_first_at == 0) bbt_first_at = cycle;
        if (sp.stype == SpareCheckpoint && sp.flags == 3'(CkptPartBbt)) bbt_last_at = cycle;
        if (sp.stype == SpareJournal) note("journal_accept");
        if (sp.stype == SpareData && sp.seq > seq_max) seq_max = sp.seq;
        if (sp.stype == SpareAnchor && b.data_ref.kind == DataRefDram) check_anchor(ppa, sp);
        if (sp.stype == SpareJournal && b.data_ref.kind == DataRefDram) begin
          check_journal(ppa, sp);
          journal_seen.push_back('{serial: sp.lba, addr: 64'(b.data_ref.addr), records: journal_unit_records, at: cycle});
        end
        if (sp.stype == SpareData && tag[63:32] != sp.lba)
          tb_error($sformatf("flash: unit for LBA 0x%h carries data of LBA 0x%h (PPA 0x%h)", sp.lba, tag[63:32],
                             ppa));
        if (sp.stype == SparePad && b.data_ref.kind != DataRefPad)
          tb_error($sformatf("flash: pad unit at PPA 0x%h sourced from a buffer", ppa));
        if (cell_spare.exists(ppa))
          tb_error($sformatf("flash: PPA 0x%h programmed twice without an erase", ppa));
        if (uncorr_erased.exists(ppa)) begin
          uncorr_reused++;
          uncorr_erased.delete(ppa);
          uncorr_unit.delete(ppa);
        end
        op.tags[k] = tag;
        if (sp.stype == SpareData && (sp.stream == StreamGc || sp.stream == StreamCold)) gc_prog = 1;
        if (b.data_ref.kind == DataRefHost) host_prog = 1;
      end
      check_header_slices(h, op);
      if (h.page == 0 && op.nunits != 0) block_stream[h.block] = op.units[0].spare.stream;
      if (host_prog) die_host_programs[h.die]++;
      if (gc_prog) begin
        die_gc_programs[h.die]++;
        gc_start[h.die].push_back(cycle);
        if (gc_start[h.die].size() > 64) void'(gc_start[h.die].pop_front());
      end

      // footer die-pages only after every data die-page of the superblock has completed
      if (has_footer(h.block)) begin
        data_op = is_data_diepage(h.block, h.die, h.page);
        if (footer_op && data_op)
          tb_error($sformatf("flash: footer unit placed in a data die-page (%s)", hdr_str(h)));
        if (!data_op && !footer_op) begin
          for (int k = 0; k < op.nunits; k++)
            if (op.units[k].spare.stype == SpareData)
              tb_error($sformatf("flash: data unit of LBA 0x%h placed in the footer area (%s)", op.units[k].spare.lba,
                                 hdr_str(h)));
        end
        if (footer_op) begin
          int unsigned open_n = data_open.exists(h.block) ? data_open[h.block] : 0;
          int unsigned done_n = data_done.exists(h.block) ? data_done[h.block] : 0;
          note("footer_accept");
          // a die that lost its block skips its later data die-pages, so after a failure only the order is checked
          if (open_n != 0 || (!fail_hit_sb.exists(h.block) && done_n != data_diepages(h.block)))
            tb_error($sformatf("flash: footer of superblock %0d programmed with %0d of its %0d data die-pages completed and %0d in flight (%s)",
                               h.block, done_n, data_diepages(h.block), open_n, hdr_str(h)));
          footer_started[h.block] = 1;
        end
        if (data_op && footer_started.exists(h.block))
          tb_error($sformatf("flash: data die-page of superblock %0d programmed after its footer (%s)", h.block,
                             hdr_str(h)));
        if (data_op) begin
          if (!data_open.exists(h.block)) data_open[h.block] = 0;
          data_open[h.block]++;
        end
      end
      op.data_page = data_op && has_footer(h.block);
    end

    if (h.opcode == FopErase) begin
      st_erases++;
      note(h.block < 2 ? "anchor_erase_accept" : "erase_accept");
      data_done.delete(h.block);
      sb_header.delete(h.block);
      fail_hit_sb.delete(h.block);
      footer_started.delete(h.block);
      retire_at_erase(h.block);
      for (int d = 0; d < NumDies; d++)
        for (int p = 0; p < NumPlanes; p++) drop_page.delete(block_key(h.block, d, p));
      for (int p = 0; p < NumPlanes; p++) begin
        if (!h.plane_mask[p]) continue;
        erase_torn.delete(block_key(h.block, h.die, p));
        for (int pg = 0; pg < int'(geo_pages); pg++) begin
          for (int un = 0; un < UnitsPerPage; un++) begin
            int unsigned ppa = make_ppa(h.block, pg, h.die, p, un);
            fail_spare.delete(ppa);
            if (cell_spare.exists(ppa)) begin
              spare_t sp = cell_spare[ppa].spare;
              // an uncorrectable unit holds no data that an erase could lose
              if (sp.stype == SpareData) begin
                if (ref_unit_erased(cell_tag[ppa], sp.lba, ppa) != 0 && !cell_uncorrectable.exists(ppa)) begin
                  string where = "no GC buffer holds it";
                  foreach (gc_buf[g]) if (gc_buf[g] == cell_tag[ppa]) where = $sformatf("GC buffer 0x%h holds it", g);
                  tb_error($sformatf("%s; %s", ref_message(), where));
                end
              end
              cell_spare.delete(ppa);
              cell_tag.delete(ppa);
              cell_uncorrectable.delete(ppa);
              data_uncorrectable.delete(ppa);
              drop_unit_data(ppa, 0);
              if (uncorr_unit.exists(ppa)) uncorr_erased[ppa] = 1;
            end
          end
        end
        last_page.delete(block_key(h.block, h.die, p));
      end
    end

    if (h.opcode == FopRead) begin
      st_reads++;
      if (is_host_read(h)) begin
        die_host_reads[h.die]++;
        monitor_host_read(op);
      end
      if (read_delay.num() != 0)
        for (int k = 0; k < op.nunits; k++) begin
          int unsigned u = unit_index(h.unit_mask, k);
          int unsigned ppa = make_ppa(h.block, h.page, h.die, u / 4, u % 4);
          if (op.units[k].data_ref.kind == DataRefDram && read_delay.exists(ppa)) begin
            op.end_cycle += read_delay[ppa];
            note("ckpt_read_delayed");
          end
        end
    end
  endfunction

  // Spoils one copy of a part unit of the checkpoint with this C and these generation bits, as +ckpt_bad_part
  // names, chosen at random among the units with two readable copies on flash. Returns 0 when there is none.
  function automatic bit spoil_ckpt_copy(input logic [63:0] c, input logic [9:0] gen_bits, output int unsigned index);
    int unsigned copies[int unsigned][$];
    int unsigned pairs[$];
    int part;
    case (ckpt_bad_part)
      "map": part = CkptPartMap;
      "sbt": part = CkptPartSbt;
      "bbt": part = CkptPartBbt;
      default: begin
        tb_error($sformatf("flash: +ckpt_bad_part=%s names no part (map, sbt or bbt)", ckpt_bad_part));
        return 0;
      end
    endcase
    foreach (cell_spare[ppa]) begin
      spare_t sp = cell_spare[ppa].spare;
      if (sp.stype != SpareCheckpoint || sp.seq != c || sp.flags != 3'(part) || sp.lba[31:22] != gen_bits ||
          cell_uncorrectable.exists(ppa) || data_uncorrectable.exists(ppa))
        continue;
      copies[sp.lba[21:0]].push_back(ppa);
    end
    foreach (copies[i]) if (copies[i].size() == 2) pairs.push_back(i);
    if (pairs.size() == 0) return 0;
    index = pairs[$urandom_range(pairs.size() - 1)];
    if ($urandom_range(1) == 0) begin
      ckpt_bad_ppa = copies[index][0];
      ckpt_good_ppa = copies[index][1];
    end else begin
      ckpt_bad_ppa = copies[index][1];
      ckpt_good_ppa = copies[index][0];
    end
    data_uncorrectable[ckpt_bad_ppa] = 1;
    ckpt_watch[ckpt_bad_ppa] = 1;
    ckpt_watch[ckpt_good_ppa] = 1;
    if (ckpt_bad_delay != 0) read_delay[ckpt_bad_ppa] = ckpt_bad_delay;
    if (ckpt_good_delay != 0) read_delay[ckpt_good_ppa] = ckpt_good_delay;
    return 1;
  endfunction

  // Data reads of the two copies in the order the delay asks for: the bad copy's DRAM data and status first when
  // the good copy waits, last when the bad one does
  function automatic void check_ckpt_order(string what, const ref longint unsigned at[int unsigned]);
    bit bad_first;
    if (!at.exists(ckpt_bad_ppa) || !at.exists(ckpt_good_ppa)) return;
    bad_first = at[ckpt_bad_ppa] < at[ckpt_good_ppa];
    $display("[%0d] flash: %s of the bad checkpoint copy at cycle %0d, of the good one at cycle %0d", cycle, what,
             at[ckpt_bad_ppa], at[ckpt_good_ppa]);
    if ((ckpt_good_delay != 0 && !bad_first) || (ckpt_bad_delay != 0 && bad_first))
      tb_error($sformatf("flash: %s of the bad checkpoint copy came %s the good one's, against the order that +ckpt_%s_delay asks for",
                         what, bad_first ? "before" : "after", ckpt_good_delay != 0 ? "good" : "bad"));
  endfunction

  // Count GC programs that started on the die since the host read was accepted
  function automatic void monitor_host_read(input die_op_t op);
    for (int k = 0; k < op.nunits; k++) begin
      int unsigned hd = 32'(op.units[k].data_ref.addr);
      if (op.units[k].data_ref.kind != DataRefHost || !read_accept_cycle.exists(hd)) begin
        tb_error($sformatf("flash: host read to 0x%h names no read buffer of the front end", hd));
        continue;
      end
      begin
        int unsigned behind = 0;
        for (int i = 0; i < gc_start[op.hdr.die].size(); i++)
          if (gc_start[op.hdr.die][i] > read_accept_cycle[hd]) behind++;
        rdlat_reads++;
        if (behind == 1) rdlat_behind_one++;
        if (behind > rdlat_max) rdlat_max = behind;
        if (rdlat_check && behind > 1)
          tb_error($sformatf("read latency: host read of buffer 0x%h on die %0d waited behind %0d GC programs (accepted at %0d, sent to the die at %0d, last GC program start %0d)",
                             hd, op.hdr.die, behind, read_accept_cycle[hd], cycle, gc_start[op.hdr.die][$]));
      end
    end
  endfunction

  // Read into DRAM: the stored unit, a tag unit spread over the beats, 0xFF when erased, a pattern when unreadable
  function automatic void unit_to_dram(int unsigned ppa, longint unsigned addr, bit uncorrectable = 0);
    if (addr[11:0] != 0) tb_error($sformatf("flash: read of PPA 0x%h into DRAM 0x%h, not 4 KiB aligned", ppa, addr));
    for (int i = 0; i < int'(UnitBeats); i++) begin
      logic [AxiDataWidth-1:0] beat;
      if (!cell_spare.exists(ppa)) beat = '1;
      else if (cell_uncorrectable.exists(ppa) || uncorrectable) beat = {AxiDataWidth / 32{32'hBAD0_C0DE}};
      else if (cell_dram.exists(ppa)) beat = cell_beats[beat_key(ppa, i)];
      else beat = {AxiDataWidth / 64{cell_tag[ppa]}};
      dram_poke(addr + 64'(i) * 32, beat);
    end
  endfunction

  // Kinds of a program by its spares: host or GC data, pad, footer, system (journal or checkpoint) units
  function automatic bit program_kind_is(const ref die_op_t op, input string kind);
    bit host = 0, gc = 0, pad = 0, footer = 0, sys = 0, journal = 0, ckpt = 0;
    // an anchor whose program fails moves to the next page of its superblock (durability.rst, Anchor), so the anchor
    // superblocks only fail when aimed at
    if (op.hdr.block < 2) return kind == "anchor";
    for (int k = 0; k < op.nunits; k++) begin
      spare_t sp = op.units[k].spare;
      case (sp.stype)
        SpareData: if (sp.stream == StreamHost) host = 1; else gc = 1;
        SparePad: pad = 1;
        SpareFooter: footer = 1;
        SpareJournal: begin
          sys = 1;
          journal = 1;
        end
        SpareCheckpoint: begin
          sys = 1;
          ckpt = 1;
        end
        default: ;
      endcase
    end
    case (kind)
      "any": return 1;
      "host": return host;
      "gc": return gc;
      "pad": return pad;
      "footer": return footer;
      "sys": return sys;
      "journal": return journal;
      "ckpt": return ckpt;
      default: return 0;
    endcase
  endfunction

  // Work done when the die finishes: store, move data, build the status
  function automatic sts_pkt_t finish_op(inout die_op_t op);
    sts_pkt_t pkt;
    fop_sts_hdr_t sh;
    fop_hdr_t h = op.hdr;
    logic [NumPlanes-1:0][2:0] plane_res;
    fop_result_e overall = FopOk;
    bit op_footer;
    pkt.die = h.die;
    pkt.block = h.block;
    pkt.host_read = is_host_read(h);
    pkt.is_erase = (h.opcode == FopErase);
    pkt.is_prog = (h.opcode == FopProgram);
    pkt.data_page = op.data_page;
    pkt.anchor = 0;
    pkt.ckpt_record = 0;
    pkt.footer = 0;
    pkt.n_host = 0;
    pkt.n_gc = 0;
    pkt.n_cold = 0;
    pkt.n_pad = 0;
    pkt.n_other = 0;
    pkt.nbeats = 1;
    pkt.beats = '0;
    pkt.watched = 0;
    pkt.watched_ppa = 0;
    plane_res = '0;

    if (h.opcode == FopProgram) begin
      logic [NumPlanes-1:0] failed = '0;
      logic [NumPlanes-1:0] draw = '0;
      bit eligible = program_kind_is(op, fail_kind);
      if (eligible) fail_kind_seen++;
      for (int p = 0; p < NumPlanes; p++)
        draw[p] = h.plane_mask[p] && eligible && prog_fail_rate != 0 &&
                  fail_hash(fail_seed, {h.die, 2'(p), h.block}, h.page) % prog_fail_rate == 0;
      if (fail_every != 0) begin
        draw = '0;
        if (eligible && fail_kind_seen % fail_every == 0) begin
          int unsigned pick = fail_hash(fail_seed, {h.die, h.block}, h.page) % popcount16(16'(h.plane_mask));
          for (int p = 0; p < NumPlanes; p++) begin
            if (!h.plane_mask[p]) continue;
            if (fail_all_planes || pick == 0) draw[p] = 1;
            pick--;
          end
        end
      end else if (fail_all_planes && draw != '0) begin
        draw = h.plane_mask;
      end
      if (force_fail_kind.size() != 0 && draw == '0 && program_kind_is(op, force_fail_kind[0])) begin
        for (int p = 0; p < NumPlanes; p++)
          if (h.plane_mask[p]) begin
            draw[p] = 1;
            break;
          end
        note({"forced_fail_", force_fail_kind.pop_front()});
      end
      for (int p = 0; p < NumPlanes; p++) begin
        if (draw[p]) begin
          failed[p] = 1;
          prog_fail_log.push_back({2'(p), 6'(h.die), 12'(h.block), 10'(h.page)});
          plane_res[p] = FopProgramFail;
          overall = FopProgramFail;
          if (has_footer(h.block)) begin
            retired[block_key(h.block, h.die, p)] = 1;
            plane_fail_at[block_key(h.block, h.die, p)] = cycle;
            fail_hit_sb[h.block] = 1;
            if (!drop_page.exists(block_key(h.block, h.die, p))) drop_page[block_key(h.block, h.die, p)] = h.page + 2;
          end
        end
      end
      // directed program failure
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned u = unit_index(h.unit_mask, k);
        spare_t sp = op.units[k].spare;
        if (sp.stype != SpareData || !force_fail_lba.exists(sp.lba) || failed[u/4]) continue;
        force_fail_lba.delete(sp.lba);
        failed[u/4] = 1;
        prog_fail_log.push_back({2'(u / 4), 6'(h.die), 12'(h.block), 10'(h.page)});
        plane_res[u/4] = FopProgramFail;
        overall = FopProgramFail;
        retired[block_key(h.block, h.die, u / 4)] = 1;
        if (has_footer(h.block)) begin
          fail_hit_sb[h.block] = 1;
          if (!drop_page.exists(block_key(h.block, h.die, u / 4)))
            drop_page[block_key(h.block, h.die, u / 4)] = h.page + 2;
        end
        note("forced_program_fail");
      end

      // durability faults: planes that fail every program, and the next anchor programs
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned u = unit_index(h.unit_mask, k);
        int unsigned key = block_key(h.block, h.die, u / 4);
        bit hit = fail_always.exists(key);
        if (!hit && op.units[k].spare.stype == SpareAnchor && anchor_fail_next != 0) begin
          anchor_fail_next--;
          hit = 1;
          note("anchor_fail");
        end
        if (!hit || failed[u/4]) continue;
        failed[u/4] = 1;
        prog_fail_log.push_back({2'(u / 4), 6'(h.die), 12'(h.block), 10'(h.page)});
        plane_res[u/4] = FopProgramFail;
        overall = FopProgramFail;
        retired[key] = 1;
        if (!has_footer(h.block)) anchor_fail_at[key] = cycle;
        else plane_fail_at[key] = cycle;
        if (has_footer(h.block)) begin
          fail_hit_sb[h.block] = 1;
          if (!drop_page.exists(key)) drop_page[key] = h.page + 2;
        end
      end

      op_footer = 0;
      for (int k = 0; k < op.nunits; k++) if (op.units[k].spare.stype == SpareFooter) op_footer = 1;
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned u = unit_index(h.unit_mask, k);
        int unsigned ppa = make_ppa(h.block, h.page, h.die, u / 4, u % 4);
        spare_t sp = op.units[k].spare;
        if (sp.stype == SpareAnchor) pkt.anchor = 1;
        if (sp.stype == SpareCheckpoint && sp.flags == 3'(CkptPartRecord)) pkt.ckpt_record = 1;
        if (sp.stype == SpareFooter) pkt.footer = 1;
        if (failed[u/4]) begin
          fail_spare[ppa] = op.units[k];
          drop_unit_data(ppa, 1);
          // a failed program reads back like a torn one, UNCORRECTABLE with stype 7
          cell_spare[ppa] = '{data_ref: op.units[k].data_ref, spare: torn_spare(ppa, 23)};
          cell_tag[ppa] = 64'hDEAD_DEAD_DEAD_DEAD;
          cell_uncorrectable[ppa] = 1;
          continue;
        end
        if (sp.stype == SpareCheckpoint && sp.flags != 3'(CkptPartRecord)) begin
          ckpt_part_blocks[h.block] = 1;
          if (sp.flags == 3'(CkptPartMap)) ckpt_map_blocks[h.block] = 1;
        end
        if (sp.stype == SpareCheckpoint && sp.flags == 3'(CkptPartRecord)) begin
          if (ckpt_part_blocks.num() != 0) begin
            ckpt_done_blocks = ckpt_part_blocks;
            ckpt_done_key = {sp.lba, sp.seq};
          end
          ckpt_part_blocks.delete();
          ckpt_map_blocks.delete();
          // the second record copy follows the first with no bad-block unit between them
          if (bbt_first_at != 0) begin
            ckpt_bbt_at = bbt_first_at;
            ckpt_bbt_last_at = bbt_last_at;
          end
          bbt_first_at = 0;
        end
        cell_spare[ppa] = op.units[k];
        cell_tag[ppa] = op.tags[k];
        if (prog_dram.exists(ppa)) begin
          for (int i = 0; i < int'(UnitBeats); i++) cell_beats[beat_key(ppa, i)] = prog_beats[beat_key(ppa, i)];
          cell_dram[ppa] = 1;
          drop_unit_data(ppa, 1);
        end
        if (sp.stype == SpareJournal && cell_dram.exists(ppa))
          for (int i = 0; i < int'(UnitBeats); i++) begin
            jrnl_rec_t rec = jrnl_rec_t'(cell_beats[beat_key(ppa, i)]);
            if (rec.rtype == JrnlTrim) begin
              trim_journaled[{rec.a, rec.b}] = 1;
              ref_trim_journaled(rec.a, rec.b);
            end
          end
        if (uncorr_journal && sp.stype == SpareJournal && sp.seq != 0) begin
          cell_uncorrectable[ppa] = 1;
          journal_units_lost++;
        end
        if ((uncorr_ckpt_copy != 0 || uncorr_ckpt_data != 0) && sp.stype == SpareCheckpoint) begin
          logic [98:0] copy_key = {sp.flags, sp.lba, sp.seq};
          int unsigned copy = ckpt_copy_seen.exists(copy_key) ? 2 : 1;
          ckpt_copy_seen[copy_key] = 1;
          if (copy == uncorr_ckpt_copy) begin
            cell_uncorrectable[ppa] = 1;
            ckpt_copies_lost++;
          end
          if (copy == uncorr_ckpt_data) begin
            data_uncorrectable[ppa] = 1;
            ckpt_copies_lost++;
          end
        end
        if (uncorr_rate != 0 && (!uncorr_data_only || sp.stype == SpareData) &&
            fail_hash(fail_seed + 7, ppa, 0) % uncorr_rate == 0) begin
          if (sp.stype != SpareData) note({"drawn_uncorrectable_", sp.stype.name()});
          cell_uncorrectable[ppa] = 1;
          if (sp.stype == SpareData) ref_uncorrectable(sp.lba);
        end
        if (sp.stype == SpareData && force_uncorr_lba.exists(sp.lba)) begin
          force_uncorr_lba.delete(sp.lba);
          cell_uncorrectable[ppa] = 1;
          ref_uncorrectable(sp.lba);
          note("forced_uncorrectable");
        end
        case (sp.stype)
          SpareData: begin
            if (ref_unit_programmed(op.tags[k], sp.lba, ppa) != 0) tb_error(ref_message());
            if (sp.stream == StreamHost) pkt.n_host++;
            else pkt.n_gc++;
            if (sp.stream == StreamCold) pkt.n_cold++;
          end
          SparePad: begin
            pkt.n_pad++;
            if (op_footer) st_footer_pad_units++;
            else st_pad_stream[sp.stream]++;
          end
          default: begin
            pkt.n_other++;
            case (sp.stype)
              SpareFooter: st_footer_units++;
              SpareJournal: st_journal_units++;
              SpareCheckpoint: if (sp.flags < 3'd4) st_ckpt_part_units[sp.flags[1:0]]++;
              SpareAnchor: st_anchor_units++;
              default: ;
            endcase
          end
        endcase
      end
    end

    if (h.opcode == FopProgram && overall == FopProgramFail) begin
      bit host_page = block_stream.exists(h.block) && block_stream[h.block] == StreamHost;
      prog_fail_ops.push_back({6'(h.die), 12'(h.block), 10'(h.page)});
      for (int k = 0; k < op.nunits; k++)
        if (op.units[k].spare.stype inside {SpareData, SparePad} && op.units[k].spare.stream == StreamHost)
          host_page = 1;
      if (host_page) ref_host_program_failed();
    end

    if (h.opcode == FopErase) begin
      int forced_plane = -1;
      if (force_erase_fail != 0 && h.block >= 2) begin
        for (int p = NumPlanes - 1; p >= 0; p--) if (h.plane_mask[p]) forced_plane = p;
        force_erase_fail--;
        note("forced_erase_fail");
      end
      for (int p = 0; p < NumPlanes; p++) begin
        // the draw includes the block's erase number, so failures also come after format
        int unsigned key = block_key(h.block, h.die, p);
        if (!erase_number.exists(key)) erase_number[key] = 0;
        if (h.plane_mask[p]) erase_number[key]++;
        if (p == forced_plane || (h.plane_mask[p] && (fail_always.exists(key) || erase_fail_rate != 0 &&
            fail_hash(fail_seed + 3, {h.die, 2'(p), h.block}, erase_number[key]) % erase_fail_rate == 0))) begin
          plane_res[p] = FopEraseFail;
          erase_fail_log.push_back({2'(p), 6'(h.die), 12'(h.block), 10'(0)});
          overall = FopEraseFail;
          retired[block_key(h.block, h.die, p)] = 1;
          erase_bad[block_key(h.block, h.die, p)] = 1;
          if (!has_footer(h.block)) anchor_fail_at[key] = cycle;
          else plane_fail_at[key] = cycle;
          layout_forget();
        end
      end
    end

    if (h.opcode == FopErase && overall == FopEraseFail) erase_fail_ops.push_back({6'(h.die), 12'(h.block), 10'h0});

    if (h.opcode == FopRead) begin
      bit any_ok = 0;
      bit any_uncorr = 0;
      for (int k = 0; k < op.nunits; k++) begin
        int unsigned u = unit_index(h.unit_mask, k);
        int unsigned addressed = make_ppa(h.block, h.page, h.die, u / 4, u % 4);
        int unsigned ppa = read_alias.exists(addressed) ? read_alias[addressed] : addressed;
        fop_sts_unit_t su;
        data_ref_t dref = op.units[k].data_ref;
        int unsigned hd = 32'(dref.addr);
        bit data_bad = data_uncorrectable.exists(ppa) && (dref.kind != DataRefPad);
        su.spare = '1;
        if (read_alias.exists(addressed) || read_uncorr.exists(addressed)) note("forced_read");
        if (data_bad) note("data_uncorrectable_read");
        if (dref.kind == DataRefDram && ckpt_watch.exists(addressed)) begin
          ckpt_read_at[addressed] = cycle;
          pkt.watched = 1;
          pkt.watched_ppa = addressed;
          $display("[%0d] flash: data read of the %s checkpoint copy at PPA 0x%h into DRAM 0x%h", cycle,
                   addressed == ckpt_bad_ppa ? "bad" : "good", addressed, dref.addr);
          check_ckpt_order("DRAM data", ckpt_read_at);
        end
        if (dref.kind == DataRefDram) unit_to_dram(ppa, 64'(dref.addr), read_uncorr.exists(addressed) || data_bad);
        if (!cell_spare.exists(ppa)) begin
          su.result = FopErased;
          if (plane_res[u/4] == FopOk) plane_res[u/4] = FopErased;
        end else if (cell_uncorrectable.exists(ppa) || read_uncorr.exists(addressed) || data_bad) begin
          su.result = FopUncorrectable;
          if (dref.kind == DataRefGc && cell_spare[ppa].spare.stype == SpareData) begin
            gc_uncorr_tag[cell_spare[ppa].spare.lba] = cell_tag[ppa];
            uncorr_unit[ppa] = 1;
          end
          su.spare = cell_spare[ppa].spare;
          plane_res[u/4] = FopUncorrectable;
          any_uncorr = 1;
        end else begin
          su.result = FopOk;
          su.spare = cell_spare[ppa].spare;
          any_ok = 1;
          case (dref.kind)
            DataRefHost: begin
              if (!is_read_handle(hd)) tb_error($sformatf("flash: read into host buffer 0x%h, not a read buffer", hd));
              host_buf[hd] = cell_tag[ppa];
            end
            DataRefGc: begin
              if (!is_gc_handle(hd)) tb_error($sformatf("flash: read into GC buffer 0x%h outside the pool", hd));
              gc_buf[hd] = cell_tag[ppa];
              if (gc_read_watch && su.spare.stype == SpareData) begin
                gc_read_lbas.push_back(su.spare.lba);
                gc_read_blocks.push_back(h.block);
                gc_read_at.push_back(cycle);
              end
            end
            default: ;
          endcase
        end
        if (dref.kind == DataRefHost) host_read_ppa[hd] = addressed;
        pkt.beats[pkt.nbeats] = '{last: 1'b0, data: su};
        pkt.nbeats++;
      end
      if (any_uncorr) overall = FopUncorrectable;
      else if (!any_ok) overall = FopErased;
    end

    pkt.result = overall;
    sh.op_id = h.op_id;
    sh.result = overall;
    sh.plane_result = plane_res;
    pkt.beats[0] = '{last: 1'b0, data: FopStsUnitWidth'(sh)};
    pkt.beats[pkt.nbeats-1].last = 1'b1;
    op.active = 0;
    return pkt;
  endfunction

  // The block has taken a program's status
  function automatic void program_reported(sts_pkt_t pkt);
    int unsigned b = pkt.block;
    st_host_units += pkt.n_host;
    st_gc_units += pkt.n_gc;
    st_cold_units += pkt.n_cold;
    st_pad_units += pkt.n_pad;
    st_other_units += pkt.n_other;
    // a failed data die-page has completed too (durability.rst, Footers)
    if (pkt.data_page) begin
      if (data_open.exists(b) && data_open[b] > 0) data_open[b]--;
      if (!data_done.exists(b)) data_done[b] = 0;
      data_done[b]++;
      if (data_done[b] == data_diepages(b)) begin
        last_full_block = b;
        note("data_full");
      end
    end
    if (pkt.footer) note("footer_done");
    if (pkt.anchor) note("anchor_done");
    if (pkt.anchor && pkt.result == FopOk) begin
      int unsigned durable[$];
      foreach (anchor_fail_at[key]) if (anchor_fail_at[key] < ckpt_bbt_at) durable.push_back(key);
      foreach (durable[i]) anchor_fail_at.delete(durable[i]);
    end
    if (pkt.ckpt_record) note("ckpt_record_done");
  endfunction

  // A packet has arrived on a channel: apply the one-op-per-die rule
  function automatic void accept_packet(int unsigned ch);
    die_op_t op;
    fop_hdr_t h = pkt_hdr[ch];
    int unsigned d = h.die;
    op.active = 0;
    op.hdr = h;
    op.units = '0;
    op.tags = '0;
    op.nunits = pkt_count[ch];
    op.channel = ch;
    for (int k = 0; k < pkt_count[ch]; k++) op.units[k] = pkt_units[ch][k];
    progress();
    check_order(op);

    if (outstanding[d] == 0) begin
      outstanding[d] = 1;
      outstanding_erase[d] = (h.opcode == FopErase);
      start_op(op);
      main_op[d] = op;
    end else if (h.opcode == FopRead && h.suspend_ok && outstanding_erase[d] && outstanding[d] == 1) begin
      outstanding[d]++;
      st_suspend_reads++;
      start_op(op);
      suspend_op[d] = op;
      if (main_op[d].active) main_op[d].end_cycle += t_read;
    end else begin
      tb_error($sformatf("flash: second op sent to die %0d while one is outstanding (%s)", d, hdr_str(h)));
      outstanding[d]++;
      wait_q[d].push_back(op);
    end
  endfunction

  // Undecided planes after rebuild has loaded the bad-block table: a plane its row marks stays retired, any other is
  // good again as after any failure that no checkpoint copied
  function automatic void resolve_bbt(longint unsigned bbt_base);
    foreach (bbt_undecided[key]) begin
      int unsigned block = key >> 8;
      int unsigned die = (key >> 2) & 32'h3F;
      int unsigned plane = key & 32'h3;
      logic [AxiDataWidth-1:0] row = dram_peek(bbt_base + 64'(block) * 32);
      if (row[die*4+plane]) begin
        note("bbt_undecided_kept");
      end else begin
        retired.delete(key);
        erase_bad.delete(key);
        prog_bad.delete(key);
        fail_always[key] = 1;
        failures_forgotten++;
        note("bbt_undecided_forgotten");
      end
    end
    bbt_undecided.delete();
    layout_forget();
  endfunction

  // Per-cycle behaviour
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tear_in_flight();
      layout_forget();
      chain_restart();
      ckpt_part_blocks.delete();
      ckpt_map_blocks.delete();
      foreach (anchor_fail_at[key]) begin
        retired.delete(key);
        erase_bad.delete(key);
        prog_bad.delete(key);
      end
      anchor_fail_at.delete();
      foreach (plane_fail_at[key]) begin
        bit journaled;
        journaled = retire_unit.exists(key) && cell_spare.exists(retire_unit[key]) &&
                    cell_spare[retire_unit[key]].spare.stype == SpareJournal;
        if (plane_fail_at[key] >= ckpt_bbt_at && plane_fail_at[key] <= ckpt_bbt_last_at && !journaled) begin
          bbt_undecided[key] = 1;
        end else if (plane_fail_at[key] >= ckpt_bbt_at && !journaled) begin
          retired.delete(key);
          erase_bad.delete(key);
          prog_bad.delete(key);
          fail_always[key] = 1;
          failures_forgotten++;
        end
      end
      plane_fail_at.delete();
      retire_unit.delete();
      bbt_first_at = 0;
      fop_req_ready_o <= '0;
      fop_sts_valid_o <= '0;
      fop_sts_o <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        in_packet[c] = 0;
        pkt_count[c] = 0;
        sts_q[c].delete();
        sending[c] = 0;
        prev_req_valid[c] = 0;
        req_hold_until[c] = 0;
      end
      for (int d = 0; d < NumDies; d++) begin
        main_op[d].active = 0;
        suspend_op[d].active = 0;
        wait_q[d].delete();
        outstanding[d] = 0;
        outstanding_erase[d] = 0;
      end
      host_reads_at_die.delete();
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        // request handshake rules
        if (prev_req_valid[c] && !prev_req_ready[c]) begin
          if (!fop_req_valid_i[c]) tb_error($sformatf("flash ch %0d: request valid dropped before ready", c));
          else if (fop_req_i[c] != prev_req[c]) tb_error($sformatf("flash ch %0d: request changed before ready", c));
        end
        prev_req_valid[c] = fop_req_valid_i[c];
        prev_req_ready[c] = fop_req_ready_o[c];
        prev_req[c] = fop_req_i[c];

        // request beats
        if (fop_req_valid_i[c] && fop_req_ready_o[c]) begin
          if (!in_packet[c]) begin
            pkt_hdr[c] = fop_hdr_t'(fop_req_i[c].data[FopHdrWidth-1:0]);
            pkt_count[c] = 0;
            check_header(c, pkt_hdr[c]);
            if (fop_req_i[c].last) begin
              if (pkt_hdr[c].opcode != FopErase)
                tb_error($sformatf("flash ch %0d: read or program without unit beats", c));
              accept_packet(c);
            end else begin
              in_packet[c] = 1;
            end
          end else begin
            if (pkt_count[c] < DiePageUnits) pkt_units[c][pkt_count[c]] = fop_unit_t'(fop_req_i[c].data);
            pkt_count[c]++;
            if (fop_req_i[c].last) begin
              in_packet[c] = 0;
              if (pkt_count[c] != popcount16(pkt_hdr[c].unit_mask)) begin
                tb_error($sformatf("flash ch %0d: %0d unit beats for unit_mask %h", c, pkt_count[c],
                                   pkt_hdr[c].unit_mask));
                if (pkt_count[c] > DiePageUnits) pkt_count[c] = DiePageUnits;
              end
              accept_packet(c);
            end
          end
        end
        if (req_burst != 0 && req_hold_until[c] < cycle && $urandom_range(1999) == 0)
          req_hold_until[c] = cycle + $urandom_range(req_burst);
        fop_req_ready_o[c] <= ($urandom_range(99) >= req_stall_pct) && cycle >= req_hold_until[c];

        // status beats
        if (fop_sts_valid_o[c] && fop_sts_ready_i[c]) begin
          if (beat_idx[c] == cur_sts[c].nbeats - 1) begin
            int unsigned d;
            d = cur_sts[c].die;
            sending[c] = 0;
            if (cur_sts[c].host_read && host_reads_at_die.exists(cur_sts[c].block) &&
                host_reads_at_die[cur_sts[c].block] > 0)
              host_reads_at_die[cur_sts[c].block]--;
            if (cur_sts[c].host_read) host_read_done_at[cur_sts[c].block] = cycle;
            if (cur_sts[c].is_prog) program_reported(cur_sts[c]);
            if (cur_sts[c].watched) begin
              ckpt_sts_at[cur_sts[c].watched_ppa] = cycle;
              check_ckpt_order("status", ckpt_sts_at);
            end
            if (outstanding[d] > 0) outstanding[d]--;
            if (cur_sts[c].is_erase || outstanding[d] == 0) outstanding_erase[d] = 0;
            progress();
          end else begin
            beat_idx[c]++;
          end
        end
        if (!sending[c] && sts_q[c].size() > 0) begin
          cur_sts[c] = sts_q[c].pop_front();
          sending[c] = 1;
          beat_idx[c] = 0;
        end
        if (sending[c] && (fop_sts_valid_o[c] && !fop_sts_ready_i[c] || $urandom_range(99) >= sts_gap_pct)) begin
          fop_sts_valid_o[c] <= 1'b1;
          fop_sts_o[c] <= cur_sts[c].beats[beat_idx[c]];
        end else begin
          fop_sts_valid_o[c] <= 1'b0;
          fop_sts_o[c] <= '0;
        end
      end

      // die completions, dies in use only
      for (int d = 0; d < NumDies; d++) begin
        if (d[2:0] >= geo_channels || d[5:3] >= geo_dies_per_channel) continue;
        if (suspend_op[d].active && cycle >= suspend_op[d].end_cycle) begin
          sts_pkt_t pkt;
          pkt = finish_op(suspend_op[d]);
          sts_q[suspend_op[d].channel].push_back(pkt);
        end
        if (main_op[d].active && cycle >= main_op[d].end_cycle && !suspend_op[d].active) begin
          sts_pkt_t pkt;
          pkt = finish_op(main_op[d]);
          sts_q[main_op[d].channel].push_back(pkt);
          if (wait_q[d].size() > 0) begin
            main_op[d] = wait_q[d].pop_front();
            start_op(main_op[d]);
            outstanding_erase[d] = (main_op[d].hdr.opcode == FopErase);
          end
        end
      end
    end
  end

endmodule
