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

  // Footer staging takes 256 MiB
  localparam longint unsigned FooterBase = 64'h00_1000_0000;
  localparam longint unsigned JournalBase = 64'h00_2000_0000;
  localparam longint unsigned CkptBase = 64'h00_2100_0000;
  localparam longint unsigned RebuildBase = 64'h00_4000_0000;
  localparam longint unsigned BitmapSbBytes = 64'h2_0000;

  int unsigned ckpt_interval = 0;
  int unsigned journal_units = 16;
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
  import "DPI-C" function void wa_durability(input int unsigned ckpt_interval, input int journal_on);
  import "DPI-C" function longint unsigned wa_footer_units();
  import "DPI-C" function longint unsigned wa_journal_units();
  import "DPI-C" function longint unsigned wa_ckpt_units();
  import "DPI-C" function longint unsigned wa_sys_pad_units();
  import "DPI-C" function longint unsigned wa_checkpoints();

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
    reg_write(RegJournalUnits, journal_units);
    reg_write(RegCkptInterval, ckpt_interval);
    reg_write(RegCkptCtrl, {30'h0, ckpt_interval != 0, 1'b0});
    if (seq_init_set) begin
      reg_write(RegSeqInitLo, seq_init[31:0]);
      reg_write(RegSeqInitHi, seq_init[63:32]);
    end
    wa_durability(ckpt_interval, journal_units != 0);
    u_flash.chain_restart();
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

  // Reset with the DRAM contents lost (kept for a plain reset). The dies tear what is running on them at the
  // reset edge, and the front end drops every command still open.
  task automatic power_cut(input string why, input bit keep_dram = 0);
    int unsigned open_cmds = u_host.outstanding.num();
    int unsigned choices;
    @(negedge clk_i);
    choices = ref_power_cut();
    if (!keep_dram) u_dram.power_cut();
    rst_ni = 1'b0;
    cut_count++;
    $display("[%0d] %s %0d (%s): %0d host commands dropped, %0d LBAs may read more than one version",
             cycle, keep_dram ? "reset" : "power cut", cut_count, why, open_cmds, choices);
    repeat (5 + $urandom_range(20)) @(posedge clk_i);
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
    configure(0);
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
    $display("rebuild: %s after %0d cycles, REBUILD_CYCLES %0d, REBUILD_STATUS 0x%h", done ? "done" : "FAILED",
             cycle - started, cycles_reg, st);
    if (!done) begin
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
    int unsigned missing, differ = 0;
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

    // valid counters against the superblocks of the reads that the model accepted
    if (u_host.readback_hits != 0) begin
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

  function automatic void report_power();
    string list = "";
    foreach (rebuild_cycles[i]) list = {list, $sformatf(" %0d", rebuild_cycles[i])};
    $display("power: %0d cuts, REBUILD_CYCLES per rebuild:%s; footers checked %0d, header links checked %0d (%0d wrong)",
             cut_count, list, u_flash.footers_checked, u_flash.links_checked, u_flash.links_bad);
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
      for (int i = int'(fails0); i < prog_fail_log.size(); i++) begin
        if (prog_fail_log[i][9:0] >= 2) begin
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
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
