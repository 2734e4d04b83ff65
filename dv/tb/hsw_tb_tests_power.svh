// Power-cut tests, included in hsw_tb_top

  // ---------------------------------------------------------------------------
  // Durability registers and DRAM areas
  localparam logic [11:0] RegSeqLo = 12'h050;
  localparam logic [11:0] RegSeqHi = 12'h054;
  localparam logic [11:0] RegRebuildBaseLo = 12'h070;
  localparam logic [11:0] RegRebuildBaseHi = 12'h074;
  localparam logic [11:0] RegSeqInitLo = 12'h078;
  localparam logic [11:0] RegSeqInitHi = 12'h07C;
  localparam logic [11:0] RegCkptCtrl = 12'h080;
  localparam logic [11:0] RegCkptInterval = 12'h084;
  localparam logic [11:0] RegCkptStatus = 12'h088;
  localparam logic [11:0] RegRebuildCtrl = 12'h08C;
  localparam logic [11:0] RegRebuildStatus = 12'h090;
  localparam logic [11:0] RegRebuildCycles = 12'h094;
  localparam logic [11:0] RegFooterBaseLo = 12'h098;
  localparam logic [11:0] RegFooterBaseHi = 12'h09C;
  localparam logic [11:0] RegJournalBaseLo = 12'h0A0;
  localparam logic [11:0] RegJournalBaseHi = 12'h0A4;
  localparam logic [11:0] RegCkptBaseLo = 12'h0A8;
  localparam logic [11:0] RegCkptBaseHi = 12'h0AC;
  localparam logic [11:0] RegJournalUnits = 12'h0B0;
  localparam logic [11:0] RegLastCLo = 12'h0B4;
  localparam logic [11:0] RegLastCHi = 12'h0B8;
  localparam logic [11:0] RegAnchorGen = 12'h0BC;
  localparam logic [11:0] RegEraseCountLoHi = 12'h0E8;

  // Footer staging takes 256 MiB
  localparam longint unsigned FooterBase = 64'h00_1000_0000;
  localparam longint unsigned JournalBase = 64'h00_2000_0000;
  localparam longint unsigned CkptBase = 64'h00_2100_0000;
  localparam longint unsigned RebuildBase = 64'h00_4000_0000;
  localparam longint unsigned BitmapSbBytes = 64'h2_0000;

  int unsigned ckpt_interval = 0;
  int unsigned journal_units = 16;
  // leave JOURNAL_UNITS at its reset value, which the write-amplification model takes as 32
  bit journal_units_default = 0;
  longint unsigned seq_init = 0;
  bit seq_init_set = 0;
  int unsigned power_cuts = 3;
  int unsigned cut_min = 20000;
  int unsigned cut_max = 80000;
  int unsigned cut_count = 0;
  longint unsigned rebuild_cycles[$];
  logic [31:0] map_snap[];
  bit map_snap_valid = 0;

  initial begin
    void'($value$plusargs("ckpt_interval=%d", ckpt_interval));
    void'($value$plusargs("journal_units=%d", journal_units));
    if ($value$plusargs("seq_init=%h", seq_init)) seq_init_set = 1;
    void'($value$plusargs("cuts=%d", power_cuts));
    void'($value$plusargs("cut_min=%d", cut_min));
    void'($value$plusargs("cut_max=%d", cut_max));
  end

  // Durability traffic of the write-amplification model
  import "DPI-C" function void wa_durability(input int unsigned ckpt_interval, input int periodic,
                                             input int unsigned journal_units);

  // Registers written with the others before format or rebuild
  task automatic configure_durability();
    reg_write(RegFooterBaseLo, FooterBase[31:0]);
    reg_write(RegFooterBaseHi, 32'(FooterBase[39:32]));
    reg_write(RegJournalBaseLo, JournalBase[31:0]);
    reg_write(RegJournalBaseHi, 32'(JournalBase[39:32]));
    reg_write(RegCkptBaseLo, CkptBase[31:0]);
    reg_write(RegCkptBaseHi, 32'(CkptBase[39:32]));
    reg_write(RegRebuildBaseLo, RebuildBase[31:0]);
    reg_write(RegRebuildBaseHi, 32'(RebuildBase[39:32]));
    if (!journal_units_default) reg_write(RegJournalUnits, journal_units);
    reg_write(RegCkptInterval, ckpt_interval);
    reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b0});
    if (seq_init_set) begin
      reg_write(RegSeqInitLo, seq_init[31:0]);
      reg_write(RegSeqInitHi, seq_init[63:32]);
    end
    wa_durability(ckpt_interval, ckpt_interval != 0, journal_units_default ? 32 : journal_units);
  endtask

  // ---------------------------------------------------------------------------
  // Valid counters against the bitmaps in DRAM, and against the map table when one is given

  function automatic bit bitmap_bit(int unsigned sb, int unsigned offset);
    longint unsigned a = BitmapBase + 64'(sb) * BitmapSbBytes + 64'(offset / 256) * 32;
    logic [AxiDataWidth-1:0] beat = dram_peek(a);
    return beat[offset%256];
  endfunction

  function automatic int unsigned bitmap_popcount(int unsigned sb);
    int unsigned n = 0;
    for (int unsigned pg = 0; pg < geo_pages; pg++)
      for (int unsigned b = 0; b < 4; b++) n += $countones(dram_peek(BitmapBase + 64'(sb) * BitmapSbBytes +
                                                                     64'(pg) * 128 + 64'(b) * 32));
    return n;
  endfunction

  function automatic int unsigned valid_counter(int unsigned sb, output bit is_open);
    int unsigned count = 0;
    is_open = 0;
`ifndef HSW_TB_NO_PROBES
    for (int i = 0; i < $size(u_dut.u_valid.open_sb_q); i++) begin
      if (u_dut.u_valid.open_valid_q[i] && u_dut.u_valid.open_sb_q[i] == sb) begin
        is_open = 1;
        count = int'(u_dut.u_valid.open_count_q[i]);
      end
    end
    if (!is_open) count = int'(u_dut.u_valid.u_count_ram.g_array.mem_q[sb]);
`endif
    return count;
  endfunction

  function automatic void check_valid_counts(string when, bit with_map, const ref int unsigned map_count[int unsigned]);
    int unsigned bad = 0;
    longint unsigned total = 0;
`ifdef HSW_TB_NO_PROBES
    tb_error($sformatf("%s: built with HSW_TB_NO_PROBES, so the valid counters cannot be compared with the bitmaps",
                       when));
`else
    for (int unsigned sb = 0; sb < geo_blocks; sb++) begin
      bit is_open;
      int unsigned count = valid_counter(sb, is_open);
      int unsigned ones = bitmap_popcount(sb);
      int unsigned mapped = map_count.exists(sb) ? map_count[sb] : 0;
      total += count;
      if (count != ones || (with_map && count != mapped)) begin
        bad++;
        if (bad <= 5)
          tb_error($sformatf("%s: superblock %0d (%s) counts %0d valid units, its DRAM bitmap holds %0d%s", when, sb,
                             is_open ? "open" : "not open", count, ones,
                             with_map ? $sformatf(", the DRAM map table %0d", mapped) : ""));
      end
    end
    $display("%s: valid counters of %0d superblocks against their DRAM bitmaps%s, %0d units in all, %0d mismatches",
             when, geo_blocks, with_map ? " and the map table" : "", total, bad);
`endif
  endfunction

  // Per superblock: header seen at the dies, data units on flash with their stream and sequence range, and the
  // entries of the rebuilt map table that point into it (+power_debug)
  function automatic void dump_superblocks(string when, const ref int unsigned per_sb[int unsigned]);
    for (int unsigned sb = 0; sb < geo_blocks; sb++) begin
      int unsigned units = 0, torn = 0;
      int unsigned streams = 0;
      logic [63:0] seq_lo = '1, seq_hi = '0;
      foreach (u_flash.cell_spare[ppa]) begin
        ppa_fields_t f = ppa;
        spare_t sp = u_flash.cell_spare[ppa].spare;
        if (f.block != sb) continue;
        if (sp.stype == SpareTorn) torn++;
        if (sp.stype != SpareData) continue;
        units++;
        streams |= 1 << sp.stream;
        if (sp.seq < seq_lo) seq_lo = sp.seq;
        if (sp.seq > seq_hi) seq_hi = sp.seq;
      end
      if (units == 0 && torn == 0 && !u_flash.sb_header.exists(sb)) continue;
      $display("%s: superblock %0d header %s, %0d data units (streams %b, seq 0x%h to 0x%h), %0d torn, %0d mapped",
               when, sb, u_flash.sb_header.exists(sb) ? $sformatf("open 0x%h prev %0d",
               u_flash.sb_header[sb].open_seq, u_flash.sb_header[sb].prev_sb) : "none", units, 4'(streams), seq_lo,
               seq_hi, torn, per_sb.exists(sb) ? per_sb[sb] : 0);
    end
  endfunction

  // Every unit on flash that names one LBA, the journal's trims over it and the anchors (+debug_lba=HEX)
  int unsigned debug_lba;

  function automatic void dump_lba(string when, int unsigned lba);
    foreach (u_flash.cell_spare[ppa]) begin
      spare_t sp = u_flash.cell_spare[ppa].spare;
      if (sp.stype == SpareData && sp.lba == lba)
        $display("%s: LBA 0x%h unit at PPA 0x%h (superblock %0d) seq 0x%h tag 0x%h stream %0d", when, lba, ppa,
                 ppa >> 20, sp.seq, u_flash.cell_tag[ppa], sp.stream);
      if (sp.stype == SpareAnchor)
        $display("%s: anchor at PPA 0x%h generation %0d C 0x%h", when, ppa, sp.lba, sp.seq);
      if (sp.stype == SpareJournal && u_flash.cell_dram.exists(ppa))
        for (int w = 0; w < int'(UnitBeats); w++) begin
          jrnl_rec_t rec = jrnl_rec_t'(u_flash.cell_beats[u_flash.beat_key(ppa, w)]);
          if (rec.rtype == JrnlTrim && lba >= rec.a && lba - rec.a < rec.b)
            $display("%s: trim 0x%h+%0d seq 0x%h in journal unit %0d at PPA 0x%h", when, rec.a, rec.b, rec.seq, sp.lba,
                     ppa);
          if (rec.rtype == JrnlUncorr && rec.a == lba)
            $display("%s: uncorrectable mark seq 0x%h in journal unit %0d at PPA 0x%h", when, rec.seq, sp.lba, ppa);
        end
    end
    $display("%s: map table entry of LBA 0x%h is 0x%h", when, lba, map_snap[lba]);
  endfunction

  // ---------------------------------------------------------------------------
  // Map table left in DRAM by a rebuild: each entry names a data unit of its own LBA, no unit twice, and every
  // mapped unit's bitmap bit set
  task automatic check_map_table(string when);
    int unsigned owner[int unsigned];
    int unsigned per_sb[int unsigned];
    int unsigned bad = 0, mapped = 0, unmapped = 0, uncorrectable = 0, bits_missing = 0;
    map_snap = new[geo_lba_count];
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      longint unsigned a = MapBase + 64'(l) * 4;
      logic [AxiDataWidth-1:0] beat = dram_peek(a);
      logic [31:0] e = ~beat[(a%32)*8+:32];
      ppa_fields_t f = e;
      string why = "";
      map_snap[l] = e;
      if (e == PpaUnmapped) begin
        unmapped++;
        continue;
      end
      if (e == PpaUncorrectable) begin
        uncorrectable++;
        continue;
      end
      mapped++;
      if (f.block >= geo_blocks || !u_flash.die_in_use(f.die) || f.page >= geo_pages) why = "outside the geometry";
      else if (!u_flash.cell_spare.exists(e)) why = "an erased unit";
      else if (u_flash.cell_spare[e].spare.stype != SpareData)
        why = $sformatf("a unit of type %s", u_flash.cell_spare[e].spare.stype.name());
      else if (u_flash.cell_spare[e].spare.lba != l)
        why = $sformatf("a unit of LBA 0x%h", u_flash.cell_spare[e].spare.lba);
      else if (owner.exists(e)) why = $sformatf("a unit that LBA 0x%h names too", owner[e]);
      if (why != "") begin
        bad++;
        if (bad <= 5) tb_error($sformatf("%s: map table entry of LBA 0x%h is PPA 0x%h, %s", when, l, e, why));
        continue;
      end
      owner[e] = l;
      if (!per_sb.exists(f.block)) per_sb[f.block] = 0;
      per_sb[f.block]++;
      if (!bitmap_bit(f.block, e[19:0])) begin
        bits_missing++;
        if (bits_missing <= 3)
          tb_error($sformatf("%s: LBA 0x%h maps to PPA 0x%h, whose bitmap bit is clear", when, l, e));
      end
    end
    map_snap_valid = 1;
    if ($test$plusargs("power_debug")) dump_superblocks(when, per_sb);
    if ($value$plusargs("debug_lba=%h", debug_lba)) dump_lba(when, debug_lba);
    $display("%s: map table holds %0d mapped, %0d unmapped and %0d uncorrectable LBAs, %0d bad entries, %0d bitmap bits missing",
             when, mapped, unmapped, uncorrectable, bad, bits_missing);
    check_valid_counts(when, 1, per_sb);
  endtask

  // ---------------------------------------------------------------------------
  // Power cut and rebuild

  // Reset with the DRAM contents lost (kept for a plain reset), held low for a drawn time or for hold cycles. The dies
  // tear what is running on them at the reset edge, and the front end drops every command still open.
  task automatic power_cut(input string why, input bit keep_dram = 0, input int unsigned hold = 0);
    int unsigned open_cmds = u_host.outstanding.num();
    int unsigned choices;
    @(negedge clk_i);
    choices = ref_power_cut();
    if (!keep_dram) u_dram.power_cut();
    rst_ni = 1'b0;
    cut_count++;
    $display("[%0d] %s %0d (%s): %0d host commands dropped, %0d LBAs may read more than one version",
             cycle, keep_dram ? "reset" : "power cut", cut_count, why, open_cmds, choices);
    if (hold != 0) repeat (hold) @(posedge clk_i);
    else repeat (5 + $urandom_range(20)) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    last_progress = cycle;
    map_snap_valid = 0;
    st_host_units = 0;
    st_gc_units = 0;
    st_pad_units = 0;
    st_other_units = 0;
    $display("flash at the cut: %0d programs and %0d erases torn, %0d programs finished with their status unreported",
             u_flash.torn_programs, u_flash.torn_erases, u_flash.kept_unreported);
  endtask

  // Firmware: registers as for format, REBUILD_CTRL.START, wait for DONE or FAILED. A rebuild cut short passes
  // stop_after cycles and returns without waiting.
  task automatic start_rebuild(output longint unsigned started);
    configure();
    reg_write(RegRebuildCtrl, 32'h1);
    started = cycle;
  endtask

  task automatic wait_rebuild(input longint unsigned started, output bit done);
    logic [31:0] st, cycles_reg;
    longint unsigned limit = 4 * longint'(watchdog_cycles) + 64'(geo_blocks) * 40000;
    do begin
      bit err;
      repeat (64) @(posedge clk_i);
      apb_access(0, RegRebuildStatus, '0, 4'h0, st, err);
      if (err) begin
        tb_error("rebuild: REBUILD_STATUS answers PSLVERR");
        finish_test();
      end
      if (cycle - started > limit) begin
        tb_error($sformatf("rebuild: not finished after %0d cycles, REBUILD_STATUS 0x%h", cycle - started, st));
        finish_test();
      end
    end while (!st[1] && !st[2]);
    reg_read(RegRebuildCycles, cycles_reg);
    done = st[1] && !st[2];
    rebuild_cycles.push_back(cycles_reg);
    if (done) wa_rebuild_done();
    $display("rebuild: %s after %0d cycles, REBUILD_CYCLES %0d, REBUILD_STATUS 0x%h", done ? "done" : "FAILED",
             cycle - started, cycles_reg, st);
    if (!done) begin
      if (st[11:8] == 4'd2) ckpt_parts_at_dies("rebuild");
      tb_error($sformatf("rebuild: failed with info %0d", st[11:8]));
      finish_test();
    end
  endtask

  task automatic rebuild_and_check(input string when);
    longint unsigned started;
    bit done;
    logic [31:0] gen, c_lo, c_hi;
    start_rebuild(started);
    wait_rebuild(started, done);
    check_map_table(when);
    reg_read(RegAnchorGen, gen);
    reg_read(RegLastCLo, c_lo);
    reg_read(RegLastCHi, c_hi);
    $display("%s: ANCHOR_GEN %0d, LAST_C 0x%h", when, gen, {c_hi, c_lo});
    reg_expect(RegStatus, 32'h1, 32'h1);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    readback_after_cut(when);
  endtask

  // Every LBA through the host port. The model takes the first read of each LBA against the versions that may
  // survive, and the PPAs seen must be the ones the map table names.
  task automatic readback_after_cut(input string when);
    longint unsigned programs0 = st_programs;
    longint unsigned erases0 = st_erases;
    longint unsigned landed0, landed1;
    int unsigned missing, differ = 0;
    read_stat(StatRelocLanded, landed0);
    u_host.readback_mode = 1;
    ref_readback_reset();
    u_host.lba_ppa.delete();
    u_host.readback_hits = 0;
    u_host.readback_flash = 0;
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_read(l);
      feed(256);
    end
    wait_idle("read-back after rebuild");
    u_host.readback_mode = 0;
    missing = ref_cut_finish();
    if (missing != 0) tb_error($sformatf("%s: %0d LBAs were not read back", when, missing));
    if (!map_snap_valid) return;
    // an erase takes only superblocks without valid units, so only programs (relocations) can move a PPA
    if (st_programs != programs0) begin
      $display("%s: read-back PPAs not compared with the map table, %0d programs and %0d erases ran meanwhile", when,
               st_programs - programs0, st_erases - erases0);
      return;
    end
    foreach (u_host.lba_ppa[l]) begin
      if (u_host.lba_ppa[l] != map_snap[l]) begin
        differ++;
        if (differ <= 3)
          tb_error($sformatf("%s: LBA 0x%h read from PPA 0x%h, the map table rebuild left names 0x%h", when, l,
                             u_host.lba_ppa[l], map_snap[l]));
      end
    end
    $display("%s: %0d LBAs read from flash, %0d buffer hits, %0d against the map table differ", when,
             u_host.readback_flash, u_host.readback_hits, differ);

    // valid counters against the superblocks of the reads that the model accepted. A relocation commits to the map
    // before its program completes, so one that landed during the read-back moves counts with no program seen.
    read_stat(StatRelocLanded, landed1);
    if (landed1 != landed0) begin
      $display("%s: valid counters not compared with the model's reads, %0d relocations landed meanwhile", when,
               landed1 - landed0);
    end else if (u_host.readback_hits != 0) begin
      $display("%s: valid counters not compared with the model's reads, %0d reads were buffer hits", when,
               u_host.readback_hits);
    end else begin
      int unsigned read_count[int unsigned];
      foreach (u_host.lba_ppa[l]) begin
        int unsigned sb = u_host.lba_ppa[l] >> 20;
        if (!read_count.exists(sb)) read_count[sb] = 0;
        read_count[sb]++;
      end
      check_valid_counts($sformatf("%s, reads accepted by the model", when), 1, read_count);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic until a cut is due

  typedef enum {
    CutAtCycle,
    CutAtEvent,
    CutAtFua,
    CutAtGcBacklog
  } cut_when_e;

  typedef struct {
    int unsigned span;
    int unsigned write_pct;
    int unsigned read_pct;
    int unsigned trim_pct;
    int unsigned flush_pct;
    int unsigned fua_pct;
    int unsigned trim_max;
    bit sequential;
  } mix_t;

  int unsigned seq_next = 0;

  function automatic bit cut_due(cut_when_e when, string name, longint unsigned target);
    case (when)
      CutAtCycle: return cycle >= target;
      CutAtEvent: return u_flash.event_count(name) >= target;
      CutAtFua: return u_host.fua_done >= target;
      default: return gc_units_read >= st_gc_units + target;
    endcase
  endfunction

  function automatic void push_one(mix_t m);
    int unsigned x = $urandom_range(99);
    int unsigned l = m.sequential ? seq_next % m.span : $urandom_range(m.span - 1);
    if (x < m.write_pct) begin
      u_host.push_write(l, $urandom_range(99) < m.fua_pct);
      seq_next++;
    end else if (x < m.write_pct + m.read_pct) begin
      u_host.push_read($urandom_range(m.span - 1));
    end else if (x < m.write_pct + m.read_pct + m.trim_pct) begin
      int unsigned cnt = 1 + $urandom_range(m.trim_max - 1);
      if (l + cnt > m.span) cnt = m.span - l;
      u_host.push_trim(l, cnt);
    end else if (x < m.write_pct + m.read_pct + m.trim_pct + m.flush_pct) begin
      u_host.push_flush();
    end else begin
      u_host.push_read($urandom_range(m.span - 1));
    end
  endfunction

  task automatic traffic_until_cut(input mix_t m, input cut_when_e when, input string name,
                                   input longint unsigned target, input longint unsigned limit);
    longint unsigned start = cycle;
    while (!cut_due(when, name, target)) begin
      if (u_host.stim_q.size() < 32) push_one(m);
      else @(posedge clk_i);
      if (cycle - start > limit) begin
        tb_error($sformatf("power: the cut condition (%s %s %0d) was not reached in %0d cycles", when.name(), name,
                           target, limit));
        finish_test();
      end
    end
  endtask

  function automatic mix_t mix(int unsigned span, int unsigned w, int unsigned r, int unsigned t, int unsigned f,
                               int unsigned fua, int unsigned trim_max, bit sequential = 0);
    mix_t m;
    m.span = span;
    m.write_pct = w;
    m.read_pct = r;
    m.trim_pct = t;
    m.flush_pct = f;
    m.fua_pct = fua;
    m.trim_max = trim_max;
    m.sequential = sequential;
    return m;
  endfunction

  task automatic request_checkpoint();
    logic [31:0] st;
    reg_read(RegCkptStatus, st);
    while (st[0]) begin
      wait_cycles(200);
      reg_read(RegCkptStatus, st);
    end
    reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b1});
  endtask

  task automatic flush_and_wait();
    longint unsigned flushes = u_host.done_count[HostFlush];
    u_host.push_flush();
    while (u_host.done_count[HostFlush] == flushes) @(posedge clk_i);
  endtask

  // Length of every checkpoint, from the engine's busy rise to its fall, seen at the top's internal busy flag
  longint unsigned ckpt_lengths[$];
  longint unsigned ckpt_busy_from = 0;
  bit ckpt_busy_seen = 0;

`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ckpt_busy_seen = 0;
    end else if (u_dut.ckpt_busy && !ckpt_busy_seen) begin
      ckpt_busy_seen = 1;
      ckpt_busy_from = cycle;
    end else if (!u_dut.ckpt_busy && ckpt_busy_seen) begin
      ckpt_busy_seen = 0;
      ckpt_lengths.push_back(cycle - ckpt_busy_from);
    end
  end
`endif

  function automatic void report_power();
    string list = "";
    foreach (rebuild_cycles[i]) list = {list, $sformatf(" %0d", rebuild_cycles[i])};
    $display("power: %0d cuts, REBUILD_CYCLES per rebuild:%s; footers checked %0d, header links checked %0d (%0d wrong)",
             cut_count, list, u_flash.footers_checked, u_flash.links_checked, u_flash.links_bad);
    list = "";
    foreach (ckpt_lengths[i]) list = {list, $sformatf(" %0d", ckpt_lengths[i])};
    $display("power: cycles of each checkpoint, busy to idle:%s", list);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  // Steady overwrite with GC, flushes and FUA, cut at cycles drawn from the seed
  task automatic test_power_random_gc();
    bring_up();
    fill_all();
    for (int round = 0; round < int'(power_cuts); round++) begin
      longint unsigned at = cycle + $urandom_range(cut_min, cut_max);
      traffic_until_cut(mix(geo_lba_count, 70, 20, 2, 3, 5, 16), CutAtCycle, "", at, 64'(cut_max) * 4);
      power_cut($sformatf("drawn cycle, round %0d", round));
      rebuild_and_check($sformatf("rebuild %0d", round));
    end
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 3, 5, 16);
    wait_idle("after the last rebuild");
    if (st_gc_units == 0 && u_flash.events.exists("erase_accept") == 0) tb_error("power_random_gc: GC never ran");
    report_power();
  endtask

  // Cuts once the last data die-page of a superblock has completed and before its footer, and with the footer
  // program on the die
  task automatic test_power_footer_gap();
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 95, 0, 0, 5, 0, 1, 1);
    traffic_until_cut(m, CutAtEvent, "data_full", u_flash.event_count("data_full") + 1 + $urandom_range(2), 500000);
    power_cut($sformatf("superblock %0d data complete, footer not yet programmed", u_flash.last_full_block));
    rebuild_and_check("after a cut before the footer");
    traffic_until_cut(m, CutAtEvent, "footer_accept", u_flash.event_count("footer_accept") + 1, 500000);
    wait_cycles($urandom_range(1, u_flash.t_prog / 2));
    power_cut("footer program on the die");
    rebuild_and_check("after a cut during the footer");
    traffic_until_cut(m, CutAtEvent, "footer_done", u_flash.event_count("footer_done") + 1, 500000);
    power_cut("footer just completed");
    rebuild_and_check("after a cut behind the footer");
    report_power();
  endtask

  // Checkpoint record programmed and the anchor not yet written, then the anchor program cut on its die
  task automatic test_power_anchor_before();
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 70, 20, 2, 4, 4, 16);
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    request_checkpoint();
    traffic_until_cut(m, CutAtEvent, "ckpt_record_done", u_flash.event_count("ckpt_record_done") + 1, 500000);
    power_cut("checkpoint record programmed, anchor not written");
    rebuild_and_check("rebuild from the previous anchor");
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    request_checkpoint();
    traffic_until_cut(m, CutAtEvent, "anchor_accept", u_flash.event_count("anchor_accept") + 1, 500000);
    wait_cycles($urandom_range(1, u_flash.t_prog / 2));
    power_cut("anchor program on the die");
    rebuild_and_check("rebuild past a torn anchor");
    report_power();
  endtask

  // Anchor just written, then the erase of the other anchor superblock cut when the current one is full
  task automatic test_power_anchor_after();
    mix_t m;
    longint unsigned erases0;
    bring_up();
    m = mix(geo_lba_count, 70, 20, 2, 4, 4, 16);
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    request_checkpoint();
    traffic_until_cut(m, CutAtEvent, "anchor_done", u_flash.event_count("anchor_done") + 1, 500000);
    power_cut("anchor just programmed");
    rebuild_and_check("rebuild from the new anchor");
    erases0 = u_flash.event_count("anchor_erase_accept");
    for (int i = 0; i < 4 * int'(geo_pages) && u_flash.event_count("anchor_erase_accept") == erases0; i++) begin
      random_traffic(200, geo_lba_count, 70, 20, 2, 4, 4, 16);
      request_checkpoint();
    end
    if (u_flash.event_count("anchor_erase_accept") == erases0) begin
      tb_error("power_anchor_after: the anchor superblock never changed");
      return;
    end
    wait_cycles($urandom_range(1, u_flash.t_erase / 2));
    power_cut("erase of the next anchor superblock on the die");
    rebuild_and_check("rebuild with the next anchor superblock torn");
    report_power();
  endtask

  // A cut in the middle of a rebuild, then a full rebuild
  task automatic test_power_rebuild_cut();
    longint unsigned started, full, at;
    bit done;
    bring_up();
    fill_all();
    traffic_until_cut(mix(geo_lba_count, 70, 20, 2, 3, 5, 16), CutAtCycle, "",
                      cycle + $urandom_range(cut_min, cut_max), 64'(cut_max) * 4);
    power_cut("drawn cycle");
    rebuild_and_check("first rebuild");
    full = rebuild_cycles[$];
    traffic_until_cut(mix(geo_lba_count, 70, 20, 2, 3, 5, 16), CutAtCycle, "",
                      cycle + $urandom_range(cut_min, cut_max), 64'(cut_max) * 4);
    power_cut("drawn cycle");
    start_rebuild(started);
    at = (full < 16) ? 8 : $urandom_range(full / 8, full * 7 / 8);
    wait_cycles(at);
    $display("power_rebuild_cut: cutting the rebuild %0d cycles after START (a full rebuild took %0d)", at, full);
    power_cut("during rebuild");
    rebuild_and_check("rebuild after a cut rebuild");
    report_power();
  endtask

  // A trim over every LBA with a checkpoint starting during its walk, then a flush and a cut
  task automatic test_power_trim_ckpt();
    logic [31:0] st;
    longint unsigned trims0, accepted0;
    bit overlap;
    bring_up();
    fill_all();
    flush_and_wait();
    trims0 = u_host.done_count[HostTrim];
    accepted0 = u_host.accepted;
    u_host.push_trim(0, geo_lba_count);
    while (u_host.accepted == accepted0) @(posedge clk_i);
    reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b1});
    reg_read(RegCkptStatus, st);
    overlap = st[0] && u_host.done_count[HostTrim] == trims0;
    for (int i = 0; i < 64; i++) u_host.push_write($urandom_range(geo_lba_count - 1));
    // the flush arrives after the trim has completed, so every LBA it covered must stay unmapped
    while (u_host.done_count[HostTrim] == trims0) @(posedge clk_i);
    u_host.push_flush();
    wait_idle("trim, checkpoint and flush");
    $display("power_trim_ckpt: checkpoint %s while the trim walked", overlap ? "started" : "did NOT start");
    if (!overlap) tb_error("power_trim_ckpt: the checkpoint did not start during the trim walk");
    power_cut("after the flush behind the trim");
    rebuild_and_check("rebuild after a trim spanning a checkpoint");
    report_power();
  endtask

  // A superblock opened before C and closed after it
  task automatic test_power_sb_across_c();
    int unsigned sb_units;
    logic [31:0] st, st2;
    bring_up();
    sb_units = u_flash.row_units_of(2) * geo_pages;
    for (int unsigned i = 0; i < sb_units * 3 / 2; i++) begin
      u_host.push_write(i % geo_lba_count);
      feed(64);
    end
    reg_read(RegCkptStatus, st);
    request_checkpoint();
    for (int unsigned i = 0; i < sb_units * 3 / 2; i++) begin
      u_host.push_write((i * 7) % geo_lba_count);
      feed(64);
    end
    wait_idle("writes across the checkpoint");

    // the checkpoint waits for all_durable after the host goes idle, so give it time before judging
    for (int i = 0; i < 400; i++) begin
      reg_read(RegCkptStatus, st2);
      if (st2[31:16] != st[31:16] && !st2[0]) break;
      wait_cycles(256);
    end
    if (st2[31:16] == st[31:16]) tb_error("power_sb_across_c: the requested checkpoint did not complete");
    flush_and_wait();
    power_cut("superblock open across the checkpoint closed, flushed");
    rebuild_and_check("rebuild with a superblock open across C");
    report_power();
  endtask

  // Slow dies: cuts around footers and around FUA writes while die-pages complete out of order
  task automatic test_power_skew_footer();
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 95, 0, 0, 5, 0, 1, 1);
    for (int round = 0; round < int'(power_cuts); round++) begin
      traffic_until_cut(m, CutAtEvent, "footer_accept", u_flash.event_count("footer_accept") + 1, 1000000);
      wait_cycles($urandom_range(0, u_flash.t_prog));
      power_cut("around a footer with slow dies");
      rebuild_and_check($sformatf("rebuild %0d", round));
    end
    report_power();
  endtask

  task automatic test_power_skew_fua();
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 90, 5, 0, 0, 12, 1);
    for (int round = 0; round < int'(power_cuts); round++) begin
      traffic_until_cut(m, CutAtFua, "", u_host.fua_done + 2 + $urandom_range(6), 1000000);
      power_cut("FUA write just completed, slow dies");
      rebuild_and_check($sformatf("rebuild %0d", round));
    end
    report_power();
  endtask

  // Sequence numbers from SEQ_INIT just below 2^32 across it
  task automatic test_power_seq_high();
    logic [31:0] lo, hi;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 80, 10, 2, 4, 4, 16);
    flush_and_wait();
    traffic_until_cut(mix(geo_lba_count, 80, 10, 2, 4, 4, 16), CutAtCycle, "", cycle + $urandom_range(cut_min, cut_max),
                      64'(cut_max) * 4);
    $display("power_seq_high: SEQ_INIT 0x%h, highest data sequence programmed before the cut 0x%h", seq_init,
             u_flash.seq_max);
    if (u_flash.seq_max < 64'h1_0000_0000) tb_error("power_seq_high: no data unit carried a sequence above 2^32");
    power_cut("sequence above 2^32");
    rebuild_and_check("rebuild with 64-bit sequence numbers");
    reg_read(RegSeqLo, lo);
    reg_read(RegSeqHi, hi);
    $display("power_seq_high: SEQ after rebuild 0x%h", {hi, lo});
    if ({hi, lo} < u_flash.seq_max) tb_error("power_seq_high: the sequence after rebuild is below one already used");
    report_power();
  endtask

  // GC meets uncorrectable units, their victims are erased and reused, then a cut
  task automatic test_power_gc_uncorr();
    bring_up();
    fill_all();
    for (int round = 0; round < int'(power_cuts); round++) begin
      random_traffic(num_cmds, geo_lba_count, 75, 20, 0, 2, 3, 1);
      traffic_until_cut(mix(geo_lba_count, 75, 20, 0, 2, 3, 1), CutAtCycle, "", cycle + $urandom_range(cut_min, cut_max),
                        64'(cut_max) * 4);
      power_cut("after GC met uncorrectable units");
      rebuild_and_check($sformatf("rebuild %0d", round));
    end
    $display("power_gc_uncorr: %0d LBAs lost under GC reads, %0d of their units erased and programmed again, %0d erases",
             gc_uncorr_tag.num(), u_flash.uncorr_reused, st_erases);
    $display("power_gc_uncorr: drawn UNCORRECTABLE on %0d checkpoint, %0d journal, %0d anchor, %0d footer and %0d pad units, %0d checkpoint unit copies made unreadable",
             u_flash.event_count("drawn_uncorrectable_SpareCheckpoint"), u_flash.event_count("drawn_uncorrectable_SpareJournal"),
             u_flash.event_count("drawn_uncorrectable_SpareAnchor"), u_flash.event_count("drawn_uncorrectable_SpareFooter"),
             u_flash.event_count("drawn_uncorrectable_SparePad"), u_flash.ckpt_copies_lost);
    if (u_flash.uncorr_journal)
      $display("power_gc_uncorr: %0d journal units with records made unreadable", u_flash.journal_units_lost);
    if (u_flash.uncorr_ckpt_copy != 0 && u_flash.ckpt_copies_lost == 0)
      tb_error("power_gc_uncorr: no checkpoint unit copy was made unreadable");
    if (gc_uncorr_tag.num() == 0) tb_error("power_gc_uncorr: GC met no uncorrectable unit");
    if (u_flash.uncorr_reused == 0) tb_error("power_gc_uncorr: no unit that GC read uncorrectable was programmed again");
    report_power();
  endtask

  // Cut while landed relocations wait in GC buffers for their program
  task automatic test_power_gc_buffers();
    bring_up();
    fill_all();
    for (int round = 0; round < int'(power_cuts); round++) begin
      traffic_until_cut(mix(geo_lba_count, 80, 15, 0, 2, 0, 1), CutAtGcBacklog, "", 24, 1000000);
      power_cut($sformatf("%0d GC units read and not programmed", gc_units_read - st_gc_units));
      gc_units_read = 0;
      rebuild_and_check($sformatf("rebuild %0d", round));
    end
    report_power();
  endtask

  // Reset without DRAM loss in mid-traffic after a flush; LBAs untouched since the flush read exactly
  task automatic test_reset_rebuild_exact();
    int unsigned half;
    int unsigned exact = 0;
    bring_up();
    half = geo_lba_count / 2;
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      if ($urandom_range(3) != 0) u_host.push_write(l);
      feed(64);
    end
    random_traffic(num_cmds / 2, geo_lba_count, 50, 40, 4, 3, 3, 32);
    wait_idle("before the flush");
    flush_and_wait();
    traffic_until_cut(mix(half, 50, 40, 4, 3, 3, 32), CutAtCycle, "", cycle + $urandom_range(2000, 20000), 400000);
    power_cut("reset in mid-traffic", 1);
    for (int unsigned l = 0; l < geo_lba_count; l++) if (ref_cut_versions(l) == 1) exact++;
    $display("reset_rebuild_exact: %0d of %0d LBAs must read exactly their flushed version", exact, geo_lba_count);
    if (exact < half) tb_error("reset_rebuild_exact: fewer LBAs than expected are pinned to one version");
    rebuild_and_check("rebuild after a reset in mid-traffic");
    report_power();
  endtask

  // Format, cut at once, rebuild; then a few flushed writes and another cut
  task automatic test_power_format_cut();
    bring_up();
    power_cut("right after format");
    rebuild_and_check("rebuild of a freshly formatted drive");
    for (int i = 0; i < 100; i++) u_host.push_write($urandom_range(geo_lba_count - 1));
    flush_and_wait();
    power_cut("after 100 flushed writes");
    rebuild_and_check("rebuild after the first writes");
    report_power();
  endtask

  // A program failure, a flush and a cut: the failed plane's pages below the retirement page stay mapped
  task automatic test_power_prog_fail();
    logic [29:0] fail;
    int unsigned fails0, below = 0;
    bit found = 0;
    longint unsigned start;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 80, 10, 0, 5, 5, 1);
    fails0 = prog_fail_log.size();
    start = cycle;
    while (!found) begin
      if (u_host.stim_q.size() < 32) push_one(mix(geo_lba_count, 85, 10, 0, 5, 0, 1));
      else @(posedge clk_i);
      // The failed plane must hold data units below the failure, or the rule has nothing to keep
      for (int i = int'(fails0); i < prog_fail_log.size(); i++) begin
        int unsigned data_below = 0;
        if (prog_fail_log[i][9:0] < 2) continue;
        for (int pg = 0; pg < int'(prog_fail_log[i][9:0]); pg++)
          for (int un = 0; un < UnitsPerPage; un++) begin
            int unsigned ppa = make_ppa(prog_fail_log[i][21:10], pg, prog_fail_log[i][27:22], prog_fail_log[i][29:28], un);
            if (u_flash.cell_spare.exists(ppa) && u_flash.cell_spare[ppa].spare.stype == SpareData) data_below++;
          end
        if (data_below != 0) begin
          fail = prog_fail_log[i];
          found = 1;
        end
      end
      if (cycle - start > 2000000) begin
        tb_error("power_prog_fail: no program failure above page 1 in 2,000,000 cycles");
        finish_test();
      end
    end
    flush_and_wait();
    power_cut($sformatf("program failure on die %0d plane %0d of block %0d at page %0d, flushed", fail[27:22],
                        fail[29:28], fail[21:10], fail[9:0]));
    rebuild_and_check("rebuild after a program failure");
    foreach (map_snap[l]) begin
      ppa_fields_t f = map_snap[l];
      if (map_snap[l] == PpaUnmapped || map_snap[l] == PpaUncorrectable) continue;
      if (f.block == fail[21:10] && f.die == fail[27:22] && f.plane == fail[29:28] && f.page < fail[9:0]) below++;
    end
    $display("power_prog_fail: %0d LBAs map below the retirement page of the failed plane", below);
    if (below == 0) tb_error("power_prog_fail: no mapped unit below the retirement page, so the rule was not exercised");
    report_power();
  endtask

  // Protocol model counterexample: GC reads L uncorrectable, flush, L's old unit is erased and reused, cut.
  // L must read UNCORRECTABLE.
  task automatic test_power_cex_unc_journal();
    int unsigned target = geo_lba_count / 3;
    longint unsigned start;
    bring_up();
    u_flash.force_uncorr_lba[target] = 1;
    fill_all();
    flush_and_wait();
    start = cycle;
    while (!gc_uncorr_tag.exists(target) || u_flash.uncorr_reused == 0) begin
      if (u_host.stim_q.size() < 32) begin
        int unsigned l = $urandom_range(geo_lba_count - 2);
        u_host.push_write(l >= target ? l + 1 : l);
      end else begin
        @(posedge clk_i);
      end
      if (cycle - start > 4000000) begin
        tb_error($sformatf("power_cex_unc_journal: GC %s LBA 0x%h uncorrectable and its unit was %s reused",
                           gc_uncorr_tag.exists(target) ? "read" : "never read", target,
                           u_flash.uncorr_reused != 0 ? "" : "not"));
        finish_test();
      end
    end
    flush_and_wait();
    power_cut("GC read the target uncorrectable, its old unit reused, flushed");
    rebuild_and_check("rebuild after an uncorrectable mark");
    if (map_snap[target] != PpaUncorrectable)
      tb_error($sformatf("power_cex_unc_journal: LBA 0x%h maps to 0x%h after rebuild, the uncorrectable mark is lost",
                         target, map_snap[target]));
    report_power();
  endtask

  // Protocol model counterexample: write L, trim L, flush, and the write's program fails. The flush waits for the
  // trim record, the re-placement is discarded, and after a cut L reads UNMAPPED.
  task automatic test_power_cex_trim_record_flush();
    int unsigned target = geo_lba_count / 2;
    longint unsigned trims0, start;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 0, 5, 0, 1);
    flush_and_wait();
    u_flash.force_fail_lba[target] = 1;
    trims0 = u_host.done_count[HostTrim];
    u_host.push_write(target);
    u_host.push_trim(target, 1);
    start = cycle;
    while (u_host.done_count[HostTrim] == trims0) begin
      @(posedge clk_i);
      if (cycle - start > 200000) begin
        tb_error("power_cex_trim_record_flush: the trim did not complete");
        finish_test();
      end
    end
    flush_and_wait();
    if (u_flash.event_count("forced_program_fail") == 0)
      tb_error("power_cex_trim_record_flush: the write's program had not failed when the flush completed");
    power_cut("trim and flush behind a write whose program failed");
    rebuild_and_check("rebuild after a trimmed, failed write");
    if (map_snap[target] != PpaUnmapped)
      tb_error($sformatf("power_cex_trim_record_flush: LBA 0x%h maps to 0x%h after rebuild, UNMAPPED is required",
                         target, map_snap[target]));
    report_power();
  endtask

  // Previous-superblock links of every stream, through several superblocks per stream, a cut and a rebuild
  task automatic test_power_header_links();
    int unsigned sb_units;
    bring_up();
    u_flash.check_links = 1;
    sb_units = u_flash.row_units_of(2) * geo_pages;
    fill_all();
    random_traffic(4 * sb_units, geo_lba_count, 85, 5, 2, 4, 4, 8);
    flush_and_wait();
    power_cut("after at least four superblocks of host data");
    rebuild_and_check("rebuild after the header walk");
    random_traffic(4 * sb_units, geo_lba_count, 85, 5, 2, 4, 4, 8);
    wait_idle("traffic after the rebuild");
    $display("power_header_links: %0d header links checked, %0d wrong", u_flash.links_checked, u_flash.links_bad);
    if (u_flash.links_checked < 8) tb_error("power_header_links: fewer than 8 headers were written");
    report_power();
  endtask

  // A superblock in the middle of the host chain freed by GC after C: the host superblock before it still holds
  // flushed data above C, which must be replayed
  task automatic test_power_chain_gap();
    int unsigned sb_units, keep_lo, keep_hi, gap_lo, gap_hi, gap_sb, lost = 0;
    longint unsigned start, started;
    bit done;
    bring_up();
    sb_units = wa_sb_capacity(2);

    // three superblocks of padding data, then a kept range and a range that will be overwritten
    keep_lo = 3 * sb_units;
    keep_hi = keep_lo + sb_units;
    gap_lo = keep_hi;
    gap_hi = gap_lo + sb_units;
    for (int unsigned l = 0; l < gap_hi; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    flush_and_wait();

    // the superblock that holds the gap range, which GC must free once the range is overwritten
    gap_sb = geo_blocks;
    foreach (u_flash.cell_spare[ppa])
      if (u_flash.cell_spare[ppa].spare.stype == SpareData && u_flash.cell_spare[ppa].spare.lba == gap_lo)
        gap_sb = ppa >> 20;
    start = cycle;
    while (u_flash.sb_header.exists(gap_sb)) begin
      for (int unsigned l = gap_lo; l < gap_hi; l++) begin
        u_host.push_write(l);
        feed(64);
      end
      if (cycle - start > 3000000) begin
        tb_error($sformatf("power_chain_gap: superblock %0d, which holds only overwritten data, was never erased",
                           gap_sb));
        finish_test();
      end
    end
    wait_cycles(2 * u_flash.t_erase);
    flush_and_wait();
    power_cut("a stale superblock erased in the middle of the host chain");

    // judge the kept range from the map table before the read-back, whose errors could end the run first
    start_rebuild(started);
    wait_rebuild(started, done);
    check_map_table("rebuild across an erased superblock");
    for (int unsigned l = keep_lo; l < keep_hi; l++) if (map_snap[l] == PpaUnmapped) lost++;
    $display("power_chain_gap: superblock %0d erased; LBAs 0x%h to 0x%h were written once and flushed, %0d of them unmapped after rebuild",
             gap_sb, keep_lo, keep_hi - 1, lost);
    if (lost != 0)
      tb_error($sformatf("power_chain_gap: %0d flushed LBAs of the kept range are unmapped after rebuild", lost));
    reg_expect(RegStatus, 32'h1, 32'h1);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    readback_after_cut("rebuild across an erased superblock");
    report_power();
  endtask

  // ---------------------------------------------------------------------------
  // Cases of the durability chapter's review

  // A rebuild that must fail: REBUILD_STATUS.FAILED with the info, a rebuild-failure exception with the same info,
  // and the block left not ready
  task automatic expect_rebuild_failure(input string when, input int unsigned info);
    longint unsigned started;
    longint unsigned limit = 4 * longint'(watchdog_cycles) + 64'(geo_blocks) * 40000;
    logic [31:0] st, status;
    logic [31:0] seen[$];
    bit overflow = 0;
    int unsigned matching = 0;
    start_rebuild(started);
    do begin
      bit err;
      repeat (64) @(posedge clk_i);
      apb_access(0, RegRebuildStatus, '0, 4'h0, st, err);
      if (cycle - started > limit) begin
        tb_error($sformatf("%s: rebuild not finished after %0d cycles, REBUILD_STATUS 0x%h", when, cycle - started, st));
        finish_test();
      end
    end while (!st[1] && !st[2]);
    $display("%s: REBUILD_STATUS 0x%h after %0d cycles", when, st, cycle - started);
    if (!st[2] || st[1] || st[11:8] != 4'(info))
      tb_error($sformatf("%s: REBUILD_STATUS 0x%h, expected FAILED with info %0d", when, st, info));
    drain_exceptions(seen, overflow);
    foreach (seen[i]) if (seen[i][31:28] == ExcRebuildFail && seen[i][27:0] == 28'(info)) matching++;
    $display("%s: %0d exceptions, %0d of them rebuild failures with info %0d", when, seen.size(), matching, info);
    if (matching != 1)
      tb_error($sformatf("%s: %0d rebuild-failure exceptions with info %0d, expected one", when, matching, info));
    reg_read(RegStatus, status);
    if (status[0]) tb_error($sformatf("%s: STATUS.READY is set, the block must stay not ready", when));
  endtask

  // Firmware formats after a failed rebuild, and the model starts over from an empty drive
  task automatic format_after_failure();
    ref_reset(geo_lba_count);
    preload_bbt();
    format_and_enable();
  endtask

  task automatic wait_ckpt_done(input string what);
    int unsigned count0, count;
    int unsigned generation;
    bit busy;
    longint unsigned last_c;
    longint unsigned start = cycle;
    read_ckpt(count0, busy, last_c, generation);
    request_checkpoint();
    do begin
      wait_cycles(256);
      read_ckpt(count, busy, last_c, generation);
      if (cycle - start > 64'(watchdog_cycles) * 8) begin
        tb_error($sformatf("%s: the requested checkpoint did not complete in %0d cycles (CKPT_STATUS busy %0b, %0d completed)",
                           what, cycle - start, busy, count));
        return;
      end
    end while (count == count0 || busy);
  endtask

  // Superblocks read by rebuild's stream readers, one pulse each
  int unsigned replayed_sbs = 0;

`ifndef HSW_TB_NO_PROBES
  always @(posedge clk_i) replayed_sbs <= replayed_sbs + $countones(u_dut.u_rebuild.u_replay.u_merge.freed_o);
`endif

  // +sbs superblocks written after format's checkpoint, with periodic checkpoints off and no trims, then a flush and
  // a cut. No checkpoint may complete meanwhile, so rebuild replays everything since format, many more superblocks
  // than its image areas hold, and every LBA reads exactly its flushed version.
  task automatic test_power_many_superblocks();
    longint unsigned headers0, start;
    int unsigned count0, count1, generation, exact = 0, target = 66, opened, replayed0;
    bit busy;
    longint unsigned last_c;
`ifdef HSW_TB_NO_PROBES
    tb_error("power_many_superblocks: built with HSW_TB_NO_PROBES, so the superblocks that rebuild reads are not seen");
    return;
`endif
    void'($value$plusargs("sbs=%d", target));
    bring_up();
    read_ckpt(count0, busy, last_c, generation);
    headers0 = u_flash.event_count("header_new");
    start = cycle;
    // sequential writes within the LBA range, so that GC erases nothing and every superblock stays to be replayed
    for (int unsigned l = 0; u_flash.event_count("header_new") - headers0 < target; l++) begin
      if (l >= geo_lba_count) begin
        tb_error($sformatf("power_many_superblocks: %0d superblocks do not fit in %0d LBAs", target, geo_lba_count));
        finish_test();
      end
      u_host.push_write(l);
      feed(64);
      if (cycle - start > 20000000) begin
        tb_error($sformatf("power_many_superblocks: fewer than %0d superblocks opened in 20,000,000 cycles", target));
        finish_test();
      end
    end
    wait_idle("sequential writes");
    flush_and_wait();
    read_ckpt(count1, busy, last_c, generation);
    opened = u_flash.event_count("header_new") - headers0;
    $display("power_many_superblocks: %0d superblocks opened since format, %0d checkpoints completed since, LAST_C 0x%h",
             opened, count1 - count0, last_c);
    if (count1 != count0 || busy) tb_error("power_many_superblocks: a checkpoint ran with periodic checkpoints off");
    power_cut("many superblocks since the last checkpoint, flushed");
    for (int unsigned l = 0; l < geo_lba_count; l++) if (ref_cut_versions(l) == 1) exact++;
    $display("power_many_superblocks: %0d of %0d LBAs must read exactly their flushed version", exact, geo_lba_count);
    if (exact != geo_lba_count) tb_error("power_many_superblocks: some LBAs may read more than one version");
    replayed0 = replayed_sbs;
    rebuild_and_check("rebuild after many superblocks");
    $display("power_many_superblocks: %0d superblocks replayed (%0d opened since C) in %0d REBUILD_CYCLES",
             replayed_sbs - replayed0, opened, rebuild_cycles[$]);
    if (replayed_sbs - replayed0 < opened)
      tb_error("power_many_superblocks: rebuild replayed fewer superblocks than were opened since C");
    report_power();
  endtask

  // A plane fails above page 0 in a superblock's first life, so its page 0 keeps that life's header. GC frees the
  // superblock, a checkpoint follows, and another stream takes it. A flush and a cut: rebuild must use the newer
  // header of the other planes.
  task automatic test_power_stale_header();
    int unsigned target = 100;
    int unsigned fails0, block, die, plane, page;
    stream_e stale_stream;
    logic [63:0] stale_open;
    longint unsigned start;
    bit reused = 0;
    mix_t m;
    bring_up();
    m = mix(geo_lba_count, 85, 15, 0, 0, 0, 1);
    fails0 = prog_fail_log.size();
    u_flash.force_fail_lba[target] = 1;
    fill_all();
    start = cycle;
    while (u_flash.event_count("forced_program_fail") == 0) begin
      @(posedge clk_i);
      if (cycle - start > 400000) begin
        tb_error($sformatf("power_stale_header: the program of LBA 0x%h never failed", target));
        finish_test();
      end
    end
    plane = prog_fail_log[fails0][29:28];
    die = prog_fail_log[fails0][27:22];
    block = prog_fail_log[fails0][21:10];
    page = prog_fail_log[fails0][9:0];
    stale_stream = u_flash.block_stream[block];
    stale_open = u_flash.sb_header[block].open_seq;
    $display("power_stale_header: plane %0d of die %0d failed at page %0d of superblock %0d (stream %s, open 0x%h)",
             plane, die, page, block, stale_stream.name(), stale_open);
    if (page == 0) begin
      tb_error("power_stale_header: the failure hit page 0, so the plane keeps no header of the first life");
      finish_test();
    end

    // GC frees the superblock, a checkpoint runs while it is free or after, and the superblock is granted again
    start = cycle;
    while (!reused) begin
      while (u_flash.sb_header.exists(block)) begin
        if (u_host.stim_q.size() < 32) push_one(m);
        else @(posedge clk_i);
        if (cycle - start > 6000000) begin
          tb_error($sformatf("power_stale_header: superblock %0d was not erased again in 6,000,000 cycles", block));
          finish_test();
        end
      end
      wait_ckpt_done("power_stale_header");
      while (!u_flash.sb_header.exists(block)) begin
        if (u_host.stim_q.size() < 32) push_one(m);
        else @(posedge clk_i);
        if (cycle - start > 6000000) begin
          tb_error($sformatf("power_stale_header: superblock %0d was not granted again in 6,000,000 cycles", block));
          finish_test();
        end
      end
      reused = u_flash.block_stream[block] != stale_stream;
      $display("[%0d] power_stale_header: superblock %0d granted again to stream %s, open 0x%h", cycle, block,
               u_flash.block_stream[block].name(), u_flash.sb_header[block].open_seq);
    end
    begin
      int unsigned ppa = make_ppa(block, 0, die, plane, 3);
      if (!u_flash.cell_spare.exists(ppa) || u_flash.cell_spare[ppa].spare.stream != stale_stream)
        tb_error($sformatf("power_stale_header: page 0 of the failed plane no longer holds the first life's header (PPA 0x%h)",
                           ppa));
    end
    flush_and_wait();
    power_cut("superblock with a stale header on its retired plane, reused by another stream");
    rebuild_and_check("rebuild with a stale page-0 header");
    report_power();
  endtask

  // An anchor program fails and the cut comes during the next anchor program. Then an anchor program fails, the
  // checkpoint completes on the next attempt, and a cut follows.
  task automatic test_power_anchor_fail();
    mix_t m;
    int unsigned count, gen0, gen1, generation;
    bit busy;
    longint unsigned last_c, accepted0, failed0;
    bring_up();
    m = mix(geo_lba_count, 70, 20, 2, 4, 4, 16);
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);

    read_ckpt(count, busy, last_c, gen0);
    accepted0 = u_flash.event_count("anchor_accept");
    failed0 = u_flash.event_count("anchor_fail");
    u_flash.anchor_fail_next = 1;
    request_checkpoint();
    traffic_until_cut(m, CutAtEvent, "anchor_accept", accepted0 + 2, 1000000);
    if (u_flash.event_count("anchor_fail") == failed0)
      tb_error("power_anchor_fail: the first anchor program of the checkpoint did not fail");
    wait_cycles($urandom_range(1, u_flash.t_prog / 2));
    power_cut("anchor program on the die after a failed one");
    rebuild_and_check("rebuild past a failed and a torn anchor");
    read_ckpt(count, busy, last_c, generation);
    $display("power_anchor_fail: ANCHOR_GEN %0d before the failed checkpoint, %0d after the rebuild", gen0, generation);
    if (generation != gen0 + 1)
      tb_error($sformatf("power_anchor_fail: ANCHOR_GEN %0d after the rebuild, expected %0d (the anchor before the failure and the rebuild's own)",
                         generation, gen0 + 1));

    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    read_ckpt(count, busy, last_c, gen1);
    failed0 = u_flash.event_count("anchor_fail");
    u_flash.anchor_fail_next = 1;
    wait_ckpt_done("power_anchor_fail");
    if (u_flash.event_count("anchor_fail") == failed0)
      tb_error("power_anchor_fail: the anchor program of the second checkpoint did not fail");
    flush_and_wait();
    power_cut("checkpoint completed after a failed anchor program");
    rebuild_and_check("rebuild from the anchor written after a failed one");
    read_ckpt(count, busy, last_c, generation);
    $display("power_anchor_fail: ANCHOR_GEN %0d before the second checkpoint, %0d after the rebuild", gen1, generation);
    if (generation != gen1 + 2)
      tb_error($sformatf("power_anchor_fail: ANCHOR_GEN %0d after the rebuild, expected %0d (the completed checkpoint and the rebuild's own)",
                         generation, gen1 + 2));
    report_power();
  endtask

  // Checkpoints until one's record lands in a system superblock that also holds its map-table units, then a flush
  // and a cut. Every record's list is checked against the superblocks that took its part units.
  task automatic test_power_record_parts();
    bit found = 0;
    bring_up();
    u_flash.check_record_list = 1;
    for (int i = 0; i < 24 && !found; i++) begin
      longint unsigned with_map = u_flash.event_count("record_with_map");
      random_traffic(300, geo_lba_count, 70, 20, 2, 4, 4, 16);
      wait_ckpt_done("power_record_parts");
      found = u_flash.event_count("record_with_map") != with_map;
    end
    $display("power_record_parts: %0d records checked, %0d with a wrong list, %0d in a superblock with part units, %0d with map-table units",
             u_flash.records_checked, u_flash.records_bad, u_flash.event_count("record_with_parts"),
             u_flash.event_count("record_with_map"));
    if (!found) begin
      tb_error("power_record_parts: no checkpoint record landed in a superblock holding map-table units of its checkpoint");
      finish_test();
    end
    flush_and_wait();
    power_cut("checkpoint record beside its own map-table units");
    rebuild_and_check("rebuild from a record beside its part units");
    report_power();
  endtask

  // After a cut, one map-table unit of the last checkpoint reads back once more (a pad of a listed superblock
  // returns it) and both copies of another read UNCORRECTABLE. The count of units still matches the record, and
  // rebuild must fail with info 2.
  task automatic test_power_ckpt_duplicate();
    logic [31:0] lo, hi;
    longint unsigned c;
    int unsigned map_unit[int unsigned];
    int unsigned map_copies[int unsigned][$];
    bit map_block[int unsigned];
    bit part_block[int unsigned];
    int unsigned first = '1, last = 0, pad = '1;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    wait_ckpt_done("power_ckpt_duplicate");
    flush_and_wait();
    reg_read(RegLastCLo, lo);
    reg_read(RegLastCHi, hi);
    c = {hi, lo};
    power_cut("after a checkpoint, before its map units are corrupted");

    foreach (u_flash.cell_spare[ppa]) begin
      spare_t sp = u_flash.cell_spare[ppa].spare;
      if (sp.stype != SpareCheckpoint || sp.seq != c || sp.flags == 3'(CkptPartRecord)) continue;
      part_block[ppa >> 20] = 1;
      if (sp.flags != 3'(CkptPartMap)) continue;
      map_unit[sp.lba] = ppa;
      map_copies[sp.lba].push_back(ppa);
      map_block[ppa >> 20] = 1;
      if (sp.lba < first) first = sp.lba;
      if (sp.lba > last) last = sp.lba;
    end
    foreach (u_flash.cell_spare[ppa]) begin
      if (u_flash.cell_spare[ppa].spare.stype != SparePad || !part_block.exists(ppa >> 20)) continue;
      if (pad == '1 || map_block.exists(ppa >> 20) && !map_block.exists(pad >> 20)) pad = ppa;
    end
    if (map_unit.num() < 2 || pad == '1) begin
      tb_error($sformatf("power_ckpt_duplicate: checkpoint C 0x%h has %0d map-table units on flash and %s pad in its superblocks",
                         c, map_unit.num(), pad == '1 ? "no" : "a"));
      finish_test();
    end
    if (map_copies[last].size() != 2)
      tb_error($sformatf("power_ckpt_duplicate: map unit %0d of checkpoint C 0x%h has %0d copies on flash, expected 2",
                         last, c, map_copies[last].size()));
    u_flash.read_alias[pad] = map_unit[first];
    foreach (map_copies[last][k]) u_flash.read_uncorr[map_copies[last][k]] = 1;
    $display("power_ckpt_duplicate: C 0x%h, map unit %0d (PPA 0x%h) also read at pad PPA 0x%h, both copies of map unit %0d (PPA 0x%h and 0x%h) read UNCORRECTABLE",
             c, first, map_unit[first], pad, last, map_copies[last][0], map_copies[last][map_copies[last].size() - 1]);
    expect_rebuild_failure("rebuild with a duplicate and a missing map unit", 2);
    $display("power_ckpt_duplicate: %0d reads met the corrupted units", u_flash.event_count("forced_read"));
    u_flash.read_alias.delete();
    u_flash.read_uncorr.delete();
    format_after_failure();
  endtask

  // Erase counts after a rebuild: GC erases superblocks before and after a checkpoint, then a flush and a cut at a
  // moment no die is busy. The superblock table image that the rebuild's checkpoint writes, and ERASE_COUNT, must
  // not fall below the dies' own count of each superblock and may be at most one above it. With +erase_min=N GC
  // goes on before the checkpoint until every superblock's count at the dies is at least N, so that with N past 63
  // every count lies above the wear histogram's window from zero.
  task automatic test_power_erase_counts();
    int unsigned erase_min = 0;
    int unsigned low_count = 0;
    int unsigned image_lo = '1, image_hi = 0;
    int unsigned base[int unsigned];
    int unsigned at_ckpt[int unsigned];
    int unsigned lo = '1, hi = 0, checked = 0, skipped = 0, above = 0, bad = 0, twice = 0;
    longint unsigned erases0, start, started;
    bit done;
    logic [31:0] rd;
    mix_t m;
    void'($value$plusargs("erase_min=%d", erase_min));
    bring_up();
    if (wear_spread != 0) wear_registers(wear_spread, force_gap, 0);
    m = mix(geo_lba_count, 85, 15, 0, 0, 0, 1);
    for (int unsigned b = 2; b < geo_blocks; b++) base[b] = dies_erase_count(b);
    fill_all();
    erases0 = u_flash.event_count("erase_accept");
    start = cycle;
    while (u_flash.event_count("erase_accept") - erases0 < geo_blocks || low_count < erase_min) begin
      if (u_host.stim_q.size() < 32) push_one(m);
      else @(posedge clk_i);
      if (erase_min != 0 && cycle % 4096 == 0) begin
        low_count = '1;
        for (int unsigned b = 2; b < geo_blocks; b++)
          if (dies_erase_count(b) - base[b] < low_count) low_count = dies_erase_count(b) - base[b];
      end
      if (cycle - start > 6000000 + 400000 * erase_min) begin
        tb_error("power_erase_counts: GC erased too few superblocks before the checkpoint");
        finish_test();
      end
    end
    // taken before the request, so that every erase after the table dump counts as after the checkpoint
    for (int unsigned b = 2; b < geo_blocks; b++) at_ckpt[b] = dies_erase_count(b);
    wait_ckpt_done("power_erase_counts");
    erases0 = u_flash.event_count("erase_accept");
    while (u_flash.event_count("erase_accept") - erases0 < 12) begin
      if (u_host.stim_q.size() < 32) push_one(m);
      else @(posedge clk_i);
      if (cycle - start > 8000000) begin
        tb_error("power_erase_counts: GC erased too few superblocks after the checkpoint");
        finish_test();
      end
    end
    flush_and_wait();

    // cut with no erase or program on a die, so that every count is known
    start = cycle;
    u_flash.torn_blocks.delete();
    while (dies_busy() && cycle - start < 100000) @(negedge clk_i);
    $display("power_erase_counts: %0d superblock erases after the checkpoint", u_flash.event_count("erase_accept") - erases0);
    power_cut("after erases on both sides of a checkpoint");

    // compare before ENABLE, since GC may erase again during the read-back
    start_rebuild(started);
    wait_rebuild(started, done);
    check_map_table("rebuild with erase counts");
    for (int unsigned b = 2; b < geo_blocks; b++) begin
      logic [AxiDataWidth-1:0] entry = dram_peek(CkptBase + 64'(b) * 32);
      sb_state_e state = sb_state_e'(entry[2:0]);
      int unsigned dies = dies_erase_count(b) - base[b];
      int unsigned imaged = entry[31:16];
      if (dies < lo) lo = dies;
      if (dies > hi) hi = dies;
      if (!(state inside {SbReserved, SbRetired})) begin
        if (imaged < image_lo) image_lo = imaged;
        if (imaged > image_hi) image_hi = imaged;
      end
      // no erase is recorded on flash, so a superblock erased twice after the table dump may come back below
      if (dies_erase_count(b) >= at_ckpt[b] + 2) begin
        twice++;
        continue;
      end
      if (u_flash.torn_blocks.exists(b) || !(state inside {SbFree, SbOpen, SbClosed, SbVictim})) begin
        skipped++;
        continue;
      end
      checked++;
      if (imaged == dies + 1) above++;
      if (imaged < dies || imaged > dies + 1) begin
        bad++;
        if (bad <= 5)
          tb_error($sformatf("power_erase_counts: superblock %0d (%s) has erase count %0d in the rebuild's table image, the dies erased it %0d times since format%s",
                             b, state.name(), imaged, dies, u_flash.sb_header.exists(b) ?
                             $sformatf(", its page-0 header carries %0d", u_flash.sb_header[b].erase_count) : ""));
      end
    end
    reg_read(RegEraseCountLoHi, rd);
    $display("power_erase_counts: %0d superblocks compared (%0d one above the dies), %0d skipped (torn or erasing), %0d wrong, %0d left out as erased twice or more since the checkpoint request; ERASE_COUNT %0d to %0d, dies %0d to %0d, loaded %0d to %0d",
             checked, above, skipped, bad, twice, rd[15:0], rd[31:16], lo, hi, image_lo, image_hi);
    if (WearLevelEn && u_flash.torn_blocks.num() == 0 && twice == 0 &&
        (rd[15:0] < lo || rd[15:0] > lo + 1 || rd[31:16] < hi || rd[31:16] > hi + 1))
      tb_error($sformatf("power_erase_counts: ERASE_COUNT reads %0d to %0d, the dies' counts run from %0d to %0d",
                         rd[15:0], rd[31:16], lo, hi));
    // every superblock in use was loaded with its imaged count, in superblock order, so ERASE_COUNT must give their
    // lowest and highest whatever the dies saw since the checkpoint, or one above where a queued erase ran since
    if (WearLevelEn && erase_min != 0 && (rd[15:0] < image_lo || rd[15:0] > image_lo + 1 || rd[31:16] < image_hi ||
                                          rd[31:16] > image_hi + 1))
      tb_error($sformatf("power_erase_counts: ERASE_COUNT reads %0d to %0d, the loaded counts run from %0d to %0d",
                         rd[15:0], rd[31:16], image_lo, image_hi));
    reg_expect(RegStatus, 32'h1, 32'h1);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    readback_after_cut("rebuild with erase counts");
    report_power();
  endtask

  // Erases of a superblock seen at the dies: the most of any of its block planes in use
  function automatic int unsigned dies_erase_count(int unsigned block);
    int unsigned n = 0;
    for (int d = 0; d < NumDies; d++) begin
      if (!u_flash.die_in_use(d)) continue;
      for (int p = 0; p < NumPlanes; p++) begin
        int unsigned key = block_key(block, d, p);
        if (u_flash.erase_number.exists(key) && u_flash.erase_number[key] > n) n = u_flash.erase_number[key];
      end
    end
    return n;
  endfunction

  function automatic bit dies_busy();
    for (int d = 0; d < NumDies; d++) if (u_flash.main_op[d].active || u_flash.suspend_op[d].active) return 1;
    return 0;
  endfunction

  // A drive with data and a checkpoint on flash is formatted again after a reset, and the power fails once format
  // has started to erase data superblocks. Rebuild must fail with info 1 and must not load the old checkpoint.
  task automatic test_power_format_cut_mid();
    longint unsigned erases0, anchors0, start, target;
    bring_up();
    random_traffic(num_cmds, geo_lba_count, 70, 20, 2, 4, 4, 16);
    wait_ckpt_done("power_format_cut_mid");
    flush_and_wait();
    power_cut("data and a checkpoint on flash");
    configure();
    erases0 = u_flash.event_count("erase_accept");
    anchors0 = u_flash.event_count("anchor_erase_accept");
    target = erases0 + 1 + $urandom_range(geo_blocks / 2);
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
    start = cycle;
    while (u_flash.event_count("erase_accept") < target) begin
      @(posedge clk_i);
      if (cycle - start > 64'(geo_blocks) * 20000) begin
        tb_error("power_format_cut_mid: format did not erase the data superblocks");
        finish_test();
      end
    end
    wait_cycles($urandom_range(0, u_flash.t_erase));
    $display("power_format_cut_mid: %0d anchor block erases and %0d data block erases since the FORMAT write",
             u_flash.event_count("anchor_erase_accept") - anchors0, u_flash.event_count("erase_accept") - erases0);
    power_cut("during format");
    expect_rebuild_failure("rebuild after a cut during format", 1);
    format_after_failure();
  endtask

  // A plane fails in the open host superblock, its retirement is recorded, a checkpoint copies the bad-block row,
  // and a flush and a cut follow with the superblock still open. The units that plane took below the failed page
  // must come back.
  task automatic test_power_retired_open();
    int unsigned target = 150, writes = 250;
    int unsigned fails0, block, die, plane, page, on_plane = 0, mapped = 0;
    logic [31:0] seen[$];
    bit overflow = 0;
    longint unsigned start;
    bring_up();
    fails0 = prog_fail_log.size();
    u_flash.force_fail_lba[target] = 1;
    for (int unsigned l = 0; l < writes; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    wait_idle("writes around the failure");
    start = cycle;
    while (u_flash.event_count("forced_program_fail") == 0 || count_code(seen, ExcRetired) == 0) begin
      wait_cycles(500);
      drain_exceptions(seen, overflow);
      if (cycle - start > 400000) begin
        tb_error($sformatf("power_retired_open: no failure of LBA 0x%h's program with its plane-retired exception", target));
        finish_test();
      end
    end
    plane = prog_fail_log[fails0][29:28];
    die = prog_fail_log[fails0][27:22];
    block = prog_fail_log[fails0][21:10];
    page = prog_fail_log[fails0][9:0];
    $display("power_retired_open: plane %0d of die %0d failed at page %0d of superblock %0d", plane, die, page, block);
    if (page == 0) tb_error("power_retired_open: the failure hit page 0, so the plane holds no unit below it");
    wait_ckpt_done("power_retired_open");
    flush_and_wait();
    if (u_flash.footer_started.exists(block))
      tb_error($sformatf("power_retired_open: superblock %0d closed before the cut", block));
    power_cut("plane retired in an open superblock, checkpoint and flush after it");
    rebuild_and_check("rebuild with a plane retired in an open superblock");
    begin
      logic [AxiDataWidth-1:0] row = dram_peek(BbtBase + 64'(block) * 32);
      $display("power_retired_open: bad-block row of superblock %0d after rebuild 0x%h", block, row[63:0]);
      if (!row[die*4+plane])
        tb_error($sformatf("power_retired_open: the bad-block row loaded by rebuild does not mark plane %0d of die %0d in superblock %0d",
                           plane, die, block));
    end
    for (int unsigned pg = 0; pg < page; pg++)
      for (int unsigned u = 0; u < UnitsPerPage; u++) begin
        int unsigned ppa = make_ppa(block, pg, die, plane, u);
        if (!u_flash.cell_spare.exists(ppa) || u_flash.cell_spare[ppa].spare.stype != SpareData) continue;
        on_plane++;
        if (map_snap[u_flash.cell_spare[ppa].spare.lba] == ppa) mapped++;
      end
    $display("power_retired_open: %0d data units on the failed plane below page %0d, %0d of them mapped after rebuild",
             on_plane, page, mapped);
    if (on_plane == 0) tb_error("power_retired_open: no data unit on the failed plane below the failed page");
    if (mapped != on_plane)
      tb_error($sformatf("power_retired_open: %0d of %0d flushed units on the retired plane below page %0d are not mapped",
                         on_plane - mapped, on_plane, page));
    report_power();
  endtask

  task automatic run_power_test(input string name);
    case (name)
      "power_random_gc": test_power_random_gc();
      "power_footer_gap": test_power_footer_gap();
      "power_anchor_before": test_power_anchor_before();
      "power_anchor_after": test_power_anchor_after();
      "power_rebuild_cut": test_power_rebuild_cut();
      "power_trim_ckpt": test_power_trim_ckpt();
      "power_sb_across_c": test_power_sb_across_c();
      "power_skew_footer": test_power_skew_footer();
      "power_skew_fua": test_power_skew_fua();
      "power_seq_high": test_power_seq_high();
      "power_gc_uncorr": test_power_gc_uncorr();
      "power_gc_buffers": test_power_gc_buffers();
      "reset_rebuild_exact": test_reset_rebuild_exact();
      "power_format_cut": test_power_format_cut();
      "power_prog_fail": test_power_prog_fail();
      "power_cex_unc_journal": test_power_cex_unc_journal();
      "power_cex_trim_record_flush": test_power_cex_trim_record_flush();
      "power_header_links": test_power_header_links();
      "power_chain_gap": test_power_chain_gap();
      "power_many_superblocks": test_power_many_superblocks();
      "power_stale_header": test_power_stale_header();
      "power_anchor_fail": test_power_anchor_fail();
      "power_record_parts": test_power_record_parts();
      "power_ckpt_duplicate": test_power_ckpt_duplicate();
      "power_erase_counts": test_power_erase_counts();
      "power_format_cut_mid": test_power_format_cut_mid();
      "power_retired_open": test_power_retired_open();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
