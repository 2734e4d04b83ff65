// Unit testbench of the write-point allocator
//
// The bench plays map update (slot reservations, commits, non-slot records), the superblock manager, the flash
// scheduler (program accept, unit beat reads, completion after a per-die busy time), intake (lookups, unpins,
// buffer releases), the journal (system units, durability cap) and DRAM (footer staging). Its own placement model
// computes every superblock's data and footer die-pages and checks each popped slot, each programmed beat with its
// header slice, each staging write, each footer unit against the staged entries, each lookup answer, each released
// handle, each system-unit completion, the close order and the durability watermarks. A re-placement CAS is answered
// as discarded, or with land_pct as landed in a slot of its stream, and a read of a re-placed unit is sent only up to
// the cycle of its answer, as the map engine would.
module tb_hsw_write_alloc #(
    parameter bit HotColdEn = 1'b1
);
  import hsw_pkg::*;

  localparam int Streams = HotColdEn ? 3 : 2;
  localparam int MaxCycles = 2_000_000;

  // ---------------------------------------------------------------------------------------------------------------
  // DUT
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic ready;
  logic [NumStreams-1:0][SlotCountWidth-1:0] slot_count;
  ppa_t [NumStreams-1:0] slot_ppa;
  logic [NumStreams-1:0] slot_pop;
  logic [NumStreams-1:0] slot_hold;
  logic [NumStreams-1:0] slot_busy;
  logic commit_valid;
  commit_rec_t commit;
  seq_t seq_cur;
  logic sb_req_valid;
  logic sb_req_ready;
  stream_e sb_req_stream;
  logic sb_req_failure;
  logic sb_grant_valid;
  sb_grant_t sb_grant;
  logic sb_first_valid;
  sb_seq_evt_t sb_first;
  logic sb_close_valid;
  sb_close_evt_t sb_close;
  logic prog_valid;
  logic prog_ready;
  prog_req_t prog;
  logic prog_cpl_valid;
  prog_cpl_t prog_cpl;
  logic [NumChannels-1:0] stg_rd_valid;
  logic [NumChannels-1:0][StageIdWidth-1:0] stg_rd_id;
  logic [NumChannels-1:0][3:0] stg_rd_unit;
  fop_unit_t [NumChannels-1:0] stg_rd_data;
  logic lookup_valid;
  ppa_t lookup_ppa;
  logic lookup_rsp_valid;
  buf_lookup_rsp_t lookup_rsp;
  logic unpin_valid;
  logic [StageIdWidth-1:0] unpin_stage_id;
  logic rel_valid;
  logic rel_ready;
  handle_t rel_handle;
  logic gcbuf_free_valid;
  handle_t gcbuf_free_handle;
  logic pad_req;
  logic barrier_pad;
  logic ckpt_pad;
  logic cap_valid;
  seq_t cap_seq;
  logic sys_req_valid;
  logic sys_req_ready;
  sys_unit_req_t sys_req;
  logic sys_cpl_valid;
  sys_unit_cpl_t sys_cpl;
  logic dram_req_valid;
  logic dram_req_ready;
  dram_req_t dram_req;
  logic dram_w_valid;
  logic dram_w_ready;
  axi_w_t dram_w;
  logic dram_b_valid;
  axi_b_t dram_b;
  seq_t host_durable;
  seq_t all_durable;

  // Re-placement CAS port: every CAS is answered as discarded after a random delay
  logic     rpl_req_valid;
  logic     rpl_req_ready;
  map_req_t rpl_req;
  logic     rpl_rsp_valid;
  map_rsp_t rpl_rsp;
  stat_inc_t stat;
  logic exc_valid;
  exc_t exc;

  hsw_write_alloc #(
      .HotColdEn(HotColdEn)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .ready_i            (ready),
      .sys_only_i         (1'b0),
      .slot_count_o       (slot_count),
      .slot_ppa_o         (slot_ppa),
      .slot_pop_i         (slot_pop),
      .slot_hold_o        (slot_hold),
      .slot_busy_i        (slot_busy),
      .commit_valid_i     (commit_valid),
      .commit_i           (commit),
      .seq_cur_i          (seq_cur),
      .sb_req_valid_o     (sb_req_valid),
      .sb_req_ready_i     (sb_req_ready),
      .sb_req_stream_o    (sb_req_stream),
      .sb_req_failure_o   (sb_req_failure),
      .sb_grant_valid_i   (sb_grant_valid),
      .sb_grant_i         (sb_grant),
      .sb_first_valid_o   (sb_first_valid),
      .sb_first_o         (sb_first),
      .sb_close_valid_o   (sb_close_valid),
      .sb_close_o         (sb_close),
      .prog_valid_o       (prog_valid),
      .prog_ready_i       (prog_ready),
      .prog_o             (prog),
      .prog_cpl_valid_i   (prog_cpl_valid),
      .prog_cpl_i         (prog_cpl),
      .stg_rd_valid_i     (stg_rd_valid),
      .stg_rd_id_i        (stg_rd_id),
      .stg_rd_unit_i      (stg_rd_unit),
      .stg_rd_data_o      (stg_rd_data),
      .lookup_valid_i     (lookup_valid),
      .lookup_ppa_i       (lookup_ppa),
      .lookup_rsp_valid_o (lookup_rsp_valid),
      .lookup_rsp_o       (lookup_rsp),
      .unpin_valid_i      (unpin_valid),
      .unpin_stage_id_i   (unpin_stage_id),
      .rel_valid_o        (rel_valid),
      .rel_ready_i        (rel_ready),
      .rel_handle_o       (rel_handle),
      .gcbuf_free_valid_o (gcbuf_free_valid),
      .gcbuf_free_handle_o(gcbuf_free_handle),
      .sys_req_valid_i    (sys_req_valid),
      .sys_req_ready_o    (sys_req_ready),
      .sys_req_i          (sys_req),
      .sys_cpl_valid_o    (sys_cpl_valid),
      .sys_cpl_o          (sys_cpl),
      .dram_req_valid_o   (dram_req_valid),
      .dram_req_ready_i   (dram_req_ready),
      .dram_req_o         (dram_req),
      .dram_w_valid_o     (dram_w_valid),
      .dram_w_ready_i     (dram_w_ready),
      .dram_w_o           (dram_w),
      .dram_r_valid_i     (1'b0),
      .dram_r_i           ('0),
      .dram_b_valid_i     (dram_b_valid),
      .dram_b_i           (dram_b),
      .pad_req_i          (pad_req),
      .barrier_pad_i      (barrier_pad),
      .ckpt_pad_i         (ckpt_pad),
      .pad_gc_i           (1'b0),
      .pad_cold_i         (1'b0),
      .gc_open_units_o    (),
      .cap_valid_i        (cap_valid),
      .cap_seq_i          (cap_seq),
      .host_durable_o     (host_durable),
      .all_durable_o      (all_durable),
      .retire_valid_o     (),
      .retire_ready_i     (1'b1),
      .retire_o           (),
      .rpl_req_valid_o    (rpl_req_valid),
      .rpl_req_ready_i    (rpl_req_ready),
      .rpl_req_o          (rpl_req),
      .rpl_rsp_valid_i    (rpl_rsp_valid),
      .rpl_rsp_i          (rpl_rsp),
      .stat_o             (stat),
      .exc_valid_o        (exc_valid),
      .exc_o              (exc)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #5 clk = ~clk;


  // ---------------------------------------------------------------------------------------------------------------
  // Settings
  int channels = 2;
  int dies = 2;
  int pages = 8;
  int bad_pct = 10;
  int lag = 0;
  int fail_pct = 0;
  int run_cycles = 40000;
  int reset_at = 0;
  int op_pct = 60;
  int lookup_pct = 30;
  int flush_pct = 2;
  int prog_ready_pct = 70;
  int rel_ready_pct = 70;
  int max_busy = 40;
  int sys_pct = 0;
  int jrnl_pct = 0;
  int land_pct = 0;
  int linger_pct = 0;
  int rpl_hold_max = 80;
  int seed = 0;
  longint footer_base = 64'h0040_0000_00;

  // ---------------------------------------------------------------------------------------------------------------
  // Model state
  typedef struct {
    int          stream;
    longint      seq;
    int          handle;
    int          lba;
    longint      rec_cycle;
    spare_type_e stype;
    int          sflags;
    dram_addr_t  src;
    sys_client_e client;
    int          tag;
    bit          cpl_seen;
  } slot_t;

  typedef struct {
    int       sb;
    int       page;
    int       die;
    bit [3:0] planes;
    int       stream;
    int       bound;
    int       recs;
    bit       final_;
    bit       issued;
    bit       programmed;
    bit       released_seen;
    longint   released_cycle;
    int       pins;
    int       released_units;
    bit       footer;
    int       base;
    int       nfooter;
    bit [3:0] failed;
    bit [3:0] drop;
  } dp_t;

  typedef struct {
    int       stream;
    longint   due;
    bit       rpl;
    map_req_t req;
  } op_t;

  typedef struct {
    longint      due;
    commit_rec_t rec;
  } rec_t;

  typedef struct {
    int     key;
    longint due;
    bit     fail;
  } cpl_t;

  typedef struct {
    longint addr;
    int     id;
    int     beats;
  } burst_t;

  typedef struct {
    longint due;
    int     id;
    longint addr;
  } bresp_t;

  typedef struct {
    int key;
    int burst;
  } stage_job_t;

  typedef struct {
    int     kind;
    longint due;
    int     handle;
    int     stage_id;
    int     key;
    int     ppa;
  } lookup_t;

  typedef struct {
    longint due;
    int     key;
    int     ppa;
    bit     replaced;
    int     stage_id;
    int     handle;
  } unpin_t;

  map_req_t rpl_wait_q[$];
  longint   rpl_due_q[$];
  int       rpl_seen = 0;
  map_req_t land_q[$];
  longint   rpl_answered[int];
  int       rpl_pins[int];
  unpin_t   rpl_unpin_q[$];
  int       force_ppa;
  longint   landed_seen;
  longint   linger_hits;
  longint   held_programs;

  slot_t   slots             [int];
  dp_t     dps               [int];
  int      handle_ppa        [int];
  bit      handle_released   [int];
  int      expq              [          4] [$];
  int      exp_rank          [          4];
  int      req_q             [          $];
  int      sb_stream         [int];
  int      sb_dps_left       [int];
  int      sb_dp_count       [int];
  longint  sb_max_seq        [int];
  longint  sb_first_seq      [int];
  bit      sb_first_seen     [int];
  bit      sb_closed         [int];
  int      pending           [          4];
  op_t     op_q              [          $];
  rec_t    rec_q             [          $];
  int      chan_q            [NumChannels] [$];
  int      chan_unit         [NumChannels];
  int      beat_key          [NumChannels];
  int      beat_unit         [NumChannels];
  bit      beat_pending      [NumChannels];
  longint  die_free          [int];
  cpl_t    cpl_list          [          $];
  lookup_t lookup_q          [          $];
  unpin_t  unpin_q           [          $];
  bit      unprog_host       [longint];
  bit      unprog_all        [longint];
  int      last_page         [int];
  int      exc_expect        [          $];
  int      recent            [          $];
  int      sb_slots          [int];
  int      sb_footer         [int];
  int      sb_ftr_left       [int];
  int      sb_area           [int];
  int      sb_data_keys      [int] [$];
  int      sb_prev           [int];
  int      sb_erase          [int];
  longint  sb_open_seen      [int];
  longint  sb_close_seen     [int];
  int      last_sb           [4];
  bad_mask_t sb_bad          [int];
  int      sb_drop_page      [int] [int];
  bit      sb_failed         [int];
  bit      sb_data_failed    [int];
  int      lost_open         [4];
  int      unit_pins         [int];
  int      rpl_stream_q      [$];
  int      skip_keys         [$];
  longint  drops_seen;
  longint  skips_seen;
  longint  footer_skips;
  logic [AxiDataWidth-1:0] mem [longint];
  bit      mem_acked         [longint];
  burst_t  aw_q              [$];
  int      w_beat;
  bresp_t  b_list            [$];
  int      b_out             [int];
  stage_job_t stage_jobs     [$];
  longint  jrnl_due          [longint];
  bit      sys_pending;
  int      sys_binds;
  int      sys_cpls;
  bit      ckpt_active;
  longint  ckpt_seq;
  longint  ckpt_start;
  longint  sys_start;
  longint  footers_seen;
  longint  staging_bursts;
  longint  zero_bursts;
  longint  headers_seen;

  longint  cycle;
  longint  seq_counter;
  int      next_sb;
  int      next_handle;
  int      grant_wait;
  int      errors;
  bit      traffic;
  bit      flush_active;
  longint  flush_seq;
  longint  flush_start;
  bit      barrier_active;
  longint  barrier_seq;
  longint  barrier_start;
  seq_t    last_host_durable;
  seq_t    last_all_durable;
  longint  model_host_units;
  longint  model_gc_units;
  longint  model_pad_units;
  longint  dut_host_units;
  longint  dut_gc_units;
  longint  dut_pad_units;
  longint  lookups_hit;
  longint  lookups_must_hit;
  longint  pads_seen;
  longint  closes_seen;
  longint  releases_seen;

  function automatic int make_ppa(int sb, int page, int die, int plane, int unit);
    return (sb << 20) | (page << 10) | (die << 4) | (plane << 2) | unit;
  endfunction

  function automatic int popcount4(bit [3:0] v);
    return int'(v[0]) + int'(v[1]) + int'(v[2]) + int'(v[3]);
  endfunction

  // Raw unit index of the rank-th good unit
  function automatic int raw_of_rank(bit [3:0] planes, int rank);
    int k = 0;
    for (int p = 0; p < 4; p++) begin
      if (planes[p]) begin
        if (k == rank / 4) return p * 4 + rank % 4;
        k++;
      end
    end
    return -1;
  endfunction

  function automatic int rank_of_raw(bit [3:0] planes, int raw);
    int k = 0;
    for (int p = 0; p < raw / 4; p++) if (planes[p]) k++;
    return k * 4 + raw % 4;
  endfunction

  function automatic int stage_of(int die, int page, int stream);
    return ((die % 8) << 6) | (stream << 4) | ((die / 8) << 1) | (page % 2);
  endfunction

  // A hit answered from the re-placement buffer names the system stream, and only a unit of a failed plane may have it
  function automatic bit replaced_hit(lookup_t l, logic [StageIdWidth-1:0] id);
    // Lookup kinds: 0 must miss, 1 must hit in staging, 2 either, 3 a unit of a failed plane before its CAS answer,
    // which must hit with its handle in staging or in the re-placement buffer
    return (((int'(id) >> 4) & 3) == StreamSys) && dps.exists(l.key) && dps[l.key].failed[(l.ppa >> 2) & 3] &&
           (l.kind != 1);
  endfunction

  task automatic report_error(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // A watermark that no longer moves ends the run at once, since every later cycle would report it again
  task automatic stop_run();
    $fatal(1, $sformatf("FAIL tb_hsw_write_alloc with %0d errors", errors));
  endtask

  function automatic logic [SpareAuxWidth-1:0] header_slice_of(int sb, int unit);
    logic [95:0] h;
    h = {4'h0, 16'(sb_erase[sb]), 12'(sb_prev[sb]), 64'(sb_open_seen[sb])};
    return h[unit*24+:24];
  endfunction

  // Footer entry j of a superblock from the model: slot j's LBA, flags and sequence, zero past the last slot
  function automatic logic [127:0] exp_entry(int sb, int j);
    logic [127:0] e = '0;
    logic [31:0] flags = '0;
    if (j >= sb_slots[sb]) return e;
    for (int i = 0; i < sb_data_keys[sb].size(); i++) begin
      int key = sb_data_keys[sb][i];
      dp_t d = dps[key];
      int n = 4 * popcount4(d.planes);
      if ((j >= d.base) && (j < d.base + n)) begin
        int r = j - d.base;
        int raw = raw_of_rank(d.planes, r);
        if (d.failed[raw/4]) flags[1] = 1'b1;
        if (r >= d.bound) begin
          flags[2] = 1'b1;
          flags[10:8] = SparePad;
        end else begin
          slot_t sl = slots[(key<<4)|raw];
          flags[0] = 1'b1;
          flags[10:8] = sl.stype;
          flags[14:12] = 3'(sl.sflags);
          e[31:0] = 32'(sl.lba);
          e[127:64] = 64'(sl.seq);
        end
        e[63:32] = flags;
        return e;
      end
    end
    return e;
  endfunction

  function automatic longint area_addr(int area);
    return footer_base + (longint'(area) << 24);
  endfunction

  // Good planes of a die in a page: the bad mask less the planes dropped after a program failure
  function automatic bit [3:0] good_at(int sb, int die, int pg);
    bit [3:0] good = ~sb_bad[sb][die*4+:4];
    for (int p = 0; p < 4; p++)
      if (sb_drop_page.exists(sb) && sb_drop_page[sb].exists(die * 4 + p) && (sb_drop_page[sb][die*4+p] <= pg))
        good[p] = 1'b0;
    return good;
  endfunction

  function automatic int position_of(int pg, int die);
    return (pg * dies + die / 8) * channels + die % 8;
  endfunction

  // Data and footer die-pages of a superblock in placement order. The end of the data die-pages and the footer size
  // come from the mask at open. A replan after a drop keeps every die-page before position from and rebuilds the
  // rest in place, with slots that follow the reduced mask.
  task automatic plan_sb(int sb, int stream, int from);
    int total = 0;
    int footer;
    int capacity;
    int placed = 0;
    int count = 0;
    int fcount = 0;
    int fplaced = 0;
    int open_placed = 0;
    bit in_footer = 0;
    int insert_at = -1;
    int removed_data = 0;
    int removed_footer = 0;
    int new_keys[$];
    for (int d = 0; d < dies; d++)
      for (int c = 0; c < channels; c++) total += 4 * popcount4(~sb_bad[sb][(d*8+c)*4+:4]);
    total = total * pages;
    if (from == 0) sb_footer[sb] = (total + 255) / 256;
    footer = sb_footer[sb];
    capacity = total - footer;

    // Take out the planned die-pages from the position on
    if (from != 0) begin
      for (int i = 0; i < expq[stream].size(); i++) begin
        int k = expq[stream][i];
        if (((k >>> 16) == sb) && (position_of((k >> 6) & 1023, k & 63) >= from)) begin
          if (insert_at < 0) insert_at = i;
          expq[stream].delete(i);
          i--;
        end
      end
      for (int i = 0; i < sb_data_keys[sb].size(); i++) begin
        int k = sb_data_keys[sb][i];
        if (position_of((k >> 6) & 1023, k & 63) >= from) begin
          sb_data_keys[sb].delete(i);
          i--;
        end
      end
      for (int pg = 0; pg < pages; pg++)
        for (int d = 0; d < dies; d++)
          for (int c = 0; c < channels; c++) begin
            int key = make_ppa(sb, pg, d * 8 + c, 0, 0) >>> 4;
            if ((position_of(pg, d * 8 + c) >= from) && dps.exists(key)) begin
              if (dps[key].issued || (dps[key].bound != 0)) report_error($sformatf("replan of die-page %h already in use", key));
              if (dps[key].footer) removed_footer++;
              else removed_data++;
              dps.delete(key);
            end
          end
    end

    for (int pg = 0; pg < pages; pg++) begin
      for (int d = 0; d < dies; d++) begin
        for (int c = 0; c < channels; c++) begin
          int die = d * 8 + c;
          bit [3:0] good = good_at(sb, die, pg);
          int n = 4 * popcount4(good);
          int n_open = 4 * popcount4(~sb_bad[sb][die*4+:4]);
          int key;
          if ((n_open != 0) && (open_placed + n_open > capacity)) in_footer = 1;
          if (!in_footer) open_placed += n_open;
          if (n == 0) continue;
          // Footer die-pages past the last footer unit stay erased
          if (in_footer && (fplaced >= footer)) continue;
          key = make_ppa(sb, pg, die, 0, 0) >>> 4;
          if (position_of(pg, die) < from) begin
            // Kept as planned; a data die-page that no longer fits is the late-drop case, which the bench leaves out
            if (!dps.exists(key) || (dps[key].footer != in_footer))
              report_error($sformatf("replan of superblock %0d moves the footer behind die-page %h", sb, key));
            if (in_footer) fplaced += n;
            else placed += n;
            continue;
          end
          dps[key] = '{
              sb: sb,
              page: pg,
              die: die,
              planes: good,
              stream: stream,
              bound: 0,
              recs: 0,
              final_: 0,
              issued: 0,
              programmed: 0,
              released_seen: 0,
              released_cycle: 0,
              pins: 0,
              released_units: 0,
              footer: in_footer,
              base: in_footer ? fplaced : placed,
              nfooter: 0,
              failed: '0,
              drop: '0
          };
          if (in_footer) begin
            int nf = (footer - fplaced < n) ? footer - fplaced : n;
            int keep = (nf + 3) / 4;
            dps[key].nfooter = nf;
            // The last footer die-page keeps only the planes that hold footer units
            for (int p = 0; p < 4; p++) begin
              if (good[p] && keep > 0) keep--;
              else dps[key].planes[p] = 1'b0;
            end
            fplaced += n;
            fcount++;
          end else begin
            new_keys.push_back(key);
            sb_data_keys[sb].push_back(key);
            placed += n;
            count++;
          end
        end
      end
    end
    if (from == 0) begin
      foreach (new_keys[i]) expq[stream].push_back(new_keys[i]);
      sb_stream[sb]   = stream;
      sb_dps_left[sb] = count;
      sb_dp_count[sb] = count;
      sb_ftr_left[sb] = fcount;
      sb_area[sb]     = -1;
    end else begin
      if ((insert_at < 0) && (new_keys.size() != 0))
        report_error($sformatf("replan of superblock %0d adds data die-pages it did not have", sb));
      foreach (new_keys[i]) expq[stream].insert(insert_at + i, new_keys[i]);
      sb_dps_left[sb] += count - removed_data;
      sb_dp_count[sb] += count - removed_data;
      sb_ftr_left[sb] += fcount - removed_footer;
    end
    sb_slots[sb] = placed;
  endtask

  task automatic clear_model();
    slots.delete();
    dps.delete();
    for (int s = 0; s < 4; s++) begin
      expq[s].delete();
      exp_rank[s] = 0;
      pending[s]  = 0;
      last_sb[s]  = 4095;
    end
    sb_slots.delete();
    sb_bad.delete();
    sb_drop_page.delete();
    sb_failed.delete();
    sb_data_failed.delete();
    rpl_stream_q.delete();
    land_q.delete();
    rpl_answered.delete();
    rpl_pins.delete();
    rpl_unpin_q.delete();
    force_ppa = -1;
    unit_pins.delete();
    skip_keys.delete();
    for (int k = 0; k < 4; k++) lost_open[k] = 0;
    sb_footer.delete();
    sb_ftr_left.delete();
    sb_area.delete();
    sb_data_keys.delete();
    sb_prev.delete();
    sb_erase.delete();
    sb_open_seen.delete();
    sb_close_seen.delete();
    mem.delete();
    mem_acked.delete();
    aw_q.delete();
    w_beat = 0;
    b_list.delete();
    b_out.delete();
    stage_jobs.delete();
    jrnl_due.delete();
    sys_pending = 0;
    sys_binds = 0;
    sys_cpls = 0;
    ckpt_active = 0;
    req_q.delete();
    sb_stream.delete();
    sb_dps_left.delete();
    sb_dp_count.delete();
    sb_max_seq.delete();
    sb_first_seq.delete();
    sb_first_seen.delete();
    sb_closed.delete();
    op_q.delete();
    rec_q.delete();
    for (int c = 0; c < NumChannels; c++) begin
      chan_q[c].delete();
      chan_unit[c] = 0;
      beat_pending[c] = 0;
    end
    die_free.delete();
    cpl_list.delete();
    lookup_q.delete();
    unpin_q.delete();
    unprog_host.delete();
    unprog_all.delete();
    last_page.delete();
    exc_expect.delete();
    recent.delete();
    handle_ppa.delete();
    handle_released.delete();
    seq_counter = 0;
    grant_wait = -1;
    flush_active = 0;
    barrier_active = 0;
    last_host_durable = '0;
    last_all_durable = '0;
    model_host_units = 0;
    model_gc_units = 0;
    model_pad_units = 0;
    dut_host_units = 0;
    dut_gc_units = 0;
    dut_pad_units = 0;
  endtask

  // ---------------------------------------------------------------------------------------------------------------
  // One bench step per falling edge: check what the DUT shows, then drive the next inputs
  task automatic step();
    bit popped;
    // Defaults
    slot_pop = '0;
    slot_busy = '0;
    commit_valid = 1'b0;
    commit = '0;
    sb_grant_valid = 1'b0;
    prog_cpl_valid = 1'b0;
    stg_rd_valid = '0;
    lookup_valid = 1'b0;
    unpin_valid = 1'b0;
    dram_b_valid = 1'b0;
    rpl_rsp_valid = 1'b0;

    // Re-placement CAS: a unit of a failed plane, answered as discarded or, once a slot is reserved, as landed
    force_ppa = -1;
    rpl_req_ready = ($urandom_range(0, 3) != 0);
    if (rpl_req_valid && rpl_req_ready) begin
      int ppa = int'(rpl_req.expect_ppa);
      rpl_seen++;
      if (!slots.exists(ppa) || !dps[ppa >>> 4].failed[(ppa >> 2) & 3])
        report_error($sformatf("re-placement CAS for PPA %h, which is not on a failed plane", ppa));
      else if (int'(rpl_req.handle) != slots[ppa].handle)
        report_error($sformatf("re-placement CAS for PPA %h carries handle %h", ppa, rpl_req.handle));
      if ((land_pct != 0) && ($urandom_range(0, 99) < land_pct)) begin
        land_q.push_back(rpl_req);
      end else begin
        rpl_wait_q.push_back(rpl_req);
        rpl_stream_q.push_back(int'(rpl_req.stream));
        rpl_due_q.push_back(cycle + 2 + $urandom_range(0, 40));
      end
    end
    if (rpl_due_q.size() && rpl_due_q[0] <= cycle) begin
      map_req_t q = rpl_wait_q.pop_front();
      void'(rpl_due_q.pop_front());
      rpl_rsp_valid = 1'b1;
      rpl_rsp = '0;
      rpl_rsp.id = q.id;
      rpl_rsp.old_ppa = q.expect_ppa;
      rpl_rsp.new_ppa = q.expect_ppa;
      lost_open[rpl_stream_q.pop_front()]--;
      rpl_answered[int'(q.expect_ppa)] = cycle;
      if ((linger_pct != 0) && ($urandom_range(0, 99) < linger_pct)) force_ppa = int'(q.expect_ppa);
    end

    // Statistics lanes
    dut_host_units += stat[StatHostUnitsProg];
    dut_gc_units += stat[StatGcUnitsProg];
    dut_pad_units += stat[StatPadUnitsProg];

    // Durability against the model bound
    begin
      longint host_bound = unprog_host.num() ? 0 : seq_counter;
      longint all_bound = unprog_all.num() ? 0 : seq_counter;
      longint first;
      if (unprog_host.first(first)) host_bound = first - 1;
      if (unprog_all.first(first)) all_bound = first - 1;
      if (longint'(host_durable) > host_bound)
        report_error($sformatf("host_durable %0d above model bound %0d", host_durable, host_bound));
      if (longint'(all_durable) > all_bound)
        report_error($sformatf("all_durable %0d above model bound %0d", all_durable, all_bound));
      if (host_durable < last_host_durable) report_error("host_durable went back");
      if (all_durable < last_all_durable) report_error("all_durable went back");
      last_host_durable = host_durable;
      last_all_durable  = all_durable;
    end
    if (!HotColdEn && (slot_count[StreamCold] != '0))
      report_error("cold slots published without the cold stream");
    if (slot_count[StreamSys] != '0) report_error("system slots published");
    if (sb_req_valid && sb_req_failure && ((sb_req_stream == StreamSys) || (lost_open[int'(sb_req_stream)] == 0)))
      report_error($sformatf("failure request of stream %0d with nothing to re-place", sb_req_stream));

    // Exceptions
    if (exc_valid) begin
      if (exc_expect.size() == 0) report_error("unexpected exception");
      else begin
        int info = exc_expect.pop_front();
        if ((exc.code != ExcProgramFail) || (int'(exc.info) != info))
          report_error($sformatf("exception %0d/%h, expected program fail %h", exc.code, exc.info, info));
      end
    end

    // Lookup answers; the hit flag never shows without an answer
    if (lookup_rsp.hit && !lookup_rsp_valid) report_error("lookup hit flag without an answer");
    if (lookup_q.size() && (lookup_q[0].due == cycle)) begin
      lookup_t l = lookup_q.pop_front();
      if (!lookup_rsp_valid) report_error("lookup answer missing");
      else if (lookup_rsp.hit && replaced_hit(l, lookup_rsp.stage_id)) begin
        if (int'(lookup_rsp.buf_handle) != l.handle)
          report_error($sformatf("lookup of %h in the re-placement buffer: handle %h, expected %h", l.ppa,
                         lookup_rsp.buf_handle, l.handle));
      end else if (l.kind == 0 && lookup_rsp.hit)
        report_error($sformatf("lookup of %h hit, expected miss", l.ppa));
      else if (((l.kind == 1) || (l.kind == 3)) && !lookup_rsp.hit)
        report_error($sformatf("lookup of %h missed, expected hit", l.ppa));
      else if (lookup_rsp.hit && ((int'(lookup_rsp.buf_handle) != l.handle) ||
                                      (int'(lookup_rsp.stage_id) != l.stage_id)))
        report_error($sformatf(
             "lookup of %h: handle %h id %h, expected %h id %h",
             l.ppa,
             lookup_rsp.buf_handle,
             lookup_rsp.stage_id,
             l.handle,
             l.stage_id
             ));
      if (lookup_rsp_valid && lookup_rsp.hit) begin
        unpin_t u;
        lookups_hit++;
        u.replaced = replaced_hit(l, lookup_rsp.stage_id);
        u.stage_id = int'(lookup_rsp.stage_id);
        u.handle = l.handle;
        u.ppa = l.ppa;
        u.key = l.key;
        if (!u.replaced) begin
          dps[l.key].pins++;
          unit_pins[l.ppa] = unit_pins.exists(l.ppa) ? unit_pins[l.ppa] + 1 : 1;
          u.due = cycle + 1 + $urandom_range(0, 80);
          unpin_q.push_back(u);
        end else begin
          rpl_pins[l.handle] = rpl_pins.exists(l.handle) ? rpl_pins[l.handle] + 1 : 1;
          if (rpl_answered.exists(l.ppa) && (rpl_answered[l.ppa] == cycle - 2)) linger_hits++;
          u.due = cycle + 1 + $urandom_range(0, rpl_hold_max);
          rpl_unpin_q.push_back(u);
        end
      end
    end else if (lookup_rsp_valid) report_error("unexpected lookup answer");

    // Superblock events
    if (sb_first_valid) begin
      int sb = int'(sb_first.sb);
      if (!sb_first_seq.exists(sb))
        report_error($sformatf("first event for superblock %0d without commits", sb));
      else if (sb_first_seen.exists(sb))
        report_error($sformatf("second first event for superblock %0d", sb));
      else if (longint'(sb_first.seq) != sb_first_seq[sb])
        report_error($sformatf(
             "superblock %0d first seq %0d, expected %0d", sb, sb_first.seq, sb_first_seq[sb]));
      sb_first_seen[sb] = 1;
    end
    if (sb_close_valid) begin
      int sb = int'(sb_close.sb);
      closes_seen++;
      if (!sb_dps_left.exists(sb)) report_error($sformatf("close of unknown superblock %0d", sb));
      else if ((sb_dps_left[sb] != 0) || (sb_ftr_left[sb] != 0))
        report_error($sformatf(
             "close of superblock %0d with %0d data and %0d footer die-pages unprogrammed", sb,
             sb_dps_left[sb], sb_ftr_left[sb]));
      else if (sb_closed.exists(sb)) report_error($sformatf("second close of superblock %0d", sb));
      // A footer that lost every plane to a failure was never sent, so its close sequence was never seen
      else if (!sb_close_seen.exists(sb) && (int'(sb_close.stream) == sb_stream[sb]) &&
               ((sb_stream[sb] == StreamSys) || (longint'(sb_close.seq) >= sb_max_seq[sb])) &&
               (longint'(sb_close.seq) <= seq_counter))
        sb_close_seen[sb] = longint'(sb_close.seq);
      else if (!sb_close_seen.exists(sb) || (longint'(sb_close.seq) != sb_close_seen[sb]) ||
               (int'(sb_close.stream) != sb_stream[sb]))
        report_error($sformatf(
             "close of %0d: seq %0d stream %0d, expected the footer's seq %0d and stream %0d",
             sb,
             sb_close.seq,
             sb_close.stream,
             sb_close_seen.exists(sb) ? sb_close_seen[sb] : -1,
             sb_stream[sb]
             ));
      sb_closed[sb] = 1;
    end

    // Beats read in the last cycle
    for (int c = 0; c < NumChannels; c++) begin
      if (beat_pending[c]) begin
        dp_t d = dps[beat_key[c]];
        int rank = rank_of_raw(d.planes, beat_unit[c]);
        fop_unit_t got = stg_rd_data[c];
        fop_unit_t exp = '0;
        exp.spare.stream = stream_e'(d.stream);
        if (d.footer && (rank < d.nfooter)) begin
          int k = d.base + rank;
          if (!sb_close_seen.exists(d.sb)) begin
            sb_close_seen[d.sb] = longint'(got.spare.seq);
            if ((d.stream != StreamSys) && (sb_close_seen[d.sb] < sb_max_seq[d.sb]))
              report_error($sformatf("superblock %0d close seq %0d below its last data seq %0d", d.sb,
                             sb_close_seen[d.sb], sb_max_seq[d.sb]));
            if (sb_close_seen[d.sb] > seq_counter)
              report_error($sformatf("superblock %0d close seq %0d not yet assigned", d.sb, sb_close_seen[d.sb]));
          end
          exp.data_ref.kind = DataRefDram;
          exp.data_ref.addr = dram_addr_t'(area_addr(sb_area[d.sb]) + (longint'(k) << 12));
          exp.spare.stype = SpareFooter;
          exp.spare.lba = lba_t'(k);
          exp.spare.seq = seq_t'(sb_close_seen[d.sb]);
          exp.spare.aux = SpareAuxWidth'(sb_slots[d.sb]);
          footers_seen++;
        end else if (!d.footer && (rank < d.bound) && (d.stream == StreamSys)) begin
          slot_t sl = slots[(beat_key[c]<<4)|beat_unit[c]];
          exp.data_ref.kind = DataRefDram;
          exp.data_ref.addr = sl.src;
          exp.spare.stype = sl.stype;
          exp.spare.flags = 3'(sl.sflags);
          exp.spare.lba = lba_t'(sl.lba);
          exp.spare.seq = seq_t'(sl.seq);
        end else if (!d.footer && (rank < d.bound)) begin
          slot_t sl = slots[(beat_key[c]<<4)|beat_unit[c]];
          exp.data_ref.kind = (d.stream == 0) ? DataRefHost : DataRefGc;
          exp.data_ref.addr = dram_addr_t'(sl.handle);
          exp.spare.stype = SpareData;
          exp.spare.lba = lba_t'(sl.lba);
          exp.spare.seq = seq_t'(sl.seq);
        end else begin
          exp.data_ref.kind = DataRefPad;
          exp.spare.stype   = SparePad;
          pads_seen++;
        end
        // Page 0 carries the header: open sequence taken at install, previous superblock, erase count
        if (d.page == 0) begin
          if (!sb_open_seen.exists(d.sb)) report_error($sformatf("superblock %0d programmed before its install", d.sb));
          else exp.spare.aux = header_slice_of(d.sb, beat_unit[c] % 4);
          headers_seen++;
        end
        if (got !== exp)
          report_error($sformatf(
               "beat ch%0d unit %0d of die-page %h: got %h expected %h",
               c,
               beat_unit[c],
               beat_key[c],
               got,
               exp
               ));
        beat_pending[c] = 0;
      end
    end

    // Program requests
    prog_ready = ($urandom_range(0, 99) < prog_ready_pct);
    if (prog_valid && prog_ready) begin
      int key = make_ppa(int'(prog.block), int'(prog.page), int'(prog.die), 0, 0) >>> 4;
      if (!dps.exists(key)) report_error($sformatf("program of unplanned die-page %h", key));
      else begin
        dp_t d = dps[key];
        int n = 4 * popcount4(d.planes);
        bit [15:0] umask = '0;
        for (int p = 0; p < 4; p++) if (d.planes[p] && !d.drop[p]) umask[p*4+:4] = 4'hF;
        if (d.issued) report_error($sformatf("die-page %h programmed twice", key));
        if (d.footer) check_footer_ready(d.sb, key);
        // A superblock whose data or pad program failed gets no footer. A footer die-page that fails itself can
        // meet a later one already on its way.
        if (d.footer && sb_data_failed.exists(d.sb))
          report_error($sformatf("footer die-page %h of superblock %0d programmed after a failure in it", key, d.sb));
        // A partly bound head die-page may only be programmed after a pad
        if (!d.footer && !d.final_ && (d.bound != n)) begin
          if ((d.bound != 0) && expq[d.stream].size() && (expq[d.stream][0] == key) &&
              (exp_rank[d.stream] == d.bound)) begin
            dps[key].final_ = 1;
            void'(expq[d.stream].pop_front());
            exp_rank[d.stream] = 0;
          end else begin
            report_error($sformatf("die-page %h programmed while still filling", key));
          end
        end
        if (d.recs != d.bound)
          report_error($sformatf("die-page %h programmed before its records arrived", key));
        if ((prog.plane_mask != (d.planes & ~d.drop)) || (prog.unit_mask != umask) || (int'(prog.stream) != d.stream) ||
            (int'(prog.stage_id) != stage_of(
                d.die, d.page, d.stream
            )))
          report_error($sformatf("program fields of %h wrong", key));
        begin
          int pk = (d.die << 12) | d.sb;
          if (last_page.exists(pk) && (last_page[pk] >= d.page))
            report_error($sformatf(
                 "die %0d block %0d page %0d after page %0d", d.die, d.sb, d.page, last_page[pk]));
          last_page[pk] = d.page;
        end
        dps[key].issued = 1;
        chan_q[d.die%8].push_back(key);
      end
    end

    // Unit beat reads, one per channel per cycle
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_q[c].size() && ($urandom_range(0, 3) != 0)) begin
        int  key = chan_q[c][0];
        dp_t d = dps[key];
        int  raw = raw_of_rank(d.planes & ~d.drop, chan_unit[c]);
        stg_rd_valid[c] = 1'b1;
        stg_rd_id[c] = StageIdWidth'(stage_of(d.die, d.page, d.stream));
        stg_rd_unit[c] = 4'(raw);
        beat_pending[c] = 1;
        beat_key[c] = key;
        beat_unit[c] = raw;
        chan_unit[c]++;
        if (chan_unit[c] == 4 * popcount4(d.planes & ~d.drop)) begin
          cpl_t   cp;
          longint start = die_free.exists(d.die) ? die_free[d.die] : cycle;
          if (start < cycle) start = cycle;
          cp.key = key;
          cp.due = start + 2 + $urandom_range(0, max_busy);
          cp.fail = ($urandom_range(0, 99) < fail_pct);
          die_free[d.die] = cp.due;
          cpl_list.push_back(cp);
          chan_q[c].pop_front();
          chan_unit[c] = 0;
        end
      end
    end

    // Program completion, earliest due first
    begin
      int pick = -1;
      for (int i = 0; i < cpl_list.size(); i++) begin
        if (cpl_list[i].due <= cycle && (pick < 0 || cpl_list[i].due < cpl_list[pick].due))
          pick = i;
      end
      if (pick >= 0) begin
        cpl_t cp = cpl_list[pick];
        dp_t  d = dps[cp.key];
        bit [3:0] failed = '0;
        cpl_list.delete(pick);
        prog_cpl_valid = 1'b1;
        prog_cpl.stage_id = StageIdWidth'(stage_of(d.die, d.page, d.stream));
        prog_cpl.result = cp.fail ? FopProgramFail : FopOk;
        prog_cpl.plane_result = '0;
        // A failed program names its failed planes, at least one
        if (cp.fail) begin
          while (failed == '0) failed = 4'($urandom()) & d.planes & ~d.drop;
          for (int p = 0; p < 4; p++) if (failed[p]) prog_cpl.plane_result[p] = FopProgramFail;
        end
        complete_dp(cp.key, failed);
      end
    end

    // Die-pages that lost every plane, and footer die-pages of a superblock with a failed program, completed by the
    // allocator itself in the last cycle
    while (skip_keys.size()) begin
      int key = skip_keys.pop_front();
      if (!dps.exists(key) || dps[key].issued ||
          (((dps[key].planes & ~dps[key].drop) != '0) && !(dps[key].footer && sb_failed.exists(dps[key].sb))))
        report_error($sformatf("die-page %h completed without a program", key));
      else if (dps[key].footer && ((dps[key].planes & ~dps[key].drop) != '0)) begin
        dps[key].issued = 1;
        footer_skips++;
        dps[key].drop = dps[key].planes;
        complete_dp(key, '0);
      end
      else begin
        if (!dps[key].footer && !dps[key].final_ && (dps[key].bound != 4 * popcount4(dps[key].planes))) begin
          dp_t d = dps[key];
          if ((d.bound != 0) && expq[d.stream].size() && (expq[d.stream][0] == key) &&
              (exp_rank[d.stream] == d.bound)) begin
            dps[key].final_ = 1;
            void'(expq[d.stream].pop_front());
            exp_rank[d.stream] = 0;
          end
        end
        dps[key].issued = 1;
        skips_seen++;
        complete_dp(key, '0);
      end
    end

    // Buffer releases
    rel_ready = ($urandom_range(0, 99) < rel_ready_pct);
    for (int k = 0; k < 2; k++) begin
      bit valid = (k == 0) ? (rel_valid && rel_ready) : gcbuf_free_valid;
      int h = (k == 0) ? int'(rel_handle) : int'(gcbuf_free_handle);
      if (valid) begin
        releases_seen++;
        if (!handle_ppa.exists(h)) report_error($sformatf("release of unknown handle %h", h));
        else if (handle_released.exists(h)) report_error($sformatf("handle %h released twice", h));
        else begin
          int  key = handle_ppa[h] >>> 4;
          dp_t d = dps[key];
          if (!d.programmed) report_error($sformatf("handle %h released before its program", h));
          // A read of a failed unit may hold the entry while the release engine hands back the other units
          if (unit_pins.exists(handle_ppa[h]) && (unit_pins[handle_ppa[h]] != 0))
            report_error($sformatf("handle %h released while pinned", h));
          if ((d.pins != 0) && (d.failed == '0)) report_error($sformatf("handle %h released while its die-page is pinned", h));
          if (rpl_pins.exists(h) && (rpl_pins[h] != 0))
            report_error($sformatf("handle %h released while a read of its re-placed unit holds it", h));
          if ((k == 0) != (d.stream == 0))
            report_error($sformatf("handle %h released on the wrong port", h));
          handle_released[h] = 1;
          if (!d.released_seen) begin
            dps[key].released_seen  = 1;
            dps[key].released_cycle = cycle;
          end
          dps[key].released_units++;
        end
      end
    end

    // Unpins; those of re-placement hits wait in a queue of their own and take cycles without another
    if (unpin_q.size() && (unpin_q[0].due <= cycle)) begin
      unpin_t u = unpin_q.pop_front();
      dp_t d = dps[u.key];
      unpin_valid = 1'b1;
      unpin_stage_id = u.replaced ? StageIdWidth'(u.stage_id) : StageIdWidth'(stage_of(d.die, d.page, d.stream));
      if (!u.replaced) begin
        dps[u.key].pins--;
        unit_pins[u.ppa]--;
      end
    end else begin
      foreach (rpl_unpin_q[i]) begin
        if (rpl_unpin_q[i].due <= cycle) begin
          unpin_t u = rpl_unpin_q[i];
          rpl_unpin_q.delete(i);
          unpin_valid = 1'b1;
          unpin_stage_id = StageIdWidth'(u.stage_id);
          rpl_pins[u.handle]--;
          break;
        end
      end
    end

    // Superblock manager
    sb_req_ready = ($urandom_range(0, 3) != 0);
    if (sb_req_valid && sb_req_ready) begin
      if ((int'(sb_req_stream) >= Streams) && !((sb_req_stream == StreamSys) && (sys_binds != 0 || sys_pending)))
        report_error($sformatf("superblock request for stream %0d, which is not built or not used", sb_req_stream));
      req_q.push_back(int'(sb_req_stream));
    end
    if (grant_wait > 0) grant_wait--;
    else if (grant_wait == 0) begin
      bad_mask_t bad;
      int sb = next_sb;
      int stream = req_q.pop_front();
      bit any_good = 0;
      next_sb = (next_sb + 1) % 4095;
      for (int i = 0; i < BadMaskWidth; i++) bad[i] = ($urandom_range(0, 99) < bad_pct);
      for (int d = 0; d < dies; d++)
      for (int c = 0; c < channels; c++) if (~bad[(d*8+c)*4+:4] != 4'h0) any_good = 1;
      if (!any_good) bad[0] = 1'b0;
      sb_grant_valid = 1'b1;
      sb_grant.sb = sb_id_t'(sb);
      sb_grant.bad_mask = bad;
      sb_grant.erase_count = erase_count_t'($urandom());
      sb_grant.open_seq = seq_t'(seq_counter);
      sb_bad[sb] = bad;
      sb_drop_page.delete(sb);
      sb_failed.delete(sb);
      sb_data_failed.delete(sb);
      plan_sb(sb, stream, 0);
      sb_erase[sb] = int'(sb_grant.erase_count);
      sb_prev[sb] = last_sb[stream];
      last_sb[stream] = sb;
      sb_open_seen[sb] = seq_counter;
      grant_wait = -1;
    end
    if ((grant_wait < 0) && req_q.size()) grant_wait = $urandom_range(0, 12);

    // Flush and barrier episodes
    if (flush_active && (longint'(host_durable) >= flush_seq)) flush_active = 0;
    if (flush_active && (cycle - flush_start > 20000)) begin
      report_error($sformatf("flush to %0d stuck, %0d units wait for re-placement", flush_seq, lost_open.sum()));
      stop_run();
    end
    if (barrier_active && (longint'(all_durable) >= barrier_seq)) barrier_active = 0;
    if (barrier_active && (cycle - barrier_start > 20000)) begin
      report_error($sformatf("barrier to %0d stuck, %0d units wait for re-placement", barrier_seq, lost_open.sum()));
      stop_run();
    end
    if (traffic && !flush_active && ($urandom_range(0, 999) < flush_pct)) begin
      flush_active = 1;
      flush_seq = seq_counter;
      flush_start = cycle;
    end
    if (traffic && !barrier_active && ($urandom_range(0, 1999) < flush_pct)) begin
      barrier_active = 1;
      barrier_seq = seq_counter;
      barrier_start = cycle;
    end
    if (ckpt_active && (longint'(all_durable) >= ckpt_seq)) ckpt_active = 0;
    if (ckpt_active && (cycle - ckpt_start > 20000)) begin
      report_error($sformatf("checkpoint pad to %0d stuck, %0d units wait for re-placement", ckpt_seq, lost_open.sum()));
      stop_run();
    end
    if (traffic && !ckpt_active && ($urandom_range(0, 2999) < flush_pct)) begin
      ckpt_active = 1;
      ckpt_seq = seq_counter;
      ckpt_start = cycle;
    end
    pad_req = flush_active || !traffic;
    barrier_pad = barrier_active || !traffic;
    ckpt_pad = ckpt_active || !traffic;

    // System-unit completions, one per bound unit after its program
    if (sys_cpl_valid) begin
      int ppa = int'(sys_cpl.ppa);
      if (!slots.exists(ppa) || (slots[ppa].stream != StreamSys))
        report_error($sformatf("system completion for PPA %h, which holds no system unit", ppa));
      else begin
        slot_t sl = slots[ppa];
        dp_t d = dps[ppa>>>4];
        if (!d.programmed) report_error($sformatf("system completion for PPA %h before its program completed", ppa));
        if (sl.cpl_seen) report_error($sformatf("second system completion for PPA %h", ppa));
        if ((sys_cpl.client != sl.client) || (int'(sys_cpl.tag) != sl.tag))
          report_error($sformatf("system completion for PPA %h: client %0d tag %0d, expected %0d %0d", ppa,
                         sys_cpl.client, sys_cpl.tag, sl.client, sl.tag));
        if (sys_cpl.ok != !d.failed[(ppa>>2)&3])
          report_error($sformatf("system completion for PPA %h: ok %0d, plane failed %0d", ppa, sys_cpl.ok,
                         d.failed[(ppa>>2)&3]));
        slots[ppa].cpl_seen = 1;
        sys_cpls++;
      end
    end

    // Footer staging DRAM: requests, write beats and responses
    begin
      bit w_room = aw_q.size() != 0;
      dram_req_ready = ($urandom_range(0, 99) < 70);
      dram_w_ready = w_room && ($urandom_range(0, 99) < 70);
      if (dram_req_valid && dram_req_ready) begin
        longint rel = longint'(dram_req.addr) - footer_base;
        int area = int'(rel >>> 24);
        if (!dram_req.write || (dram_req.len != 8'd1) || (dram_req.addr[5:0] != '0) || (rel < 0) ||
            (area >= 16) || (int'(dram_req.id) != area))
          report_error($sformatf("footer staging request addr %h len %0d id %0d write %0d", dram_req.addr, dram_req.len,
                         dram_req.id, dram_req.write));
        aw_q.push_back('{addr: longint'(dram_req.addr), id: int'(dram_req.id), beats: 0});
      end
      if (dram_w_valid && dram_w_ready) begin
        longint a = aw_q[0].addr + 32 * aw_q[0].beats;
        if ((dram_w.strb != '1) || (dram_w.last != (aw_q[0].beats == 1)))
          report_error($sformatf("footer staging beat %0d: strb %h last %0d", aw_q[0].beats, dram_w.strb, dram_w.last));
        mem[a] = dram_w.data;
        mem_acked[a] = 0;
        aw_q[0].beats++;
        if (aw_q[0].beats == 2) begin
          burst_t b = aw_q.pop_front();
          b_list.push_back('{due: cycle + 1 + $urandom_range(0, 60), id: b.id, addr: b.addr});
          b_out[b.id]++;
          check_burst(b);
        end
      end
      if (b_list.size() && (b_list[0].due <= cycle)) begin
        bresp_t r = b_list.pop_front();
        dram_b_valid = 1'b1;
        dram_b = '0;
        dram_b.id = AxiIdWidth'(r.id);
        b_out[r.id]--;
        mem_acked[r.addr] = 1;
        mem_acked[r.addr+32] = 1;
      end
    end

    // Commits: the oldest reserved op once its time has come
    popped = 0;
    // A landing answers in its commit cycle, so it waits while a discarded answer takes that port
    if (op_q.size() && (op_q[0].due <= cycle) && !(op_q[0].rpl && rpl_rsp_valid)) begin
      op_t o = op_q.pop_front();
      int s = o.stream;
      int ppa = int'(slot_ppa[s]);
      int key = ppa >>> 4;
      rec_t r;
      slot_t sl;
      popped = 1;
      // Check the slot against the placement model, allowing a padded tail
      if (expq[s].size() == 0) report_error($sformatf("stream %0d popped %h with no planned slot", s, ppa));
      else begin
        dp_t d = dps[expq[s][0]];
        int  exp_ppa = (expq[s][0] << 4) | raw_of_rank(d.planes, exp_rank[s]);
        if ((ppa != exp_ppa) && (exp_rank[s] != 0)) begin
          dps[expq[s][0]].final_ = 1;
          void'(expq[s].pop_front());
          exp_rank[s] = 0;
          if (expq[s].size()) begin
            d = dps[expq[s][0]];
            exp_ppa = (expq[s][0] << 4) | raw_of_rank(d.planes, 0);
          end
        end
        if (ppa != exp_ppa) report_error($sformatf("stream %0d popped %h, expected %h", s, ppa, exp_ppa));
        else begin
          exp_rank[s]++;
          dps[key].bound++;
          if (exp_rank[s] == 4 * popcount4(d.planes)) begin
            dps[key].final_ = 1;
            void'(expq[s].pop_front());
            exp_rank[s] = 0;
          end
        end
      end
      slot_pop[s] = 1'b1;
      pending[s]--;
      seq_counter++;
      sl.stream = s;
      sl.seq = seq_counter;
      // A landing keeps the buffer and LBA of the unit it re-places
      if (o.rpl) begin
        sl.handle = int'(o.req.handle);
        sl.lba = int'(o.req.lba);
      end else begin
        sl.handle = ((s + 1) << 28) | (next_handle & 32'h0fff_ffff);
        sl.lba = $urandom();
        next_handle++;
      end
      sl.rec_cycle = cycle + lag;
      sl.stype = SpareData;
      sl.sflags = 0;
      sl.src = '0;
      sl.client = SysClientJournal;
      sl.tag = 0;
      sl.cpl_seen = 0;
      slots[ppa] = sl;
      handle_ppa[sl.handle] = ppa;
      unprog_all[sl.seq] = 1;
      if (s == 0) unprog_host[sl.seq] = 1;
      begin
        int sb = ppa >>> 20;
        if (!sb_first_seq.exists(sb)) sb_first_seq[sb] = sl.seq;
        sb_max_seq[sb] = sl.seq;
      end
      r.due = cycle + lag;
      r.rec.kind = ((s == 0) && !o.rpl) ? CommitWrite : CommitReloc;
      r.rec.lba = lba_t'(sl.lba);
      r.rec.old_ppa = o.rpl ? o.req.expect_ppa : PpaUnmapped;
      r.rec.new_ppa = ppa_t'(ppa);
      r.rec.seq = seq_t'(sl.seq);
      r.rec.stream = stream_e'(s);
      r.rec.handle = handle_t'(sl.handle);
      r.rec.fua = 1'b0;
      rec_q.push_back(r);
      if (o.rpl) begin
        rpl_rsp_valid = 1'b1;
        rpl_rsp = '0;
        rpl_rsp.id = o.req.id;
        rpl_rsp.landed = 1'b1;
        rpl_rsp.old_ppa = o.req.expect_ppa;
        rpl_rsp.new_ppa = ppa_t'(ppa);
        rpl_rsp.seq = seq_t'(sl.seq);
        lost_open[s]--;
        landed_seen++;
        rpl_answered[int'(o.req.expect_ppa)] = cycle;
        if ((linger_pct != 0) && ($urandom_range(0, 99) < linger_pct)) force_ppa = int'(o.req.expect_ppa);
      end
      recent.push_back(ppa);
      if (recent.size() > 512) void'(recent.pop_front());
    end else if (traffic && ($urandom_range(0, 99) < 3)) begin
      // Records that take a sequence but no slot
      rec_t r;
      seq_counter++;
      r.due = cycle + lag;
      r.rec = '0;
      r.rec.kind = ($urandom_range(0, 1) != 0) ? CommitUnmap : CommitReloc;
      r.rec.new_ppa = (r.rec.kind == CommitUnmap) ? PpaUnmapped : PpaUncorrectable;
      r.rec.old_ppa = ppa_t'($urandom());
      r.rec.seq = seq_t'(seq_counter);
      r.rec.stream = (r.rec.kind == CommitUnmap) ? StreamHost : StreamGc;
      rec_q.push_back(r);
      // Some of them are journal records, unprogrammed until their unit is
      if ($urandom_range(0, 99) < jrnl_pct) begin
        jrnl_due[seq_counter] = cycle + 1 + $urandom_range(0, 1500);
        unprog_all[seq_counter] = 1;
        unprog_host[seq_counter] = 1;
      end
    end
    seq_cur = seq_t'(seq_counter);

    // Journal cap: the oldest unprogrammed record, from the cycle its sequence is assigned
    foreach (jrnl_due[q]) begin
      if (jrnl_due[q] <= cycle) begin
        jrnl_due.delete(q);
        unprog_all.delete(q);
        unprog_host.delete(q);
      end
    end
    begin
      longint first;
      cap_valid = jrnl_due.first(first);
      cap_seq = cap_valid ? seq_t'(first) : seq_t'($urandom());
    end

    if (rec_q.size() && (rec_q[0].due <= cycle)) begin
      rec_t r = rec_q.pop_front();
      commit_valid = 1'b1;
      commit = r.rec;
      if ((r.rec.kind == CommitWrite) || (r.rec.new_ppa < PpaUncorrectable)) begin
        dps[int'(r.rec.new_ppa)>>>4].recs++;
      end
    end

    // New reservations, never past the published count or while held, a landing first
    if (land_q.size()) begin
      int s = int'(land_q[0].stream);
      int room = int'(slot_count[s]) - ((popped && slot_pop[s]) ? 1 : 0);
      if (!slot_hold[s] && (pending[s] < room)) begin
        op_t o;
        o.stream = s;
        o.due = cycle + 1 + $urandom_range(0, 6);
        if (op_q.size() && (op_q[$].due > o.due)) o.due = op_q[$].due;
        o.rpl = 1;
        o.req = land_q.pop_front();
        pending[s]++;
        op_q.push_back(o);
      end
    end
    if (traffic && ($urandom_range(0, 99) < op_pct)) begin
      int s = $urandom_range(0, Streams - 1);
      int room = int'(slot_count[s]) - ((popped && slot_pop[s]) ? 1 : 0);
      if (!slot_hold[s] && (pending[s] < room)) begin
        op_t o;
        o.stream = s;
        o.due = cycle + 1 + $urandom_range(0, 6);
        if (op_q.size() && (op_q[$].due > o.due)) o.due = op_q[$].due;
        o.rpl = 0;
        o.req = '0;
        pending[s]++;
        op_q.push_back(o);
      end
    end
    for (int s = 0; s < 3; s++) slot_busy[s] = pending[s] != 0;

    // Lookups: just committed, recent, or never written, or a re-placed unit in the cycle of its answer
    if ((force_ppa >= 0) || ((cycle > 20) && ($urandom_range(0, 99) < lookup_pct) && (recent.size() > 0))) begin
      lookup_t l;
      int pick = (force_ppa >= 0) ? 0 : $urandom_range(0, 9);
      int ppa;
      if (force_ppa >= 0) ppa = force_ppa;
      else if (pick < 3) ppa = recent[$];
      else if (pick < 7) ppa = recent[$urandom_range(0, recent.size()-1)];
      else if (pick < 8) ppa = int'(slot_ppa[$urandom_range(0, Streams-1)]);
      else
        ppa = make_ppa(
            4095,
            $urandom_range(
                0, pages - 1
            ),
            $urandom_range(
                0, 63
            ),
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                0, 3)
        );
      // The map never gives a read the failed PPA of a unit whose CAS was answered in an earlier cycle
      if (rpl_answered.exists(ppa) && (rpl_answered[ppa] < cycle)) ppa = make_ppa(4095, 0, 0, 0, 0);
      l.ppa = ppa;
      l.due = cycle + 2;
      l.key = ppa >>> 4;
      l.kind = 0;
      l.handle = 0;
      l.stage_id = 0;
      if (slots.exists(ppa) && (slots[ppa].rec_cycle <= cycle)) begin
        dp_t d = dps[l.key];
        l.handle   = slots[ppa].handle;
        l.stage_id = stage_of(d.die, d.page, d.stream);
        if (!d.programmed) begin
          l.kind = 1;
          lookups_must_hit++;
        end else if (d.failed[(ppa >> 2) & 3]) begin
          l.kind = 3;
          lookups_must_hit++;
        end
        else if (d.released_seen) l.kind = 0;
        else l.kind = 2;
      end else if (slots.exists(ppa)) begin
        l.kind = 2;
        l.handle = slots[ppa].handle;
        l.stage_id = stage_of(dps[l.key].die, dps[l.key].page, dps[l.key].stream);
      end
      lookup_valid = 1'b1;
      lookup_ppa   = ppa_t'(ppa);
      lookup_q.push_back(l);
    end

    // System units, each held until taken
    if (!sys_pending && traffic && ($urandom_range(0, 99) < sys_pct)) begin
      sys_pending = 1;
      sys_start = cycle;
      sys_req = '0;
      sys_req.client = sys_client_e'($urandom_range(0, 1));
      sys_req.tag = SysTagWidth'($urandom());
      sys_req.src = {dram_addr_t'($urandom()) << 12};
      sys_req.spare.stype = ($urandom_range(0, 1) != 0) ? SpareJournal : SpareCheckpoint;
      sys_req.spare.stream = stream_e'($urandom());
      sys_req.spare.flags = 3'($urandom());
      sys_req.spare.aux = SpareAuxWidth'($urandom());
      sys_req.spare.lba = lba_t'($urandom());
      sys_req.spare.seq = {32'($urandom()), 32'($urandom())};
      sys_req.flush = ($urandom_range(0, 9) == 0);
    end
    sys_req_valid = sys_pending;
    if (sys_pending && (cycle - sys_start > 20000)) report_error("system unit not taken for 20000 cycles");

    // The system port's ready depends on this cycle's inputs
    #1;
    if (sys_req_valid && sys_req_ready) begin
      sys_bind_unit(int'(dut.slot_ppa[StreamSys]));
      sys_pending = 0;
    end
  endtask

  // A system unit takes the next system slot, or the first of the next die-page after a pad
  task automatic sys_bind_unit(int ppa);
    int s = StreamSys;
    int key = ppa >>> 4;
    slot_t sl;
    if (expq[s].size() == 0) report_error($sformatf("system unit bound to %h with no planned slot", ppa));
    else begin
      dp_t d = dps[expq[s][0]];
      int exp_ppa = (expq[s][0] << 4) | raw_of_rank(d.planes, exp_rank[s]);
      if ((ppa != exp_ppa) && (exp_rank[s] != 0)) begin
        dps[expq[s][0]].final_ = 1;
        void'(expq[s].pop_front());
        exp_rank[s] = 0;
        if (expq[s].size()) begin
          d = dps[expq[s][0]];
          exp_ppa = (expq[s][0] << 4) | raw_of_rank(d.planes, 0);
        end
      end
      if (ppa != exp_ppa) report_error($sformatf("system unit bound to %h, expected %h", ppa, exp_ppa));
      else begin
        exp_rank[s]++;
        dps[key].bound++;
        dps[key].recs++;
        if (exp_rank[s] == 4 * popcount4(d.planes)) begin
          dps[key].final_ = 1;
          void'(expq[s].pop_front());
          exp_rank[s] = 0;
        end
      end
    end
    sl = '{stream: s, seq: longint'(sys_req.spare.seq), handle: 0, lba: int'(sys_req.spare.lba), rec_cycle: cycle,
           stype: sys_req.spare.stype, sflags: int'(sys_req.spare.flags), src: sys_req.src,
           client: sys_req.client, tag: int'(sys_req.tag), cpl_seen: 0};
    slots[ppa] = sl;
    sys_binds++;
  endtask

  // Completion of a die-page: failed planes drop out of the superblock two pages on, the next page of the die loses
  // them from its program, and units bound on failed or dropped planes wait for re-placement
  task automatic complete_dp(int key, bit [3:0] failed);
    dp_t d = dps[key];
    int  lost_data = 0;
    dps[key].failed = failed | d.drop;
    dps[key].programmed = 1;
    if (d.footer) sb_ftr_left[d.sb]--;
    else begin
      sb_dps_left[d.sb]--;
      stage_jobs.push_back('{key: key, burst: 0});
    end
    if (!d.footer) begin
      for (int r = 0; r < d.bound; r++) begin
        int raw = raw_of_rank(d.planes, r);
        if (d.stream != StreamSys) begin
          slot_t sl = slots[(key<<4)|raw];
          if (rpl_pins.exists(sl.handle) && (rpl_pins[sl.handle] != 0)) held_programs++;
          unprog_all.delete(sl.seq);
          if (sl.stream == 0) unprog_host.delete(sl.seq);
          if ((failed | d.drop) & (4'b1 << (raw / 4))) lost_data++;
        end
      end
      if (d.stream != StreamSys) lost_open[d.stream] += lost_data;
    end
    if (failed != '0) begin
      exc_expect.push_back((d.die << 22) | (d.sb << 10) | d.page);
      sb_failed[d.sb] = 1;
      if (!d.footer) sb_data_failed[d.sb] = 1;
    end
    // Units on planes that took the program and reported no failure count as programmed
    begin
      bit [3:0] ok = d.planes & ~d.drop & ~failed;
      int pad_rank = d.footer ? d.nfooter : d.bound;
      int ok_data = 0;
      for (int r = 0; r < pad_rank; r++) if (ok & (4'b1 << (raw_of_rank(d.planes, r) / 4))) ok_data++;
      if (!d.footer && (d.stream == 0)) model_host_units += ok_data;
      else if (!d.footer && (d.stream != StreamSys)) model_gc_units += ok_data;
      model_pad_units += 4 * popcount4(ok) - ok_data;
    end
    if (failed != '0) begin
      int next_key = make_ppa(d.sb, d.page + 1, d.die, 0, 0) >>> 4;
      if ((d.page + 1 < pages) && dps.exists(next_key)) begin
        if (dps[next_key].issued) report_error($sformatf("die-page %h issued before the failure of %h was known", next_key, key));
        dps[next_key].drop |= failed & dps[next_key].planes;
      end
      if (d.page + 2 < pages) begin
        for (int p = 0; p < 4; p++) if (failed[p]) sb_drop_page[d.sb][d.die*4+p] = d.page + 2;
        drops_seen++;
        plan_sb(d.sb, d.stream, position_of(d.page + 2, d.die));
      end
    end
  endtask

  // A staging burst: four zero entries of a fill, or the next four entries of the oldest completed die-page
  task automatic check_burst(burst_t b);
    logic [127:0] e[4];
    bit zero = 1;
    int area = int'((b.addr - footer_base) >>> 24);
    int j = int'((b.addr - area_addr(area)) >>> 4);
    for (int i = 0; i < 4; i++) begin
      e[i] = mem[b.addr+32*(i/2)][128*(i%2)+:128];
      if (e[i] != '0) zero = 0;
    end
    staging_bursts++;
    if (zero) zero_bursts++;
    else begin
      // A failed die-page may be walked after later ones, so the burst is matched by its area and entry
      int pick = -1;
      for (int i = 0; i < stage_jobs.size() && pick < 0; i++) begin
        dp_t d = dps[stage_jobs[i].key];
        if (((sb_area[d.sb] == area) || ((sb_area[d.sb] < 0) && ((area >> 2) == d.stream))) &&
            (d.base + 4 * stage_jobs[i].burst == j))
          pick = i;
      end
      if (pick < 0) report_error($sformatf("staging burst at %h (area %0d, entry %0d) matches no completed die-page", b.addr,
                                   area, j));
      else begin
        int key = stage_jobs[pick].key;
        dp_t d = dps[key];
        if (sb_area[d.sb] < 0) sb_area[d.sb] = area;
        for (int i = 0; i < 4; i++) begin
          if (e[i] !== exp_entry(d.sb, j + i))
            report_error($sformatf("footer entry %0d of superblock %0d: %h, expected %h", j + i, d.sb, e[i],
                           exp_entry(d.sb, j + i)));
        end
        stage_jobs[pick].burst++;
        if (stage_jobs[pick].burst == popcount4(d.planes)) stage_jobs.delete(pick);
      end
    end
  endtask

  // A footer program needs every data die-page completed and every entry of its footer units staged and acknowledged
  task automatic check_footer_ready(int sb, int key);
    if (sb_dps_left[sb] != 0) begin
      report_error($sformatf("footer die-page %h of superblock %0d programmed with %0d data die-pages open", key, sb,
                     sb_dps_left[sb]));
      return;
    end
    if (sb_area[sb] < 0) begin
      report_error($sformatf("footer die-page %h of superblock %0d programmed with nothing staged", key, sb));
      return;
    end
    if (sb_close_seen.exists(sb)) return;
    for (int j = 0; j < 256 * sb_footer[sb]; j += 2) begin
      longint a = area_addr(sb_area[sb]) + 16 * j;
      if (!mem.exists(a) || !mem_acked[a]) begin
        report_error($sformatf("footer die-page %h: entry %0d of superblock %0d not staged or not acknowledged", key, j, sb));
        return;
      end
      if (mem[a] !== {exp_entry(sb, j + 1), exp_entry(sb, j)}) begin
        report_error($sformatf("footer die-page %h: entries %0d and %0d of superblock %0d staged as %h, expected %h", key, j,
                       j + 1, sb, mem[a], {exp_entry(sb, j + 1), exp_entry(sb, j)}));
        return;
      end
    end
  endtask

  // Outputs stay quiet while the allocator is in reset, from the first clock edge that applies it
  bit reset_seen = 0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1;

  always @(negedge clk) begin
    #2;
    if (!rst_n && reset_seen && (lookup_rsp_valid || lookup_rsp.hit || prog_valid || rel_valid || gcbuf_free_valid ||
                   sys_cpl_valid || dram_req_valid || dram_w_valid || rpl_req_valid || sb_req_valid))
      report_error($sformatf("an output is active during reset: %b", {lookup_rsp_valid, lookup_rsp.hit, prog_valid, rel_valid, gcbuf_free_valid, sys_cpl_valid, dram_req_valid, dram_w_valid, rpl_req_valid, sb_req_valid}));
  end

  // Quiet pads: the erase barrier and the checkpoint pad a stream's head die-page only after 512 cycles without a
  // slot pop, a commit or a system-unit bind in that stream (durability.rst, System-unit port). A pad the stream
  // asks for itself (flush, system flush or re-placement) is exempt. Two cycles of slack cover the order in which
  // the two processes below see a clock edge.
  localparam longint QuietCycles = 512;
  longint edge_count = 0;
  longint last_busy[NumStreams];
  longint quiet_pads = 0;

  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      for (int k = 0; k < NumStreams; k++) last_busy[k] = edge_count;
    end else begin
      for (int k = 0; k < NumStreams; k++) begin
        if (slot_pop[k]) last_busy[k] = edge_count;
        if (commit_valid && (int'(commit.stream) == k) &&
            ((commit.kind == CommitWrite) || (commit.kind == CommitReloc)) &&
            (commit.new_ppa != PpaUnmapped) && (commit.new_ppa != PpaUncorrectable))
          last_busy[k] = edge_count;
      end
      if (sys_req_valid && sys_req_ready) last_busy[StreamSys] = edge_count;
    end
  end

  for (genvar gs = 0; gs < NumStreams; gs++) begin : g_quiet
    bit hold_q = 0;
    bit self_q = 0;
    longint idle_q = 0;

    always @(posedge clk) begin
      if (rst_n && !hold_q && dut.g_stream[gs].u_stream.u_gen.slot_hold_o && !self_q) begin
        quiet_pads++;
        if (idle_q < QuietCycles - 2)
          report_error($sformatf("stream %0d padded for the barrier or a checkpoint after %0d quiet cycles", gs, idle_q));
      end
      hold_q = dut.g_stream[gs].u_stream.u_gen.slot_hold_o;
      self_q = dut.g_stream[gs].pad_now;
      idle_q = edge_count - last_busy[gs];
    end
  end

  // Die-pages that lost every plane complete inside the allocator and never reach the program port
  always @(posedge clk) begin
    if (rst_n && dut.u_program.skip_cpl)
      skip_keys.push_back(make_ppa(int'(dut.u_program.prog_q.block), int'(dut.u_program.prog_q.page),
                                   int'(dut.u_program.prog_q.die), 0, 0) >>> 4);
  end

  // ---------------------------------------------------------------------------------------------------------------
  // Run
  task automatic apply_reset();
    slot_pop = '0;
    slot_busy = '0;
    commit_valid = 1'b0;
    sb_grant_valid = 1'b0;
    prog_cpl_valid = 1'b0;
    stg_rd_valid = '0;
    lookup_valid = 1'b0;
    unpin_valid = 1'b0;
    pad_req = 1'b0;
    barrier_pad = 1'b0;
    ckpt_pad = 1'b0;
    cap_valid = 1'b0;
    sys_req_valid = 1'b0;
    dram_req_ready = 1'b0;
    dram_w_ready = 1'b0;
    dram_b_valid = 1'b0;
    seq_cur = '0;
    rpl_req_ready = 1'b0;
    rpl_rsp_valid = 1'b0;
    rpl_wait_q.delete();
    rpl_due_q.delete();
    rst_n = 1'b0;
    ready = 1'b0;
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    ready = 1'b1;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("channels=%d", channels));
    void'($value$plusargs("dies=%d", dies));
    void'($value$plusargs("pages=%d", pages));
    void'($value$plusargs("bad_pct=%d", bad_pct));
    void'($value$plusargs("lag=%d", lag));
    void'($value$plusargs("fail_pct=%d", fail_pct));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("lookup_pct=%d", lookup_pct));
    void'($value$plusargs("max_busy=%d", max_busy));
    void'($value$plusargs("sys_pct=%d", sys_pct));
    void'($value$plusargs("jrnl_pct=%d", jrnl_pct));
    void'($value$plusargs("land_pct=%d", land_pct));
    void'($value$plusargs("linger_pct=%d", linger_pct));
    void'($value$plusargs("rpl_hold_max=%d", rpl_hold_max));
    cfg = '0;
    cfg.channels = 4'(channels);
    cfg.dies_per_channel = 4'(dies);
    cfg.pages_per_block = 11'(pages);
    cfg.blocks_per_plane = 13'(4096);
    cfg.footer_base = dram_addr_t'(footer_base);
    errors = 0;
    next_sb = 1;
    next_handle = 1;
    cycle = 0;
    lookups_hit = 0;
    lookups_must_hit = 0;
    pads_seen = 0;
    closes_seen = 0;
    releases_seen = 0;
    slot_pop = '0;
    slot_busy = '0;
    commit_valid = 1'b0;
    commit = '0;
    seq_cur = '0;
    sb_req_ready = 1'b0;
    sb_grant_valid = 1'b0;
    sb_grant = '0;
    prog_ready = 1'b0;
    prog_cpl_valid = 1'b0;
    prog_cpl = '0;
    stg_rd_valid = '0;
    stg_rd_id = '0;
    stg_rd_unit = '0;
    lookup_valid = 1'b0;
    lookup_ppa = '0;
    unpin_valid = 1'b0;
    unpin_stage_id = '0;
    rel_ready = 1'b0;
    rpl_req_ready = 1'b0;
    rpl_rsp_valid = 1'b0;
    rpl_rsp = '0;
    pad_req = 1'b0;
    barrier_pad = 1'b0;
    ckpt_pad = 1'b0;
    cap_valid = 1'b0;
    cap_seq = '0;
    sys_req_valid = 1'b0;
    sys_req = '0;
    dram_req_ready = 1'b0;
    dram_w_ready = 1'b0;
    dram_b_valid = 1'b0;
    dram_b = '0;
    footers_seen = 0;
    drops_seen = 0;
    landed_seen = 0;
    linger_hits = 0;
    held_programs = 0;
    skips_seen = 0;
    footer_skips = 0;
    staging_bursts = 0;
    zero_bursts = 0;
    headers_seen = 0;
    traffic = 1'b1;
    $display(
        "tb_hsw_write_alloc: seed %0d channels %0d dies %0d pages %0d bad %0d%% lag %0d fail_pct %0d%% cycles %0d reset %0d sys %0d%% journal %0d%%",
        seed, channels, dies, pages, bad_pct, lag, fail_pct, run_cycles, reset_at, sys_pct, jrnl_pct);
    @(negedge clk);
    apply_reset();

    // Traffic
    for (int i = 0; i < run_cycles; i++) begin
      @(negedge clk);
      cycle++;
      if ((reset_at != 0) && (i == reset_at)) begin
        $display("[%0d] reset in mid-traffic", cycle);
        apply_reset();
        continue;
      end
      step();
    end

    // Drain: no new ops, pad everything, let pins go
    traffic = 1'b0;
    lookup_pct = 0;
    begin
      longint start;
      start = cycle;
      while (1) begin
        @(negedge clk);
        cycle++;
        step();
        if (op_q.size() == 0 && rec_q.size() == 0 && unpin_q.size() == 0 && cpl_list.size() == 0 &&
            (longint'(host_durable) == seq_counter) && (longint'(all_durable) == seq_counter) &&
            (releases_seen_all()) && !sys_pending && (sys_cpls == sys_binds) && (stage_jobs.size() == 0) &&
            (aw_q.size() == 0) && (b_list.size() == 0) && closes_done())
          break;
        if (cycle - start > 50000) begin
          report_error($sformatf(
               "drain stuck: host_durable %0d all_durable %0d seq %0d unprog %0d",
               host_durable,
               all_durable,
               seq_counter,
               unprog_all.num()
               ));
          break;
        end
      end
      repeat (8) begin
        @(negedge clk);
        cycle++;
        step();
      end
    end
    final_checks();
    if (errors == 0)
      $display(
          "PASS tb_hsw_write_alloc (lookup hits %0d, must-hit %0d, pad beats %0d, closes %0d, footer beats %0d, staging bursts %0d with %0d zero fills, header beats %0d, system units %0d, plane drops %0d, die-pages never sent %0d, footer die-pages left out %0d, quiet pads %0d, landed %0d, linger hits %0d, held programs %0d)",
          lookups_hit,
          lookups_must_hit,
          pads_seen,
          closes_seen,
          footers_seen,
          staging_bursts,
          zero_bursts,
          headers_seen,
          sys_cpls,
          drops_seen,
          skips_seen,
          footer_skips,
          quiet_pads,
          landed_seen,
          linger_hits,
          held_programs
      );
    else $fatal(1, "FAIL tb_hsw_write_alloc with %0d errors", errors);
    $finish;
  end

  // Every superblock whose data die-pages have all completed must have its footer programmed and be closed
  function automatic bit closes_done();
    foreach (sb_dps_left[sb]) begin
      if ((sb_dps_left[sb] == 0) && !sb_closed.exists(sb)) return 0;
    end
    return 1;
  endfunction

  function automatic bit releases_seen_all();
    foreach (handle_ppa[h]) begin
      int key = handle_ppa[h] >>> 4;
      if (!handle_released.exists(h)) return 0;
      if (!dps[key].programmed) return 0;
    end
    return 1;
  endfunction

  task automatic final_checks();
    if (dut_host_units != model_host_units)
      report_error($sformatf("host units programmed %0d, expected %0d", dut_host_units, model_host_units));
    if (dut_gc_units != model_gc_units)
      report_error($sformatf("GC units programmed %0d, expected %0d", dut_gc_units, model_gc_units));
    if (dut_pad_units != model_pad_units)
      report_error($sformatf("pad units programmed %0d, expected %0d", dut_pad_units, model_pad_units));
    if (exc_expect.size() != 0) report_error("program-fail exceptions missing");
    if ((fail_pct != 0) && (drops_seen == 0)) report_error("no plane was dropped from an open superblock");
    if ((fail_pct != 0) && (footer_skips == 0)) report_error("no footer was left out after a failure");
    if ((land_pct != 0) && (landed_seen == 0)) report_error("no re-placement landed");
    if ((linger_pct != 0) && (linger_hits == 0)) report_error("no read of a re-placed unit was answered after its CAS answer");
    if ((land_pct != 0) && (linger_pct != 0) && (held_programs == 0))
      report_error("no replacement was programmed while a read of its old location held the buffer");
    if (sys_cpls != sys_binds) report_error($sformatf("%0d system units bound, %0d completed", sys_binds, sys_cpls));
    foreach (sb_first_seq[sb]) begin
      if (!sb_first_seen.exists(sb)) report_error($sformatf("no first event for superblock %0d", sb));
    end
    foreach (sb_dps_left[sb]) begin
      if ((sb_dps_left[sb] == 0) && !sb_closed.exists(sb)) begin
        report_error($sformatf("superblock %0d: data die-pages programmed but not closed", sb));
      end
    end
    foreach (dps[key]) begin
      if (dps[key].pins != 0) report_error($sformatf("die-page %h still pinned in the model", key));
    end
  endtask

  initial begin
    #(longint'(MaxCycles) * 10);
    $fatal(1, "cycle watchdog expired");
  end

endmodule
