// Unit testbench for the map update engine and its map cache
module tb_map_update;
  import hsw_pkg::*;

  localparam int unsigned HostIds = 256;
  localparam int unsigned GcIds = 256;
  localparam int unsigned HitLimit = 12;
  // A lone miss at 150-cycle DRAM latency is answered in about 165 cycles; this leaves room for AXI stalls
  localparam int unsigned MissLimit = 2000;
  localparam int unsigned MissTag = 6;

  typedef enum int {
    OpRead,
    OpExchange,
    OpCas,
    OpCasUnc,
    OpSet
  } tb_op_e;

  typedef struct {
    tb_op_e   kind;
    int       issuer;
    lba_t     lba;
    ppa_t     expect_ppa;
    stream_e  stream;
    handle_t  handle;
    logic     fua;
    int       id;
    longint   accept_cycle;
    bit       room_low;
    bit       rsp_seen;
    map_rsp_t rsp;
    bit       trim_after_rsp;
    bit       resolved;
    bit       exp_landed;
    ppa_t     exp_old;
    ppa_t     exp_alt;
    ppa_t     exp_new;
    seq_t     exp_seq;
    int       tag;
  } op_t;

  typedef struct {
    lba_t   lba;
    int     count;
    int     cmd;
    bit     accepted;
    longint accept_cycle;
    bit     seq_known;
    seq_t   seq;
    bit     done;
    int     pending;
    bit     win_seen;
    bit     rec_seen;
    longint rec_cycle;
  } trim_t;

  typedef struct {
    tb_op_e  kind;
    lba_t    lba;
    ppa_t    expect_ppa;
    stream_e stream;
    int      count;
    int      wait_host;
    int      tag;
  } directed_t;

  typedef struct {
    longint addr;
    int     len;
    int     id;
    longint due;
  } dram_rd_t;

  typedef struct {
    longint addr;
    int     len;
    int     id;
    int     beats;
    longint due;
  } dram_wr_t;

  typedef struct {
    ppa_t   ppa;
    longint cycle;
  } slot_evt_t;

  typedef struct {
    bit   active;
    lba_t last;
    lba_t cursor;
  } window_prev_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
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
  logic format;
  logic trim_rec_valid;
  trim_rec_t trim_rec;
  logic unc_rec_valid;
  unc_rec_t unc_rec;
  logic jrnl_room;
  logic set_req_valid;
  logic set_req_ready;
  map_set_req_t set_req;
  logic set_done;
  logic set_idle;
  logic seq_load_valid;
  seq_t seq_load;
  logic clean_req_valid;
  logic clean_req_ready;
  map_clean_req_t clean_req;
  logic clean_done;
  logic trim_oldest_valid;
  seq_t trim_oldest_seq;

  hsw_map_update dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .format_i         (format),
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
      .trim_rec_valid_o (trim_rec_valid),
      .trim_rec_o       (trim_rec),
      .unc_rec_valid_o  (unc_rec_valid),
      .unc_rec_o        (unc_rec),
      .jrnl_room_i      (jrnl_room),
      .set_req_valid_i  (set_req_valid),
      .set_req_ready_o  (set_req_ready),
      .set_req_i        (set_req),
      .set_done_o       (set_done),
      .set_idle_o       (set_idle),
      .seq_load_valid_i (seq_load_valid),
      .seq_load_i       (seq_load),
      .clean_req_valid_i(clean_req_valid),
      .clean_req_ready_o(clean_req_ready),
      .clean_req_i      (clean_req),
      .clean_done_o     (clean_done),
      .trim_oldest_valid_o(trim_oldest_valid),
      .trim_oldest_seq_o(trim_oldest_seq),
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

  // Test knobs
  string                           test_name;
  int                              seed;
  longint                          traffic_cycles;
  longint                          watchdog_cycles;
  longint                          lba_base;
  longint                          lba_range;
  longint                          lba_count;
  int                              hot_pct;
  longint                          hot_range;
  int                              line_stride;
  int                              thrash_lines;
  int                              host_pct;
  int                              read_pct;
  int                              gc_pct;
  int                              unc_pct;
  int                              stale_pct;
  int                              trim_pct;
  int                              trim_max;
  int                              trim_big_pct;
  int                              trim_big_max;
  int                              host_max;
  int                              gc_max;
  int                              preload_pct;
  int                              dram_latency;
  int                              req_stall_pct;
  int                              w_stall_pct;
  int                              r_gap_pct;
  int                              r_interleave_pct;
  int                              credit_delay;
  int                              hold_rate;
  int                              count_lag;
  int                              refill_pct;
  int                              fua_pct;
  bit                              vary_cap;
  int                              rec_out_peak;
  int                              b_latency;
  int                              wb_peak;
  int                              wb_max_id;
  int                              slot_cap_max;
  bit                              check_hit_latency;
  bit                              keep_history;
  logic         [AxiAddrWidth-1:0] map_base;
  int                              room_pct;
  int                              set_pct;
  int                              clean_gap;
  bit                              clean_sub_range;

  // Journal events, rebuild SETs and cleans
  int                              walking                  [          $];
  longint                          trim_recs;
  longint                          unc_recs;
  longint                          room_low_cycles;
  longint                          cas_past_trim;
  longint                          cas_past_trim_lba;
  bit                              room_hold_low;
  int                              set_pres;
  longint                          sets_accepted;
  longint                          sets_done;
  bit                              clean_busy;
  bit                              clean_quiet;
  longint                          clean_next;
  longint                          clean_first;
  longint                          clean_last;
  longint                          clean_accept_cycle;
  longint                          cleans_done;
  longint                          clean_writes;
  longint                          clean_writes_outside;
  longint                          clean_max_cycles;
  int                              snap                     [longint];
  longint                          set_cycle                [longint];
  longint                          sets_idle_cycle;
  logic         [AxiDataWidth-1:0] mem_acked                [longint];
  logic         [AxiDataWidth-1:0] wbeats                   [int]         [$];

  // Traffic control, changed on the falling edge
  bit                              gen_on;
  bit                              all_reads;
  bit                              reset_request;
  int                              reset_cycles;
  bit                              first_op_after_reset;
  bit                              measure_on;

  // Reference state. We keep, per LBA, the ops in arrival order (trims enter at acceptance) and resolve the head of
  // each chain as commit records and responses arrive, so every value checked is predicted here, not read back.
  op_t                             ops                      [int];
  int                              op_serial;
  int                              chain                    [longint]     [$];
  int                              chained;
  ppa_t                            cur                      [longint];
  ppa_t                            pre_trim                 [longint];
  ppa_t                            prev_val                 [longint];
  ppa_t                            history                  [longint]     [$];
  trim_t                           trims                    [          $];
  int                              trim_unassigned          [          $];
  int                              trim_by_cmd              [   CmdSlots];
  longint                          max_assigned_trim_accept;
  seq_t                            next_seq;
  int                              host_id_op               [    HostIds];
  int                              gc_id_op                 [      GcIds];
  int                              host_out;
  int                              gc_out;
  int                              trims_out;
  int                              host_pres;
  int                              gc_pres;
  int                              trim_pres;
  handle_t                         handle_serial;

  // Directed stimulus
  directed_t                       dir_host                 [          $];
  directed_t                       dir_gc                   [          $];
  directed_t                       dir_trim                 [          $];
  longint                          host_accepts;
  int                              tag_landed               [int];
  int                              tag_discarded            [int];

  // Slots
  ppa_t                            slot_q                   [ NumStreams] [$];
  int                              slot_serial              [ NumStreams];
  int                              avail_hist               [ NumStreams] [3];
  int                              slot_cap                 [ NumStreams];
  slot_evt_t                       popped_q                 [ NumStreams] [$];
  slot_evt_t                       recnew_q                 [ NumStreams] [$];
  int                              hold_state               [ NumStreams];
  longint                          hold_since               [ NumStreams];
  int                              hold_timer               [ NumStreams];

  // Record credits
  int                              rec_out;
  int                              credit_wait              [          $];
  int                              credit_ready;

  // DRAM model
  logic         [AxiDataWidth-1:0] mem                      [longint];
  dram_rd_t                        rd_pend                  [          $];
  dram_wr_t                        wr_data_q                [          $];
  dram_wr_t                        b_pend                   [          $];
  dram_rd_t                        rd_active                [          $];
  int                              rd_active_beat           [          $];
  bit                              rd_id_busy               [         32];
  bit                              wr_id_busy               [         32];
  int                              fills_out;

  // Measured figures and counters
  longint                          cyc;
  int                              errors;
  int                              fills_peak;
  int                              mshr_peak;
  longint                          stat_hits;
  longint                          stat_misses;
  longint                          stat_reloc_landed;
  longint                          stat_reloc_discarded;
  longint                          ops_accepted;
  longint                          unmap_walked;
  longint                          records;
  longint                          landed_cas;
  longint                          discarded_cas;
  longint                          rsp_count;
  longint                          max_latency;
  longint                          measure_cycles;
  longint                          measure_accepts;
  longint                          measure_misses;
  longint                          measure_max_latency;
  longint                          timed_misses;
  longint                          timed_miss_max_latency;
  longint                          ready_in_reset;
  longint                          cas_in_window;
  longint                          w_with_request;
  longint                          host_behind_trim;
  longint                          dram_reads;
  longint                          dram_writes;
  seq_t                            last_seq_cur;
  int                              reset_trace;
  longint                          holds;
  longint                          holds_busy;
  window_prev_t                    win_prev                 [TrimWindows];

  longint                          trace_lba = -1;
  bit                              trace_trims;

  function automatic void trace(longint x, string msg);
    if (x == trace_lba) $display("[%0d] lba %0d: %s", cyc, x, msg);
  endfunction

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

  function automatic bit real_ppa(ppa_t p);
    return p != PpaUnmapped && p != PpaUncorrectable;
  endfunction

  function automatic ppa_t get_cur(longint x);
    return cur.exists(x) ? cur[x] : PpaUnmapped;
  endfunction

  function automatic void set_cur(longint x, ppa_t p);
    if (cur.exists(x)) prev_val[x] = cur[x];
    cur[x] = p;
    if (keep_history) history[x].push_back(p);
  endfunction

  // DRAM entry access, stored inverted
  function automatic longint entry_addr(longint x);
    return longint'(map_base) + x * 4;
  endfunction

  function automatic ppa_t dram_entry(longint x);
    longint a = entry_addr(x);
    logic [AxiDataWidth-1:0] beat = mem.exists(a >> 5) ? mem[a>>5] : '0;
    return ~beat[((a>>2)&7)*32+:32];
  endfunction

  // Entry as a reader sees it once every write answered so far has landed
  function automatic ppa_t acked_entry(longint x);
    longint a = entry_addr(x);
    logic [AxiDataWidth-1:0] beat = mem_acked.exists(a >> 5) ? mem_acked[a>>5] : '0;
    return ~beat[((a>>2)&7)*32+:32];
  endfunction

  function automatic void preload_entry(longint x, ppa_t p);
    longint a = entry_addr(x);
    logic [AxiDataWidth-1:0] beat = mem.exists(a >> 5) ? mem[a>>5] : '0;
    beat[((a>>2)&7)*32+:32] = ~p;
    mem[a>>5] = beat;
    mem_acked[a>>5] = beat;
    cur[x] = p;
    if (keep_history) history[x].push_back(p);
  endfunction

  // Trim sequence numbers are taken in acceptance order
  function automatic void assign_trims_through(int t);
    while (!trims[t].seq_known) begin
      int u;
      if (trim_unassigned.size() == 0) begin
        fail($sformatf("trim %0d has no sequence number to take", t));
        return;
      end
      u = trim_unassigned.pop_front();
      trims[u].seq = next_seq;
      trims[u].seq_known = 1;
      if (trace_trims)
        $display("[%0d] trim %0d cmd %0d takes seq %0d", cyc, u, trims[u].cmd, next_seq);
      if (trims[u].accept_cycle > max_assigned_trim_accept)
        max_assigned_trim_accept = trims[u].accept_cycle;
      next_seq++;
    end
  endfunction

  // A relocation CAS taken while the journal has no room may commit ahead of a trim that waits for its start
  function automatic void take_op_seq(seq_t s, longint accept_cycle, bit may_pass, string what);
    if (s < next_seq) begin
      fail($sformatf("%s seq %0d repeats or goes back (next expected %0d)", what, s, next_seq));
      return;
    end
    while (s > next_seq) begin
      int u;
      if (trim_unassigned.size() == 0) begin
        fail($sformatf("%s seq %0d skips %0d with no trim waiting", what, s, next_seq));
        next_seq = s;
        break;
      end
      u = trim_unassigned.pop_front();
      if (trace_trims)
        $display(
            "[%0d] trim %0d cmd %0d takes seq %0d from a gap before %0d",
            cyc,
            u,
            trims[u].cmd,
            next_seq,
            s
        );
      if (trims[u].accept_cycle > accept_cycle)
        fail(
            $sformatf(
            "trim cmd %0d took seq %0d ahead of %s accepted before it", trims[u].cmd, next_seq, what
            ));
      trims[u].seq = next_seq;
      trims[u].seq_known = 1;
      if (trims[u].accept_cycle > max_assigned_trim_accept)
        max_assigned_trim_accept = trims[u].accept_cycle;
      next_seq++;
    end
    if (trim_unassigned.size() != 0 && trims[trim_unassigned[0]].accept_cycle < accept_cycle && may_pass)
      cas_past_trim++;
    else if (trim_unassigned.size() != 0 && trims[trim_unassigned[0]].accept_cycle < accept_cycle)
      fail($sformatf(
           "%s seq %0d commits before the trim (cmd %0d) accepted ahead of it took its seq",
           what,
           s,
           trims[trim_unassigned[0]].cmd
           ));
    if (max_assigned_trim_accept > accept_cycle)
      fail($sformatf("%s seq %0d commits after a trim accepted later than it", what, s));
    next_seq = s + 1;
  endfunction

  // Slot pops and record PPAs are matched per stream in order
  function automatic void slot_record(int s, ppa_t p);
    if (popped_q[s].size() != 0) begin
      slot_evt_t e = popped_q[s].pop_front();
      if (e.ppa != p)
        fail($sformatf("stream %0d record new_ppa %08h, popped slot was %08h", s, p, e.ppa));
    end else begin
      recnew_q[s].push_back('{ppa: p, cycle: cyc});
    end
  endfunction

  function automatic void slot_popped(int s);
    ppa_t p;
    if (slot_q[s].size() == 0) begin
      fail($sformatf("stream %0d popped with no slot published", s));
      return;
    end
    p = slot_q[s].pop_front();
    if (recnew_q[s].size() != 0) begin
      slot_evt_t e = recnew_q[s].pop_front();
      if (e.ppa != p)
        fail($sformatf("stream %0d record new_ppa %08h, popped slot was %08h", s, e.ppa, p));
    end else begin
      popped_q[s].push_back('{ppa: p, cycle: cyc});
    end
  endfunction

  function automatic void chain_pop(longint x);
    void'(chain[x].pop_front());
    chained--;
    if (chain[x].size() == 0) chain.delete(x);
  endfunction

  function automatic void chain_remove(longint x, int k);
    chain[x].delete(k);
    chained--;
    if (chain[x].size() == 0) chain.delete(x);
  endfunction

  function automatic bit trim_after(longint x, int n);
    bit seen = 0;
    if (!chain.exists(x)) return 0;
    for (int i = 0; i < chain[x].size(); i++) begin
      if (chain[x][i] == n) seen = 1;
      else if (seen && chain[x][i] < 0) return 1;
    end
    return 0;
  endfunction

  function automatic void retire_op(int n);
    if (ops[n].resolved && ops[n].rsp_seen) begin
      if (ops[n].tag != 0 && (ops[n].kind == OpCas || ops[n].kind == OpCasUnc)) begin
        if (ops[n].exp_landed)
          tag_landed[ops[n].tag] = tag_landed.exists(ops[n].tag) ? tag_landed[ops[n].tag] + 1 : 1;
        else
          tag_discarded[ops[n].tag] = tag_discarded.exists(
              ops[n].tag
          ) ? tag_discarded[ops[n].tag] + 1 : 1;
      end
      ops.delete(n);
    end
  endfunction

  function automatic void check_rsp(int n);
    map_rsp_t r = ops[n].rsp;
    string what = $sformatf(
        "op %0d (kind %0d lba %0d id %0d)", n, ops[n].kind, ops[n].lba, ops[n].id
    );
    case (ops[n].kind)
      OpRead: begin
        if (r.old_ppa != ops[n].exp_old)
          fail($sformatf("%s READ old_ppa %08h, expected %08h", what, r.old_ppa, ops[n].exp_old));
        if (r.new_ppa != r.old_ppa)
          fail($sformatf("%s READ new_ppa %08h != old_ppa", what, r.new_ppa));
        if (r.seq != 0) fail($sformatf("%s READ seq %0d, expected 0", what, r.seq));
      end
      default: begin
        if (ops[n].exp_landed) begin
          if (r.landed !== 1'b1) fail($sformatf("%s landed=0, expected landed", what));
          if (r.old_ppa != ops[n].exp_old)
            fail($sformatf("%s old_ppa %08h, expected %08h", what, r.old_ppa, ops[n].exp_old));
          if (r.new_ppa != ops[n].exp_new)
            fail($sformatf("%s new_ppa %08h, expected %08h", what, r.new_ppa, ops[n].exp_new));
          if (r.seq != ops[n].exp_seq)
            fail($sformatf("%s seq %0d, expected %0d", what, r.seq, ops[n].exp_seq));
        end else begin
          if (r.landed !== 1'b0) fail($sformatf("%s landed=1, expected discarded", what));
          if (r.old_ppa != ops[n].exp_old && r.old_ppa != ops[n].exp_alt)
            fail($sformatf(
                 "%s discarded old_ppa %08h, expected %08h", what, r.old_ppa, ops[n].exp_old));
          if (r.new_ppa != r.old_ppa)
            fail($sformatf("%s discarded new_ppa %08h != old_ppa", what, r.new_ppa));
          if (r.seq != 0) fail($sformatf("%s discarded seq %0d, expected 0", what, r.seq));
        end
      end
    endcase
  endfunction

  function automatic void resolve_discard(int n, ppa_t c, longint x);
    ops[n].resolved = 1;
    ops[n].exp_landed = 0;
    ops[n].exp_old = c;
    ops[n].exp_alt = pre_trim.exists(x) ? pre_trim[x] : c;
    discarded_cas++;
    if (ops[n].rsp_seen) check_rsp(n);
    retire_op(n);
  endfunction

  // Walk the head of an LBA's chain as far as it resolves without a commit record
  function automatic void advance(longint x);
    while (chain.exists(
        x
    ) && chain[x].size() != 0) begin
      int   e = chain[x][0];
      ppa_t c = get_cur(x);
      if (e < 0) begin
        int t = -e - 1;
        if (real_ppa(c)) return;
        if (!pre_trim.exists(x)) pre_trim[x] = c;
        if (c != PpaUnmapped) set_cur(x, PpaUnmapped);
        trims[t].pending--;
        chain_pop(x);
        continue;
      end
      case (ops[e].kind)
        OpRead: begin
          ops[e].resolved = 1;
          ops[e].exp_old  = c;
          ops[e].exp_alt  = c;
          if (ops[e].rsp_seen) check_rsp(e);
          retire_op(e);
          chain_pop(x);
        end
        OpExchange: return;
        OpSet: begin
          pre_trim.delete(x);
          set_cur(x, ops[e].expect_ppa);
          ops.delete(e);
          chain_pop(x);
        end
        default: begin
          if (c != ops[e].expect_ppa) begin
            chain_pop(x);
            resolve_discard(e, c, x);
          end else if (ops[e].rsp_seen && !ops[e].rsp.landed) begin
            if (!ops[e].trim_after_rsp)
              fail($sformatf(
                   "CAS op %0d lba %0d discarded although map == expect %08h and no trim covers it",
                   e,
                   x,
                   c
                   ));
            chain_pop(x);
            resolve_discard(e, c, x);
          end else begin
            return;
          end
        end
      endcase
    end
  endfunction

  function automatic void process_record(commit_rec_t rec);
    longint x = longint'(rec.lba);
    int e;
    int base = 0;
    int passed[$];
    ppa_t c;
    records++;
    trace(x, $sformatf(
          "record kind %0d old %08h new %08h seq %0d handle %0d cur %08h",
          rec.kind,
          rec.old_ppa,
          rec.new_ppa,
          rec.seq,
          rec.handle,
          get_cur(
              x
          )
          ));
    advance(x);
    // A relocation lands ahead of the trims on its LBA that still wait for their start
    if (rec.kind == CommitReloc && chain.exists(x))
      while (base < chain[x].size() && chain[x][base] < 0 && !trims[-chain[x][base]-1].seq_known) begin
        passed.push_back(-chain[x][base] - 1);
        base++;
      end
    forever begin
      if (!chain.exists(x) || chain[x].size() <= base) begin
        fail($sformatf("commit record kind %0d lba %0d with no op waiting on that LBA", rec.kind, x
             ));
        return;
      end
      e = chain[x][base];
      if (e >= 0 && (ops[e].kind == OpCas || ops[e].kind == OpCasUnc) &&
          !(rec.kind == CommitReloc && rec.handle == ops[e].handle)) begin
        // A later op committed first, so this CAS must have been discarded by a trim window, or behind a waiting
        // trim by its own stale expect
        if (!trim_after(x, e) && !(base > 0 && ops[e].expect_ppa != get_cur(x)))
          fail($sformatf(
               "record kind %0d lba %0d overtakes CAS op %0d that should land", rec.kind, x, e));
        chain_remove(x, base);
        resolve_discard(e, get_cur(x), x);
        if (base == 0) advance(x);
        continue;
      end
      break;
    end
    c = get_cur(x);
    if (rec.kind == CommitUnmap) begin
      int t = -1;
      int k = -1;
      if (e >= 0) begin
        fail($sformatf(
             "UNMAP record lba %0d while op %0d (kind %0d) on it is still uncommitted",
             x,
             e,
             ops[e].kind
             ));
        return;
      end
      // Overlapping trims may walk an LBA in either order, so the record may belong to any trim queued ahead of the
      // next host op on this LBA
      while (rec.seq >= next_seq && trim_unassigned.size() != 0)
      assign_trims_through(trim_unassigned[0]);
      for (int i = 0; i < chain[x].size(); i++) begin
        int f = chain[x][i];
        if (f >= 0 && ops[f].kind != OpCas && ops[f].kind != OpCasUnc) break;
        if (f < 0 && trims[-f-1].seq_known && trims[-f-1].seq == rec.seq) begin
          t = -f - 1;
          k = i;
          break;
        end
      end
      if (t < 0) begin
        fail($sformatf(
             "UNMAP lba %0d seq %0d matches no trim waiting on this LBA (next trim cmd %0d, seq %0d)",
             x,
             rec.seq,
             trims[-e-1].cmd,
             trims[-e-1].seq
             ));
        t = -e - 1;
        k = 0;
      end
      if (rec.old_ppa != c)
        fail($sformatf("UNMAP lba %0d old_ppa %08h, expected %08h", x, rec.old_ppa, c));
      if (rec.new_ppa != PpaUnmapped) fail($sformatf("UNMAP lba %0d new_ppa %08h", x, rec.new_ppa));
      if (rec.stream != StreamHost || rec.handle != 0)
        fail($sformatf(
             "UNMAP lba %0d stream %0d handle %0d, expected host and 0", x, rec.stream, rec.handle
             ));
      if (!pre_trim.exists(x)) pre_trim[x] = c;
      set_cur(x, PpaUnmapped);
      trims[t].pending--;
      chain[x].delete(k);
      chained--;
      if (chain[x].size() == 0) chain.delete(x);
      advance(x);
      return;
    end

    if (e < 0) begin
      fail($sformatf(
           "record kind %0d lba %0d handle %0d while the trim UNMAP of this LBA (old %08h) is still due",
           rec.kind,
           x,
           rec.handle,
           c
           ));
      return;
    end
    if (rec.handle != ops[e].handle) begin
      fail($sformatf(
           "record kind %0d lba %0d handle %0d out of LBA order, op %0d (handle %0d kind %0d) is next",
           rec.kind,
           x,
           rec.handle,
           e,
           ops[e].handle,
           ops[e].kind
           ));
      return;
    end
    if (ops[e].kind == OpExchange) begin
      if (rec.kind != CommitWrite) fail($sformatf("EXCHANGE lba %0d record kind %0d", x, rec.kind));
      if (rec.stream != StreamHost)
        fail($sformatf("EXCHANGE lba %0d record stream %0d", x, rec.stream));
      if (rec.fua != ops[e].fua) fail($sformatf("EXCHANGE lba %0d record fua %0d", x, rec.fua));
      slot_record(StreamHost, rec.new_ppa);
    end else begin
      if (rec.kind != CommitReloc) fail($sformatf("CAS lba %0d record kind %0d", x, rec.kind));
      if (c != ops[e].expect_ppa)
        fail($sformatf("CAS lba %0d landed with map %08h != expect %08h", x, c, ops[e].expect_ppa));
      if (rec.stream != ops[e].stream)
        fail($sformatf("CAS lba %0d record stream %0d, request %0d", x, rec.stream, ops[e].stream));
      if (ops[e].kind == OpCasUnc) begin
        if (rec.new_ppa != PpaUncorrectable)
          fail($sformatf("CAS uncorrectable lba %0d new_ppa %08h", x, rec.new_ppa));
      end else begin
        slot_record(ops[e].stream, rec.new_ppa);
      end
      landed_cas++;
    end
    if (rec.old_ppa != c)
      fail($sformatf("record lba %0d old_ppa %08h, expected %08h", x, rec.old_ppa, c));
    take_op_seq(rec.seq, ops[e].accept_cycle, ops[e].kind == OpCas && ops[e].room_low,
                $sformatf("op %0d lba %0d", e, x));
    if (base > 0) begin
      if (ops[e].kind != OpCas || !ops[e].room_low)
        fail($sformatf("op %0d lba %0d (kind %0d) landed ahead of a waiting trim on its LBA with journal room",
                       e, x, ops[e].kind));
      foreach (passed[i])
      if (trims[passed[i]].seq_known && trims[passed[i]].seq <= rec.seq)
        fail($sformatf("trim cmd %0d took seq %0d, not above relocation seq %0d that passed it on lba %0d",
                       trims[passed[i]].cmd, trims[passed[i]].seq, rec.seq, x));
      cas_past_trim_lba++;
    end
    ops[e].resolved = 1;
    ops[e].exp_landed = 1;
    ops[e].exp_old = c;
    ops[e].exp_new = rec.new_ppa;
    ops[e].exp_seq = rec.seq;
    pre_trim.delete(x);
    set_cur(x, rec.new_ppa);
    if (ops[e].rsp_seen) check_rsp(e);
    retire_op(e);
    chain_remove(x, base);
    advance(x);
  endfunction

  function automatic void process_rsp(int issuer, map_rsp_t r);
    int n;
    longint lat;
    if (issuer == 0) begin
      n = host_id_op[r.id];
      host_id_op[r.id] = -1;
    end else begin
      n = gc_id_op[r.id];
      gc_id_op[r.id] = -1;
    end
    if (n < 0 || !ops.exists(n)) begin
      fail($sformatf("%s response id %0d with no op outstanding", issuer == 0 ? "host" : "GC", r.id
           ));
      return;
    end
    if (issuer == 0) host_out--;
    else gc_out--;
    rsp_count++;
    lat = cyc - ops[n].accept_cycle;
    if (lat > max_latency) max_latency = lat;
    if (measure_on && lat > measure_max_latency) measure_max_latency = lat;
    if (check_hit_latency && measure_on && lat > HitLimit)
      fail($sformatf("response to op %0d on a resident line took %0d cycles", n, lat));
    if (ops[n].tag == MissTag) begin
      timed_misses++;
      if (lat > timed_miss_max_latency) timed_miss_max_latency = lat;
      if (lat > MissLimit)
        fail($sformatf("miss op %0d under a read-hit stream answered after %0d cycles", n, lat));
    end
    ops[n].rsp_seen = 1;
    ops[n].rsp = r;
    trace(ops[n].lba, $sformatf(
          "response op %0d kind %0d landed %0d old %08h new %08h seq %0d",
          n,
          ops[n].kind,
          r.landed,
          r.old_ppa,
          r.new_ppa,
          r.seq
          ));
    if (ops[n].resolved) begin
      check_rsp(n);
      retire_op(n);
    end else if (ops[n].kind == OpCas || ops[n].kind == OpCasUnc) begin
      ops[n].trim_after_rsp = trim_after(ops[n].lba, n);
      advance(ops[n].lba);
    end
  endfunction

  function automatic void accept_op(int n);
    longint x = longint'(ops[n].lba);
    ops[n].accept_cycle = cyc;
    ops[n].room_low = !jrnl_room;
    ops_accepted++;
    if (ops[n].kind == OpCas || ops[n].kind == OpCasUnc)
      for (int w = 0; w < TrimWindows; w++)
      if (trim_win[w].active && ops[n].lba >= trim_win[w].cursor && ops[n].lba <= trim_win[w].last)
        cas_in_window++;
    trace(x, $sformatf(
          "accept op %0d kind %0d expect %08h handle %0d",
          n,
          ops[n].kind,
          ops[n].expect_ppa,
          ops[n].handle
          ));
    chain[x].push_back(n);
    chained++;
    advance(x);
  endfunction

  function automatic void accept_trim(int t);
    trims[t].accepted = 1;
    trims[t].accept_cycle = cyc;
    trims[t].pending = trims[t].count;
    trim_unassigned.push_back(t);
    unmap_walked += trims[t].count;
    if (trace_trims)
      $display(
          "[%0d] trim %0d accepted cmd %0d lba %0d count %0d",
          cyc,
          t,
          trims[t].cmd,
          trims[t].lba,
          trims[t].count
      );
    if (trace_lba >= trims[t].lba && trace_lba < trims[t].lba + trims[t].count)
      trace(trace_lba, $sformatf("trim %0d accepted", t));
    for (int i = 0; i < trims[t].count; i++) begin
      longint x = longint'(trims[t].lba) + i;
      chain[x].push_back(-(t + 1));
      chained++;
      advance(x);
    end
  endfunction

  function automatic void trim_done_seen(int cmd);
    int t = trim_by_cmd[cmd];
    if (t < 0) begin
      fail($sformatf("trim_done for cmd %0d with no trim outstanding", cmd));
      return;
    end
    trim_by_cmd[cmd] = -1;
    trims_out--;
    if (trace_trims) $display("[%0d] trim %0d cmd %0d done", cyc, t, cmd);
    assign_trims_through(t);
    trims[t].done = 1;
    foreach (walking[i])
    if (walking[i] == t) begin
      walking.delete(i);
      break;
    end
  endfunction

  // Intake rule: hold a host op whose LBA is in the unwalked part of a trim
  function automatic bit host_blocked(longint x);
    if (gc_pres >= 0 && longint'(ops[gc_pres].lba) == x) return 1;
    if (set_pres >= 0 && longint'(ops[set_pres].lba) == x) return 1;
    foreach (trim_by_cmd[c]) begin
      int t = trim_by_cmd[c];
      bit clear = 0;
      if (t < 0) continue;
      if (x < longint'(trims[t].lba) || x >= longint'(trims[t].lba) + trims[t].count) continue;
      if (!trims[t].accepted) return 1;
      // Once the window has been seen and has closed, every UNMAP of the trim has issued
      clear = trims[t].win_seen;
      for (int w = 0; w < TrimWindows; w++)
      if (trim_win[w].active && trim_win[w].last == trims[t].lba + trims[t].count - 1)
        clear = x < longint'(trim_win[w].cursor);
      if (!clear) return 1;
    end
    return 0;
  endfunction

  function automatic longint pick_lba();
    longint x;
    if (thrash_lines > 0)
      return lba_base + longint'(rnd(
          thrash_lines
      )) * MapCacheSets * MapLineEntries + rnd(
          MapLineEntries
      );
    if (hot_range > 0 && chance(hot_pct)) x = lba_base + (longint'($urandom) % hot_range);
    else x = lba_base + (longint'({$urandom, $urandom}) & 64'h7fff_ffff_ffff) % lba_range;
    if (line_stride > 1) x = x - (x % line_stride);
    return x;
  endfunction

  function automatic int alloc_id(int issuer);
    for (int k = 0; k < 8; k++) begin
      int i = rnd(issuer == 0 ? HostIds : GcIds);
      if (issuer == 0 && host_id_op[i] < 0) return i;
      if (issuer == 1 && gc_id_op[i] < 0) return i;
    end
    for (int i = 0; i < 256; i++) begin
      if (issuer == 0 && host_id_op[i] < 0) return i;
      if (issuer == 1 && gc_id_op[i] < 0) return i;
    end
    return -1;
  endfunction

  function automatic int new_op(tb_op_e kind, int issuer, longint x, ppa_t expect_ppa,
                                stream_e stream, int tag);
    int  n;
    int  id;
    op_t o;
    n = op_serial;
    op_serial = op_serial + 1;
    id = alloc_id(issuer);
    if (id < 0) return -1;
    o = '{kind: OpRead, stream: StreamHost, default: 0};
    o.kind = kind;
    o.issuer = issuer;
    o.lba = lba_t'(x);
    o.expect_ppa = expect_ppa;
    o.stream = stream;
    handle_serial++;
    o.handle = handle_serial;
    o.fua = (kind == OpExchange) && chance(fua_pct);
    o.id = id;
    o.tag = tag;
    ops[n] = o;
    if (issuer == 0) begin
      host_id_op[id] = n;
      host_out++;
    end else begin
      gc_id_op[id] = n;
      gc_out++;
    end
    return n;
  endfunction

  function automatic map_req_t req_of(int n);
    map_req_t r;
    r.op = (ops[n].kind == OpRead) ? MapRead : (ops[n].kind == OpExchange) ? MapExchange :
           (ops[n].kind == OpCas) ? MapCas : MapCasUncorrectable;
    r.lba = ops[n].lba;
    r.expect_ppa = (ops[n].kind == OpCas || ops[n].kind == OpCasUnc) ? ops[n].expect_ppa : ppa_t'($urandom);
    r.stream = ops[n].stream;
    r.handle = ops[n].handle;
    r.fua = ops[n].fua;
    r.id = MapReqIdWidth'(ops[n].id);
    return r;
  endfunction

  function automatic ppa_t gc_expect(longint x);
    ppa_t c = get_cur(x);
    int   r = rnd(100);
    if (real_ppa(c) && r >= stale_pct) return c;
    if (prev_val.exists(x) && real_ppa(prev_val[x]) && r < stale_pct / 2 + 1) return prev_val[x];
    return 32'h9000_0000 | ppa_t'($urandom % 32'h0fff_ffff);
  endfunction

  // Stimulus for the next cycle
  function automatic void drive_trim();
    directed_t d;
    int t;
    longint x;
    int count;
    int cmd = -1;
    if (trim_pres >= 0) return;
    if (dir_trim.size() != 0) begin
      d = dir_trim[0];
      if (host_accepts < d.wait_host) return;
      x = d.lba;
      count = d.count;
    end else begin
      if (!gen_on || all_reads || !chance(trim_pct) || trims_out >= 12) return;
      x = pick_lba();
      count = chance(trim_big_pct) ? 1 + rnd(trim_big_max) : rnd(trim_max + 1);
      if (x + count > lba_base + lba_range) count = int'(lba_base + lba_range - x);
    end
    for (int c = 0; c < CmdSlots; c++)
    if (trim_by_cmd[c] < 0) begin
      cmd = c;
      break;
    end
    if (cmd < 0) return;
    foreach (trim_by_cmd[c])
    if (trim_by_cmd[c] >= 0 && trims[trim_by_cmd[c]].lba + trims[trim_by_cmd[c]].count == x + count)
      return;
    if (host_pres >= 0 && longint'(ops[host_pres].lba) >= x && longint'(ops[host_pres].lba) < x + count)
      return;
    if (set_pres >= 0 && longint'(ops[set_pres].lba) >= x && longint'(ops[set_pres].lba) < x + count)
      return;
    if (dir_trim.size() != 0) void'(dir_trim.pop_front());
    t = trims.size();
    trims.push_back('{lba: lba_t'(x), count: count, cmd: cmd, accepted: 0, accept_cycle: 0,
                    seq_known: 0, seq: 0, done: 0, pending: 0, win_seen: 0, rec_seen: 0, rec_cycle: 0});
    trim_by_cmd[cmd] = t;
    trims_out++;
    trim_pres = t;
    trim_req_valid <= 1'b1;
    trim_req <= '{lba: lba_t'(x), count: CountWidth'(count), cmd_id: CmdIdWidth'(cmd)};
  endfunction

  function automatic void drive_host();
    directed_t d;
    tb_op_e kind;
    longint x;
    int n;
    int tag = 0;
    if (host_pres >= 0) return;
    if (dir_host.size() != 0) begin
      d = dir_host[0];
      kind = d.kind;
      x = d.lba;
      tag = d.tag;
    end else begin
      if (!gen_on || !chance(host_pct) || host_out >= host_max) return;
      kind = (all_reads || chance(read_pct)) ? OpRead : OpExchange;
      x = pick_lba();
    end
    if (host_blocked(x)) return;
    n = new_op(kind, 0, x, '0, stream_e'(rnd(NumStreams)), tag);
    if (n < 0) return;
    if (dir_host.size() != 0) void'(dir_host.pop_front());
    host_pres = n;
    host_req_valid <= 1'b1;
    host_req <= req_of(n);
  endfunction

  function automatic void drive_gc();
    directed_t d;
    tb_op_e kind;
    longint x;
    ppa_t expect_ppa;
    stream_e stream;
    int n;
    int tag = 0;
    if (gc_pres >= 0) return;
    if (dir_gc.size() != 0) begin
      d = dir_gc[0];
      if (host_accepts < d.wait_host) return;
      kind = d.kind;
      x = d.lba;
      expect_ppa = d.expect_ppa;
      stream = d.stream;
      tag = d.tag;
    end else begin
      if (!gen_on || all_reads || !chance(gc_pct) || gc_out >= gc_max) return;
      x = pick_lba();
      kind = chance(unc_pct) ? OpCasUnc : OpCas;
      expect_ppa = gc_expect(x);
      stream = chance(70) ? StreamGc : StreamCold;
    end
    if (host_pres >= 0 && longint'(ops[host_pres].lba) == x) return;
    if (set_pres >= 0 && longint'(ops[set_pres].lba) == x) return;
    n = new_op(kind, 1, x, expect_ppa, stream, tag);
    if (n < 0) return;
    if (dir_gc.size() != 0) void'(dir_gc.pop_front());
    gc_pres = n;
    gc_req_valid <= 1'b1;
    gc_req <= req_of(n);
  endfunction

  function automatic void drive_set();
    longint x;
    int n;
    op_t o;
    if (set_pres >= 0 || !gen_on || !chance(set_pct) || sets_accepted - sets_done >= 48) return;
    x = pick_lba();
    if (host_blocked(x)) return;
    if (host_pres >= 0 && longint'(ops[host_pres].lba) == x) return;
    n = op_serial++;
    o = '{kind: OpSet, stream: StreamHost, default: 0};
    o.issuer = 2;
    o.lba = lba_t'(x);
    case (rnd(10))
      0: o.expect_ppa = PpaUnmapped;
      1: o.expect_ppa = PpaUncorrectable;
      default: o.expect_ppa = 32'ha000_0000 | ppa_t'($urandom % 32'h00ff_ffff);
    endcase
    ops[n] = o;
    set_pres = n;
    set_req_valid <= 1'b1;
    set_req <= '{lba: o.lba, ppa: o.expect_ppa};
  endfunction

  function automatic void request_clean(longint first, longint last);
    clean_first = first;
    clean_last = last;
    clean_busy = 1;
    clean_writes = 0;
    clean_writes_outside = 0;
    clean_req_valid <= 1'b1;
    clean_req <= '{first: lba_t'(first), last: lba_t'(last)};
  endfunction

  function automatic void drive_clean();
    longint first;
    longint last;
    if (clean_busy || clean_gap <= 0 || !gen_on || cyc < clean_next) return;
    if (clean_sub_range && chance(50)) begin
      first = lba_base + rnd(int'(lba_range));
      last  = first + rnd(int'(lba_range));
      if (last >= lba_base + lba_range) last = lba_base + lba_range - 1;
    end else begin
      first = 0;
      last  = lba_count - 1;
    end
    request_clean(first, last);
  endfunction

  // Entries whose value is settled when the clean is accepted must read that value or a later one when it is done
  // The reference applies a SET, and a trim of an entry that holds no unit, when it is accepted. Such entries are
  // settled only once every SET up to theirs is done and the trim has finished, so they are left out.
  function automatic void clean_accepted();
    longint trim_first[$];
    longint trim_end[$];
    clean_accept_cycle = cyc;
    snap.delete();
    foreach (trim_by_cmd[c])
    if (trim_by_cmd[c] >= 0) begin
      trim_first.push_back(trims[trim_by_cmd[c]].lba);
      trim_end.push_back(longint'(trims[trim_by_cmd[c]].lba) + trims[trim_by_cmd[c]].count);
    end
    foreach (cur[x]) begin
      bit settled = x >= clean_first && x <= clean_last && !chain.exists(x) && history.exists(x);
      if (set_cycle.exists(x) && set_cycle[x] >= sets_idle_cycle) settled = 0;
      foreach (trim_first[i]) if (x >= trim_first[i] && x < trim_end[i]) settled = 0;
      if (settled) snap[x] = history[x].size() - 1;
    end
  endfunction

  function automatic void clean_finished();
    longint took = cyc - clean_accept_cycle;
    if (!clean_busy || clean_req_valid) fail("clean done with no clean accepted");
    if (took > clean_max_cycles) clean_max_cycles = took;
    foreach (snap[x]) begin
      ppa_t d = acked_entry(x);
      bit ok = 0;
      for (int k = snap[x]; k < history[x].size(); k++) if (history[x][k] == d) ok = 1;
      if (!ok)
        fail($sformatf(
             "after clean [%0d, %0d] acknowledged DRAM holds %08h for lba %0d, held %08h at the request",
             clean_first, clean_last, d, x, history[x][snap[x]]));
    end
    if (clean_quiet) begin
      foreach (cur[x])
      if (x >= clean_first && x <= clean_last && acked_entry(x) != cur[x])
        fail($sformatf("quiet clean left lba %0d at %08h in DRAM, cache holds %08h", x, acked_entry(x),
                       cur[x]));
      if (clean_writes_outside != 0)
        fail($sformatf("quiet clean wrote %0d lines outside [%0d, %0d]", clean_writes_outside, clean_first,
                       clean_last));
    end
    snap.delete();
    clean_busy = 0;
    cleans_done++;
    clean_next = cyc + clean_gap;
  endfunction

  function automatic void drive_room();
    if (room_hold_low) begin
      jrnl_room <= 1'b0;
    end else if (room_pct <= 0) begin
      jrnl_room <= 1'b1;
    end else if (jrnl_room) begin
      if (rnd(2000) < room_pct) jrnl_room <= 1'b0;
    end else if (rnd(100) < 5) begin
      jrnl_room <= 1'b1;
    end
  endfunction

  function automatic void check_oldest_trim();
    bit any = 0;
    seq_t oldest = '1;
    foreach (walking[i]) begin
      any = 1;
      if (trims[walking[i]].seq < oldest) oldest = trims[walking[i]].seq;
    end
    if (trim_oldest_valid !== any)
      fail($sformatf("oldest walking trim valid %b, %0d trims walking", trim_oldest_valid, walking.size()));
    else if (any && trim_oldest_seq != oldest)
      fail($sformatf("oldest walking trim seq %0d, expected %0d", trim_oldest_seq, oldest));
  endfunction

  function automatic void trim_record_seen();
    int t;
    trim_recs++;
    if (!jrnl_room) fail("trim took its sequence number while the journal had no room");
    if (trim_unassigned.size() == 0) begin
      fail($sformatf("trim record lba %0d seq %0d with no trim waiting", trim_rec.lba, trim_rec.seq));
      return;
    end
    t = trim_unassigned[0];
    if (trim_rec.lba != trims[t].lba || trim_rec.count != CountWidth'(trims[t].count))
      fail($sformatf("trim record lba %0d count %0d, next trim is lba %0d count %0d", trim_rec.lba,
                     trim_rec.count, trims[t].lba, trims[t].count));
    if (trim_rec.seq != next_seq)
      fail($sformatf("trim record seq %0d, next sequence is %0d", trim_rec.seq, next_seq));
    assign_trims_through(t);
    trims[t].rec_seen = 1;
    trims[t].rec_cycle = cyc;
    walking.push_back(t);
  endfunction

  function automatic void drive_slots();
    for (int s = 0; s < NumStreams; s++) begin
      int lagged;
      if (hold_state[s] == 0 && slot_q[s].size() < slot_cap[s] && chance(refill_pct)) begin
        slot_serial[s]++;
        slot_q[s].push_back(ppa_t'((s + 1) << 28) | ppa_t'(slot_serial[s]));
      end
      if (vary_cap && chance(2)) slot_cap[s] = rnd(slot_cap_max + 1);
      avail_hist[s][2] = avail_hist[s][1];
      avail_hist[s][1] = avail_hist[s][0];
      avail_hist[s][0] = slot_q[s].size();
      lagged = avail_hist[s][count_lag];
      slot_count[s] <= SlotCountWidth'(lagged > 63 ? 63 : lagged);
      slot_ppa[s]   <= (slot_q[s].size() != 0) ? slot_q[s][0] : (32'hdead_0000 | s);

      // Pad under hold: raise, wait for slot_busy low, drop some slots, release
      case (hold_state[s])
        0:
        if (gen_on && hold_rate > 0 && rnd(10000) < hold_rate) begin
          hold_state[s] = 1;
          hold_since[s] = cyc;
          holds++;
          slot_hold[s] <= 1'b1;
        end
        1:
        if (cyc == hold_since[s] + 1 && slot_busy[s]) begin
          holds_busy++;
        end else if (cyc > hold_since[s] && !slot_busy[s]) begin
          int pad = rnd(4);
          while (pad > 0 && slot_q[s].size() != 0) begin
            void'(slot_q[s].pop_front());
            pad--;
          end
          hold_state[s] = 2;
          hold_timer[s] = 3 + rnd(20);
        end else if (cyc - hold_since[s] > 20000) begin
          fail($sformatf("slot_busy of stream %0d stayed high 20000 cycles under hold", s));
          hold_state[s] = 2;
        end
        2: begin
          hold_timer[s]--;
          if (hold_timer[s] <= 0) begin
            hold_state[s] = 0;
            slot_hold[s] <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  endfunction

  // DRAM client port
  function automatic bit overlaps(longint a0, int len0, longint a1, int len1);
    return a0 < a1 + (len1 + 1) * 32 && a1 < a0 + (len0 + 1) * 32;
  endfunction

  function automatic void dram_accept(dram_req_t r);
    longint a = longint'(r.addr);
    longint top = longint'(map_base) + ((lba_count * 4 + 63) / 64) * 64;
    if (a[4:0] != 0) fail($sformatf("DRAM request address %010h not 32-byte aligned", a));
    if (a < longint'(map_base) || a + (r.len + 1) * 32 > top)
      fail($sformatf("DRAM request %010h len %0d outside the map table", a, r.len));
    if (r.write) begin
      dram_writes++;
      if (clean_busy) begin
        longint line_first = (a - longint'(map_base)) / 4;
        clean_writes++;
        if (line_first + 15 < clean_first || line_first > clean_last) clean_writes_outside++;
      end
      if (int'(r.id) > wb_max_id) wb_max_id = int'(r.id);
      if (wr_data_q.size() + b_pend.size() + 1 > wb_peak)
        wb_peak = wr_data_q.size() + b_pend.size() + 1;
    end else begin
      dram_reads++;
    end
    if (r.write) begin
      if (wr_id_busy[r.id]) fail($sformatf("write-back id %0d reused while outstanding", r.id));
      wr_id_busy[r.id] = 1;
      foreach (wr_data_q[i])
      if (overlaps(a, r.len, wr_data_q[i].addr, wr_data_q[i].len))
        fail($sformatf("write-back %010h overlaps one still outstanding", a));
      foreach (b_pend[i])
      if (overlaps(a, r.len, b_pend[i].addr, b_pend[i].len))
        fail($sformatf("write-back %010h overlaps one still outstanding", a));
      wr_data_q.push_back('{addr: a, len: r.len, id: r.id, beats: 0, due: 0});
    end else begin
      if (rd_id_busy[r.id]) fail($sformatf("fill id %0d reused while outstanding", r.id));
      rd_id_busy[r.id] = 1;
      foreach (wr_data_q[i])
      if (overlaps(a, r.len, wr_data_q[i].addr, wr_data_q[i].len))
        fail($sformatf("fill %010h issued while a write-back of it awaits B", a));
      foreach (b_pend[i])
      if (overlaps(a, r.len, b_pend[i].addr, b_pend[i].len))
        fail($sformatf("fill %010h issued while a write-back of it awaits B", a));
      rd_pend.push_back('{addr: a, len: r.len, id: r.id,
                        due: cyc + dram_latency + rnd(dram_latency / 4 + 1)});
      fills_out++;
      if (fills_out > fills_peak) fills_peak = fills_out;
    end
  endfunction

  function automatic void dram_w_beat(axi_w_t w);
    longint a;
    logic [AxiDataWidth-1:0] beat;
    if (wr_data_q.size() == 0) begin
      fail("DRAM W beat with no write request accepted");
      return;
    end
    a = (wr_data_q[0].addr >> 5) + wr_data_q[0].beats;
    beat = mem.exists(a) ? mem[a] : '0;
    for (int i = 0; i < AxiStrbWidth; i++) if (w.strb[i]) beat[i*8+:8] = w.data[i*8+:8];
    mem[a] = beat;
    wbeats[wr_data_q[0].id].push_back(beat);
    if (w.last != (wr_data_q[0].beats == wr_data_q[0].len))
      fail($sformatf(
           "W last=%0d on beat %0d of a %0d-beat burst",
           w.last,
           wr_data_q[0].beats,
           wr_data_q[0].len + 1
           ));
    wr_data_q[0].beats++;
    if (wr_data_q[0].beats > wr_data_q[0].len) begin
      dram_wr_t b = wr_data_q.pop_front();
      b.due = cyc + b_latency + rnd(b_latency / 4 + 1);
      b_pend.push_back(b);
    end
  endfunction

  function automatic void drive_dram();
    dram_req_ready <= !chance(req_stall_pct);
    dram_w_ready   <= !chance(w_stall_pct);

    // Read data, bursts of different ids out of order and, when enabled, interleaved beat by beat
    dram_r_valid   <= 1'b0;
    if (rd_active.size() == 0 || (rd_active.size() < 4 && chance(r_interleave_pct))) begin
      int pick = -1;
      int seen = 0;
      foreach (rd_pend[i])
      if (rd_pend[i].due <= cyc) begin
        seen++;
        if (rnd(seen) == 0) pick = i;
      end
      if (pick >= 0) begin
        rd_active.push_back(rd_pend[pick]);
        rd_active_beat.push_back(0);
        rd_pend.delete(pick);
      end
    end
    if (rd_active.size() != 0 && !chance(r_gap_pct)) begin
      int k = (r_interleave_pct > 0) ? rnd(rd_active.size()) : 0;
      longint a = (rd_active[k].addr >> 5) + rd_active_beat[k];
      axi_r_t r;
      r.id   = AxiIdWidth'(rd_active[k].id);
      r.data = mem.exists(a) ? mem[a] : '0;
      r.resp = 2'b00;
      r.last = (rd_active_beat[k] == rd_active[k].len);
      dram_r_valid <= 1'b1;
      dram_r <= r;
      rd_active_beat[k]++;
      if (r.last) begin
        rd_id_busy[rd_active[k].id] = 0;
        fills_out--;
        rd_active.delete(k);
        rd_active_beat.delete(k);
      end
    end

    dram_b_valid <= 1'b0;
    foreach (b_pend[i])
    if (b_pend[i].due <= cyc) begin
      dram_b_valid <= 1'b1;
      dram_b <= '{id: AxiIdWidth'(b_pend[i].id), resp: 2'b00};
      wr_id_busy[b_pend[i].id] = 0;
      foreach (wbeats[b_pend[i].id][k]) mem_acked[(b_pend[i].addr >> 5) + k] = wbeats[b_pend[i].id][k];
      wbeats.delete(b_pend[i].id);
      b_pend.delete(i);
      break;
    end
  endfunction

  function automatic void drive_credits();
    for (int i = 0; i < credit_wait.size(); i++) begin
      credit_wait[i]--;
      if (credit_wait[i] <= 0) begin
        credit_ready++;
        credit_wait.delete(i);
        i--;
      end
    end
    if (credit_ready > 0) begin
      credit_ready--;
      rec_credit <= 1'b1;
    end else begin
      rec_credit <= 1'b0;
    end
  endfunction

  function automatic void check_windows();
    int active = 0;
    for (int w = 0; w < TrimWindows; w++) begin
      if (trim_win[w].active) begin
        int owner = -1;
        active++;
        foreach (trim_by_cmd[c])
        if (trim_by_cmd[c] >= 0 && trims[trim_by_cmd[c]].accepted && trims[trim_by_cmd[c]].count > 0 &&
              trims[trim_by_cmd[c]].lba + trims[trim_by_cmd[c]].count - 1 == trim_win[w].last)
          owner = trim_by_cmd[c];
        if (owner < 0)
          fail($sformatf(
               "trim window %0d active (last %0d) with no accepted trim ending there",
               w,
               trim_win[w].last
               ));
        else if (trim_win[w].cursor < trims[owner].lba || longint'(trim_win[w].cursor) > longint'(trim_win[w].last) + 1)
          fail($sformatf(
               "trim window %0d cursor %0d outside [%0d, %0d]",
               w,
               trim_win[w].cursor,
               trims[owner].lba,
               trim_win[w].last
               ));
        if (owner >= 0) trims[owner].win_seen = 1;
        if (win_prev[w].active && win_prev[w].last == trim_win[w].last && trim_win[w].cursor < win_prev[w].cursor)
          fail($sformatf(
               "trim window %0d cursor went back from %0d to %0d",
               w,
               win_prev[w].cursor,
               trim_win[w].cursor
               ));
      end
      win_prev[w] = '{
          active: trim_win[w].active,
          last: trim_win[w].last,
          cursor: trim_win[w].cursor
      };
    end
    if (active > TrimWindows) fail("more trim windows active than allowed");

    // A trim long enough not to finish its walk within two cycles must show its window by then
    foreach (trim_by_cmd[c]) begin
      int t = trim_by_cmd[c];
      if (t >= 0 && trims[t].accepted && trims[t].accept_cycle == cyc - 2 && trims[t].count >= 32 && !trims[t].win_seen)
        fail($sformatf(
             "trim cmd %0d (lba %0d count %0d) accepted with no window exported",
             trims[t].cmd,
             trims[t].lba,
             trims[t].count
             ));
    end
  endfunction

  function automatic void clear_after_reset();
    longint keys[$];
    ops.delete();
    chain.delete();
    chained = 0;
    stat_hits = 0;
    stat_misses = 0;
    stat_reloc_landed = 0;
    stat_reloc_discarded = 0;
    ops_accepted = 0;
    unmap_walked = 0;
    landed_cas = 0;
    discarded_cas = 0;
    pre_trim.delete();
    trim_unassigned.delete();
    foreach (trim_by_cmd[c]) trim_by_cmd[c] = -1;
    foreach (host_id_op[i]) host_id_op[i] = -1;
    foreach (gc_id_op[i]) gc_id_op[i] = -1;
    host_out = 0;
    gc_out = 0;
    trims_out = 0;
    host_pres = -1;
    gc_pres = -1;
    trim_pres = -1;
    set_pres = -1;
    sets_accepted = 0;
    sets_done = 0;
    walking.delete();
    set_cycle.delete();
    sets_idle_cycle = 0;
    clean_busy = 0;
    snap.delete();
    wbeats.delete();
    dir_host.delete();
    dir_gc.delete();
    dir_trim.delete();
    for (int s = 0; s < NumStreams; s++) begin
      popped_q[s].delete();
      recnew_q[s].delete();
      hold_state[s] = 0;
      for (int k = 0; k < 3; k++) avail_hist[s][k] = 0;
    end
    credit_wait.delete();
    credit_ready = 0;
    rec_out = 0;
    rd_pend.delete();
    wr_data_q.delete();
    b_pend.delete();
    rd_active.delete();
    rd_active_beat.delete();
    foreach (rd_id_busy[i]) rd_id_busy[i] = 0;
    foreach (wr_id_busy[i]) wr_id_busy[i] = 0;
    fills_out = 0;
    next_seq = 1;
    last_seq_cur = 0;
    max_assigned_trim_accept = 0;
    foreach (trims[t]) if (!trims[t].done) trims[t].accepted = 0;
    foreach (win_prev[w]) win_prev[w] = '{default: 0};

    // What survived in DRAM becomes the reference, provided every entry is one the LBA has held
    mem_acked = mem;
    foreach (cur[x]) keys.push_back(x);
    foreach (keys[i]) begin
      longint x = keys[i];
      ppa_t d = dram_entry(x);
      bit known = (d == PpaUnmapped);
      if (keep_history && history.exists(x))
        for (int k = 0; k < history[x].size(); k++) if (history[x][k] == d) known = 1;
      if (keep_history && !known)
        fail($sformatf("after reset DRAM holds %08h for lba %0d, never a value of it", d, x));
      cur[x] = d;
    end
  endfunction

  // Cycle process
  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      if (cyc > 2 && (host_req_ready || gc_req_ready || trim_req_ready)) ready_in_reset++;
      if (cyc > 2 && (dram_req_valid || dram_w_valid || commit_valid || host_rsp_valid || gc_rsp_valid || trim_done_valid || |slot_pop ||
                      trim_rec_valid || unc_rec_valid || set_done || clean_done))
        fail("a valid output is high in reset");
      host_req_valid <= 1'b0;
      gc_req_valid <= 1'b0;
      trim_req_valid <= 1'b0;
      set_req_valid <= 1'b0;
      clean_req_valid <= 1'b0;
      dram_r_valid <= 1'b0;
      dram_b_valid <= 1'b0;
      rec_credit <= 1'b0;
      slot_hold <= '0;
      if (reset_cycles > 0) reset_cycles--;
      if (reset_cycles == 1) begin
        reset_cycles = 0;
        rst_n <= 1'b1;
        reset_trace = 12;
        if (first_op_after_reset) begin
          int n;
          n = new_op(OpRead, 0, lba_base, '0, StreamHost, 0);
          $display("[%0d] first op after reset: READ lba %0d id %0d", cyc, lba_base, ops[n].id);
          host_pres = n;
          host_req_valid <= 1'b1;
          host_req <= req_of(n);
          first_op_after_reset = 0;
        end
      end
    end else if (reset_request) begin
      reset_request = 0;
      rst_n <= 1'b0;
      clear_after_reset();
      reset_cycles = 5;
    end else begin
      // Control outputs known
      if ($isunknown(
              {
                host_req_ready,
                gc_req_ready,
                trim_req_ready,
                host_rsp_valid,
                gc_rsp_valid,
                trim_done_valid,
                slot_pop,
                slot_busy,
                commit_valid,
                dram_req_valid,
                dram_w_valid
              }
          ))
        fail($sformatf(
             "control output unknown: ready %b%b%b rsp %b%b done %b pop %b busy %b commit %b dram %b%b",
             host_req_ready,
             gc_req_ready,
             trim_req_ready,
             host_rsp_valid,
             gc_rsp_valid,
             trim_done_valid,
             slot_pop,
             slot_busy,
             commit_valid,
             dram_req_valid,
             dram_w_valid
             ));
      if ((host_rsp_valid && $isunknown(
              host_rsp
          )) || (gc_rsp_valid && $isunknown(
              gc_rsp
          )) || (commit_valid && $isunknown(
              commit
          )) || (dram_req_valid && $isunknown(
              dram_req
          )) || (trim_done_valid && $isunknown(
              trim_done_cmd
          )))
        fail("payload unknown while its valid is high");
      if (reset_trace > 0) begin
        reset_trace--;
        $display("[%0d] after reset: host valid %0d ready %0d rsp %0d id %0d", cyc, host_req_valid,
                 host_req_ready, host_rsp_valid, host_rsp.id);
      end

      if (seq_cur < last_seq_cur)
        fail($sformatf("seq_cur_o went back from %0d to %0d", last_seq_cur, seq_cur));
      last_seq_cur = seq_cur;
      if ($isunknown({trim_rec_valid, unc_rec_valid, set_req_ready, set_done, set_idle, clean_req_ready,
                      clean_done, trim_oldest_valid}))
        fail("a durability port control output is unknown");
      if (set_idle !== (sets_accepted == sets_done))
        fail($sformatf("set_idle %b with %0d SETs accepted and %0d done", set_idle, sets_accepted, sets_done));
      if (sets_accepted == sets_done) sets_idle_cycle = cyc;
      if (!jrnl_room) room_low_cycles++;
      if (gc_req_valid && gc_req_ready && gc_req.op == MapCasUncorrectable && !jrnl_room)
        fail("uncorrectable CAS accepted while the journal had no room");

      // Credit consumed this edge
      if (rec_credit) rec_out--;

      // DRAM port
      if (dram_w_valid && dram_w_ready && wr_data_q.size() == 0) w_with_request++;
      if (dram_req_valid && dram_req_ready) dram_accept(dram_req);
      if (dram_w_valid && dram_w_ready) dram_w_beat(dram_w);

      // Slot pops and hold rules
      for (int s = 0; s < NumStreams; s++) begin
        if (slot_pop[s]) begin
          if (hold_state[s] == 2)
            fail($sformatf("stream %0d popped after slot_busy fell under hold", s));
          slot_popped(s);
        end
        if (hold_state[s] == 2 && slot_busy[s] && slot_hold[s])
          fail($sformatf("stream %0d reserved a slot under hold", s));
      end

      // Acceptances, GC ahead of host and trim within a cycle
      if (gc_req_valid && gc_req_ready) begin
        accept_op(gc_pres);
        gc_pres = -1;
        gc_req_valid <= 1'b0;
      end
      if (host_req_valid && host_req_ready) begin
        foreach (trim_by_cmd[c])
        if (trim_by_cmd[c] >= 0 && trims[trim_by_cmd[c]].accepted && ops[host_pres].lba >= trims[trim_by_cmd[c]].lba &&
              longint'(ops[host_pres].lba) < longint'(trims[trim_by_cmd[c]].lba) + trims[trim_by_cmd[c]].count)
          host_behind_trim++;
        accept_op(host_pres);
        host_accepts++;
        if (measure_on) measure_accepts++;
        host_pres = -1;
        host_req_valid <= 1'b0;
      end
      if (measure_on && host_req_valid) measure_cycles++;
      if (trim_req_valid && trim_req_ready) begin
        accept_trim(trim_pres);
        trim_pres = -1;
        trim_req_valid <= 1'b0;
      end
      if (set_req_valid && set_req_ready) begin
        set_cycle[longint'(ops[set_pres].lba)] = cyc;
        accept_op(set_pres);
        sets_accepted++;
        set_pres = -1;
        set_req_valid <= 1'b0;
      end
      if (clean_req_valid && clean_req_ready) begin
        clean_accepted();
        clean_req_valid <= 1'b0;
      end

      // Outputs
      check_windows();
      if (unc_rec_valid) begin
        unc_recs++;
        if (!(commit_valid && commit.kind == CommitReloc && commit.new_ppa == PpaUncorrectable &&
              commit.lba == unc_rec.lba && commit.seq == unc_rec.seq))
          fail($sformatf("uncorrectable record lba %0d seq %0d with no matching commit record", unc_rec.lba,
                         unc_rec.seq));
      end else if (commit_valid && commit.kind == CommitReloc && commit.new_ppa == PpaUncorrectable) begin
        fail($sformatf("uncorrectable commit lba %0d seq %0d with no journal record", commit.lba, commit.seq));
      end
      if (commit_valid) begin
        rec_out++;
        if (rec_out > rec_out_peak) rec_out_peak = rec_out;
        if (rec_out > int'(RecQueueDepth))
          fail($sformatf("%0d records outstanding against %0d credits", rec_out, RecQueueDepth));
        credit_wait.push_back(1 + rnd(credit_delay));
        process_record(commit);
      end
      if (host_rsp_valid) process_rsp(0, host_rsp);
      if (gc_rsp_valid) process_rsp(1, gc_rsp);
      if (trim_done_valid) trim_done_seen(int'(trim_done_cmd));
      check_oldest_trim();
      if (trim_rec_valid) trim_record_seen();
      if (set_done) sets_done++;
      if (clean_done) clean_finished();
      stat_hits += stat[StatMapHits];
      stat_misses += stat[StatMapMisses];
      stat_reloc_landed += stat[StatRelocLanded];
      stat_reloc_discarded += stat[StatRelocDiscarded];
      if (measure_on) measure_misses += stat[StatMapMisses];
      for (int s = 0; s < NumStreams; s++) begin
        if (popped_q[s].size() != 0 && cyc - popped_q[s][0].cycle > 4)
          fail($sformatf("stream %0d slot popped with no record", s));
        if (recnew_q[s].size() != 0 && cyc - recnew_q[s][0].cycle > 4)
          fail($sformatf("stream %0d record with no slot pop", s));
      end

      // Next cycle
      drive_dram();
      drive_credits();
      drive_slots();
      drive_trim();
      drive_host();
      drive_gc();
      drive_set();
      drive_clean();
      drive_room();
    end
  end

  // Write-backs held behind an open write-back of the same line
  longint wb_same_line_waits;
  always @(posedge clk) begin
    if (rst_n && dut.u_cache.u_dram.wb_req_valid && dut.u_cache.u_dram.wb_blocked) wb_same_line_waits++;
  end

  // MSHR peak
  always @(posedge clk) begin
    if (rst_n && int'(dut.u_cache.mshr_used_q) > mshr_peak)
      mshr_peak = int'(dut.u_cache.mshr_used_q);
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing", cyc);
  end

  function automatic bit idle();
    return host_out == 0 && gc_out == 0 && trims_out == 0 && chained == 0 && rec_out == 0 && credit_wait.size() == 0 &&
           host_pres < 0 && gc_pres < 0 && trim_pres < 0 && dir_host.size() == 0 && dir_gc.size() == 0 &&
           dir_trim.size() == 0 && set_pres < 0 && sets_accepted == sets_done && !clean_busy;
  endfunction

  task automatic wait_cycles(longint n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    gen_on = 0;
    while (!idle()) @(negedge clk);
    wait_cycles(20);
  endtask

  task automatic preload(longint first, longint count, int pct);
    for (longint x = first; x < first + count; x++)
      if (chance(pct)) preload_entry(x, 32'h8000_0000 | ppa_t'(x[27:0]));
  endtask

  // Directed cases
  task automatic cas_race(int rounds);
    longint x;
    for (int i = 0; i < rounds; i++) begin
      // Host overwrite accepted first, then the GC CAS with the old expect
      x = lba_base + 4096 + i * 16 * 37;
      preload_entry(x, 32'h8100_0000 | ppa_t'(i));
      dir_host.push_back('{kind: OpExchange, lba: lba_t'(x), expect_ppa: 0, stream: StreamHost,
                         count: 0, wait_host: 0, tag: 0});
      dir_gc.push_back('{kind: OpCas, lba: lba_t'(x), expect_ppa: 32'h8100_0000 | ppa_t'(i),
                       stream: StreamGc, count: 0, wait_host: int'(host_accepts) + 1, tag: 1});
      while (dir_gc.size() != 0) @(negedge clk);
      wait_cycles(rnd(3));

      // CAS first, then the overwrite: the CAS lands
      x = x + 8;
      preload_entry(x, 32'h8200_0000 | ppa_t'(i));
      dir_gc.push_back('{kind: OpCas, lba: lba_t'(x), expect_ppa: 32'h8200_0000 | ppa_t'(i),
                       stream: StreamGc, count: 0, wait_host: 0, tag: 2});
      while (dir_gc.size() != 0 || gc_pres >= 0) @(negedge clk);
      dir_host.push_back('{kind: OpExchange, lba: lba_t'(x), expect_ppa: 0, stream: StreamGc,
                         count: 0, wait_host: 0, tag: 0});
      while (dir_host.size() != 0) @(negedge clk);
    end
  endtask

  task automatic cas_into_trim(int rounds);
    for (int i = 0; i < rounds; i++) begin
      longint first = lba_base + 200000 + i * 8192;
      int count = 4096;
      for (longint x = first; x < first + count; x++)
      preload_entry(x, 32'h8300_0000 | ppa_t'(x - first));
      dir_trim.push_back('{kind: OpRead, lba: lba_t'(first), expect_ppa: 0, stream: StreamHost,
                         count: count, wait_host: 0, tag: 0});
      while (dir_trim.size() != 0 || trim_pres >= 0) @(negedge clk);
      for (int k = 0; k < 24; k++) begin
        longint x = first + count - 1 - k * 7;
        dir_gc.push_back('{kind: (k % 5 == 0) ? OpCasUnc : OpCas, lba: lba_t'(x),
                         expect_ppa: 32'h8300_0000 | ppa_t'(x - first), stream: StreamGc,
                         count: 0, wait_host: 0, tag: 3});
      end
      while (dir_gc.size() != 0) @(negedge clk);
    end
  endtask

  // Relocations inside a trim that waits for journal room land, and its walk then unmaps the units they landed on
  task automatic cas_past_waiting_trim(int rounds);
    for (int i = 0; i < rounds; i++) begin
      longint first = lba_base + 300000 + i * 8192;
      int count = 256;
      longint records_before;
      while (trims_out != 0) @(negedge clk);
      for (longint x = first; x < first + count; x++)
      preload_entry(x, 32'h8400_0000 | ppa_t'(x - first));
      room_hold_low = 1;
      wait_cycles(2);
      records_before = trim_recs;
      dir_trim.push_back('{kind: OpRead, lba: lba_t'(first), expect_ppa: 0, stream: StreamHost,
                         count: count, wait_host: 0, tag: 0});
      while (dir_trim.size() != 0 || trim_pres >= 0) @(negedge clk);
      for (int k = 0; k < 16; k++) begin
        longint x = first + k * 13;
        dir_gc.push_back(dir_op(OpCas, x, 32'h8400_0000 | ppa_t'(x - first), (k % 2 == 0) ? StreamGc : StreamCold,
                                0, 7));
      end
      while (dir_gc.size() != 0 || gc_pres >= 0 || gc_out != 0) @(negedge clk);
      if (trim_recs != records_before) fail("the waiting trim started while the journal had no room");
      room_hold_low = 0;
      while (trims_out != 0) @(negedge clk);
    end
  endtask

  function automatic directed_t dir_op(tb_op_e kind, longint x, ppa_t expect_ppa, stream_e stream,
                                       int wait_host, int tag);
    return
    '{
        kind: kind,
        lba: lba_t'(x),
        expect_ppa: expect_ppa,
        stream: stream,
        count: 0,
        wait_host: wait_host,
        tag: tag
    }
    ;
  endfunction

  // Back-to-back ops on one entry of a resident line: each must see the value the previous one wrote
  task automatic same_entry_rounds(int rounds);
    for (int i = 0; i < rounds; i++) begin
      longint x = lba_base + 16 * rnd(32) + rnd(16);
      ppa_t next_host = slot_q[StreamHost][0];
      ppa_t next_gc = slot_q[StreamGc][0];
      int accepts = int'(host_accepts);
      dir_host.push_back(dir_op(OpExchange, x, '0, StreamHost, 0, 0));
      dir_host.push_back(dir_op(OpRead, x, '0, StreamHost, 0, 0));
      dir_gc.push_back(dir_op(OpCas, x, next_host, StreamGc, accepts + 1, 4));
      dir_gc.push_back(dir_op(OpCas, x, next_gc, StreamGc, accepts + 1, 5));
      while (dir_gc.size() != 0 || dir_host.size() != 0) @(negedge clk);
      drain();
    end
  endtask

  task automatic quiet_clean(longint first, longint last);
    longint started = cyc;
    clean_quiet = 1;
    request_clean(first, last);
    while (clean_busy) begin
      @(negedge clk);
      if (cyc - started > 100000) begin
        fail("quiet clean did not finish in 100000 cycles");
        break;
      end
    end
    clean_quiet = 0;
  endtask

  task automatic warm_lines(longint first, longint lines);
    for (longint l = 0; l < lines; l++)
      dir_host.push_back('{kind: OpRead, lba: lba_t'(first + l * 16), expect_ppa: 0,
                         stream: StreamHost, count: 0, wait_host: 0, tag: 0});
    drain();
  endtask

  // Testbench state starts from known values even under a random start state
  function automatic void clear_counters();
    cyc = 0;
    errors = 0;
    op_serial = 0;
    handle_serial = 0;
    fills_peak = 0;
    mshr_peak = 0;
    rsp_count = 0;
    records = 0;
    max_latency = 0;
    measure_cycles = 0;
    measure_accepts = 0;
    measure_misses = 0;
    measure_max_latency = 0;
    timed_misses = 0;
    timed_miss_max_latency = 0;
    ready_in_reset = 0;
    reset_trace = 0;
    cas_in_window = 0;
    w_with_request = 0;
    host_behind_trim = 0;
    dram_reads = 0;
    dram_writes = 0;
    holds = 0;
    holds_busy = 0;
    rec_out_peak = 0;
    wb_peak = 0;
    wb_max_id = 0;
    gen_on = 0;
    all_reads = 0;
    reset_request = 0;
    reset_cycles = 0;
    first_op_after_reset = 0;
    measure_on = 0;
    host_accepts = 0;
    trim_recs = 0;
    unc_recs = 0;
    room_low_cycles = 0;
    cas_past_trim = 0;
    cas_past_trim_lba = 0;
    room_hold_low = 0;
    cleans_done = 0;
    clean_max_cycles = 0;
    wb_same_line_waits = 0;
    clean_next = 0;
    clean_quiet = 0;
    for (int s = 0; s < NumStreams; s++) begin
      slot_serial[s] = 0;
      hold_since[s]  = 0;
      hold_timer[s]  = 0;
    end
    clear_after_reset();
  endfunction

  initial begin
    clear_counters();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "small_mix";

    // Defaults
    traffic_cycles = 40000;
    watchdog_cycles = 400000;
    lba_base = 0;
    lba_range = 64;
    lba_count = 1 << 20;
    hot_pct = 0;
    hot_range = 0;
    line_stride = 1;
    thrash_lines = 0;
    host_pct = 60;
    read_pct = 40;
    gc_pct = 30;
    unc_pct = 5;
    stale_pct = 20;
    trim_pct = 1;
    trim_max = 20;
    trim_big_pct = 0;
    trim_big_max = 4000;
    host_max = 64;
    gc_max = 128;
    preload_pct = 50;
    dram_latency = 150;
    req_stall_pct = 30;
    w_stall_pct = 30;
    r_gap_pct = 10;
    r_interleave_pct = 0;
    credit_delay = 40;
    hold_rate = 0;
    count_lag = 2;
    refill_pct = 50;
    fua_pct = 10;
    vary_cap = 1;
    b_latency = -1;
    slot_cap_max = 63;
    check_hit_latency = 0;
    keep_history = 0;
    map_base = 40'h12_3400_0000;
    room_pct = 0;
    set_pct = 0;
    clean_gap = 0;
    clean_sub_range = 1;

    case (test_name)
      "small_mix": ;
      "large_mix": begin
        lba_range = 60000;
        hot_range = 2000;
        hot_pct = 40;
        trim_pct = 1;
        trim_big_pct = 10;
        trim_big_max = 2000;
        preload_pct = 30;
        traffic_cycles = 100000;
      end
      "read_hit", "miss_under_hits": begin
        lba_base = 4096;
        lba_range = 32 * 16;
        req_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        credit_delay = 0;
        refill_pct = 100;
        count_lag = 0;
        vary_cap = 0;
        trim_pct = 0;
        check_hit_latency = 1;
      end
      "fill_stress": begin
        lba_range = 1 << 20;
        line_stride = 16;
        host_pct = 100;
        read_pct = 100;
        gc_pct = 100;
        trim_pct = 0;
        stale_pct = 0;
        preload_pct = 0;
        req_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        traffic_cycles = 3000;
      end
      "cas": begin
        lba_range = 256;
        gc_pct = 60;
        stale_pct = 30;
        trim_pct = 2;
        trim_max = 40;
      end
      "trim": begin
        lba_range = 20000;
        hot_range = 600;
        hot_pct = 60;
        trim_pct = 4;
        trim_max = 40;
        trim_big_pct = 20;
        trim_big_max = 6000;
        preload_pct = 70;
        traffic_cycles = 80000;
      end
      "slot_hold": begin
        lba_range = 3000;
        hot_range = 300;
        hot_pct = 50;
        hold_rate = 30;
        read_pct = 20;
        gc_pct = 50;
        refill_pct = 30;
      end
      "reset": begin
        lba_range = 60000;
        hot_range = 300;
        hot_pct = 20;
        host_pct = 80;
        read_pct = 30;
        gc_pct = 50;
        traffic_cycles = 36000;
        keep_history = 1;
        trim_pct = 2;
      end
      "set_thrash": begin
        thrash_lines = 7;
        lba_range = 7 * MapCacheSets * MapLineEntries;
        read_pct = 30;
        trim_pct = 0;
        preload_pct = 0;
      end
      "cex_same_entry_bypass": begin
        lba_base = 8192;
        lba_range = 512;
        req_stall_pct = 0;
        credit_delay = 1;
        vary_cap = 0;
        refill_pct = 100;
        trim_pct = 0;
      end
      "cex_discard_cas_in_trim": begin
        lba_range = 256;
        trim_pct  = 0;
      end
      "cex_chain_until_drained": begin
        host_pct = 100;
        gc_pct = 100;
        read_pct = 30;
        trim_pct = 0;
        stale_pct = 10;
        preload_pct = 0;
      end
      "cex_evict_idle_way_only": begin
        thrash_lines = 5;
        lba_range = 5 * MapCacheSets * MapLineEntries;
        host_pct = 100;
        gc_pct = 100;
        read_pct = 30;
        trim_pct = 0;
        preload_pct = 0;
        req_stall_pct = 0;
        w_stall_pct = 0;
      end
      "cex_fill_after_write_back": begin
        thrash_lines = 5;
        lba_range = 5 * MapCacheSets * MapLineEntries;
        host_pct = 100;
        gc_pct = 50;
        read_pct = 10;
        trim_pct = 0;
        preload_pct = 0;
        b_latency = 800;
      end
      "credit": begin
        lba_range = 200;
        read_pct = 10;
        credit_delay = 400;
        gc_pct = 60;
      end
      "journal_room": begin
        lba_range = 6000;
        hot_range = 400;
        hot_pct = 60;
        trim_pct = 4;
        trim_max = 40;
        trim_big_pct = 10;
        trim_big_max = 3000;
        unc_pct = 30;
        room_pct = 30;
        preload_pct = 70;
      end
      "set_mix": begin
        lba_range = 3000;
        hot_range = 200;
        hot_pct = 50;
        set_pct = 40;
        trim_pct = 1;
        keep_history = 1;
      end
      "set_only": begin
        lba_range = 1 << 16;
        host_pct = 0;
        gc_pct = 0;
        trim_pct = 0;
        set_pct = 100;
        preload_pct = 0;
        keep_history = 1;
        traffic_cycles = 20000;
      end
      "clean_quiet": begin
        lba_range = 40000;
        hot_range = 1500;
        hot_pct = 50;
        set_pct = 10;
        keep_history = 1;
        traffic_cycles = 6000;
      end
      "clean_traffic": begin
        lba_range = 20000;
        hot_range = 300;
        hot_pct = 70;
        set_pct = 5;
        trim_pct = 2;
        keep_history = 1;
        clean_gap = 300;
        traffic_cycles = 60000;
      end
      "clean_thrash": begin
        thrash_lines = 6;
        lba_range = 6 * MapCacheSets * MapLineEntries;
        host_pct = 80;
        read_pct = 20;
        gc_pct = 20;
        trim_pct = 0;
        preload_pct = 0;
        keep_history = 1;
        clean_gap = 20;
        b_latency = 800;
        traffic_cycles = 30000;
      end
      "clean_throughput": begin
        lba_range = 1 << 20;
        hot_range = 3000;
        hot_pct = 55;
        host_pct = 100;
        read_pct = 50;
        gc_pct = 30;
        trim_pct = 0;
        preload_pct = 0;
        traffic_cycles = 20000;
        clean_sub_range = 0;
      end
      "seq_load": begin
        lba_range = 500;
        trim_pct = 2;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("b_lat=%d", b_latency));
    void'($value$plusargs("lbas=%d", lba_range));
    void'($value$plusargs("lba_count=%d", lba_count));
    void'($value$plusargs("slot_cap_max=%d", slot_cap_max));
    void'($value$plusargs("thrash_lines=%d", thrash_lines));
    void'($value$plusargs("trim_pct=%d", trim_pct));
    void'($value$plusargs("gc_pct=%d", gc_pct));
    void'($value$plusargs("read_pct=%d", read_pct));
    void'($value$plusargs("lat=%d", dram_latency));
    void'($value$plusargs("req_stall=%d", req_stall_pct));
    void'($value$plusargs("w_stall=%d", w_stall_pct));
    void'($value$plusargs("credit_delay=%d", credit_delay));
    void'($value$plusargs("r_interleave=%d", r_interleave_pct));
    void'($value$plusargs("hold_rate=%d", hold_rate));
    void'($value$plusargs("count_lag=%d", count_lag));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("trace_lba=%d", trace_lba));
    void'($value$plusargs("room_pct=%d", room_pct));
    void'($value$plusargs("set_pct=%d", set_pct));
    void'($value$plusargs("clean_gap=%d", clean_gap));
    trace_trims = $test$plusargs("trace_trims");

    if (b_latency < 0) b_latency = dram_latency / 2;

    // Static state
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.channels = 4'd8;
    cfg.dies_per_channel = 4'd8;
    cfg.blocks_per_plane = 13'd64;
    cfg.pages_per_block = 11'd64;
    cfg.lba_count = lba_t'(lba_count);
    cfg.map_base = map_base;
    host_req_valid = 0;
    gc_req_valid = 0;
    trim_req_valid = 0;
    host_req = '0;
    gc_req = '0;
    trim_req = '0;
    slot_count = '0;
    slot_ppa = '0;
    slot_hold = '0;
    rec_credit = 0;
    dram_req_ready = 0;
    dram_w_ready = 0;
    dram_r_valid = 0;
    dram_r = '0;
    dram_b_valid = 0;
    dram_b = '0;
    format = 0;
    jrnl_room = 1;
    set_req_valid = 0;
    set_req = '0;
    seq_load_valid = 0;
    seq_load = '0;
    clean_req_valid = 0;
    clean_req = '0;
    set_pres = -1;
    next_seq = 1;
    handle_serial = 0;
    host_pres = -1;
    gc_pres = -1;
    trim_pres = -1;
    foreach (trim_by_cmd[c]) trim_by_cmd[c] = -1;
    foreach (host_id_op[i]) host_id_op[i] = -1;
    foreach (gc_id_op[i]) gc_id_op[i] = -1;
    for (int s = 0; s < NumStreams; s++) slot_cap[s] = 63;
    preload(lba_base, lba_range > 100000 ? 0 : lba_range, preload_pct);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(5);

    case (test_name)
      "read_hit": begin
        warm_lines(lba_base, 32);
        all_reads = 1;
        gen_on = 1;
        host_pct = 100;
        read_pct = 100;
        gc_pct = 0;
        measure_on = 1;
        wait_cycles(4000);
        measure_on = 0;
        drain();
        if (measure_misses != 0)
          fail($sformatf("%0d map misses during the read-hit stream", measure_misses));
        if (measure_accepts * 100 < measure_cycles * 99)
          fail($sformatf(
               "read-hit stream accepted %0d ops in %0d cycles", measure_accepts, measure_cycles));
        $display("read-hit stream: %0d ops accepted in %0d cycles with valid high, max latency %0d",
                 measure_accepts, measure_cycles, measure_max_latency);

        // Write hits with ample slots and credits, latency checked, rate reported
        all_reads = 0;
        gen_on = 1;
        read_pct = 0;
        measure_accepts = 0;
        measure_cycles = 0;
        measure_max_latency = 0;
        measure_on = 1;
        wait_cycles(2000);
        measure_on = 0;
        drain();
        $display(
            "write-hit stream: %0d ops accepted in %0d cycles with valid high, max latency %0d",
            measure_accepts, measure_cycles, measure_max_latency);
      end
      "miss_under_hits": begin
        // Single misses to cold lines under a full-rate read-hit stream. The stream runs on for longer than the
        // bound after each miss, so a fill install that never wins the pipeline entry shows as a late answer.
        warm_lines(lba_base, 32);
        all_reads = 1;
        gen_on = 1;
        host_pct = 100;
        read_pct = 100;
        gc_pct = 0;
        for (int i = 0; i < 8; i++) begin
          wait_cycles(50 + rnd(100));
          dir_host.push_back(dir_op(OpRead, 65536 + i * 16 * 37, '0, StreamHost, 0, MissTag));
          while (dir_host.size() != 0) @(negedge clk);
          wait_cycles(MissLimit + 200);
        end
        drain();
        if (timed_misses != 8) fail($sformatf("%0d of 8 timed misses answered", timed_misses));
        $display("miss under a read-hit stream: %0d misses, max latency %0d cycles", timed_misses,
                 timed_miss_max_latency);
      end
      "cas": begin
        cas_race(40);
        cas_into_trim(3);
        cas_past_waiting_trim(3);
        drain();
        if (!tag_landed.exists(7) || tag_landed[7] != 48 || tag_discarded.exists(7))
          fail($sformatf(
               "CAS into a trim waiting for room: %0d landed of 48", tag_landed.exists(7) ? tag_landed[7] : 0));
        if (cas_past_trim_lba < 48)
          fail($sformatf("only %0d relocations landed ahead of a waiting trim on their LBA", cas_past_trim_lba));
        if (!tag_discarded.exists(1) || tag_discarded[1] != 40 || tag_landed.exists(1))
          fail($sformatf(
               "overwrite-before-CAS: %0d discarded of 40",
               tag_discarded.exists(
                   1
               ) ? tag_discarded[1] : 0
               ));
        if (!tag_landed.exists(2) || tag_landed[2] != 40)
          fail($sformatf(
               "CAS-before-overwrite: %0d landed of 40", tag_landed.exists(2) ? tag_landed[2] : 0));
        if (!tag_discarded.exists(3) || tag_discarded[3] != 72 || tag_landed.exists(3))
          fail($sformatf(
               "CAS into trim window: %0d discarded of 72",
               tag_discarded.exists(
                   3
               ) ? tag_discarded[3] : 0
               ));
        if (cas_in_window == 0) fail("no CAS arrived inside an unwalked trim window");
        $display("directed CAS: %0d accepted inside an unwalked trim window", cas_in_window);
        gen_on = 1;
        wait_cycles(traffic_cycles);
        drain();
      end
      "cex_same_entry_bypass": begin
        warm_lines(lba_base, 32);
        same_entry_rounds(100);
        if (!tag_landed.exists(
                4
            ) || tag_landed[4] != 100 || !tag_landed.exists(
                5
            ) || tag_landed[5] != 100)
          fail($sformatf(
               "back-to-back CAS on a just-written entry: %0d and %0d of 100 landed",
               tag_landed.exists(
                   4
               ) ? tag_landed[4] : 0,
               tag_landed.exists(
                   5
               ) ? tag_landed[5] : 0
               ));
      end
      "cex_discard_cas_in_trim": begin
        cas_into_trim(6);
        drain();
        if (!tag_discarded.exists(3) || tag_discarded[3] != 144 || tag_landed.exists(3))
          fail($sformatf(
               "CAS into trim window: %0d discarded of 144",
               tag_discarded.exists(
                   3
               ) ? tag_discarded[3] : 0
               ));
        if (cas_in_window == 0) fail("no CAS arrived inside an unwalked trim window");
        $display("directed CAS: %0d accepted inside an unwalked trim window", cas_in_window);
      end
      "cex_chain_until_drained": begin
        // Full-rate traffic on one fresh line at a time, across its fill and the drain of its waiters
        for (int r = 0; r < 40; r++) begin
          lba_base = 65536 + r * 16 * 53;
          lba_range = 16;
          gen_on = 1;
          wait_cycles(400);
          drain();
        end
      end
      "set_mix", "set_only": begin
        gen_on = 1;
        wait_cycles(traffic_cycles);
        drain();
        quiet_clean(0, lba_count - 1);
        if (sets_done == 0) fail("no SET completed");
      end
      "clean_quiet": begin
        for (int r = 0; r < 6; r++) begin
          automatic longint first = (r % 2 == 0) ? 0 : lba_base + rnd(int'(lba_range / 2));
          automatic longint last = (r % 2 == 0) ? lba_count - 1 : first + rnd(int'(lba_range / 2));
          longint writes;
          gen_on = 1;
          wait_cycles(traffic_cycles);
          drain();
          writes = dram_writes;
          quiet_clean(first, last);
          $display("quiet clean [%0d, %0d]: %0d write-backs", first, last, dram_writes - writes);
          if (r % 2 == 0 && dram_writes == writes) fail("a full clean after traffic wrote nothing back");
          writes = dram_writes;
          quiet_clean(first, last);
          if (dram_writes != writes)
            fail($sformatf("second clean of [%0d, %0d] wrote %0d lines", first, last, dram_writes - writes));
        end
      end
      "clean_traffic", "clean_thrash": begin
        gen_on = 1;
        wait_cycles(traffic_cycles);
        drain();
        quiet_clean(0, lba_count - 1);
        if (cleans_done < 10) fail($sformatf("only %0d cleans finished under traffic", cleans_done));
      end
      "clean_throughput": begin
        longint base_accepts;
        longint base_cycles;
        longint busy_accepts;
        longint busy_cycles;
        longint cleans_before;
        gen_on = 1;
        wait_cycles(2000);
        measure_on = 1;
        wait_cycles(traffic_cycles);
        measure_on = 0;
        base_accepts = measure_accepts;
        base_cycles = measure_cycles;
        measure_accepts = 0;
        measure_cycles = 0;
        cleans_before = cleans_done;
        clean_gap = 1;
        wait_cycles(500);
        measure_on = 1;
        wait_cycles(traffic_cycles);
        measure_on = 0;
        busy_accepts = measure_accepts;
        busy_cycles = measure_cycles;
        clean_gap = 0;
        drain();
        $display("host ops accepted without a clean: %0d in %0d cycles with valid high", base_accepts, base_cycles);
        $display("host ops accepted under back-to-back cleans: %0d in %0d cycles, %0d cleans, longest %0d cycles",
                 busy_accepts, busy_cycles, cleans_done - cleans_before, clean_max_cycles);
        if (busy_accepts * 8 < busy_cycles)
          fail("fewer than one host op per 8 cycles was accepted while cleans ran");
        if (cleans_done - cleans_before < 2) fail("cleans did not get their share of the pipeline");
      end
      "seq_load": begin
        gen_on = 1;
        wait_cycles(4000);
        drain();
        seq_load <= 64'h0000_0000_ffff_fff0;
        seq_load_valid <= 1'b1;
        @(negedge clk);
        seq_load_valid <= 1'b0;
        next_seq = 64'h0000_0001_0000_0000 - 15;
        last_seq_cur = 64'h0000_0000_ffff_fff0;
        @(negedge clk);
        if (seq_cur != 64'h0000_0000_ffff_fff0) fail($sformatf("seq_cur %0h after a load", seq_cur));
        gen_on = 1;
        wait_cycles(4000);
        drain();
        if (next_seq <= 64'h0000_0001_0000_0000) fail("the sequence did not cross 2^32 after the load");
        for (int r = 0; r < 2; r++) begin
          automatic seq_t first = (r == 0) ? 64'h0000_0123_0000_0005 : '0;
          cfg.seq_init = first;
          format <= 1'b1;
          @(negedge clk);
          format <= 1'b0;
          next_seq = (first == 0) ? 1 : first;
          last_seq_cur = next_seq - 1;
          @(negedge clk);
          if (seq_cur != next_seq - 1)
            fail($sformatf("seq_cur %0h after a format with SEQ_INIT %0h", seq_cur, first));
          gen_on = 1;
          wait_cycles(3000);
          drain();
        end
      end
      "reset": begin
        for (int r = 0; r < 2; r++) begin
          gen_on = 1;
          wait_cycles(traffic_cycles / 3 + rnd(2000));
          $display(
              "reset at cycle %0d with %0d host, %0d GC ops and %0d trims outstanding, %0d write-backs so far",
              cyc, host_out, gc_out, trims_out, dram_writes);
          first_op_after_reset = 1;
          reset_request = 1;
          while (reset_request || !rst_n) @(negedge clk);
        end
        wait_cycles(traffic_cycles / 3);
        drain();
      end
      default: begin
        gen_on = 1;
        wait_cycles(traffic_cycles);
        drain();
      end
    endcase

    // End checks
    if (slot_busy != 0) fail($sformatf("slot_busy %b with nothing outstanding", slot_busy));
    for (int w = 0; w < TrimWindows; w++)
    if (trim_win[w].active) fail($sformatf("trim window %0d still active", w));
    if (trim_unassigned.size() != 0) fail("trims never took a sequence number");
    if (seq_cur != next_seq - 1)
      fail($sformatf("seq_cur_o %0d, last sequence taken %0d", seq_cur, next_seq - 1));
    if (stat_hits + stat_misses != ops_accepted + unmap_walked)
      fail($sformatf(
           "map hits %0d + misses %0d != %0d ops and %0d trim UNMAPs",
           stat_hits,
           stat_misses,
           ops_accepted,
           unmap_walked
           ));
    if (stat_reloc_landed + stat_reloc_discarded != 0 &&
        (stat_reloc_landed != landed_cas || stat_reloc_discarded != discarded_cas))
      fail($sformatf(
           "reloc stats %0d/%0d, reference %0d/%0d",
           stat_reloc_landed,
           stat_reloc_discarded,
           landed_cas,
           discarded_cas
           ));
    for (int s = 0; s < NumStreams; s++)
    if (popped_q[s].size() != 0 || recnew_q[s].size() != 0)
      fail($sformatf("stream %0d slot pops and records unmatched", s));
    foreach (trims[t])
    if (trims[t].accepted && (!trims[t].done || trims[t].pending != 0))
      fail($sformatf(
           "trim %0d (cmd %0d) done=%0d with %0d UNMAPs unresolved",
           t,
           trims[t].cmd,
           trims[t].done,
           trims[t].pending
           ));

    $display("test %s seed %0d: %0d ops, %0d records, %0d responses, %0d trims, last seq %0d",
             test_name, seed, ops_accepted, records, rsp_count, trims.size(), next_seq - 1);
    $display("reloc stat lanes landed %0d discarded %0d", stat_reloc_landed, stat_reloc_discarded);
    $display("CAS landed %0d discarded %0d, map hits %0d misses %0d, unmaps walked %0d",
             landed_cas, discarded_cas, stat_hits, stat_misses, unmap_walked);
    $display(
        "records awaiting credit peak %0d, write-backs outstanding peak %0d, highest write-back id %0d",
        rec_out_peak, wb_peak, wb_max_id);
    $display("DRAM fills %0d, write-backs %0d, host ops behind a trim cursor %0d", dram_reads,
             dram_writes, host_behind_trim);
    if (test_name == "trim" && host_behind_trim == 0)
      fail("no host op was accepted behind a trim cursor");
    $display("fills outstanding peak %0d, MSHR peak %0d, max response latency %0d cycles",
             fills_peak, mshr_peak, max_latency);
    $display("journal records: %0d trims, %0d uncorrectable; room low %0d cycles; SETs %0d; cleans %0d",
             trim_recs, unc_recs, room_low_cycles, sets_done, cleans_done);
    $display("relocation CASes committed ahead of a trim that waited for room: %0d, %0d of them inside its range",
             cas_past_trim, cas_past_trim_lba);
    if (test_name == "journal_room" && cas_past_trim_lba == 0)
      fail("no relocation landed inside the range of a trim that waited for room");
    $display("cycles a write-back waited for an open write-back of its line: %0d", wb_same_line_waits);
    if (test_name == "clean_thrash" && wb_same_line_waits == 0)
      fail("no write-back met an open write-back of its own line");
    if (trim_recs != trims.size() && test_name != "reset")
      fail($sformatf("%0d trim records for %0d trims", trim_recs, trims.size()));
    if (room_pct > 0 && (room_low_cycles == 0 || trim_recs == 0 || unc_recs == 0))
      fail("the journal-room test saw no low room, trim record or uncorrectable record");
    if (hold_rate != 0)
      $display("slot holds %0d, %0d of them raised with slots reserved", holds, holds_busy);
    if (test_name == "slot_hold" && holds_busy == 0)
      fail("no slot hold met an outstanding reservation");
    if (w_with_request != 0)
      $display(
          "note: %0d W first beats were accepted in the cycle of their write request",
          w_with_request
      );
    if (ready_in_reset != 0)
      $display("note: a request ready output was high in %0d reset cycles", ready_in_reset);
    if (test_name == "fill_stress" && fills_peak < 32)
      fail($sformatf("only %0d fills outstanding at peak", fills_peak));
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
