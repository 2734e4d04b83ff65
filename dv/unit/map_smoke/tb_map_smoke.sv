// Smoke testbench for the map update engine and map cache
module tb_map_smoke;

  import hsw_pkg::*;

  localparam int unsigned DramLatency = 150;
  localparam int unsigned HostIds = 64;
  localparam int unsigned GcIds = 128;
  localparam logic [39:0] MapBase = 40'h00_4000_0000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // DUT

  cfg_t cfg;
  logic host_req_valid;
  logic host_req_ready;
  map_req_t host_req;
  logic host_rsp_valid;
  map_rsp_t host_rsp;
  logic gc_req_valid;
  logic gc_req_ready;
  map_req_t gc_req;
  logic gc_rsp_valid;
  map_rsp_t gc_rsp;
  logic trim_req_valid;
  logic trim_req_ready;
  trim_req_t trim_req;
  logic trim_done_valid;
  logic [CmdIdWidth-1:0] trim_done_cmd;
  trim_window_t [TrimWindows-1:0] trim_win;
  logic [NumStreams-1:0][SlotCountWidth-1:0] slot_count;
  ppa_t [NumStreams-1:0] slot_ppa;
  logic [NumStreams-1:0] slot_pop;
  logic [NumStreams-1:0] slot_hold;
  logic [NumStreams-1:0] slot_busy;
  logic commit_valid;
  commit_rec_t commit;
  logic rec_credit;
  seq_t seq_cur;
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
  stat_inc_t stat;

  always_comb begin
    cfg = '0;
    cfg.map_base = MapBase;
    cfg.lba_count = 32'h0010_0000;
  end

  hsw_map_update dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .format_i         (1'b0),
      .host_req_valid_i (host_req_valid),
      .host_req_ready_o (host_req_ready),
      .host_req_i       (host_req),
      .host_rsp_valid_o (host_rsp_valid),
      .host_rsp_o       (host_rsp),
      .gc_req_valid_i   (gc_req_valid),
      .gc_req_ready_o   (gc_req_ready),
      .gc_req_i         (gc_req),
      .gc_rsp_valid_o   (gc_rsp_valid),
      .gc_rsp_o         (gc_rsp),
      .trim_req_valid_i (trim_req_valid),
      .trim_req_ready_o (trim_req_ready),
      .trim_req_i       (trim_req),
      .trim_done_valid_o(trim_done_valid),
      .trim_done_cmd_o  (trim_done_cmd),
      .trim_win_o       (trim_win),
      .slot_count_i     (slot_count),
      .slot_ppa_i       (slot_ppa),
      .slot_pop_o       (slot_pop),
      .slot_hold_i      (slot_hold),
      .slot_busy_o      (slot_busy),
      .commit_valid_o   (commit_valid),
      .commit_o         (commit),
      .rec_credit_i     (rec_credit),
      .seq_cur_o        (seq_cur),
      .trim_rec_valid_o (),
      .trim_rec_o       (),
      .unc_rec_valid_o  (),
      .unc_rec_o        (),
      .jrnl_room_i      (1'b1),
      .set_req_valid_i  (1'b0),
      .set_req_ready_o  (),
      .set_req_i        ('0),
      .set_done_o       (),
      .set_idle_o       (),
      .seq_load_valid_i (1'b0),
      .seq_load_i       ('0),
      .clean_req_valid_i(1'b0),
      .clean_req_ready_o(),
      .clean_req_i      ('0),
      .clean_done_o     (),
      .trim_oldest_valid_o(),
      .trim_oldest_seq_o(),
      .dram_req_valid_o (dram_req_valid),
      .dram_req_ready_i (dram_req_ready),
      .dram_req_o       (dram_req),
      .dram_w_valid_o   (dram_w_valid),
      .dram_w_ready_i   (dram_w_ready),
      .dram_w_o         (dram_w),
      .dram_r_valid_i   (dram_r_valid),
      .dram_r_i         (dram_r),
      .dram_b_valid_i   (dram_b_valid),
      .dram_b_i         (dram_b),
      .stat_o           (stat)
  );

  // ---------------------------------------------------------------------------
  // Bench state

  typedef struct {
    bit      valid;
    map_op_e op;
    lba_t    lba;
    ppa_t    expect_ppa;
    stream_e stream;
    handle_t handle;
    bit      trim_hit;
    int      ticket;
    longint  accepted_at;
  } op_rec_t;

  typedef struct {
    bit                    valid;
    bit                    started;
    lba_t                  lba;
    int                    count;
    seq_t                  seq;
    logic [CmdIdWidth-1:0] cmd;
  } trim_rec_t;

  typedef struct {
    longint due;
    logic [4:0] id;
    logic [255:0] beat0;
    logic [255:0] beat1;
    int sent;
  } read_rsp_t;

  typedef struct {
    longint due;
    logic [4:0] id;
    longint beat;
    logic [255:0] data0;
    logic [255:0] data1;
  } write_rsp_t;

  typedef struct {
    logic [39:0] addr;
    logic [4:0] id;
    int beats;
    logic [255:0] beat0;
  } write_req_t;

  logic [31:0] ref_map[int unsigned];
  int issued_ticket[int unsigned];
  int done_ticket[int unsigned];
  logic [255:0] dram_mem[longint];
  op_rec_t host_out[HostIds];
  op_rec_t gc_out[GcIds];
  trim_rec_t trims[TrimWindows];
  read_rsp_t read_q[$];
  write_rsp_t b_q[$];
  write_req_t w_q[$];
  longint credit_due[$];

  longint cycle;
  int host_outstanding;
  int gc_outstanding;
  seq_t bench_seq;
  int errors;
  int ops_accepted;
  int unmaps_seen;
  int stat_count;
  int rsp_count;
  int max_mshr;
  int max_fills;
  int max_latency;
  int unmap_ops;
  int slot_refill_pct;
  int evictions;
  int blocked_fills;
  int install_retries;
  int stall_cycles;
  int chained;
  int trim_discards;
  int slot_avail[NumStreams];
  ppa_t slot_next[NumStreams];
  int hold_timer[NumStreams];
  bit hold_quiet[NumStreams];

  // Stimulus controls
  int host_rate;
  int gc_rate;
  int trim_rate;
  int write_pct;
  int unc_pct;
  int lba_mode;
  bit stop_traffic;
  bit trim_wanted;
  int hits_window_accepts;
  bit dram_fast;
  logic [CmdIdWidth-1:0] next_cmd;
  int host_id_next;
  int gc_id_next;

  function automatic lba_t pick_lba();
    int unsigned line;
    int unsigned set_index;
    int unsigned tag;
    case (lba_mode)
      0: begin
        // Twelve lines on each of sixteen sets: evictions and full sets
        set_index = $urandom_range(15) * 16 + 3;
        tag = $urandom_range(11);
        line = (tag << 8) | set_index;
      end
      1: line = $urandom_range(4095);
      3: line = ($urandom_range(11) << 8) | 5;
      default: line = $urandom_range(63);
    endcase
    return lba_t'((line << 4) | $urandom_range(15));
  endfunction

  function automatic ppa_t ref_get(lba_t lba);
    if (ref_map.exists(lba)) return ref_map[lba];
    return PpaUnmapped;
  endfunction

  function automatic bit in_bench_trim(lba_t lba);
    for (int i = 0; i < TrimWindows; i++) begin
      if (trims[i].valid && lba >= trims[i].lba && lba < trims[i].lba + lba_t'(trims[i].count))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dut_window_hit(lba_t lba);
    for (int i = 0; i < TrimWindows; i++) begin
      if (trim_win[i].active && lba >= trim_win[i].cursor && lba <= trim_win[i].last) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Rebuild the reference from DRAM, which is what the map holds after a reset
  task automatic reference_from_dram();
    ref_map.delete();
    foreach (dram_mem[beat]) begin
      for (int i = 0; i < 8; i++) begin
        longint byte_addr;
        logic [31:0] word;
        byte_addr = beat * 32 + i * 4;
        word = dram_mem[beat][i*32+:32];
        if (word != 0) ref_map[int'((byte_addr-longint'(MapBase))/4)] = ~word;
      end
    end
  endtask

  task automatic clear_bench();
    for (int i = 0; i < HostIds; i++) host_out[i].valid = 0;
    for (int i = 0; i < GcIds; i++) gc_out[i].valid = 0;
    for (int i = 0; i < TrimWindows; i++) trims[i].valid = 0;
    issued_ticket.delete();
    done_ticket.delete();
    read_q.delete();
    b_q.delete();
    w_q.delete();
    credit_due.delete();
    host_outstanding = 0;
    gc_outstanding = 0;
    bench_seq = 0;
    trim_wanted = 0;
    for (int s = 0; s < NumStreams; s++) begin
      slot_avail[s] = 8;
      slot_next[s]  = ppa_t'((s + 1) << 24) | ppa_t'($urandom_range(1000) << 12);
      hold_timer[s] = 0;
      hold_quiet[s] = 0;
    end
    reference_from_dram();
  endtask

  // ---------------------------------------------------------------------------
  // Response and commit checks

  task automatic check_completion(bit from_gc, map_rsp_t rsp, ref bit record_expected,
                                  ref commit_rec_t record, ref logic [NumStreams-1:0] pop_expected,
                                  ref bit seq_used);
    op_rec_t rec;
    ppa_t current;
    bit landed;
    if (from_gc) rec = gc_out[rsp.id];
    else rec = host_out[rsp.id];
    if (!rec.valid) begin
      fail($sformatf("response for idle id %0d (gc %0d)", rsp.id, from_gc));
      return;
    end
    if (done_ticket[rec.lba] != rec.ticket) begin
      fail($sformatf("lba %0h completed out of order", rec.lba));
    end
    done_ticket[rec.lba]++;
    rsp_count++;
    current = ref_get(rec.lba);
    if (rsp.old_ppa !== current) begin
      fail($sformatf(
           "lba %0h op %s old %0h expected %0h", rec.lba, rec.op.name(), rsp.old_ppa, current));
    end
    landed = 1'b1;
    if (rec.op inside {MapCas, MapCasUncorrectable})
      landed = (current == rec.expect_ppa) && !rec.trim_hit;
    if (rec.trim_hit && current == rec.expect_ppa) trim_discards++;
    if (rsp.landed !== landed)
      fail($sformatf("lba %0h landed %0d expected %0d", rec.lba, rsp.landed, landed));
    if (landed && rec.op inside {MapExchange, MapCas, MapCasUncorrectable}) begin
      ppa_t new_ppa;
      new_ppa = (rec.op == MapCasUncorrectable) ? PpaUncorrectable : slot_next[rec.stream];
      if (rec.op != MapCasUncorrectable) pop_expected[rec.stream] = 1'b1;
      if (rsp.new_ppa !== new_ppa)
        fail($sformatf("lba %0h new %0h expected %0h", rec.lba, rsp.new_ppa, new_ppa));
      if (rsp.seq !== bench_seq + 1)
        fail($sformatf("seq %0d expected %0d", rsp.seq, bench_seq + 1));
      bench_seq++;
      seq_used = 1'b1;
      record_expected = 1'b1;
      record.kind = (rec.op == MapExchange) ? CommitWrite : CommitReloc;
      record.lba = rec.lba;
      record.old_ppa = current;
      record.new_ppa = new_ppa;
      record.seq = bench_seq;
      record.stream = rec.stream;
      record.handle = rec.handle;
      ref_map[rec.lba] = new_ppa;
    end else if (rsp.new_ppa !== current) begin
      fail($sformatf("lba %0h unchanged op reports new %0h", rec.lba, rsp.new_ppa));
    end
    if (from_gc) begin
      gc_out[rsp.id].valid = 0;
      gc_outstanding--;
    end else begin
      host_out[rsp.id].valid = 0;
      host_outstanding--;
    end
    if (32'(cycle - rec.accepted_at) > max_latency) max_latency = 32'(cycle - rec.accepted_at);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle model

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      host_req_valid <= 1'b0;
      gc_req_valid   <= 1'b0;
      trim_req_valid <= 1'b0;
      dram_r_valid   <= 1'b0;
      dram_b_valid   <= 1'b0;
      rec_credit     <= 1'b0;
      slot_hold      <= '0;
      clear_bench();
      stat_count = 0;
      ops_accepted = 0;
      unmap_ops = 0;
    end else begin
      bit record_expected;
      commit_rec_t record;
      logic [NumStreams-1:0] pop_expected;
      bit seq_used;
      record_expected = 0;
      record = '0;
      pop_expected = '0;
      seq_used = 0;

      if (dut.u_cache.mshr_used_q > max_mshr) max_mshr = dut.u_cache.mshr_used_q;
      if (dut.u_cache.fills_outstanding_q > max_fills) max_fills = dut.u_cache.fills_outstanding_q;
      stat_count += int'(stat[StatMapHits]) + int'(stat[StatMapMisses]);
      evictions += int'(dut.u_cache.wb_alloc);
      blocked_fills += int'(dut.u_cache.u_dram.park_valid_q);
      install_retries += int'(dut.u_cache.install_retry);
      stall_cycles += int'(dut.u_cache.stall_q);
      chained += int'(dut.u_cache.append_valid && dut.u_cache.s3_chain);

      // Trim start, seen as a sequence step without a commit
      if (seq_cur == bench_seq + 1) begin
        bit found;
        found = 0;
        for (int i = 0; i < TrimWindows; i++) begin
          if (trims[i].valid && !trims[i].started && !found) begin
            trims[i].started = 1;
            trims[i].seq = seq_cur;
            found = 1;
          end
        end
        if (!found) fail("sequence step without a trim");
        bench_seq++;
      end else if (seq_cur != bench_seq) begin
        fail($sformatf("seq_cur %0d expected %0d", seq_cur, bench_seq));
      end

      // Completions
      if (host_rsp_valid && gc_rsp_valid) fail("two responses in one cycle");
      if (host_rsp_valid)
        check_completion(0, host_rsp, record_expected, record, pop_expected, seq_used);
      if (gc_rsp_valid)
        check_completion(1, gc_rsp, record_expected, record, pop_expected, seq_used);

      if (commit_valid && commit.kind == CommitUnmap) begin
        bit found;
        found = 0;
        unmaps_seen++;
        for (int i = 0; i < TrimWindows; i++) begin
          if (trims[i].valid && trims[i].started && commit.seq == trims[i].seq && commit.lba >= trims[i].lba &&
              commit.lba < trims[i].lba + lba_t'(trims[i].count))
            found = 1;
        end
        if (!found) fail($sformatf("unmap of %0h outside a started trim", commit.lba));
        if (commit.old_ppa !== ref_get(
                commit.lba
            ) || commit.old_ppa == PpaUnmapped || commit.old_ppa == PpaUncorrectable) begin
          fail($sformatf(
               "unmap of %0h old %0h expected %0h", commit.lba, commit.old_ppa, ref_get(commit.lba)
               ));
        end
        if (record_expected) fail("unmap record beside a completion");
        ref_map[commit.lba] = PpaUnmapped;
      end else if (commit_valid !== record_expected) begin
        fail($sformatf("commit_valid %0d expected %0d", commit_valid, record_expected));
      end else if (record_expected) begin
        if (commit.kind != record.kind || commit.lba != record.lba || commit.old_ppa != record.old_ppa ||
            commit.new_ppa != record.new_ppa || commit.seq != record.seq || commit.stream != record.stream ||
            commit.handle != record.handle) begin
          fail($sformatf("commit record mismatch on lba %0h", record.lba));
        end
      end
      if (commit_valid) credit_due.push_back(cycle + longint'($urandom_range(40, 1)));
      if (slot_pop !== pop_expected)
        fail($sformatf("slot_pop %b expected %b", slot_pop, pop_expected));

      // Trim done
      if (trim_done_valid) begin
        bit found;
        found = 0;
        for (int i = 0; i < TrimWindows; i++) begin
          if (trims[i].valid && trims[i].started && trims[i].cmd == trim_done_cmd && !found) begin
            found = 1;
            for (int k = 0; k < trims[i].count; k++) begin
              lba_t a;
              a = trims[i].lba + lba_t'(k);
              if (ref_get(a) != PpaUnmapped && ref_get(a) != PpaUncorrectable) begin
                fail($sformatf("lba %0h still mapped after its trim", a));
              end
              if (ref_map.exists(a)) ref_map[a] = PpaUnmapped;
            end
            unmap_ops += trims[i].count;
            trims[i].valid = 0;
          end
        end
        if (!found) fail($sformatf("trim done for unknown cmd %0d", trim_done_cmd));
      end

      // Host port
      if (host_req_valid && host_req_ready) begin
        int id;
        id = host_req.id;
        host_out[id].valid = 1;
        host_out[id].op = host_req.op;
        host_out[id].lba = host_req.lba;
        host_out[id].stream = StreamHost;
        host_out[id].handle = host_req.handle;
        host_out[id].trim_hit = 0;
        host_out[id].ticket = issued_ticket.exists(host_req.lba) ? issued_ticket[host_req.lba] : 0;
        host_out[id].accepted_at = cycle;
        issued_ticket[host_req.lba] = host_out[id].ticket + 1;
        if (!done_ticket.exists(host_req.lba)) done_ticket[host_req.lba] = 0;
        host_outstanding++;
        ops_accepted++;
        hits_window_accepts++;
        host_req_valid <= 1'b0;
      end
      if ((!host_req_valid || host_req_ready) && !stop_traffic && !trim_wanted && $urandom_range(
              99
          ) < host_rate && host_outstanding < HostIds - 1) begin
        lba_t lba;
        int   id;
        lba = pick_lba();
        id  = -1;
        for (int k = 0; k < HostIds; k++) begin
          int c;
          c = (host_id_next + k) % HostIds;
          if (!host_out[c].valid && id < 0 && !(host_req_valid && host_req.id == c)) id = c;
        end
        if (!in_bench_trim(lba) && id >= 0) begin
          host_id_next = id + 1;
          host_req_valid <= 1'b1;
          host_req.op <= ($urandom_range(99) < write_pct) ? MapExchange : MapRead;
          host_req.lba <= lba;
          host_req.expect_ppa <= '0;
          host_req.stream <= StreamHost;
          host_req.handle <= $urandom();
          host_req.fua <= 1'b0;
          host_req.id <= 8'(id);
        end
      end

      // GC port
      if (gc_req_valid && gc_req_ready) begin
        int id;
        id = gc_req.id;
        gc_out[id].valid = 1;
        gc_out[id].op = gc_req.op;
        gc_out[id].lba = gc_req.lba;
        gc_out[id].expect_ppa = gc_req.expect_ppa;
        gc_out[id].stream = gc_req.stream;
        gc_out[id].handle = gc_req.handle;
        gc_out[id].trim_hit = dut_window_hit(gc_req.lba);
        gc_out[id].ticket = issued_ticket.exists(gc_req.lba) ? issued_ticket[gc_req.lba] : 0;
        gc_out[id].accepted_at = cycle;
        issued_ticket[gc_req.lba] = gc_out[id].ticket + 1;
        if (!done_ticket.exists(gc_req.lba)) done_ticket[gc_req.lba] = 0;
        gc_outstanding++;
        ops_accepted++;
        gc_req_valid <= 1'b0;
      end
      if ((!gc_req_valid || gc_req_ready) && !stop_traffic && $urandom_range(
              99
          ) < gc_rate && gc_outstanding < GcIds - 1) begin
        lba_t lba;
        int   id;
        ppa_t expect_ppa;
        lba = pick_lba();
        for (int i = 0; i < TrimWindows; i++) begin
          if (trims[i].valid && trims[i].count != 0 && $urandom_range(2) == 0) begin
            lba = trims[i].lba + lba_t'($urandom_range(trims[i].count - 1));
          end
        end
        id = -1;
        for (int k = 0; k < GcIds; k++) begin
          int c;
          c = (gc_id_next + k) % GcIds;
          if (!gc_out[c].valid && id < 0 && !(gc_req_valid && gc_req.id == c)) id = c;
        end
        expect_ppa = ref_get(lba);
        if (expect_ppa == PpaUnmapped || expect_ppa == PpaUncorrectable || $urandom_range(
                3
            ) == 0) begin
          expect_ppa = ppa_t'($urandom_range(32'h00ff_ffff, 32'h0100_0000));
        end
        if (id >= 0) begin
          gc_id_next = id + 1;
          gc_req_valid <= 1'b1;
          gc_req.op <= ($urandom_range(99) < unc_pct) ? MapCasUncorrectable : MapCas;
          gc_req.lba <= lba;
          gc_req.expect_ppa <= expect_ppa;
          gc_req.stream <= $urandom_range(1) ? StreamGc : StreamCold;
          gc_req.handle <= $urandom();
          gc_req.fua <= 1'b0;
          gc_req.id <= 8'(id);
        end
      end

      // Trim port
      if (trim_req_valid && trim_req_ready) begin
        bit placed;
        placed = 0;
        for (int i = 0; i < TrimWindows; i++) begin
          if (!trims[i].valid && !placed) begin
            trims[i].valid = 1;
            trims[i].started = 0;
            trims[i].lba = trim_req.lba;
            trims[i].count = int'(trim_req.count);
            trims[i].cmd = trim_req.cmd_id;
            placed = 1;
          end
        end
        trim_req_valid <= 1'b0;
        trim_wanted = 0;
      end
      if (!trim_wanted && !trim_req_valid && !stop_traffic && $urandom_range(999) < trim_rate)
        trim_wanted = 1;
      if (trim_wanted && !trim_req_valid && host_outstanding == 0 && !host_req_valid) begin
        lba_t lba;
        int   count;
        bit   overlap;
        bit   room;
        lba = pick_lba();
        count = $urandom_range(7) == 0 ? 0 : $urandom_range(256, 1);
        overlap = 0;
        room = 0;
        for (int i = 0; i < TrimWindows; i++) begin
          if (trims[i].valid && lba < trims[i].lba + lba_t'(trims[i].count) + 256 && trims[i].lba < lba + 256) begin
            overlap = 1;
          end
          if (!trims[i].valid) room = 1;
        end
        if (!overlap && room) begin
          trim_req_valid <= 1'b1;
          trim_req.lba <= lba;
          trim_req.count <= 32'(count);
          trim_req.cmd_id <= next_cmd;
          next_cmd <= next_cmd + 1'b1;
        end
      end

      // Slot source
      for (int s = 0; s < NumStreams; s++) begin
        if (slot_pop[s]) begin
          if (slot_avail[s] == 0) fail("pop of an empty slot queue");
          if (hold_quiet[s]) fail("pop while the stream is held");
          slot_avail[s]--;
          slot_next[s]++;
        end
        if (slot_avail[s] < 63 && $urandom_range(99) < slot_refill_pct) slot_avail[s]++;
        if (hold_timer[s] > 0) begin
          hold_timer[s]--;
          if (!slot_busy[s] && slot_hold[s]) hold_quiet[s] = 1;
          if (hold_timer[s] == 0) begin
            slot_hold[s] <= 1'b0;
            hold_quiet[s] = 0;
          end
        end else if (!stop_traffic && $urandom_range(2999) == 0) begin
          hold_timer[s] = 30;
          slot_hold[s] <= 1'b1;
        end
        slot_count[s] <= SlotCountWidth'(slot_avail[s]);
        slot_ppa[s]   <= slot_next[s];
      end

      // Record credits
      rec_credit <= 1'b0;
      if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
        void'(credit_due.pop_front());
        rec_credit <= 1'b1;
      end

      // DRAM requests
      if (dram_req_valid && dram_req_ready) begin
        if (dram_req.len != 8'd1) fail("map DRAM burst is not two beats");
        if (dram_req.addr[5:0] != 0) fail("map DRAM request not line aligned");
        if (!dram_req.write) begin
          read_rsp_t r;
          longint beat;
          beat = longint'(dram_req.addr) / 32;
          r.due = cycle + (dram_fast ? 4 : DramLatency) + longint'($urandom_range(20));
          r.id = dram_req.id;
          r.beat0 = dram_mem.exists(beat) ? dram_mem[beat] : '0;
          r.beat1 = dram_mem.exists(beat + 1) ? dram_mem[beat+1] : '0;
          r.sent = 0;
          read_q.push_back(r);
        end else begin
          write_req_t w;
          w.addr = dram_req.addr;
          w.id = dram_req.id;
          w.beats = 0;
          w.beat0 = '0;
          w_q.push_back(w);
        end
      end
      dram_req_ready <= $urandom_range(99) < 70;

      if (dram_w_valid && dram_w_ready) begin
        if (w_q.size() == 0) begin
          fail("write data before its request");
        end else if (w_q[0].beats == 0) begin
          if (dram_w.last) fail("early last on write data");
          w_q[0].beat0 = dram_w.data;
          w_q[0].beats = 1;
        end else begin
          write_rsp_t b;
          longint beat;
          if (!dram_w.last) fail("missing last on write data");
          beat = longint'(w_q[0].addr) / 32;
          b.beat = beat;
          b.data0 = w_q[0].beat0;
          b.data1 = dram_w.data;
          b.due = cycle + (dram_fast ? 4 : DramLatency) + longint'($urandom_range(20));
          b.id = w_q[0].id;
          b_q.push_back(b);
          void'(w_q.pop_front());
        end
      end
      dram_w_ready <= $urandom_range(99) < 70;

      // Read data, any due burst, interleaved
      dram_r_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < read_q.size(); i++) begin
          if (read_q[i].due <= cycle && (pick < 0 || $urandom_range(1) == 0)) pick = i;
        end
        if (pick >= 0 && $urandom_range(99) < 80) begin
          dram_r_valid <= 1'b1;
          dram_r.id <= 8'(read_q[pick].id);
          dram_r.resp <= 2'b00;
          dram_r.data <= read_q[pick].sent == 0 ? read_q[pick].beat0 : read_q[pick].beat1;
          dram_r.last <= read_q[pick].sent == 1;
          read_q[pick].sent++;
          if (read_q[pick].sent == 2) read_q.delete(pick);
        end
      end

      dram_b_valid <= 1'b0;
      for (int i = 0; i < b_q.size(); i++) begin
        if (b_q[i].due <= cycle) begin
          dram_b_valid <= 1'b1;
          dram_b.id <= 8'(b_q[i].id);
          dram_b.resp <= 2'b00;
          dram_mem[b_q[i].beat]   = b_q[i].data0;
          dram_mem[b_q[i].beat+1] = b_q[i].data1;
          b_q.delete(i);
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases

  task automatic run_phase(string name, int cycles, int mode, int h, int g, int t, int w, int u);
    lba_mode = mode;
    host_rate = h;
    gc_rate = g;
    trim_rate = t;
    write_pct = w;
    unc_pct = u;
    stop_traffic = 0;
    repeat (cycles) @(posedge clk_i);
    $display("[%0d] phase %s done: accepted %0d, responses %0d, unmaps %0d", cycle, name,
             ops_accepted, rsp_count, unmaps_seen);
  endtask

  task automatic drain();
    int guard;
    stop_traffic = 1;
    guard = 0;
    while ((host_outstanding != 0 || gc_outstanding != 0 || host_req_valid || gc_req_valid || trim_req_valid ||
            trims[0].valid || trims[1].valid || trims[2].valid || trims[3].valid) && guard < 200000) begin
      @(posedge clk_i);
      guard++;
    end
    if (guard >= 200000) fail("drain timed out");
  endtask

  initial begin
    int seed_value;
    cycle = 0;
    errors = 0;
    max_latency = 0;
    host_req_valid = 0;
    gc_req_valid = 0;
    trim_req_valid = 0;
    host_req = '0;
    gc_req = '0;
    trim_req = '0;
    slot_hold = '0;
    slot_count = '0;
    slot_ppa = '0;
    rec_credit = 0;
    dram_req_ready = 0;
    dram_w_ready = 0;
    dram_r_valid = 0;
    dram_r = '0;
    dram_b_valid = 0;
    dram_b = '0;
    next_cmd = '0;
    stop_traffic = 1;
    dram_fast = 0;
    slot_refill_pct = 50;
    if ($value$plusargs("seed=%d", seed_value)) void'($urandom(seed_value));
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;

    // Conflicting sets with writes, relocations and trims
    run_phase("conflict", 20000, 0, 70, 60, 2, 60, 5);

    // One set with twelve lines, fills returning close together
    dram_fast = 1;
    run_phase("one set", 8000, 3, 80, 60, 0, 60, 5);
    drain();
    dram_fast = 0;

    // Reset under traffic, then traffic again from the first cycle
    run_phase("before reset", 3000, 1, 40, 30, 0, 60, 5);
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    run_phase("after reset", 15000, 1, 50, 30, 3, 50, 5);
    drain();

    // Hit stream: reads of a small resident set, one per cycle
    dram_fast = 1;
    slot_refill_pct = 100;
    run_phase("warm", 3000, 2, 100, 0, 0, 0, 0);
    drain();
    hits_window_accepts = 0;
    run_phase("read hits", 2000, 2, 100, 0, 0, 0, 0);
    $display("read hit stream: %0d ops accepted in 2000 cycles", hits_window_accepts);
    if (hits_window_accepts < 1900) fail("read hit stream below one op per cycle");
    hits_window_accepts = 0;
    run_phase("write hits", 2000, 2, 100, 0, 0, 100, 0);
    $display("write hit stream: %0d ops accepted in 2000 cycles", hits_window_accepts);
    drain();
    dram_fast = 0;

    // Final read of everything touched
    stop_traffic = 1;
    repeat (50) @(posedge clk_i);
    if (stat_count != ops_accepted + unmap_ops) begin
      fail($sformatf(
           "stat lanes counted %0d lookups for %0d ops and %0d unmaps",
           stat_count,
           ops_accepted,
           unmap_ops
           ));
    end
    $display(
        "evictions %0d, a fill parked behind a write-back %0d cycles, install retries %0d, stall cycles %0d, ops chained %0d, CAS discarded in a trim window %0d",
        evictions, blocked_fills, install_retries, stall_cycles, chained, trim_discards);
    $display("peak mshr_used_q %0d, peak fills_outstanding_q %0d, longest completion %0d cycles",
             max_mshr, max_fills, max_latency);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk_i);
    $fatal(1, "watchdog expired");
  end

endmodule
