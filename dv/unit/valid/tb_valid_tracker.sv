// Unit testbench for the validity tracker
//
// A small write-point model drives commit records, opens, closes, relocations, unmaps and GC chunk reads, keeps its
// own map, bitmap and counts, and checks every count event, every chunk read and, at the end, the counts held in
// the counter RAM and the open flops. The DRAM model answers with random latency and backpressure, and flags a
// line read while a write-back of that line is still waiting for its B. After each phase the bitmap in DRAM must
// match the model once the tracker has been quiet, and a clean requested under traffic must leave every bit not
// touched since the request right in DRAM before its done pulse.
module tb_valid_tracker;
  import hsw_pkg::*;

  localparam int unsigned NumSb = 24;
  localparam int unsigned SbCap = 2048;
  localparam int unsigned NumLba = 6000;
  localparam int unsigned UnitsPerLine = 16;
  localparam int unsigned Chunks = SbCap / UnitsPerLine;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t cfg;
  logic format_start;
  logic format_busy;
  logic recount;
  logic commit_valid;
  commit_rec_t commit;
  logic rec_credit;
  logic sb_open_valid;
  sb_id_t sb_open;
  logic sb_close_valid;
  sb_close_evt_t sb_close;
  logic cnt_evt_valid;
  sb_count_evt_t cnt_evt;
  logic bm_req_valid;
  logic bm_req_ready;
  sb_id_t bm_req_sb;
  logic [BitmapChunkWidth-1:0] bm_req_chunk;
  logic bm_rsp_valid;
  logic [AxiDataWidth-1:0] bm_rsp_data;
  logic clean_req;
  logic clean_done;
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

  hsw_valid_tracker dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .format_i        (format_start),
      .format_busy_o   (format_busy),
      .valid_total_o   (),
      .recount_i       (recount),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .rec_credit_o    (rec_credit),
      .sb_open_valid_i (sb_open_valid),
      .sb_open_i       (sb_open),
      .sb_close_valid_i(sb_close_valid),
      .sb_close_i      (sb_close),
      .cnt_evt_valid_o (cnt_evt_valid),
      .cnt_evt_o       (cnt_evt),
      .bm_req_valid_i  (bm_req_valid),
      .bm_req_ready_o  (bm_req_ready),
      .bm_req_sb_i     (bm_req_sb),
      .bm_req_chunk_i  (bm_req_chunk),
      .bm_rsp_valid_o  (bm_rsp_valid),
      .bm_rsp_data_o   (bm_rsp_data),
      .bm_clean_req_i  (clean_req),
      .bm_clean_done_o (clean_done),
      .dram_req_valid_o(dram_req_valid),
      .dram_req_ready_i(dram_req_ready),
      .dram_req_o      (dram_req),
      .dram_w_valid_o  (dram_w_valid),
      .dram_w_ready_i  (dram_w_ready),
      .dram_w_o        (dram_w),
      .dram_r_valid_i  (dram_r_valid),
      .dram_r_i        (dram_r),
      .dram_b_valid_i  (dram_b_valid),
      .dram_b_i        (dram_b)
  );

  int errors = 0;
  bit dbg = 0;
  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // ---------------------------------------------------------------------------
  // DRAM model
  logic [255:0] mem[logic [39:0]];
  int pending_writes[logic [39:0]];
  typedef struct {
    longint due;
    logic [4:0] id;
    logic [39:0] addr;
  } rd_t;
  rd_t reads[$];
  logic [39:0] write_addr_q[$];
  longint b_due_q[$];
  logic [39:0] b_addr_q[$];
  longint cycle = 0;
  int dram_lat_min = 20;
  int dram_lat_max = 150;
  int ready_pct = 70;
  int max_outstanding = 0;
  int b_lat_max = 40;

  // Long W stalls, per mille of cycles, and what they led to
  int w_hold_permille = 0;
  int w_hold_max = 0;
  longint w_hold_until = 0;
  int second_writebacks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      write_addr_q.delete();
      b_due_q.delete();
      b_addr_q.delete();
      pending_writes.delete();
      dram_req_ready <= 1'b0;
      dram_w_ready   <= 1'b0;
      dram_r_valid   <= 1'b0;
      dram_b_valid   <= 1'b0;
    end else begin
      if (dram_req_valid && dram_req_ready) begin
        if (dram_req.len != 0) fail("burst length is not one beat");
        if (dram_req.addr[4:0] != 0) fail("unaligned bitmap address");
        if (dram_req.write) begin
          if (pending_writes.exists(dram_req.addr) && pending_writes[dram_req.addr] > 0) second_writebacks++;
          write_addr_q.push_back(dram_req.addr);
          pending_writes[dram_req.addr] = pending_writes.exists(dram_req.addr) ?
              pending_writes[dram_req.addr] + 1 : 1;
        end else begin
          rd_t r;
          if (pending_writes.exists(dram_req.addr) && pending_writes[dram_req.addr] > 0) begin
            fail($sformatf("line %h read before its write-back completed", dram_req.addr));
          end
          foreach (reads[k]) begin
            if (reads[k].id == dram_req.id[4:0]) fail("fill ID reused while outstanding");
          end
          r.due  = cycle + dram_lat_min + $urandom_range(dram_lat_max - dram_lat_min);
          r.id   = dram_req.id[4:0];
          r.addr = dram_req.addr;
          reads.push_back(r);
          if (reads.size() > max_outstanding) max_outstanding = reads.size();
        end
      end
      if (dram_w_valid && dram_w_ready) begin
        logic [39:0] a;
        if (write_addr_q.size() == 0) begin
          fail("W beat without a write request");
        end else begin
          a = write_addr_q.pop_front();
          if (dram_w.strb != '1 || !dram_w.last) fail("partial write-back beat");
          mem[a] = dram_w.data;
          b_due_q.push_back(cycle + $urandom_range(5, b_lat_max));
          b_addr_q.push_back(a);
        end
      end
      if (w_hold_permille != 0 && cycle >= w_hold_until && $urandom_range(999) < w_hold_permille) begin
        w_hold_until = cycle + $urandom_range(w_hold_max / 2, w_hold_max);
      end
      dram_req_ready <= ($urandom_range(99) < ready_pct);
      dram_w_ready   <= ($urandom_range(99) < ready_pct) && (cycle >= w_hold_until);

      // Read data, due entries in random order
      dram_r_valid   <= 1'b0;
      begin
        int due[$];
        due.delete();
        foreach (reads[k]) if (reads[k].due <= cycle) due.push_back(k);
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1)];
          dram_r_valid <= 1'b1;
          dram_r.id <= 8'(reads[pick].id);
          dram_r.data <= mem.exists(reads[pick].addr) ? mem[reads[pick].addr] : '0;
          dram_r.resp <= 2'b00;
          dram_r.last <= 1'b1;
          reads.delete(pick);
        end
      end

      dram_b_valid <= 1'b0;
      if (b_due_q.size() != 0 && b_due_q[0] <= cycle) begin
        logic [39:0] a;
        void'(b_due_q.pop_front());
        a = b_addr_q.pop_front();
        pending_writes[a] = pending_writes[a] - 1;
        dram_b_valid <= 1'b1;
        dram_b <= '0;
      end
    end
  end

  // Forwards from the write-back buffer, cycles with the buffer full, and matches taken as the entry's B frees it
  int forwards = 0;
  int wb_full_cycles = 0;
  int match_at_free = 0;
  int second_pushes = 0;
  int lookups = 0;
  int misses = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_bitmap.p1_forward) forwards++;
      if (dut.u_bitmap.p1_lookup) lookups++;
      if (dut.u_bitmap.fill_req_valid_o) misses++;
      if (dut.u_dram.wb_count_q == 6'(32)) wb_full_cycles++;
      if (dut.u_bitmap.p0_advance && dram_b_valid && dut.u_bitmap.p0_wb_match[dut.u_dram.wb_head_q])
        match_at_free++;
      if (dut.wb_push_valid) begin
        for (int e = 0; e < 32; e++) begin
          if (dut.u_dram.wb_valid_q[e] && dut.u_dram.wb_key_q[e] == dut.wb_push_key) second_pushes++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  logic [31:0] map_ppa[NumLba];
  int ref_lba[logic [31:0]];
  bit ref_bit[logic [31:0]];
  int ref_count[NumSb];
  int sb_state[NumSb];  // 0 free, 1 open, 2 closed, 3 closing sent
  int sb_fill[NumSb];
  stream_e sb_stream[NumSb];
  int open_sb[2];
  longint seq_counter;
  int credits;
  int free_list[$];

  typedef struct {sb_count_evt_t evt;} exp_evt_t;
  sb_count_evt_t exp_evts[$];
  int close_seen[NumSb];

  // Chunk reads
  typedef struct {
    int sb;
    int chunk;
    logic [255:0] snap;
    logic [255:0] touched;
  } chunk_t;
  chunk_t chunk_q[$];

  function automatic logic [31:0] make_ppa(int sb, int off);
    return {sb[11:0], off[19:0]};
  endfunction

  function automatic bit reserved(logic [31:0] ppa);
    return ppa == 32'hFFFF_FFFF || ppa == 32'hFFFF_FFFE;
  endfunction

  function automatic logic [255:0] ref_chunk(int sb, int chunk);
    logic [255:0] v;
    for (int b = 0; b < 256; b++) begin
      logic [31:0] p;
      p = make_ppa(sb, chunk * 256 + b);
      v[b] = ref_bit.exists(p) ? ref_bit[p] : 1'b0;
    end
    return v;
  endfunction

  // Bits changed since a clean request, per line key
  bit clean_watch = 0;
  logic [255:0] clean_touched[logic [23:0]];

  function automatic void touch_chunks(logic [31:0] ppa);
    if (clean_watch) begin
      if (!clean_touched.exists(ppa[31:8])) clean_touched[ppa[31:8]] = '0;
      clean_touched[ppa[31:8]][ppa[7:0]] = 1'b1;
    end
    foreach (chunk_q[k]) begin
      if (ppa[31:20] == chunk_q[k].sb[11:0] && ppa[19:8] == chunk_q[k].chunk[11:0]) begin
        chunk_q[k].touched[ppa[7:0]] = 1'b1;
      end
    end
  endfunction

  // Apply one record to the model and queue the count event it causes
  function automatic void model_record(commit_kind_e kind, logic [31:0] old_ppa,
                                       logic [31:0] new_ppa, longint seq);
    if (!reserved(old_ppa)) begin
      int sb;
      sb = int'(old_ppa[31:20]);
      if (!ref_bit.exists(old_ppa) || !ref_bit[old_ppa]) $fatal(1, "bench: clearing a clear bit");
      ref_bit[old_ppa] = 1'b0;
      ref_count[sb]--;
      touch_chunks(old_ppa);
      if (sb_state[sb] >= 2) begin
        sb_count_evt_t e;
        e.sb = sb[11:0];
        e.count = sb_count_t'(ref_count[sb]);
        e.seq = seq;
        e.closing = 1'b0;
        e.stream = sb_stream[sb];
        exp_evts.push_back(e);
      end
    end
    if (!reserved(new_ppa) && kind != CommitUnmap) begin
      int sb;
      sb = int'(new_ppa[31:20]);
      if (sb_state[sb] != 1) $fatal(1, "bench: setting a bit in a superblock that is not open");
      ref_bit[new_ppa] = 1'b1;
      ref_count[sb]++;
      touch_chunks(new_ppa);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  task automatic idle_inputs();
    commit_valid   <= 1'b0;
    sb_open_valid  <= 1'b0;
    sb_close_valid <= 1'b0;
    format_start   <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) credits = 32;
    else if (rec_credit) credits++;
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n && cnt_evt_valid) begin
      if (exp_evts.size() == 0) begin
        fail($sformatf("unexpected count event sb %0d count %0d", cnt_evt.sb, cnt_evt.count));
      end else begin
        sb_count_evt_t e;
        e = exp_evts.pop_front();
        if (cnt_evt !== e) begin
          fail($sformatf(
               "count event mismatch: got sb %0d count %0d seq %0d closing %0b stream %0d, want sb %0d count %0d seq %0d closing %0b stream %0d",
               cnt_evt.sb,
               cnt_evt.count,
               cnt_evt.seq,
               cnt_evt.closing,
               cnt_evt.stream,
               e.sb,
               e.count,
               e.seq,
               e.closing,
               e.stream
               ));
        end
        if (cnt_evt.closing) close_seen[cnt_evt.sb] = 1;
      end
    end
  end

  // Chunk responses
  int chunks_checked = 0;
  always @(posedge clk) begin
    if (rst_n && bm_rsp_valid) begin
      if (chunk_q.size() == 0) begin
        fail("chunk response without a request");
      end else begin
        chunk_t c;
        c = chunk_q.pop_front();
        if (dbg) $display("%0t bench pop sb %0d c %0d", $time, c.sb, c.chunk);
        if (((bm_rsp_data ^ c.snap) & ~c.touched) != '0) begin
          fail($sformatf(
               "chunk sb %0d chunk %0d: got %h want %h (touched %h)",
               c.sb,
               c.chunk,
               bm_rsp_data,
               c.snap,
               c.touched
               ));
        end
        chunks_checked++;
      end
    end
  end

  // Chunk requests are driven at the falling edge, so the expected chunk is taken after this cycle's record is
  // modelled and before the next one
  task automatic send_chunk(int sb, int chunk);
    chunk_t c;
    @(negedge clk);
    bm_req_valid = 1'b1;
    bm_req_sb = sb[11:0];
    bm_req_chunk = chunk[11:0];
    while (!bm_req_ready) @(negedge clk);
    c.sb = sb;
    c.chunk = chunk;
    c.snap = ref_chunk(sb, chunk);
    c.touched = '0;
    chunk_q.push_back(c);
    if (dbg) $display("%0t bench push sb %0d c %0d", $time, sb, chunk);
    @(negedge clk);
    bm_req_valid = 1'b0;
  endtask

  // Open a fresh superblock for a stream
  task automatic open_new(int stream);
    int sb;
    if (free_list.size() == 0) $fatal(1, "bench: no free superblock");
    sb = free_list.pop_front();
    sb_state[sb] = 1;
    sb_fill[sb] = 0;
    sb_stream[sb] = stream_e'(stream);
    close_seen[sb] = 0;
    open_sb[stream] = sb;
    sb_open_valid <= 1'b1;
    sb_open <= sb[11:0];
  endtask

  // Pick a slot of a stream's open superblock, closing it when full
  int rate_pct = 100;
  bit want_close;
  int close_sb;

  task automatic next_slot(int stream, output logic [31:0] ppa);
    int sb;
    sb  = open_sb[stream];
    // Sixteen units per bitmap line, so records spread over many lines
    ppa = make_ppa(sb, (sb_fill[sb] / UnitsPerLine) * 256 + (sb_fill[sb] % UnitsPerLine));
    sb_fill[sb]++;
    if (sb_fill[sb] == SbCap) begin
      want_close = 1'b1;
      close_sb   = sb;
    end
  endtask

  // Half the writes go to the first hot_lbas LBAs when it is set
  int hot_lbas = 0;

  // One cycle of record traffic
  task automatic traffic_cycle(int gc_pct, int unmap_pct, int unc_pct);
    idle_inputs();
    want_close = 1'b0;
    if (credits > 0 && $urandom_range(99) < rate_pct) begin
      commit_kind_e kind;
      logic [31:0] old_ppa;
      logic [31:0] new_ppa;
      int lba;
      int stream;
      int r;
      r = $urandom_range(99);
      lba = $urandom_range(NumLba - 1);
      if (hot_lbas != 0 && $urandom_range(1) == 0) lba = $urandom_range(hot_lbas - 1);
      stream = 0;
      if (r < gc_pct && map_ppa[lba] != 32'hFFFF_FFFF && map_ppa[lba] != 32'hFFFF_FFFE &&
          sb_state[map_ppa[lba][31:20]] >= 2) begin
        kind = CommitReloc;
        stream = 1;
        old_ppa = map_ppa[lba];
        if ($urandom_range(99) < unc_pct) new_ppa = 32'hFFFF_FFFE;
        else next_slot(1, new_ppa);
      end else if (r < gc_pct + unmap_pct) begin
        kind = CommitUnmap;
        old_ppa = map_ppa[lba];
        new_ppa = 32'hFFFF_FFFF;
      end else begin
        kind = CommitWrite;
        old_ppa = map_ppa[lba];
        next_slot(0, new_ppa);
      end
      if (!(kind == CommitUnmap && old_ppa == 32'hFFFF_FFFF)) begin
        seq_counter++;
        credits--;
        commit_valid <= 1'b1;
        commit.kind <= kind;
        commit.lba <= lba;
        commit.old_ppa <= old_ppa;
        commit.new_ppa <= new_ppa;
        commit.seq <= seq_counter;
        commit.stream <= stream_e'(stream);
        commit.handle <= '0;
        commit.fua <= 1'b0;
        map_ppa[lba] = (kind == CommitUnmap) ? 32'hFFFF_FFFF : new_ppa;
        model_record(kind, old_ppa, new_ppa, seq_counter);
      end
    end
    if (want_close) begin
      sb_count_evt_t e;
      int stream;
      stream = int'(sb_stream[close_sb]);
      sb_state[close_sb] = 2;
      sb_close_valid <= 1'b1;
      sb_close.sb <= close_sb[11:0];
      sb_close.seq <= seq_counter;
      sb_close.stream <= sb_stream[close_sb];
      e.sb = close_sb[11:0];
      e.count = sb_count_t'(ref_count[close_sb]);
      e.seq = seq_counter;
      e.closing = 1'b1;
      e.stream = sb_stream[close_sb];
      exp_evts.push_back(e);
      recycle();
      open_new(stream);
    end
    @(posedge clk);
  endtask

  // Free every closed superblock that has emptied and whose close the tracker has reported
  function automatic void recycle();
    for (int s = 0; s < NumSb; s++) begin
      if (sb_state[s] == 2 && ref_count[s] == 0 && close_seen[s]) begin
        sb_state[s] = 0;
        free_list.push_back(s);
      end
    end
  endfunction

  // Relocate the valid units of the closed superblock with the fewest, until a free one exists
  task automatic gc_until_free();
    while (free_list.size() < 3) begin
      int victim;
      int best;
      victim = -1;
      best   = 1 << 30;
      for (int s = 0; s < NumSb; s++) begin
        if (sb_state[s] == 2 && close_seen[s] && ref_count[s] < best) begin
          best   = ref_count[s];
          victim = s;
        end
      end
      if (victim < 0) begin
        traffic_idle(20);
        recycle();
        continue;
      end
      for (int l = 0; l < NumLba; l++) begin
        if (!reserved(map_ppa[l]) && map_ppa[l][31:20] == victim[11:0]) begin
          logic [31:0] new_ppa;
          while (credits == 0) begin
            idle_inputs();
            @(posedge clk);
          end
          idle_inputs();
          want_close = 1'b0;
          next_slot(1, new_ppa);
          seq_counter++;
          credits--;
          commit_valid <= 1'b1;
          commit.kind <= CommitReloc;
          commit.lba <= l;
          commit.old_ppa <= map_ppa[l];
          commit.new_ppa <= new_ppa;
          commit.seq <= seq_counter;
          commit.stream <= StreamGc;
          model_record(CommitReloc, map_ppa[l], new_ppa, seq_counter);
          map_ppa[l] = new_ppa;
          if (want_close) begin
            sb_count_evt_t e;
            sb_state[close_sb] = 2;
            sb_close_valid <= 1'b1;
            sb_close.sb <= close_sb[11:0];
            sb_close.seq <= seq_counter;
            sb_close.stream <= sb_stream[close_sb];
            e.sb = close_sb[11:0];
            e.count = sb_count_t'(ref_count[close_sb]);
            e.seq = seq_counter;
            e.closing = 1'b1;
            e.stream = sb_stream[close_sb];
            exp_evts.push_back(e);
            open_new(1);
          end
          @(posedge clk);
        end
      end
      traffic_idle(200);
      recycle();
    end
  endtask

  task automatic traffic_idle(int n);
    repeat (n) begin
      idle_inputs();
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Start from format, with the DRAM bitmap zero as after the format fill
  task automatic start_fresh();
    mem.delete();
    ref_bit.delete();
    exp_evts.delete();
    chunk_q.delete();
    free_list.delete();
    for (int l = 0; l < NumLba; l++) map_ppa[l] = 32'hFFFF_FFFF;
    for (int s = 0; s < NumSb; s++) begin
      ref_count[s]  = 0;
      sb_state[s]   = 0;
      close_seen[s] = 0;
      free_list.push_back(s);
    end
    seq_counter = 0;
    idle_inputs();
    bm_req_valid <= 1'b0;
    @(posedge clk);
    format_start <= 1'b1;
    @(posedge clk);
    format_start <= 1'b0;
    @(posedge clk);
    if (!format_busy) fail("format_busy not raised after format");
    while (format_busy) @(posedge clk);
    open_new(0);
    @(posedge clk);
    idle_inputs();
    open_new(1);
    @(posedge clk);
    idle_inputs();
  endtask

  task automatic drain();
    traffic_idle(50);
    while (credits != 32 || exp_evts.size() != 0 || chunk_q.size() != 0) begin
      idle_inputs();
      @(posedge clk);
    end
    traffic_idle(20);
  endtask

  // Counts held in the tracker, read by hierarchical reference
  task automatic check_counts();
    for (int s = 0; s < NumSb; s++) begin
      int got;
      bit found;
      found = 0;
      got   = -1;
      for (int i = 0; i < 16; i++) begin
        if (dut.open_valid_q[i] && dut.open_sb_q[i] == s[11:0]) begin
          got   = int'(dut.open_count_q[i]);
          found = 1;
        end
      end
      if (!found && sb_state[s] != 1) got = int'(dut.u_count_ram.g_array.mem_q[s]);
      if (sb_state[s] == 1 && !found) fail($sformatf("open superblock %0d has no open counter", s));
      if (got != ref_count[s])
        fail($sformatf("count of superblock %0d: got %0d want %0d", s, got, ref_count[s]));
    end
  endtask

  // Read back every chunk in use and compare with the model bitmap
  task automatic check_bitmap();
    for (int s = 0; s < NumSb; s++) begin
      for (int c = 0; c < Chunks; c++) send_chunk(s, c);
    end
    drain();
  endtask

  // Bitmap lines in the DRAM model against the model bitmap, or against a snapshot where bits were not touched since
  function automatic logic [255:0] dram_line(int sb, int chunk);
    logic [39:0] a;
    a = cfg.bitmap_base + {4'b0, sb[11:0], chunk[11:0], 5'b0};
    return mem.exists(a) ? mem[a] : '0;
  endfunction

  task automatic check_dram(string when, bit use_snap, const ref logic [255:0] snap[NumSb][Chunks]);
    int bad;
    bad = 0;
    for (int s = 0; s < NumSb; s++) begin
      for (int c = 0; c < Chunks; c++) begin
        logic [255:0] want;
        logic [255:0] mask;
        logic [23:0] key;
        key  = {s[11:0], c[11:0]};
        want = use_snap ? snap[s][c] : ref_chunk(s, c);
        mask = (use_snap && clean_touched.exists(key)) ? ~clean_touched[key] : '1;
        if (((dram_line(s, c) ^ want) & mask) != '0) begin
          bad++;
          if (bad <= 5)
            fail($sformatf("%s: DRAM bitmap of superblock %0d chunk %0d is %h, want %h (mask %h)", when, s, c,
                           dram_line(s, c), want, mask));
        end
      end
    end
    $display("%s: %0d bitmap lines in DRAM compared, %0d wrong", when, NumSb * Chunks, bad);
  endtask

  logic [255:0] no_snap[NumSb][Chunks] = '{default: '0};

  // The sweep starts after 64 quiet cycles; give it time to write every dirty line
  task automatic check_swept(string when);
    traffic_idle(6000);
    check_dram(when, 0, no_snap);
  endtask

  // Clean in mid-traffic, with records still queued in the tracker: snapshot the model, pulse the request beside
  // the next record (counted as touched), and keep records coming until done
  task automatic clean_under_traffic();
    logic [255:0] snap[NumSb][Chunks];
    longint start;
    for (int s = 0; s < NumSb; s++) for (int c = 0; c < Chunks; c++) snap[s][c] = ref_chunk(s, c);
    $display("clean: requested with %0d records queued in the tracker", 32 - credits);
    clean_touched.delete();
    clean_watch = 1;
    clean_req <= 1'b1;
    traffic_cycle(20, 5, 0);
    clean_req <= 1'b0;
    start = cycle;
    while (!clean_done && cycle - start < 20000) begin
      if (free_list.size() < 2) recycle();
      if (free_list.size() < 2 || clean_done) begin
        idle_inputs();
        @(posedge clk);
      end else begin
        traffic_cycle(20, 5, 0);
      end
    end
    idle_inputs();
    clean_watch = 0;
    if (!clean_done) fail("clean: no done pulse within 20000 cycles");
    $display("clean: done after %0d cycles under traffic, %0d lines touched since the request", cycle - start,
             clean_touched.size());
    check_dram("clean", 1, snap);
  endtask

  // ---------------------------------------------------------------------------
  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    dbg = $test$plusargs("debug");
    void'($urandom(seed));
    cfg = '0;
    cfg.bitmap_base = 40'h10_0000_0000;
    bm_req_valid = 1'b0;
    recount = 1'b0;
    clean_req = 1'b0;
    idle_inputs();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Phase 1: mixed traffic with chunk reads, backpressure and relocation
    start_fresh();
    for (int n = 0; n < 6000; n++) begin
      if ($urandom_range(99) < 2 && chunk_q.size() < 4) begin
        fork
          begin
            int s;
            s = $urandom_range(NumSb - 1);
            send_chunk(s, $urandom_range(Chunks - 1));
          end
          begin
            traffic_cycle(20, 5, 3);
            idle_inputs();
          end
        join
      end else begin
        traffic_cycle(20, 5, 3);
      end
      if (free_list.size() < 2) begin
        recycle();
        if (free_list.size() < 2) gc_until_free();
      end
    end
    drain();
    check_counts();
    check_swept("phase 1 sweep");
    check_bitmap();
    check_counts();
    for (int n = 0; n < 1500; n++) begin
      traffic_cycle(20, 5, 3);
      if (free_list.size() < 2) begin
        recycle();
        if (free_list.size() < 2) gc_until_free();
      end
    end
    clean_under_traffic();
    drain();
    check_counts();
    check_bitmap();
    $display("phase 1 done: %0d records, %0d chunks, peak fills %0d", seq_counter, chunks_checked,
             max_outstanding);

    // Phase 2: reset in mid-traffic, then format and run again
    fork
      begin
        for (int n = 0; n < 800; n++) traffic_cycle(20, 5, 0);
      end
      begin
        repeat (300 + $urandom_range(200)) @(posedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    start_fresh();
    for (int n = 0; n < 3000; n++) begin
      traffic_cycle(10, 5, 0);
      if (free_list.size() < 2) begin
        recycle();
        if (free_list.size() < 2) gc_until_free();
      end
    end
    drain();
    check_counts();
    check_swept("phase 2 sweep");
    check_bitmap();
    $display("phase 2 done");

    // Phase 3: sustained rate with 150-cycle DRAM latency and no backpressure
    ready_pct = 100;
    dram_lat_min = 150;
    dram_lat_max = 150;
    begin
      longint start_cycle;
      int start_seq;
      int recs;
      int start_lookups;
      int start_misses;
      start_seq   = int'(seq_counter);
      start_cycle = cycle;
      start_lookups = lookups;
      start_misses = misses;
      for (int n = 0; n < 4000; n++) begin
        traffic_cycle(30, 0, 0);
        if (free_list.size() < 2) break;
      end
      recs = int'(seq_counter) - start_seq;
      drain();
      $display("phase 3: %0d records in %0d cycles (%0.2f cycles per record), peak fills %0d, %0d lookups, %0d fills",
               recs, cycle - start_cycle, real'(cycle - start_cycle) / real'(recs), max_outstanding,
               lookups - start_lookups, misses - start_misses);
      if (real'(cycle - start_cycle) / real'(recs) > 4.0)
        fail("below one record every four cycles");
    end
    check_counts();
    check_swept("phase 3 sweep");
    check_bitmap();

    // Phase 5: second write-backs of one line. A quiet spell lets the sweep clean every line, and then W is held
    // over two bursts of records. The write point's line is evicted while W is held, comes back from the
    // write-back buffer on its next set, and is pushed again by the sweep after the burst, before the first
    // write-back has its B. Half the writes go to a few hot LBAs, so the second burst changes and evicts swept
    // lines again, and a later miss finds two entries of its line and must take the newer. Random long W stalls
    // and late B responses follow.
    ready_pct = 80;
    dram_lat_min = 20;
    dram_lat_max = 150;
    b_lat_max = 300;
    begin
      int first_seq;
      int first_second;
      int first_forwards;
      int first_full;
      first_seq = int'(seq_counter);
      first_second = second_writebacks;
      first_forwards = forwards;
      first_full = wb_full_cycles;
      hot_lbas = 100;
      for (int round = 0; round < 12; round++) begin
        traffic_idle(400);
        w_hold_until = cycle + 2500;
        for (int burst = 0; burst < 2; burst++) begin
          for (int n = 0; n < 150; n++) begin
            traffic_cycle(0, 0, 0);
            if (free_list.size() < 2) begin
              recycle();
              if (free_list.size() < 2) gc_until_free();
            end
          end
          traffic_idle(300);
        end
        while (cycle < w_hold_until) @(posedge clk);
      end
      hot_lbas = 0;
      w_hold_permille = 2;
      w_hold_max = 600;
      for (int n = 0; n < 4000; n++) begin
        traffic_cycle(20, 5, 0);
        if (free_list.size() < 2) begin
          recycle();
          if (free_list.size() < 2) gc_until_free();
        end
      end
      drain();
      w_hold_permille = 0;
      $display("phase 5: %0d records, %0d second write-backs of a waiting line, %0d forwards, %0d cycles full, %0d matches as B freed the entry, %0d pushes of a buffered line",
               int'(seq_counter) - first_seq, second_writebacks - first_second, forwards - first_forwards,
               wb_full_cycles - first_full, match_at_free, second_pushes);
      if (second_writebacks == first_second) fail("phase 5: no second write-back of a line whose first one waits");
      if (forwards == first_forwards) fail("phase 5: no forward from the write-back buffer");
      if (wb_full_cycles == first_full) fail("phase 5: write-back buffer never full");
    end
    ready_pct = 70;
    b_lat_max = 40;
    check_counts();
    check_swept("phase 5 sweep");
    check_bitmap();
    check_counts();

    // Phase 4: recount as rebuild does it. After a format and with the bitmap zero, one write record per mapped LBA
    // raises the count of a closed superblock in the counter RAM, and no count event leaves.
    begin
      int recs;
      recs = 0;
      mem.delete();
      ref_bit.delete();
      exp_evts.delete();
      for (int s = 0; s < NumSb; s++) begin
        ref_count[s] = 0;
        sb_state[s]  = 2;
      end
      idle_inputs();
      @(posedge clk);
      format_start <= 1'b1;
      @(posedge clk);
      format_start <= 1'b0;
      @(posedge clk);
      while (format_busy) @(posedge clk);
      recount <= 1'b1;
      for (int l = 0; l < NumLba; l++) begin
        idle_inputs();
        if (!reserved(map_ppa[l])) begin
          while (credits == 0) @(posedge clk);
          credits--;
          commit_valid <= 1'b1;
          commit.kind <= CommitWrite;
          commit.lba <= l;
          commit.old_ppa <= 32'hFFFF_FFFF;
          commit.new_ppa <= map_ppa[l];
          commit.seq <= '0;
          commit.stream <= StreamHost;
          commit.handle <= '0;
          commit.fua <= 1'b0;
          ref_bit[map_ppa[l]] = 1'b1;
          ref_count[map_ppa[l][31:20]]++;
          recs++;
          @(posedge clk);
        end
      end
      idle_inputs();
      drain();
      recount <= 1'b0;
      @(posedge clk);
      check_counts();
      check_bitmap();
      $display("phase 4: recount of %0d mapped LBAs", recs);
    end

    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog: bench did not finish");
  end

endmodule
