// Unit testbench for the command intake
//
// Simple models of the map engine (with a trim walker), staging, the scheduler, the durability mark and the front
// end surround the intake. The bench keeps the map as the host sees it in arrival order and checks that every read
// returns the latest older write or trim of its LBA, that flushes and FUA writes complete only when durable, that
// credits stay within the limit, that every command completes exactly once, and the erase-barrier query.
module tb_cmd_intake;
  import hsw_pkg::*;

  localparam int unsigned NumLba = 24;
  localparam int unsigned LbaCount = 20;
  localparam int unsigned NumBlocks = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t cfg;
  logic ready;
  logic hcmd_valid;
  logic hcmd_ready;
  host_cmd_t hcmd;
  logic wr_credit_pulse;
  logic hcpl_valid;
  logic hcpl_ready;
  host_cpl_t hcpl;
  logic hcopy_valid;
  logic hcopy_ready;
  tag_t hcopy_tag;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic trim_req_valid;
  logic trim_req_ready;
  trim_req_t trim_req;
  logic trim_done_valid;
  logic [CmdIdWidth-1:0] trim_done_cmd;
  trim_window_t [TrimWindows-1:0] trim_win;
  seq_t seq_cur;
  logic lookup_valid;
  ppa_t lookup_ppa;
  logic lookup_rsp_valid;
  buf_lookup_rsp_t lookup_rsp;
  logic unpin_valid;
  logic [StageIdWidth-1:0] unpin_stage_id;
  logic rel_valid;
  logic rel_ready;
  handle_t rel_handle;
  logic hrd_valid;
  logic hrd_ready;
  host_read_req_t hrd;
  logic hrd_cpl_valid;
  host_read_cpl_t hrd_cpl;
  seq_t host_durable;
  logic pad_req;
  logic wr_allow;
  logic wr_credit;
  logic rdq_valid;
  sb_id_t rdq_sb;
  logic rdq_rsp_valid;
  logic rdq_busy;
  stat_inc_t stat;
  logic exc_valid;
  exc_t exc;

  hsw_cmd_intake dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .ready_i           (ready),
      .hcmd_valid_i      (hcmd_valid),
      .hcmd_ready_o      (hcmd_ready),
      .hcmd_i            (hcmd),
      .hcmd_wr_credit_o  (wr_credit_pulse),
      .hcpl_valid_o      (hcpl_valid),
      .hcpl_ready_i      (hcpl_ready),
      .hcpl_o            (hcpl),
      .hcopy_valid_i     (hcopy_valid),
      .hcopy_ready_o     (hcopy_ready),
      .hcopy_tag_i       (hcopy_tag),
      .map_req_valid_o   (map_req_valid),
      .map_req_ready_i   (map_req_ready),
      .map_req_o         (map_req),
      .map_rsp_valid_i   (map_rsp_valid),
      .map_rsp_i         (map_rsp),
      .trim_req_valid_o  (trim_req_valid),
      .trim_req_ready_i  (trim_req_ready),
      .trim_req_o        (trim_req),
      .trim_done_valid_i (trim_done_valid),
      .trim_done_cmd_i   (trim_done_cmd),
      .trim_win_i        (trim_win),
      .seq_cur_i         (seq_cur),
      .lookup_valid_o    (lookup_valid),
      .lookup_ppa_o      (lookup_ppa),
      .lookup_rsp_valid_i(lookup_rsp_valid),
      .lookup_rsp_i      (lookup_rsp),
      .unpin_valid_o     (unpin_valid),
      .unpin_stage_id_o  (unpin_stage_id),
      .rel_valid_i       (rel_valid),
      .rel_ready_o       (rel_ready),
      .rel_handle_i      (rel_handle),
      .hrd_valid_o       (hrd_valid),
      .hrd_ready_i       (hrd_ready),
      .hrd_o             (hrd),
      .hrd_cpl_valid_i   (hrd_cpl_valid),
      .hrd_cpl_i         (hrd_cpl),
      .host_durable_i    (host_durable),
      .pad_req_o         (pad_req),
      .wr_allow_i        (wr_allow),
      .wr_credit_i       (wr_credit),
      .rdq_valid_i       (rdq_valid),
      .rdq_sb_i          (rdq_sb),
      .rdq_rsp_valid_o   (rdq_rsp_valid),
      .rdq_busy_o        (rdq_busy),
      .stat_o            (stat),
      .exc_valid_o       (exc_valid),
      .exc_o             (exc)
  );

  int errors = 0;
  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Host-order model: what each LBA holds after every command that arrived so far
  // Write identity is its tag; -1 is unmapped.
  int host_map[NumLba];

  typedef struct {
    host_op_e op;
    logic fua;
    int lba;
    int count;
    handle_t handle;
    int expect_write;  // reads: tag of the write they must return, -1 for unmapped
    bit expect_invalid;
    longint flush_seq;
    bit done;
    bit hit_pending;
    bit uncorrectable;
    longint write_seq;
    bit credited;
    int ppa;
  } cmd_t;

  cmd_t cmds[int];  // by tag
  int next_tag;
  int outstanding;
  int writes_credited_open;
  int credits_held;
  int credits_granted;
  bit force_no_credit;
  bit stop_credits = 0;

  // Map engine model
  int map_ppa[NumLba];
  int ppa_tag[int];
  handle_t ppa_handle[int];
  int next_ppa;
  longint seq_counter;

  typedef struct {
    longint   due;
    map_rsp_t rsp;
  } map_rsp_item_t;
  map_rsp_item_t map_q[$];

  // Staging model: PPA to handle, pin count, release time
  typedef struct {
    int ppa;
    handle_t handle;
    int pins;
    longint program_done;
  } stage_t;
  stage_t stage[int];  // by stage id
  int next_stage;
  handle_t release_q[$];
  int releases_expected[handle_t];

  // Scheduler model
  typedef struct {
    longint due;
    host_read_cpl_t cpl;
  } hrd_item_t;
  hrd_item_t hrd_q[$];

  // Trim walker model, one walk at a time
  trim_req_t trims[$];
  bit walking;
  int walk_cursor;
  int walk_last;
  int walk_cmd;
  longint walk_next;

  // Reads holding a PPA, for the barrier check
  typedef struct {
    int tag;
    int block;
    longint start;
    longint stop;
  } hold_t;
  hold_t holds[$];

  // Copy-done queue
  typedef struct {
    longint due;
    int tag;
  } copy_t;
  copy_t copy_q[$];

  int stat_sum[NumStats];
  int exc_count;
  int exc_expected;
  // Tags with an uncorrectable exception, and tags whose uncorrectable completion was seen
  bit exc_tags[int];
  bit uncorrectable_done[int];
  int completions;
  int max_credits_out;

  function automatic int block_of(int ppa);
    return (ppa >> 20) & 12'hFFF;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment, one process per neighbour
  int map_ready_pct = 70;
  int cpl_ready_pct = 70;
  logic lookup_d1_valid;
  ppa_t lookup_d1_ppa;
  int hrd_seen_ppa[int];
  handle_t hrd_seen_handle[int];
  fop_result_e hrd_result[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      map_q.delete();
      hrd_q.delete();
      trims.delete();
      walking = 0;
      map_rsp_valid <= 1'b0;
      trim_done_valid <= 1'b0;
      lookup_rsp_valid <= 1'b0;
      hrd_cpl_valid <= 1'b0;
      trim_win <= '0;
      map_req_ready <= 1'b0;
      trim_req_ready <= 1'b0;
      hrd_ready <= 1'b0;
      hcpl_ready <= 1'b0;
      rel_valid <= 1'b0;
      hcopy_valid <= 1'b0;
      wr_credit <= 1'b0;
      rdq_valid <= 1'b0;
    end else begin
      // Map ops take effect in arrival order
      if (map_req_valid && map_req_ready) begin
        map_rsp_item_t it;
        int lba;
        lba = int'(map_req.lba);
        if (walking && lba >= walk_cursor && lba <= walk_last)
          fail("map op inside an unwalked trim window");
        it.due = cycle + $urandom_range(1, 30);
        it.rsp = '0;
        it.rsp.id = map_req.id;
        it.rsp.landed = 1'b1;
        if (map_req.op == MapRead) begin
          it.rsp.old_ppa = (map_ppa[lba] < 0) ? PpaUnmapped : ppa_t'(map_ppa[lba]);
        end else if (map_req.op == MapExchange) begin
          int ppa;
          int sid;
          ppa = ($urandom_range(NumBlocks - 1) << 20) | (next_ppa & 20'hFFFFF);
          next_ppa++;
          seq_counter++;
          it.rsp.old_ppa = (map_ppa[lba] < 0) ? PpaUnmapped : ppa_t'(map_ppa[lba]);
          it.rsp.new_ppa = ppa_t'(ppa);
          it.rsp.seq = seq_counter;
          map_ppa[lba] = ppa;
          ppa_tag[ppa] = tag_of_handle(map_req.handle);
          ppa_handle[ppa] = map_req.handle;
          sid = next_stage;
          next_stage = (next_stage + 1) % 512;
          stage[sid] = '{
              ppa: ppa,
              handle: map_req.handle,
              pins: 0,
              program_done: cycle + $urandom_range(5, 300)
          };
        end else begin
          fail("unexpected map op from intake");
        end
        map_q.push_back(it);
      end
      map_rsp_valid <= 1'b0;
      foreach (map_q[k]) begin
        if (map_q[k].due <= cycle) begin
          map_rsp_valid <= 1'b1;
          map_rsp <= map_q[k].rsp;
          map_q.delete(k);
          break;
        end
      end
      map_req_ready <= ($urandom_range(99) < map_ready_pct);

      // Trims start one at a time and walk one LBA every other cycle
      if (trim_req_valid && trim_req_ready) trims.push_back(trim_req);
      trim_req_ready  <= ($urandom_range(99) < 50);
      trim_done_valid <= 1'b0;
      if (!walking && trims.size() != 0) begin
        trim_req_t t;
        t = trims.pop_front();
        walking = 1;
        walk_cursor = int'(t.lba);
        walk_last = int'(t.lba) + int'(t.count) - 1;
        walk_cmd = int'(t.cmd_id);
        walk_next = cycle + $urandom_range(3, 10);
        seq_counter++;
      end else if (walking && cycle >= walk_next) begin
        map_ppa[walk_cursor] = -1;
        walk_cursor++;
        walk_next = cycle + 2;
        if (walk_cursor > walk_last) begin
          walking = 0;
          trim_done_valid <= 1'b1;
          trim_done_cmd   <= walk_cmd[CmdIdWidth-1:0];
        end
      end
      trim_win <= '0;
      if (walking) begin
        trim_win[1].active <= 1'b1;
        trim_win[1].cursor <= walk_cursor;
        trim_win[1].last   <= walk_last;
      end

      // Staging lookups answer two cycles later
      lookup_rsp_valid <= 1'b0;
      if (lookup_d1_valid) begin
        int found;
        found = -1;
        foreach (stage[s]) if (stage[s].ppa == int'(lookup_d1_ppa)) found = s;
        lookup_rsp_valid <= 1'b1;
        lookup_rsp <= '0;
        if (found >= 0 && $urandom_range(99) < 80) begin
          stage[found].pins++;
          lookup_rsp.hit <= 1'b1;
          lookup_rsp.buf_handle <= stage[found].handle;
          lookup_rsp.stage_id <= found[StageIdWidth-1:0];
        end
      end
      if (unpin_valid) begin
        int sid;
        sid = int'(unpin_stage_id);
        if (!stage.exists(sid) || stage[sid].pins == 0)
          fail("unpin of an entry that is not pinned");
        else stage[sid].pins--;
      end

      // Programs complete and release their handles once unpinned
      foreach (stage[s]) begin
        if (stage[s].program_done <= cycle && stage[s].pins == 0) begin
          release_q.push_back(stage[s].handle);
          releases_expected[stage[s].handle] = 1;
          stage.delete(s);
        end
      end
      if (rel_valid && rel_ready) void'(release_q.pop_front());
      if (!rel_valid || rel_ready) begin
        rel_valid <= release_q.size() != 0;
        if (release_q.size() != 0) rel_handle <= release_q[0];
      end

      // Scheduler reads
      if (hrd_valid && hrd_ready) begin
        hrd_item_t it;
        int r;
        if (!ppa_tag.exists(int'(hrd.ppa))) fail("host read of a PPA never written");
        it.due = cycle + $urandom_range(3, 60);
        it.cpl = '0;
        it.cpl.cmd_id = hrd.cmd_id;
        r = $urandom_range(99);
        it.cpl.result = (r < 4) ? FopUncorrectable : (r < 6) ? FopErased : FopOk;
        hrd_q.push_back(it);
        hrd_seen_ppa[int'(hrd.cmd_id)] = int'(hrd.ppa);
        hrd_seen_handle[int'(hrd.cmd_id)] = hrd.buf_handle;
        hrd_result[int'(hrd.cmd_id)] = it.cpl.result;
      end
      hrd_ready <= ($urandom_range(99) < 60);
      hrd_cpl_valid <= 1'b0;
      foreach (hrd_q[k]) begin
        if (hrd_q[k].due <= cycle) begin
          hrd_cpl_valid <= 1'b1;
          hrd_cpl <= hrd_q[k].cpl;
          hrd_q.delete(k);
          break;
        end
      end

      hcpl_ready <= ($urandom_range(99) < cpl_ready_pct);

      // Copy done for buffer hits
      if (hcopy_valid && hcopy_ready) void'(copy_q.pop_front());
      if (!hcopy_valid || hcopy_ready) begin
        hcopy_valid <= 1'b0;
        if (copy_q.size() != 0 && copy_q[0].due <= cycle) begin
          hcopy_valid <= 1'b1;
          hcopy_tag   <= tag_t'(copy_q[0].tag);
        end
      end

      wr_credit <= !wr_allow && !stop_credits && ($urandom_range(99) < 20);
      rdq_valid <= ($urandom_range(99) < 10);
      rdq_sb <= sb_id_t'($urandom_range(NumBlocks - 1));
    end
  end

  // Durability mark lags the sequence and catches up faster while padding is asked for
  always @(posedge clk) begin
    if (!rst_n) begin
      host_durable <= '0;
    end else begin
      if (host_durable < seq_counter && ($urandom_range(99) < (pad_req ? 30 : 3)))
        host_durable <= host_durable + 1;
    end
  end
  assign seq_cur = seq_counter;

  // Lookup delay line
  always @(posedge clk) begin
    lookup_d1_valid <= rst_n && lookup_valid;
    lookup_d1_ppa   <= lookup_ppa;
  end

  int slot_tag[int];

  // Track which tag sits in which table slot, for scheduler and map checks
  always @(posedge clk) begin
    if (rst_n && map_rsp_valid) begin
      int tag;
      tag = slot_tag[int'(map_rsp.id)];
      if (cmds.exists(tag) && cmds[tag].op == HostRead && map_rsp.old_ppa != PpaUnmapped) begin
        hold_t h;
        h.tag   = tag;
        h.block = int'(map_rsp.old_ppa[31:20]);
        h.start = cycle;
        h.stop  = -1;
        holds.push_back(h);
      end
      if (cmds.exists(tag) && cmds[tag].op == HostWrite) cmds[tag].write_seq = map_rsp.seq;
    end
  end

  always @(posedge clk) begin
    if (rst_n && map_req_valid && map_req_ready)
      slot_tag[int'(map_req.id)] = tag_of_handle(map_req.handle);
  end

  function automatic int tag_of_handle(handle_t h);
    return int'(h[15:0]);
  endfunction

  function automatic void end_hold(int tag);
    foreach (holds[k]) begin
      if (holds[k].tag == tag && holds[k].stop < 0) holds[k].stop = cycle;
    end
  endfunction

  // Barrier query check, strict only where the answer cannot depend on pipeline timing
  sb_id_t rdq_d1_sb;
  sb_id_t rdq_d2_sb;
  logic   rdq_d1;
  logic   rdq_d2;
  always @(posedge clk) begin
    rdq_d1 <= rst_n && rdq_valid;
    rdq_d2 <= rst_n && rdq_d1;
    rdq_d1_sb <= rdq_sb;
    rdq_d2_sb <= rdq_d1_sb;
    if (rst_n) begin
      if (rdq_rsp_valid != rdq_d2) fail("erase-barrier answer not two cycles after its query");
      if (rdq_rsp_valid) begin
        bit must_busy;
        bit must_free;
        must_busy = 0;
        must_free = 1;
        foreach (holds[k]) begin
          if (holds[k].block == int'(rdq_d2_sb)) begin
            if (holds[k].start <= cycle - 5 && holds[k].stop < 0) must_busy = 1;
            if (holds[k].stop < 0 || holds[k].stop >= cycle - 6) must_free = 0;
          end
        end
        if (must_busy && !rdq_busy)
          fail($sformatf("barrier query missed a read in block %0d", rdq_d2_sb));
        if (must_free && rdq_busy)
          fail($sformatf("barrier query busy for idle block %0d", rdq_d2_sb));
      end
    end
  end

  // Credits
  always @(posedge clk) begin
    if (rst_n && wr_credit_pulse) begin
      credits_held++;
      credits_granted++;
    end
    if (rst_n && (credits_held + writes_credited_open) > max_credits_out) begin
      max_credits_out = credits_held + writes_credited_open;
    end
    if (rst_n && (credits_held + writes_credited_open) > int'(WriteCreditLimit)) begin
      fail("more write credits outstanding than the limit");
    end
  end

  // Statistics and exceptions
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumStats; i++) stat_sum[i] += int'(stat[i]);
      if (exc_valid) begin
        exc_count++;
        exc_tags[int'(exc.info)] = 1'b1;
        if (exc.code != ExcUncorrectable) fail("unexpected exception code");
        if (!cmds.exists(int'(exc.info)) || !cmds[int'(exc.info)].uncorrectable) begin
          fail("uncorrectable exception with a wrong tag");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion checker
  always @(posedge clk) begin
    if (rst_n && hcpl_valid && hcpl_ready) begin
      if (hcpl.kind == CplBufRelease) begin
        if (!releases_expected.exists(hcpl.buf_handle)) fail("BUF_RELEASE of an unknown handle");
        else releases_expected.delete(hcpl.buf_handle);
        if (hcpl.tag != 0 || hcpl.status != StatusOk) fail("BUF_RELEASE fields");
      end else begin
        int tag;
        tag = int'(hcpl.tag);
        completions++;
        if (!cmds.exists(tag) || cmds[tag].done) begin
          fail($sformatf("completion for tag %0d that is not outstanding", tag));
        end else begin
          cmd_t c;
          c = cmds[tag];
          cmds[tag].done = 1;
          outstanding--;
          if (c.credited) writes_credited_open--;
          if (c.expect_invalid) begin
            if (hcpl.status != StatusInvalid)
              fail($sformatf("tag %0d should complete INVALID", tag));
          end else begin
            if (hcpl.status == StatusInvalid) fail($sformatf("tag %0d completed INVALID", tag));
            unique case (c.op)
              HostRead: check_read(tag, c);
              HostWrite: begin
                if (hcpl.status != StatusOk) fail("write status");
                if (c.fua && host_durable < c.write_seq) fail("FUA write completed before durable");
              end
              HostFlush: begin
                if (hcpl.status != StatusOk) fail("flush status");
                if (host_durable < c.flush_seq) fail("flush completed before durable");
              end
              default:  if (hcpl.status != StatusOk) fail("trim status");
            endcase
          end
          if (hcpl.status != StatusBufferHit) begin
            end_hold(tag);
            cmds.delete(tag);
          end else begin
            copy_t cp;
            cp.due = cycle + $urandom_range(1, 40);
            cp.tag = tag;
            copy_q.push_back(cp);
          end
        end
      end
    end
    if (rst_n && hcopy_valid && hcopy_ready) begin
      end_hold(int'(hcopy_tag));
      cmds.delete(int'(hcopy_tag));
    end
  end

  task automatic check_read(int tag, cmd_t c);
    if (c.expect_write < 0) begin
      if (hcpl.status != StatusUnmapped)
        fail($sformatf("read tag %0d: status %0d, want UNMAPPED", tag, hcpl.status));
    end else if (hcpl.status == StatusBufferHit) begin
      if (tag_of_handle(hcpl.buf_handle) != c.expect_write) begin
        fail($sformatf(
             "read tag %0d hit handle of write %0d, want %0d", tag, hcpl.buf_handle, c.expect_write
             ));
      end
    end else if (hcpl.status == StatusOk || hcpl.status == StatusUncorrectable) begin
      int slot;
      slot = -1;
      foreach (hrd_seen_ppa[s]) if (slot_tag.exists(s) && slot_tag[s] == tag) slot = s;
      if (slot < 0) begin
        fail($sformatf("read tag %0d completed without a flash read", tag));
      end else begin
        if (ppa_tag[hrd_seen_ppa[slot]] != c.expect_write) begin
          fail($sformatf(
               "read tag %0d read data of write %0d, want %0d",
               tag,
               ppa_tag[hrd_seen_ppa[slot]],
               c.expect_write
               ));
        end
        if (hrd_seen_handle[slot] != c.handle) fail("host read into the wrong buffer");
        if ((hrd_result[slot] != FopOk) != (hcpl.status == StatusUncorrectable))
          fail("read result status");
        if (hcpl.status == StatusUncorrectable) begin
          exc_expected++;
          uncorrectable_done[int'(tag)] = 1'b1;
        end
        if (hcpl.buf_handle != c.handle) fail("read completion handle");
        hrd_seen_ppa.delete(slot);
      end
    end else begin
      fail($sformatf("read tag %0d: status %0d", tag, hcpl.status));
    end
  endtask

  // Mark the reads that the scheduler model failed, so the exception check can name them
  always @(posedge clk) begin
    if (rst_n && hrd_cpl_valid && hrd_cpl.result != FopOk) begin
      if (slot_tag.exists(int'(hrd_cpl.cmd_id)))
        cmds[slot_tag[int'(hrd_cpl.cmd_id)]].uncorrectable = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Front end
  task automatic send(host_op_e op, int lba, int count, bit fua);
    cmd_t c;
    int   tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % 65536;
    c.op = op;
    c.fua = fua;
    c.lba = lba;
    c.count = count;
    c.handle = handle_t'(tag) | 32'hA500_0000;
    c.done = 0;
    c.hit_pending = 0;
    c.uncorrectable = 0;
    c.write_seq = 0;
    c.credited = 0;
    c.expect_write = -1;
    c.expect_invalid = 0;
    @(negedge clk);
    hcmd_valid = 1'b1;
    hcmd.opcode = op;
    hcmd.fua = fua;
    hcmd.tag = tag_t'(tag);
    hcmd.lba = lba_t'(lba);
    hcmd.count = count;
    hcmd.buf_handle = c.handle;
    while (!hcmd_ready) @(negedge clk);
    // Accepted at the next rising edge: model the command now, in arrival order
    unique case (op)
      HostRead: begin
        c.expect_invalid = (lba >= LbaCount);
        if (!c.expect_invalid) c.expect_write = host_map[lba];
      end
      HostWrite: begin
        if (credits_held == 0) begin
          if (!force_no_credit) fail("front end sent a WRITE without a credit");
          c.expect_invalid = 1;
        end else begin
          credits_held--;
          c.credited = 1;
          writes_credited_open++;
          c.expect_invalid = (lba >= LbaCount);
        end
        if (!c.expect_invalid) host_map[lba] = tag;
      end
      HostTrim: begin
        c.expect_invalid = (count == 0) || (lba + count > LbaCount);
        if (!c.expect_invalid) for (int l = lba; l < lba + count; l++) host_map[l] = -1;
      end
      default: c.flush_seq = seq_counter;
    endcase
    cmds[tag] = c;
    outstanding++;
    @(negedge clk);
    hcmd_valid = 1'b0;
  endtask

  task automatic random_command();
    int r;
    int lba;
    r = $urandom_range(99);
    lba = ($urandom_range(99) < 5) ? $urandom_range(LbaCount, NumLba - 1) :
        $urandom_range(LbaCount - 1);
    if (r < 40) begin
      send(HostRead, lba, 0, 1'b0);
    end else if (r < 80) begin
      if (credits_held > 0) send(HostWrite, lba, 0, ($urandom_range(99) < 10));
      else send(HostRead, lba, 0, 1'b0);
    end else if (r < 90) begin
      int count;
      count = ($urandom_range(99) < 5) ? 0 : $urandom_range(1, 6);
      send(HostTrim, lba, count, 1'b0);
    end else begin
      send(HostFlush, 0, 0, 1'b0);
    end
  endtask

  task automatic start_fresh();
    // A reset can drop the completion of a read whose exception has already left
    foreach (exc_tags[t]) begin
      if (!uncorrectable_done.exists(t)) exc_expected++;
    end
    exc_tags.delete();
    uncorrectable_done.delete();
    cmds.delete();
    copy_q.delete();
    holds.delete();
    stage.delete();
    release_q.delete();
    releases_expected.delete();
    hrd_seen_ppa.delete();
    slot_tag.delete();
    for (int l = 0; l < NumLba; l++) begin
      host_map[l] = -1;
      map_ppa[l]  = -1;
    end
    outstanding = 0;
    writes_credited_open = 0;
    credits_held = 0;
    force_no_credit = 0;
    seq_counter = 0;
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((outstanding != 0 || copy_q.size() != 0 || cmds.size() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard == 20000)
      fail($sformatf("drain timed out with %0d commands outstanding", outstanding));
  endtask

  // ---------------------------------------------------------------------------
  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.lba_count = LbaCount;
    ready = 1'b0;
    wr_allow = 1'b1;
    hcmd_valid = 1'b0;
    hcmd = '0;
    next_tag = 1;
    next_ppa = 0;
    seq_counter = 0;
    next_stage = 0;
    start_fresh();
    repeat (3) @(posedge clk);
    if (hcmd_ready) fail("hcmd_ready high in reset");
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    if (hcmd_ready || wr_credit_pulse) fail("ready or credit before the block is ready");
    ready = 1'b1;

    // Phase 1: random mix on a few LBAs, credits granted freely
    repeat (3000) begin
      random_command();
      if ($urandom_range(99) < 20) repeat ($urandom_range(1, 5)) @(posedge clk);
    end
    drain();
    $display("phase 1: %0d completions, peak credits outstanding %0d", completions,
             max_credits_out);

    // Phase 2: metered credits, then a WRITE sent without a credit
    wr_allow = 1'b0;
    repeat (1000) random_command();
    // Spend the banked credits until no grant comes for a while
    stop_credits = 1;
    begin
      int quiet;
      quiet = 0;
      while (quiet < 200) begin
        if (credits_held != 0) begin
          send(HostWrite, $urandom_range(LbaCount - 1), 0, 1'b0);
          quiet = 0;
        end else begin
          @(posedge clk);
          quiet++;
        end
      end
    end
    force_no_credit = 1;
    send(HostWrite, 3, 0, 1'b0);
    force_no_credit = 0;
    stop_credits = 0;
    drain();
    wr_allow = 1'b1;

    // Phase 3: stalled completion port with releases waiting, then a flood of reads
    cpl_ready_pct = 5;
    repeat (400) random_command();
    cpl_ready_pct = 70;
    drain();

    // Phase 4: reset in mid-traffic, then a command in the first cycles after reset
    fork
      repeat (300) random_command();
      begin
        repeat (200 + $urandom_range(200)) @(posedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    hcmd_valid = 1'b0;
    @(posedge clk);
    start_fresh();
    copy_q.delete();
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) begin
      @(negedge clk);
      if (hcmd_ready !== 1'b0 && hcmd_ready !== 1'b1) fail("hcmd_ready unknown after reset");
    end
    repeat (1000) random_command();
    drain();

    if (stat_sum[StatUncorrectable] != exc_count)
      fail("uncorrectable statistic differs from exceptions");
    if (exc_count != exc_expected)
      fail($sformatf("exceptions %0d, expected %0d", exc_count, exc_expected));
    $display("done: %0d completions, %0d buffer hits, %0d uncorrectable, %0d throttle cycles",
             completions, stat_sum[StatBufferHits], exc_count, stat_sum[StatThrottleCycles]);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: bench did not finish");
  end

endmodule
