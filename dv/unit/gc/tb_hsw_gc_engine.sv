// Unit testbench for the GC relocation engine
module tb_hsw_gc_engine;
  import hsw_pkg::*;

  localparam int unsigned BufCount = 48;
  localparam logic [31:0] BufBase = 32'h0000_1000;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic victim_valid;
  logic victim_ready;
  victim_t victim;
  logic bm_req_valid;
  logic bm_req_ready;
  sb_id_t bm_req_sb;
  logic [BitmapChunkWidth-1:0] bm_req_chunk;
  logic bm_rsp_valid;
  logic [AxiDataWidth-1:0] bm_rsp_data;
  logic gcr_valid;
  logic gcr_ready;
  gc_read_req_t gcr;
  logic beat_valid;
  gc_read_beat_t beat;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic gcbuf_free_valid;
  handle_t gcbuf_free_handle;
  logic cnt_evt_valid;
  sb_count_evt_t cnt_evt;
  logic done_valid;
  sb_seq_evt_t done;
  logic reloc_landed;
  logic busy;
  stat_inc_t stat;
  logic exc_valid;
  exc_t exc;

  hsw_gc_engine #(
      .HotColdEn(1'b1)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .victim_valid_i     (victim_valid),
      .victim_ready_o     (victim_ready),
      .victim_i           (victim),
      .victim_reason_i    (ReasonGreedy),
      .bm_req_valid_o     (bm_req_valid),
      .bm_req_ready_i     (bm_req_ready),
      .bm_req_sb_o        (bm_req_sb),
      .bm_req_chunk_o     (bm_req_chunk),
      .bm_rsp_valid_i     (bm_rsp_valid),
      .bm_rsp_data_i      (bm_rsp_data),
      .gcr_valid_o        (gcr_valid),
      .gcr_ready_i        (gcr_ready),
      .gcr_o              (gcr),
      .gcr_beat_valid_i   (beat_valid),
      .gcr_beat_i         (beat),
      .map_req_valid_o    (map_req_valid),
      .map_req_ready_i    (map_req_ready),
      .map_req_o          (map_req),
      .map_rsp_valid_i    (map_rsp_valid),
      .map_rsp_i          (map_rsp),
      .gcbuf_free_valid_i (gcbuf_free_valid),
      .gcbuf_free_handle_i(gcbuf_free_handle),
      .open_units_i       ('0),
      .pad_gc_o           (),
      .pad_cold_o         (),
      .cnt_evt_valid_i    (cnt_evt_valid),
      .cnt_evt_i          (cnt_evt),
      .victim_done_valid_o(done_valid),
      .victim_done_o      (done),
      .reloc_landed_o     (reloc_landed),
      .busy_o             (busy),
      .stat_o             (stat),
      .exc_valid_o        (exc_valid),
      .exc_o              (exc)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model state
  int errors;
  longint unsigned seq_ctr;
  bit valid_bit[int];
  int vcount[int];
  longint unsigned zero_seq[int];
  bit active[int];
  stream_e vstream[int];
  bit read_seen[int];
  bit chunk_seen[int];
  bit buf_held[BufCount];
  int buf_count_held;
  int victims_done;
  int victims_offered;
  int landed_count;
  int discarded_count;
  int stat_landed;
  int stat_discarded;
  int landed_pulses;
  int unc_count;
  int exc_count;
  int cas_count;
  int reads_count;
  int unc_beats;
  int cycle;
  int pages;
  bit front_only;
  bit scan_expected[int];
  int ret_q[$];
  int ret_due_q[$];

  function automatic bit die_in_use(int die);
    return (die % 8) < int'(cfg.channels) && (die / 8) < int'(cfg.dies_per_channel);
  endfunction

  function automatic int key_of(int sb, int offset);
    return (sb << 20) | offset;
  endfunction

  function automatic lba_t lba_of(int sb, int offset);
    return lba_t'(sb * 1_000_003 + offset * 7 + 11);
  endfunction

  // Count events, one per cycle, from a queue
  sb_count_evt_t evt_q[$];
  int evt_delay_q[$];

  task automatic schedule_dec(int sb);
    sb_count_evt_t e;
    e = '0;
    e.sb = sb_id_t'(sb);
    evt_q.push_back(e);
    evt_delay_q.push_back(cycle + $urandom_range(0, 6));
  endtask

  always @(posedge clk) begin
    cnt_evt_valid <= 1'b0;
    if (rst_n && evt_q.size() != 0) begin
      // Entries hold the cycle they are due, so the queue drains one per cycle
      if (evt_delay_q[0] <= cycle) begin
        sb_count_evt_t e;
        int sb;
        e = evt_q.pop_front();
        void'(evt_delay_q.pop_front());
        sb = int'(e.sb);
        vcount[sb]--;
        seq_ctr++;
        e.count = sb_count_t'(vcount[sb]);
        e.seq   = seq_ctr;
        if (vcount[sb] < 0) begin
          $error("count of %0d below zero", sb);
          errors++;
        end
        if (vcount[sb] == 0) zero_seq[sb] = seq_ctr;
        cnt_evt_valid <= 1'b1;
        cnt_evt <= e;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap model
  typedef struct {
    int sb;
    int chunk;
    int due;
  } bm_pending_t;
  bm_pending_t bm_q[$];

  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    bm_rsp_valid <= 1'b0;
    if (!rst_n) begin
      bm_req_ready <= 1'b0;
      bm_q.delete();
    end else begin
      if (bm_req_valid && bm_req_ready) begin
        int sb;
        int chunk;
        int group;
        bit any;
        sb = int'(bm_req_sb);
        chunk = int'(bm_req_chunk);
        group = chunk % 4;
        if (!active[sb]) begin
          $error("bitmap request for superblock %0d not in progress", sb);
          errors++;
        end
        if (chunk / 4 >= int'(cfg.pages_per_block)) begin
          $error("bitmap chunk %0d beyond the pages in use", chunk);
          errors++;
        end
        any = 1'b0;
        for (int d = 16 * group; d < 16 * group + 16; d++) any |= die_in_use(d);
        if (!any) begin
          $error("bitmap chunk %0d holds no die in use", chunk);
          errors++;
        end
        if (chunk_seen.exists(key_of(sb, chunk))) begin
          $error("bitmap chunk %0d of %0d requested twice", chunk, sb);
          errors++;
        end
        chunk_seen[key_of(sb, chunk)] = 1'b1;
        bm_q.push_back('{sb: sb, chunk: chunk, due: cycle + $urandom_range(2, 12)});
      end
      if (bm_q.size() != 0 && bm_q[0].due <= cycle) begin
        bm_pending_t p;
        p = bm_q.pop_front();
        for (int n = 0; n < 256; n++) begin
          bm_rsp_data[n] <= valid_bit.exists(key_of(p.sb, p.chunk * 256 + n));
        end
        bm_rsp_valid <= 1'b1;
      end
      bm_req_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Die model: beats of all reads in flight interleave
  typedef struct {
    int gc_id;
    int sb;
    int page;
    int die;
    int unit_list[DiePageUnits];
    int buf_list[DiePageUnits];
    int count;
    int next;
  } read_t;
  read_t reads_q[$];
  bit gc_id_busy[GcReadSlots];
  bit unit_buf_known[int];
  int unit_buf[int];

  always @(posedge clk) begin
    beat_valid <= 1'b0;
    if (!rst_n) begin
      gcr_ready <= 1'b0;
      reads_q.delete();
      foreach (gc_id_busy[i]) gc_id_busy[i] = 1'b0;
    end else begin
      if (gcr_valid && gcr_ready) begin
        read_t r;
        int sb;
        int dp;
        sb = int'(gcr.block);
        dp = key_of(sb, int'(gcr.page) * 1024 + int'(gcr.die) * 16);
        reads_count++;
        if (!active[sb]) begin
          $error("read of superblock %0d not in progress", sb);
          errors++;
        end
        if (read_seen.exists(dp)) begin
          $error("die-page read twice: sb %0d page %0d die %0d", sb, gcr.page, gcr.die);
          errors++;
        end
        read_seen[dp] = 1'b1;
        if (gc_id_busy[gcr.gc_id]) begin
          $error("gc_id %0d reused while busy", gcr.gc_id);
          errors++;
        end
        gc_id_busy[gcr.gc_id] = 1'b1;
        r.count = 0;
        r.next = 0;
        r.gc_id = int'(gcr.gc_id);
        r.sb = sb;
        r.page = int'(gcr.page);
        r.die = int'(gcr.die);
        for (int u = 0; u < DiePageUnits; u++) begin
          bit expected;
          expected = valid_bit.exists(dp + u);
          if (gcr.unit_mask[u] !== expected) begin
            $error("unit mask bit %0d of sb %0d page %0d die %0d is %0b", u, sb, gcr.page, gcr.die,
                   gcr.unit_mask[u]);
            errors++;
          end
          if (gcr.unit_mask[u]) begin
            int b;
            b = int'(gcr.buf_idx[u]);
            if (b >= BufCount) begin
              $error("buffer %0d beyond the pool", b);
              errors++;
            end else if (buf_held[b]) begin
              $error("buffer %0d handed out while still held", b);
              errors++;
            end else begin
              buf_held[b] = 1'b1;
              buf_count_held++;
            end
            r.unit_list[r.count] = u;
            r.buf_list[r.count]  = b;
            r.count++;
          end
        end
        reads_q.push_back(r);
      end
      if (reads_q.size() != 0 && $urandom_range(0, 9) < 7) begin
        int i;
        int u;
        int b;
        int offset;
        int roll;
        gc_read_beat_t bt;
        i = $urandom_range(0, reads_q.size() - 1);
        u = reads_q[i].unit_list[reads_q[i].next];
        b = reads_q[i].buf_list[reads_q[i].next];
        reads_q[i].next++;
        offset = reads_q[i].page * 1024 + reads_q[i].die * 16 + u;
        unit_buf[key_of(reads_q[i].sb, offset)] = b;
        bt = '0;
        bt.gc_id = GcReadIdWidth'(reads_q[i].gc_id);
        bt.unit = 4'(u);
        bt.last = (reads_q[i].next == reads_q[i].count);
        bt.spare.lba = lba_of(reads_q[i].sb, offset);
        bt.spare.stype = SpareData;
        bt.result = FopOk;
        roll = $urandom_range(0, 99);
        if (roll < 5) begin
          bt.result = FopUncorrectable;
          unc_beats++;
        end else if (roll < 9) begin
          bt.result = FopErased;
          bt.spare.stype = SparePad;
        end else if (roll < 13) begin
          bt.spare.stype = SparePad;
        end
        // A unit that yields no CAS leaves the victim by other means
        if (!(bt.spare.stype == SpareData && (bt.result == FopOk || bt.result == FopUncorrectable))) begin
          buf_held[b] = 1'b0;
          buf_count_held--;
          schedule_dec(reads_q[i].sb);
        end
        if (bt.last) begin
          gc_id_busy[reads_q[i].gc_id] = 1'b0;
          reads_q.delete(i);
        end
        beat_valid <= 1'b1;
        beat <= bt;
      end
      gcr_ready <= ($urandom_range(0, 4) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Map model: answers out of order, landed or discarded
  typedef struct {
    int id;
    int sb;
    int buf_idx;
    bit unc;
    bit landed;
    int due;
  } cas_t;
  cas_t cas_q  [  $];
  bit   id_busy[256];

  always @(posedge clk) begin
    map_rsp_valid <= 1'b0;
    if (!rst_n) begin
      map_req_ready <= 1'b0;
      cas_q.delete();
      foreach (id_busy[i]) id_busy[i] = 1'b0;
    end else begin
      if (map_req_valid && map_req_ready) begin
        ppa_fields_t src;
        int sb;
        int offset;
        stream_e expected_stream;
        cas_t c;
        src = map_req.expect_ppa;
        sb = int'(src.block);
        offset = int'(map_req.expect_ppa[19:0]);
        cas_count++;
        if (!valid_bit.exists(key_of(sb, offset))) begin
          $error("CAS for a unit that was not valid: sb %0d offset %0h", sb, offset);
          errors++;
        end
        if (map_req.lba != lba_of(sb, offset)) begin
          $error("CAS lba %0h, expected %0h", map_req.lba, lba_of(sb, offset));
          errors++;
        end
        expected_stream = (vstream[sb] == StreamGc || vstream[sb] == StreamCold) ? StreamCold : StreamGc;
        if (map_req.stream != expected_stream) begin
          $error("CAS stream %0d, expected %0d", map_req.stream, expected_stream);
          errors++;
        end
        if (!unit_buf.exists(
                key_of(sb, offset)
            ) || map_req.handle != BufBase + unit_buf[key_of(
                sb, offset
            )]) begin
          $error("CAS handle %0h does not name the unit's buffer", map_req.handle);
          errors++;
        end
        if (id_busy[map_req.id]) begin
          $error("relocation id %0d reused while in flight", map_req.id);
          errors++;
        end
        if (map_req.id >= RelocSlots) begin
          $error("relocation id %0d beyond the slots", map_req.id);
          errors++;
        end
        id_busy[map_req.id] = 1'b1;
        c.id = int'(map_req.id);
        c.sb = sb;
        c.buf_idx = int'(map_req.handle - BufBase);
        c.unc = (map_req.op == MapCasUncorrectable);
        if (map_req.op != MapCas && map_req.op != MapCasUncorrectable) begin
          $error("map op %0d is not a CAS", map_req.op);
          errors++;
        end
        c.landed = ($urandom_range(0, 4) != 0);
        c.due = cycle + $urandom_range(1, 40);
        cas_q.push_back(c);
      end
      for (int i = 0; i < cas_q.size(); i++) begin
        if (cas_q[i].due <= cycle) begin
          cas_t c;
          c = cas_q[i];
          cas_q.delete(i);
          id_busy[c.id] = 1'b0;
          map_rsp_valid <= 1'b1;
          map_rsp <= '0;
          map_rsp.id <= MapReqIdWidth'(c.id);
          map_rsp.landed <= c.landed;
          if (c.unc) begin
            unc_count++;
            buf_held[c.buf_idx] = 1'b0;
            buf_count_held--;
          end else if (c.landed) begin
            landed_count++;
            ret_q.push_back(c.buf_idx);
            ret_due_q.push_back(cycle + $urandom_range(3, 60));
          end else begin
            discarded_count++;
            buf_held[c.buf_idx] = 1'b0;
            buf_count_held--;
          end
          schedule_dec(c.sb);
          break;
        end
      end
      map_req_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Write allocator model: landed buffers come back after their program

  always @(posedge clk) begin
    gcbuf_free_valid <= 1'b0;
    if (!rst_n) begin
      ret_q.delete();
      ret_due_q.delete();
    end else if (ret_q.size() != 0 && ret_due_q[0] <= cycle) begin
      int b;
      b = ret_q.pop_front();
      void'(ret_due_q.pop_front());
      buf_held[b] = 1'b0;
      buf_count_held--;
      gcbuf_free_valid  <= 1'b1;
      gcbuf_free_handle <= BufBase + handle_t'(b);
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat[StatRelocLanded] != '0) stat_landed++;
      if (stat[StatRelocDiscarded] != '0) stat_discarded++;
      if (reloc_landed) landed_pulses++;
      if (exc_valid) begin
        exc_count++;
        if (exc.code != ExcGcUncorrect) begin
          $error("exception code %0d", exc.code);
          errors++;
        end
      end
      if (done_valid) begin
        int sb;
        sb = int'(done.sb);
        if (!active.exists(sb) || !active[sb]) begin
          $error("victim done for %0d not in progress", sb);
          errors++;
        end else begin
          if (vcount[sb] != 0) begin
            $error("victim %0d done with count %0d", sb, vcount[sb]);
            errors++;
          end
          if (done.seq != zero_seq[sb]) begin
            $error("victim %0d done seq %0d, expected %0d", sb, done.seq, zero_seq[sb]);
            errors++;
          end
          foreach (reads_q[i]) begin
            if (reads_q[i].sb == sb) begin
              $error("victim %0d done with a read in flight", sb);
              errors++;
            end
          end
          foreach (cas_q[i]) begin
            if (cas_q[i].sb == sb) begin
              $error("victim %0d done with a CAS in flight", sb);
              errors++;
            end
          end
          if (scan_expected[sb] && !bitmap_walked(sb)) begin
            $error("victim %0d done before its last bitmap chunk was requested", sb);
            errors++;
          end
          active[sb] = 1'b0;
          victims_done++;
        end
      end
    end
  end

  // Every chunk of a 16-die group with a die in use
  function automatic bit bitmap_walked(int sb);
    for (int page = 0; page < int'(cfg.pages_per_block); page++) begin
      for (int g = 0; g < 4; g++) begin
        if (2 * g < int'(cfg.dies_per_channel) && !chunk_seen.exists(key_of(sb, page * 4 + g))) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int active_count();
    int n;
    n = 0;
    foreach (active[k]) n += active[k];
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Victim source
  int next_sb;

  task automatic make_victim(output victim_t v);
    int sb;
    int density;
    int n;
    sb = next_sb;
    next_sb = (next_sb + 1) % 64;
    density = $urandom_range(0, 4);
    n = 0;
    for (int page = 0; page < int'(cfg.pages_per_block); page++) begin
      for (int die = 0; die < 64; die++) begin
        if (die_in_use(die)) begin
          for (int u = 0; u < 16; u++) begin
            int k;
            bit set;
            k = key_of(sb, page * 1024 + die * 16 + u);
            case (density)
              0: set = 1'b0;
              1: set = ($urandom_range(0, 19) == 0);
              2: set = ($urandom_range(0, 1) == 0);
              3: set = 1'b1;
              default: set = ($urandom_range(0, 3) == 0);
            endcase
            // Valid units on the first page only, so the relocations end long before the scan
            if (front_only && page != 0) set = 1'b0;
            if (valid_bit.exists(k)) valid_bit.delete(k);
            if (unit_buf.exists(k)) unit_buf.delete(k);
            if (set) begin
              valid_bit[k] = 1'b1;
              n++;
            end
          end
          if (read_seen.exists(key_of(sb, page * 1024 + die * 16)))
            read_seen.delete(key_of(sb, page * 1024 + die * 16));
        end
      end
      for (int g = 0; g < 4; g++) begin
        if (chunk_seen.exists(key_of(sb, page * 4 + g)))
          chunk_seen.delete(key_of(sb, page * 4 + g));
      end
    end
    seq_ctr++;
    vcount[sb] = n;
    scan_expected[sb] = (n != 0);
    zero_seq[sb] = seq_ctr;
    vstream[sb] = stream_e'($urandom_range(0, 2));
    v.sb = sb_id_t'(sb);
    v.count = sb_count_t'(n);
    v.stream = vstream[sb];
    v.seq = seq_ctr;
  endtask

  task automatic offer_victims(int count_target);
    int offered;
    victim_t v;
    offered = 0;
    while (offered < count_target) begin
      // Skip a superblock still in progress
      while (active.exists(next_sb) && active[next_sb]) next_sb = (next_sb + 1) % 64;
      make_victim(v);
      active[int'(v.sb)] = 1'b1;
      victim_valid <= 1'b1;
      victim <= v;
      // Ready is sampled mid-cycle, so the handshake edge is known before it comes
      @(negedge clk);
      while (!victim_ready) @(negedge clk);
      @(posedge clk);
      victim_valid <= 1'b0;
      victims_offered++;
      offered++;
      // At least one cycle between offers, so no two drives of valid share a time step
      repeat ($urandom_range(1, 20)) @(posedge clk);
    end
  endtask

  task automatic wait_idle(int limit);
    int n;
    n = 0;
    while ((active_count() != 0 || evt_q.size() != 0 || ret_q.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $error("engine not idle after %0d cycles, %0d victims in progress", limit, active_count());
      errors++;
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    victim_valid <= 1'b0;
    repeat (3) @(posedge clk);
    evt_q.delete();
    evt_delay_q.delete();
    foreach (active[k]) active[k] = 1'b0;
    foreach (buf_held[i]) buf_held[i] = 1'b0;
    buf_count_held = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_counters();
    landed_count = 0;
    discarded_count = 0;
    unc_count = 0;
    unc_beats = 0;
    stat_landed = 0;
    stat_discarded = 0;
    landed_pulses = 0;
    exc_count = 0;
  endtask

  task automatic check_counters();
    if (stat_landed != landed_count || landed_pulses != landed_count) begin
      $error("landed statistic %0d, pulses %0d, model %0d", stat_landed, landed_pulses,
             landed_count);
      errors++;
    end
    if (stat_discarded != discarded_count) begin
      $error("discarded statistic %0d, model %0d", stat_discarded, discarded_count);
      errors++;
    end
    if (exc_count != unc_beats) begin
      $error("%0d uncorrectable exceptions for %0d uncorrectable units", exc_count, unc_beats);
      errors++;
    end
    if (buf_count_held != 0) begin
      $error("%0d buffers still held when idle", buf_count_held);
      errors++;
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    unc_beats = 0;
    cycle = 0;
    victims_done = 0;
    victims_offered = 0;
    landed_count = 0;
    discarded_count = 0;
    stat_landed = 0;
    stat_discarded = 0;
    landed_pulses = 0;
    unc_count = 0;
    exc_count = 0;
    cas_count = 0;
    reads_count = 0;
    buf_count_held = 0;
    next_sb = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pages=%d", pages)) pages = 8;
    front_only = $test$plusargs("front_only");
    void'($urandom(seed));
    cfg = '0;
    cfg.channels = 4'd2;
    cfg.dies_per_channel = 4'd3;
    cfg.pages_per_block = 11'(pages);
    cfg.blocks_per_plane = 13'd64;
    cfg.gc_buf_base = BufBase;
    cfg.gc_buf_count = 9'(BufCount);
    seq_ctr = 64'd1000;
    victim_valid = 1'b0;
    victim = '0;
    cnt_evt_valid = 1'b0;
    cnt_evt = '0;
    gcbuf_free_valid = 1'b0;
    gcbuf_free_handle = '0;
    map_rsp_valid = 1'b0;
    map_rsp = '0;
    beat_valid = 1'b0;
    beat = '0;
    bm_rsp_valid = 1'b0;
    bm_rsp_data = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    offer_victims(12);
    wait_idle(20000);
    repeat (5) @(posedge clk);
    check_counters();

    // Reset in mid-traffic; the engine starts clean and the pools refill from the counters
    offer_victims(3);
    repeat (150) @(posedge clk);
    do_reset();
    clear_counters();
    offer_victims(10);
    wait_idle(20000);

    repeat (10) @(posedge clk);
    check_counters();
    if (landed_count == 0 || discarded_count == 0 || unc_count == 0) begin
      $error("a relocation outcome was never seen: landed %0d discarded %0d uncorrectable %0d",
             landed_count, discarded_count, unc_count);
      errors++;
    end
    if (busy) begin
      $error("busy with no victim");
      errors++;
    end
    $display("victims %0d/%0d reads %0d CAS %0d landed %0d discarded %0d uncorrectable %0d",
             victims_done, victims_offered, reads_count, cas_count, landed_count, discarded_count,
             unc_count);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
