// Unit testbench for the journal
module tb_hsw_journal;
  import hsw_pkg::*;

  localparam int unsigned UnitWords = 128;
  localparam longint JournalBase = 64'h20_0000_0000;

  typedef struct {
    jrnl_type_e rtype;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    seq_t seq;
    longint pushed;
    bit programmed;
  } rec_t;

  typedef struct {
    longint addr;
    int len;
    int id;
    int beats;
    longint due;
    logic [AxiDataWidth-1:0] data[$];
  } wr_t;

  typedef struct {
    sys_unit_req_t req;
    longint due;
    int first;
    int count;
  } handed_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t cfg;
  logic format;
  seq_t seq_cur;
  logic trim_rec_valid;
  trim_rec_t trim_rec;
  logic unc_rec_valid;
  unc_rec_t unc_rec;
  logic retire_valid;
  logic retire_ready;
  retire_rec_t retire;
  logic room;
  logic flush_req;
  logic barrier_req;
  logic ckpt_req;
  logic sys_req_valid;
  logic sys_req_ready;
  sys_unit_req_t sys_req;
  logic sys_cpl_valid;
  sys_unit_cpl_t sys_cpl;
  bit cpl_late_valid;
  sys_unit_cpl_t cpl_late;
  logic cap_valid;
  seq_t cap_seq;
  logic dram_req_valid;
  logic dram_req_ready;
  dram_req_t dram_req;
  logic dram_w_valid;
  logic dram_w_ready;
  axi_w_t dram_w;
  logic dram_b_valid;
  axi_b_t dram_b;

  hsw_journal dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .format_i        (format),
      .seq_cur_i       (seq_cur),
      .trim_rec_valid_i(trim_rec_valid),
      .trim_rec_i      (trim_rec),
      .unc_rec_valid_i (unc_rec_valid),
      .unc_rec_i       (unc_rec),
      .retire_valid_i  (retire_valid),
      .retire_ready_o  (retire_ready),
      .retire_i        (retire),
      .erase_rec_valid_i(1'b0),
      .erase_rec_ready_o(),
      .erase_rec_i     ('0),
      .room_o          (room),
      .flush_req_i     (flush_req),
      .barrier_req_i   (barrier_req),
      .ckpt_req_i      (ckpt_req),
      .sys_req_valid_o (sys_req_valid),
      .sys_req_ready_i (sys_req_ready),
      .sys_req_o       (sys_req),
      .sys_cpl_valid_i (sys_cpl_valid),
      .sys_cpl_i       (sys_cpl),
      .cap_valid_o     (cap_valid),
      .cap_seq_o       (cap_seq),
      .dram_req_valid_o(dram_req_valid),
      .dram_req_ready_i(dram_req_ready),
      .dram_req_o      (dram_req),
      .dram_w_valid_o  (dram_w_valid),
      .dram_w_ready_i  (dram_w_ready),
      .dram_w_o        (dram_w),
      .dram_r_valid_i  (1'b0),
      .dram_r_i        ('0),
      .dram_b_valid_i  (dram_b_valid),
      .dram_b_i        (dram_b)
  );

  // Knobs
  string test_name;
  int seed;
  int units;
  int trim_pct;
  int unc_pct;
  int retire_pct;
  int flush_pct;
  int req_stall_pct;
  int w_stall_pct;
  int b_latency;
  int sys_stall_pct;
  int prog_latency;
  int fail_pct;
  longint traffic_cycles;
  longint flush_bound;

  // Reference: every record in arrival order, and the serial and first record of the next unit
  rec_t recs[$];
  int next_rec;
  int next_serial;
  int unc_wait[$];
  int unc_issued;
  handed_t handed[$];
  handed_t page[$];
  int directed_trims;
  handed_t by_tag[int];
  bit gen_on;
  bit storm;

  // DRAM model; a write is visible to a reader only from its B response on
  logic [AxiDataWidth-1:0] mem[longint];
  wr_t wr_q[$];
  wr_t b_q[$];

  // Counters
  longint cyc;
  int errors;
  longint units_handed;
  longint units_partial;
  longint units_empty;
  longint units_failed;
  longint room_low;
  longint flush_high_since;
  longint max_wait;
  longint records_done;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many mismatches");
  endfunction

  function automatic int rnd(int n);
    return (n <= 0) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic logic [AxiDataWidth-1:0] word_of(rec_t r);
    jrnl_rec_t w = '0;
    w.rtype = r.rtype;
    w.a = r.a;
    w.b = r.b;
    w.c = r.c;
    w.seq = r.seq;
    return AxiDataWidth'(w);
  endfunction

  // A handed unit must hold the next records in order, then empty words
  function automatic void check_unit(sys_unit_req_t q, output int first, output int count);
    longint base = longint'(q.src);
    int k = 0;
    first = next_rec;
    count = 0;
    if (q.client != SysClientJournal) fail("unit handed with another client");
    if (q.spare.stype != SpareJournal || q.spare.flags != 0 || q.spare.aux != 0)
      fail($sformatf("unit spare stype %0d flags %0d aux %0h", q.spare.stype, q.spare.flags, q.spare.aux));
    if (base < JournalBase || base >= JournalBase + longint'(units) * 4096 || base[11:0] != 0)
      fail($sformatf("unit at %010h outside the ring", base));
    if (int'(q.spare.lba) != next_serial)
      fail($sformatf("unit serial %0d, expected %0d", q.spare.lba, next_serial));
    for (int i = 0; i < UnitWords; i++) begin
      logic [AxiDataWidth-1:0] got = mem.exists((base >> 5) + i) ? mem[(base>>5)+i] : 'x;
      if (got == '0) break;
      if (next_rec + k >= recs.size() || got !== word_of(recs[next_rec+k])) begin
        fail($sformatf("unit %0d word %0d is %h, expected record %0d", next_serial, i, got, next_rec + k));
        break;
      end
      k++;
    end
    for (int i = k; i < UnitWords; i++) begin
      logic [AxiDataWidth-1:0] got = mem.exists((base >> 5) + i) ? mem[(base>>5)+i] : 'x;
      if (got !== '0) begin
        fail($sformatf("unit %0d word %0d after the last record is %h, not empty", next_serial, i, got));
        break;
      end
    end
    if (k < int'(UnitWords) && !q.flush) fail($sformatf("unit %0d with %0d records handed without flush", next_serial, k));
    if (q.spare.seq != ((k == 0) ? seq_t'(0) : recs[next_rec+k-1].seq))
      fail($sformatf("unit %0d spare seq %0d", next_serial, q.spare.seq));
    count = k;
    next_rec += k;
    next_serial++;
    units_handed++;
    if (k < int'(UnitWords)) units_partial++;
    if (k == 0) units_empty++;
  endfunction

  function automatic void check_cap();
    bit any = 0;
    seq_t oldest = '1;
    for (int i = 0; i < recs.size(); i++) begin
      if (!recs[i].programmed) begin
        any = 1;
        oldest = recs[i].seq;
        break;
      end
    end
    if (cap_valid !== any) fail($sformatf("cap valid %b, unprogrammed records %0d", cap_valid, any));
    else if (any && cap_seq != oldest) fail($sformatf("cap %0d, oldest unprogrammed record %0d", cap_seq, oldest));
  endfunction

  function automatic void push_rec(jrnl_type_e t, logic [31:0] a, logic [31:0] b, logic [31:0] c, seq_t s);
    recs.push_back('{rtype: t, a: a, b: b, c: c, seq: s, pushed: cyc, programmed: 0});
  endfunction

  // Sampling
  always @(posedge clk) begin
    cyc++;
    if (rst_n) begin
      if ($isunknown({room, cap_valid, sys_req_valid, dram_req_valid, dram_w_valid, retire_ready}))
        fail("control output unknown");
      if (!room) room_low++;

      // Records pushed in this cycle count in the cap at once
      if (trim_rec_valid) push_rec(JrnlTrim, trim_rec.lba, trim_rec.count, 0, trim_rec.seq);
      if (unc_rec_valid) push_rec(JrnlUncorr, unc_rec.lba, 0, 0, unc_rec.seq);
      if (retire_valid && retire_ready && cfg.journal_units != 0)
        push_rec(JrnlRetire, 32'(retire.sb), 32'({retire.die, retire.plane}), 32'(retire.page), seq_cur + 1);
      if (cfg.journal_units != 0) check_cap();
      else if (cap_valid || (!room && cyc > 10) || sys_req_valid || dram_req_valid)
        fail("journal with no units is not idle");

      // DRAM
      if (dram_req_valid && dram_req_ready) begin
        wr_t w;
        automatic longint a = longint'(dram_req.addr);
        if (!dram_req.write) fail("journal read request");
        if ((a >> 12) != ((a + (dram_req.len + 1) * 32 - 1) >> 12)) fail($sformatf("burst at %010h crosses a unit", a));
        if (a < JournalBase || a + (dram_req.len + 1) * 32 > JournalBase + longint'(units) * 4096)
          fail($sformatf("burst at %010h len %0d outside the ring", a, dram_req.len));
        w.addr = a;
        w.len = dram_req.len;
        w.id = dram_req.id;
        w.beats = 0;
        w.due = 0;
        wr_q.push_back(w);
      end
      if (dram_w_valid && dram_w_ready) begin
        if (wr_q.size() == 0) fail("W beat with no write request");
        else begin
          if (dram_w.strb != '1) fail("partial W strobe");
          wr_q[0].data.push_back(dram_w.data);
          if (dram_w.last != (wr_q[0].beats == wr_q[0].len)) fail("W last on the wrong beat");
          wr_q[0].beats++;
          if (wr_q[0].beats > wr_q[0].len) begin
            automatic wr_t w = wr_q.pop_front();
            w.due = cyc + b_latency + rnd(b_latency / 2 + 1);
            b_q.push_back(w);
          end
        end
      end

      // System stream
      if (sys_req_valid && sys_req_ready) begin
        handed_t h;
        automatic int tag = int'(sys_req.tag);
        h.req = sys_req;
        h.due = cyc + prog_latency + rnd(prog_latency);
        if (by_tag.exists(tag)) begin
          // A repeat after a failure carries the same unit
          h.first = by_tag[tag].first;
          h.count = by_tag[tag].count;
          if (sys_req.spare != by_tag[tag].req.spare || sys_req.src != by_tag[tag].req.src)
            fail($sformatf("repeat of tag %0d changed the unit", tag));
          if (!sys_req.flush) fail("repeat of a failed unit without flush");
        end else begin
          check_unit(sys_req, h.first, h.count);
        end
        by_tag[tag] = h;

        // Like the allocator, a die-page is programmed once 16 units or a unit with flush are bound
        page.push_back(h);
        if (sys_req.flush || page.size() == 16) begin
          foreach (page[i]) begin
            page[i].due = cyc + prog_latency + rnd(prog_latency);
            handed.push_back(page[i]);
          end
          page.delete();
        end
      end
      // The journal registers a completion before it acts on it, so a unit counts as programmed a cycle later
      if (cpl_late_valid) begin
        automatic int tag = int'(cpl_late.tag);
        if (cpl_late.ok) begin
          for (int i = by_tag[tag].first; i < by_tag[tag].first + by_tag[tag].count; i++) begin
            recs[i].programmed = 1;
            records_done++;
            if (cyc - recs[i].pushed > max_wait) max_wait = cyc - recs[i].pushed;
          end
          by_tag.delete(tag);
        end else begin
          units_failed++;
        end
      end
      cpl_late_valid = sys_cpl_valid;
      cpl_late = sys_cpl;

      // A flush that waits must see every record programmed within the bound
      if (flush_req) begin
        foreach (recs[i])
        if (!recs[i].programmed && recs[i].pushed < flush_high_since && cyc - flush_high_since > flush_bound) begin
          fail($sformatf("record %0d (seq %0d) not programmed %0d cycles into a flush", i, recs[i].seq,
                         cyc - flush_high_since));
          flush_high_since = cyc;
          break;
        end
      end

      // Drop programmed records off the front
      while (recs.size() != 0 && recs[0].programmed && next_rec > 0) begin
        void'(recs.pop_front());
        next_rec--;
        foreach (by_tag[t]) by_tag[t].first--;
        foreach (handed[i]) handed[i].first--;
      end
    end
  end

  // Stimulus on the falling edge
  always @(negedge clk) begin
    trim_rec_valid <= 1'b0;
    unc_rec_valid <= 1'b0;
    sys_cpl_valid <= 1'b0;
    dram_b_valid <= 1'b0;
    if (rst_n) begin
      dram_req_ready <= !chance(req_stall_pct);
      dram_w_ready <= !chance(w_stall_pct);
      sys_req_ready <= !chance(sys_stall_pct);

      foreach (b_q[i])
      if (b_q[i].due <= cyc && chance(50)) begin
        for (int k = 0; k < b_q[i].data.size(); k++) mem[(b_q[i].addr>>5)+k] = b_q[i].data[k];
        dram_b_valid <= 1'b1;
        dram_b <= '{id: AxiIdWidth'(b_q[i].id), resp: 2'b00};
        b_q.delete(i);
        break;
      end

      foreach (handed[i])
      if (handed[i].due <= cyc && chance(30)) begin
        sys_cpl_valid <= 1'b1;
        sys_cpl <= '{client: SysClientJournal, tag: handed[i].req.tag, ppa: ppa_t'($urandom), ok: !chance(fail_pct)};
        handed.delete(i);
        break;
      end

      // Trim starts need room in their cycle; an uncorrectable CAS needs it when it is admitted
      if (unc_wait.size() != 0 && unc_wait[0] <= 0) begin
        void'(unc_wait.pop_front());
        seq_cur <= seq_cur + 1;
        unc_rec_valid <= 1'b1;
        unc_rec <= '{lba: lba_t'($urandom), seq: seq_cur + 1};
      end else if (room && (directed_trims > 0 || (gen_on && (storm ? (cyc % 2 == 0) : chance(trim_pct))))) begin
        if (directed_trims > 0) directed_trims--;
        seq_cur <= seq_cur + 1;
        trim_rec_valid <= 1'b1;
        trim_rec <= '{lba: lba_t'($urandom), count: CountWidth'(rnd(5000)), seq: seq_cur + 1};
      end
      foreach (unc_wait[i]) unc_wait[i]--;
      if (gen_on && room && unc_wait.size() < 2 && chance(unc_pct)) unc_wait.push_back(3 + rnd(8));

      if (retire_valid && retire_ready) retire_valid <= 1'b0;
      else if (!retire_valid && gen_on && chance(retire_pct)) begin
        retire_valid <= 1'b1;
        retire <= '{sb: sb_id_t'($urandom), die: die_t'($urandom), plane: 2'($urandom), page: 10'($urandom)};
      end

      if (gen_on && chance(1)) begin
        automatic logic f = chance(flush_pct);
        if (f && !flush_req) flush_high_since = cyc;
        flush_req <= f;
        barrier_req <= chance(flush_pct / 4);
        ckpt_req <= chance(flush_pct / 8);
      end
    end
  end

  task automatic wait_cycles(longint n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit all_programmed();
    foreach (recs[i]) if (!recs[i].programmed) return 0;
    return unc_wait.size() == 0 && !retire_valid;
  endfunction

  task automatic settle();
    longint started = cyc;
    gen_on = 0;
    storm = 0;
    @(negedge clk);
    flush_high_since = cyc;
    flush_req <= 1'b1;
    while (!all_programmed()) begin
      @(negedge clk);
      if (cyc - started > 200000) begin
        fail("records still unprogrammed 200000 cycles after traffic stopped");
        break;
      end
    end
    wait_cycles(50);
    flush_req <= 1'b0;
  endtask

  initial begin
    cyc = 0;
    errors = 0;
    units_handed = 0;
    units_partial = 0;
    units_empty = 0;
    units_failed = 0;
    room_low = 0;
    max_wait = 0;
    records_done = 0;
    next_rec = 0;
    next_serial = 0;
    directed_trims = 0;
    unc_issued = 0;
    gen_on = 0;
    storm = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";

    units = 8;
    trim_pct = 5;
    unc_pct = 1;
    retire_pct = 1;
    flush_pct = 30;
    req_stall_pct = 20;
    w_stall_pct = 20;
    b_latency = 150;
    sys_stall_pct = 30;
    prog_latency = 400;
    fail_pct = 5;
    traffic_cycles = 60000;
    flush_bound = 20000;

    case (test_name)
      "mixed": ;
      "storm": begin
        trim_pct = 0;
        flush_pct = 0;
        prog_latency = 2000;
        fail_pct = 0;
        units = 3;
      end
      "flush_heavy": begin
        trim_pct = 10;
        flush_pct = 90;
        fail_pct = 10;
        units = 2;
      end
      "off": begin
        units = 0;
      end
      "empty_flush": begin
        fail_pct = 0;
        units = 4;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("units=%d", units));
    void'($value$plusargs("prog_latency=%d", prog_latency));

    cfg = '0;
    cfg.journal_base = dram_addr_t'(JournalBase);
    cfg.journal_units = CountWidth'(units);
    format = 0;
    seq_cur = 64'h0000_0000_ffff_ff00;
    trim_rec_valid = 0;
    trim_rec = '0;
    unc_rec_valid = 0;
    unc_rec = '0;
    retire_valid = 0;
    retire = '0;
    flush_req = 0;
    barrier_req = 0;
    ckpt_req = 0;
    sys_req_ready = 0;
    sys_cpl_valid = 0;
    sys_cpl = '0;
    cpl_late_valid = 0;
    dram_req_ready = 0;
    dram_w_ready = 0;
    dram_b_valid = 0;
    dram_b = '0;
    flush_high_since = 0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    format <= 1'b1;
    @(negedge clk);
    format <= 1'b0;
    wait_cycles(5);

    case (test_name)
      "storm": begin
        // A trim record every other cycle for as long as there is room
        gen_on = 1;
        storm = 1;
        wait_cycles(traffic_cycles);
        settle();
        if (room_low == 0) fail("the storm never filled the journal");
        if (units_partial > 2) fail($sformatf("%0d part-filled units under a storm with no flush", units_partial));
        $display("storm: %0d records in %0d cycles, room low %0d cycles", records_done, traffic_cycles, room_low);
        if (units >= 32 && room_low * 100 > traffic_cycles)
          fail("with a ring of 32 units or more the journal held back a record every other cycle");
      end
      "empty_flush": begin
        // A full unit goes without flush and waits in its die-page; a flush then sends an empty unit behind it
        for (int r = 0; r < 3; r++) begin
          automatic longint handed_before = units_handed;
          automatic longint empty_before = units_empty;
          directed_trims = UnitWords;
          while (units_handed == handed_before) @(negedge clk);
          wait_cycles(prog_latency * 3);
          if (all_programmed()) fail("a full unit without flush was programmed with no flush behind it");
          flush_high_since = cyc;
          flush_req <= 1'b1;
          while (!all_programmed()) @(negedge clk);
          flush_req <= 1'b0;
          if (units_empty != empty_before + 1)
            fail($sformatf("%0d empty units sent for one waiting flush", units_empty - empty_before));
          wait_cycles(200);
        end
      end
      "off": begin
        gen_on = 1;
        wait_cycles(5000);
        gen_on = 0;
        wait_cycles(100);
        recs.delete();
        if (units_handed != 0) fail("a journal with no units handed a unit");
      end
      default: begin
        for (int r = 0; r < 2; r++) begin
          gen_on = 1;
          wait_cycles(traffic_cycles / 2);
          settle();

          // Format restarts the serial numbers
          wait_cycles(20);
          if (handed.size() != 0 || by_tag.size() != 0) fail("units outstanding after settling");
          format <= 1'b1;
          @(negedge clk);
          format <= 1'b0;
          next_serial = 0;
          wait_cycles(5);
        end
      end
    endcase

    $display("test %s seed %0d: %0d units handed (%0d part-filled, %0d empty, %0d failed and repeated)",
             test_name, seed, units_handed, units_partial, units_empty, units_failed);
    $display("records programmed %0d, longest wait %0d cycles, room low %0d cycles", records_done, max_wait,
             room_low);
    if (test_name != "off" && records_done == 0) fail("no record was programmed");
    if (test_name == "mixed" && units_failed == 0) fail("the mixed test saw no failed program");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

  always @(posedge clk) begin
    if (cyc > 2000000) $fatal(1, "watchdog: %0d cycles without finishing", cyc);
  end

endmodule
