// Unit testbench for the checkpoint engine, with models of DRAM, the map clean port, the superblock table, the
// system stream and the system-op port
module tb_hsw_checkpoint;
  import hsw_pkg::*;

  localparam logic [39:0] MapBase = 40'h01_0000_0000;
  localparam logic [39:0] BbtBase = 40'h02_0000_0000;
  localparam logic [39:0] CkptBase = 40'h03_0000_0000;
  localparam int unsigned Pages = 4;
  localparam int unsigned SlotsPerSb = 64;
  localparam int unsigned FirstSysSb = 10;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  logic format_start;
  logic format_busy_in;
  logic format_busy;
  logic request;
  logic host_write;
  logic rebuild_start;
  logic retire_valid;
  retire_rec_t retire_in;
  // Retirements the record must list, in the order they were sent, and checkpoints that started over
  logic [19:0] window_want[$];
  int restarts_seen;
  logic anchor_load_valid;
  anchor_pos_t anchor_load;
  logic busy;
  logic done;
  logic [15:0] count;
  seq_t last_c;
  logic [31:0] anchor_gen;
  seq_t seq_cur;
  logic trim_walk_valid;
  seq_t trim_walk_seq;
  seq_t all_durable;
  logic pad_req;
  logic clean_valid;
  logic clean_ready;
  map_clean_req_t clean;
  logic clean_done;
  logic dump_valid;
  sb_id_t dump_sb;
  logic dump_rsp_valid;
  sb_entry_t dump_rsp;
  logic release_valid;
  logic release_ready;
  sb_id_t release_sb;
  logic sys_req_valid;
  logic sys_req_ready;
  sys_unit_req_t sys_req;
  logic sys_cpl_valid;
  sys_unit_cpl_t sys_cpl;
  logic ckpt_op_valid;
  logic ckpt_op_ready;
  sysop_req_t ckpt_op;
  logic ckpt_beat_valid;
  sysop_beat_t ckpt_beat;
  logic rebuild_op_valid;
  logic rebuild_op_ready;
  sysop_req_t rebuild_op;
  logic rebuild_beat_valid;
  sysop_beat_t rebuild_beat;
  logic exc_valid;
  exc_t exc;
  logic sysop_valid;
  logic sysop_ready;
  sysop_req_t sysop;
  logic sysop_beat_valid;
  sysop_beat_t sysop_beat;
  logic rebuild_beat_ready;
  logic arb_beat_ready;
  logic arb_beat_ready_q;
  logic rebuild_ready_q;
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

  // Generation of the drive before the format; the format's anchors count on from it
  logic [31:0] gen_floor = 32'd7;

  hsw_checkpoint dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .format_start_i     (format_start),
      .gen_floor_i        (gen_floor),
      .format_busy_i      (format_busy_in),
      .format_busy_o      (format_busy),
      .request_i          (request),
      .host_write_i       (host_write),
      .rebuild_start_i    (rebuild_start),
      .retire_valid_i     (retire_valid),
      .retire_i           (retire_in),
      .anchor_load_valid_i(anchor_load_valid),
      .anchor_load_i      (anchor_load),
      .busy_o             (busy),
      .done_o             (done),
      .count_o            (count),
      .last_c_o           (last_c),
      .anchor_gen_o       (anchor_gen),
      .anchor_pair_o      (),
      .seq_cur_i          (seq_cur),
      .trim_walk_valid_i  (trim_walk_valid),
      .trim_walk_seq_i    (trim_walk_seq),
      .all_durable_i      (all_durable),
      .pad_req_o          (pad_req),
      .clean_valid_o      (clean_valid),
      .clean_ready_i      (clean_ready),
      .clean_o            (clean),
      .clean_done_i       (clean_done),
      .dump_valid_o       (dump_valid),
      .dump_sb_o          (dump_sb),
      .dump_rsp_valid_i   (dump_rsp_valid),
      .dump_rsp_i         (dump_rsp),
      .release_valid_o    (release_valid),
      .release_ready_i    (release_ready),
      .release_sb_o       (release_sb),
      .sys_req_valid_o    (sys_req_valid),
      .sys_req_ready_i    (sys_req_ready),
      .sys_req_o          (sys_req),
      .sys_cpl_valid_i    (sys_cpl_valid),
      .sys_cpl_i          (sys_cpl),
      .sysop_valid_o      (ckpt_op_valid),
      .sysop_ready_i      (ckpt_op_ready),
      .sysop_o            (ckpt_op),
      .sysop_beat_valid_i (ckpt_beat_valid),
      .sysop_beat_i       (ckpt_beat),
      .dram_req_valid_o   (dram_req_valid),
      .dram_req_ready_i   (dram_req_ready),
      .dram_req_o         (dram_req),
      .dram_w_valid_o     (dram_w_valid),
      .dram_w_ready_i     (dram_w_ready),
      .dram_w_o           (dram_w),
      .dram_r_valid_i     (dram_r_valid),
      .dram_r_i           (dram_r),
      .dram_b_valid_i     (dram_b_valid),
      .dram_b_i           (dram_b),
      .exc_valid_o        (exc_valid),
      .exc_o              (exc)
  );

  // The system-op arbiter sits between the engine and the op model, with a rebuild side driven by the bench
  hsw_sysop_arb u_arb (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .rebuild_valid_i     (rebuild_op_valid),
      .rebuild_ready_o     (rebuild_op_ready),
      .rebuild_req_i       (rebuild_op),
      .rebuild_beat_valid_o(rebuild_beat_valid),
      .rebuild_beat_ready_i(rebuild_beat_ready),
      .rebuild_beat_o      (rebuild_beat),
      .ckpt_valid_i        (ckpt_op_valid),
      .ckpt_ready_o        (ckpt_op_ready),
      .ckpt_req_i          (ckpt_op),
      .ckpt_beat_valid_o   (ckpt_beat_valid),
      .ckpt_beat_o         (ckpt_beat),
      .sysop_valid_o       (sysop_valid),
      .sysop_ready_i       (sysop_ready),
      .sysop_o             (sysop),
      .sysop_beat_valid_i  (sysop_beat_valid),
      .sysop_beat_ready_o  (arb_beat_ready),
      .sysop_beat_i        (sysop_beat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors;
  int cycle;
  always @(posedge clk) cycle++;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // DRAM model: memory of words, write bursts in request order, reads after a delay
  logic [255:0] mem[longint];
  typedef struct {
    longint addr;
    int beats;
  } burst_t;
  burst_t aw_q[$];
  int b_due_q[$];
  typedef struct {
    longint addr;
    int due;
  } rd_t;
  rd_t rd_q[$];
  int w_beat;

  function automatic logic [255:0] mem_read(longint addr);
    return mem.exists(addr >> 5) ? mem[addr>>5] : '0;
  endfunction

  always @(posedge clk) begin
    dram_b_valid <= 1'b0;
    dram_r_valid <= 1'b0;
    if (!rst_n) begin
      aw_q.delete();
      b_due_q.delete();
      rd_q.delete();
      w_beat = 0;
      dram_req_ready <= 1'b0;
      dram_w_ready <= 1'b0;
    end else begin
      if (dram_req_valid && dram_req_ready) begin
        if (dram_req.write) aw_q.push_back('{addr: longint'(dram_req.addr), beats: int'(dram_req.len) + 1});
        else rd_q.push_back('{addr: longint'(dram_req.addr), due: cycle + $urandom_range(3, 20)});
      end
      if (dram_w_valid && dram_w_ready) begin
        if (aw_q.size() == 0) begin
          fail("write beat before its request");
        end else begin
          mem[(aw_q[0].addr>>5)+w_beat] = dram_w.data;
          w_beat++;
          if (dram_w.last != (w_beat == aw_q[0].beats)) fail("write last misplaced");
          if (w_beat == aw_q[0].beats) begin
            void'(aw_q.pop_front());
            w_beat = 0;
            b_due_q.push_back(cycle + $urandom_range(2, 15));
          end
        end
      end
      if (b_due_q.size() != 0 && b_due_q[0] <= cycle) begin
        void'(b_due_q.pop_front());
        dram_b_valid <= 1'b1;
        dram_b <= '0;
      end
      if (rd_q.size() != 0 && rd_q[0].due <= cycle) begin
        rd_t r;
        r = rd_q.pop_front();
        dram_r_valid <= 1'b1;
        dram_r <= '0;
        dram_r.data <= mem_read(r.addr);
        dram_r.last <= 1'b1;
      end
      dram_req_ready <= $urandom_range(0, 3) != 0;
      // Write data is taken only behind its accepted request, as the AXI mux does
      dram_w_ready <= ($urandom_range(0, 3) != 0) && (aw_q.size() != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences: host traffic moves seq_cur, durability trails it and catches up while pads are asked for
  always @(posedge clk) begin
    host_write <= 1'b0;
    if (!rst_n) begin
      seq_cur <= 64'd1000;
      all_durable <= 64'd1000;
    end else begin
      if ($urandom_range(0, 2) == 0) begin
        seq_cur <= seq_cur + 1;
        host_write <= 1'b1;
      end
      if (all_durable < seq_cur && (pad_req ? $urandom_range(0, 1) == 0 : $urandom_range(0, 40) == 0))
        all_durable <= all_durable + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Map clean: accepted late, done later
  int clean_due;
  bit clean_open;
  bit clean_finished;
  int cleans;

  always @(posedge clk) begin
    clean_done <= 1'b0;
    if (!rst_n) begin
      clean_ready <= 1'b0;
      clean_open = 1'b0;
    end else begin
      if (clean_valid && clean_ready) begin
        if (clean.first != '0 || clean.last != cfg.lba_count - 1) fail("clean range");
        if (clean_open) fail("second clean before the first was done");
        clean_open = 1'b1;
        clean_due = cycle + $urandom_range(10, 300);
        cleans++;
      end
      if (clean_open && clean_due <= cycle) begin
        clean_open = 1'b0;
        clean_finished = 1'b1;
        clean_done <= 1'b1;
      end
      clean_ready <= $urandom_range(0, 4) == 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Superblock table: a fixed image that answers two cycles after each request
  sb_entry_t table_model[NumSuperblocks];
  sb_id_t dump_pipe[2];
  logic [1:0] dump_vpipe;
  int dumps_before_clean;

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_vpipe <= '0;
      dump_rsp_valid <= 1'b0;
    end else begin
      dump_vpipe <= {dump_vpipe[0], dump_valid};
      dump_pipe[0] <= dump_sb;
      dump_pipe[1] <= dump_pipe[0];
      dump_rsp_valid <= dump_vpipe[1];
      dump_rsp <= table_model[dump_pipe[1]];
      if (dump_valid && !clean_finished) dumps_before_clean++;
    end
  end

  function automatic logic [255:0] image_word(sb_entry_t e);
    logic [255:0] w;
    w = '0;
    w[2:0] = e.state;
    w[9:8] = e.stream;
    w[31:16] = e.erase_count;
    w[127:64] = e.open_seq;
    w[191:128] = e.close_seq;
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // System stream: units bind to slots, die-pages program when full or flushed, some programs fail
  typedef struct {
    logic [SysTagWidth-1:0] tag;
    int slot;
    spare_t spare;
    longint src;
  } bound_t;
  bound_t page_units[$];
  typedef struct {
    bound_t units[$];
    int due;
  } dp_t;
  dp_t programs[$];
  sys_unit_cpl_t cpl_q[$];
  int slot;
  int prog_fail_pct;

  // Flash copies of checkpoint units by part and index
  typedef struct {
    logic [255:0] data[128];
    spare_t spare;
    ppa_t ppa;
    ppa_t ppas[$];
    int ok_count;
  } stored_t;
  stored_t stored[4][int];
  ppa_t ok_order_sb[$];
  int units_accepted;
  int flush_units;
  int journal_cpls;

  function automatic ppa_t slot_ppa(int s);
    return {sb_id_t'(FirstSysSb + s / SlotsPerSb), 20'(s % SlotsPerSb)};
  endfunction

  always @(posedge clk) begin
    sys_cpl_valid <= 1'b0;
    if (!rst_n) begin
      page_units.delete();
      programs.delete();
      cpl_q.delete();
      sys_req_ready <= 1'b0;
    end else begin
      if (sys_req_valid && sys_req_ready) begin
        bound_t b;
        units_accepted++;
        if (sys_req.client != SysClientCkpt) fail("unit from the wrong client");
        if (!clean_finished) fail("unit handed before the clean finished");
        b.tag = sys_req.tag;
        b.slot = slot;
        b.spare = sys_req.spare;
        b.src = longint'(sys_req.src);
        slot++;
        page_units.push_back(b);
        if (sys_req.flush) flush_units++;
        if (page_units.size() == 16 || sys_req.flush) begin
          dp_t d;
          d.units = page_units;
          d.due = cycle + $urandom_range(20, 200);
          programs.push_back(d);
          page_units.delete();
          slot = (slot + 15) / 16 * 16;
        end
      end
      for (int i = 0; i < programs.size(); i++) begin
        if (programs[i].due <= cycle) begin
          bit ok;
          ok = $urandom_range(0, 99) >= prog_fail_pct;
          programs[i].units.shuffle();
          foreach (programs[i].units[k]) begin
            bound_t b;
            sys_unit_cpl_t c;
            b = programs[i].units[k];
            c.client = SysClientCkpt;
            c.tag = b.tag;
            c.ppa = slot_ppa(b.slot);
            c.ok = ok;
            if (ok) begin
              int part;
              int index;
              part = int'(b.spare.flags);
              index = int'(b.spare.lba[21:0]);
              if (part > 3) begin
                fail("unit with a part beyond the record");
              end else begin
                stored[part][index].ok_count++;
                stored[part][index].spare = b.spare;
                stored[part][index].ppa = c.ppa;
                stored[part][index].ppas.push_back(c.ppa);
                for (int w = 0; w < 128; w++) stored[part][index].data[w] = mem_read(b.src + w * 32);
                if (part != 3) ok_order_sb.push_back(c.ppa);
              end
            end
            cpl_q.push_back(c);
          end
          programs.delete(i);
          break;
        end
      end
      if (cpl_q.size() != 0 && $urandom_range(0, 1) == 0) begin
        sys_cpl_valid <= 1'b1;
        sys_cpl <= cpl_q.pop_front();
      end else if ($urandom_range(0, 30) == 0) begin
        // Journal completions share the port and must be ignored
        sys_cpl_valid <= 1'b1;
        sys_cpl <= '{client: SysClientJournal, tag: SysTagWidth'($urandom_range(0, 31)), ppa: '0, ok: 1'b1};
        journal_cpls++;
      end
      sys_req_ready <= $urandom_range(0, 2) != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // System ops on the anchor superblocks. Anchor pages count per superblock, each plane is programmed in page
  // order, a failed plane must be marked in the bad-block row before the next attempt, and no erase may touch the
  // newest good anchor while the other superblock still has a good plane. Once a superblock holds an anchor of its
  // own, the other one is erased before the checkpoint completes.
  int plane_last[2][64][4];
  int sb_next[2];
  bad_mask_t row_model[2];
  logic [255:0] anchor_word0[2][Pages];
  spare_t anchor_spare[2][Pages];
  sysop_req_t op_q[$];
  int op_due;
  int anchor_fail_pct;
  int erase_fail_pct;
  bit fail_until_exc;
  int anchor_erases;
  int anchor_fails;
  int anchor_erase_fails;
  int last_sb;
  int erasing_sb;
  bit sb_dead[2];
  int exc_seen[2];
  int ckpt_record_ok_at_program;
  logic [SysOpTagWidth-1:0] rb_q[$];
  int rb_due;
  int rb_beat;
  int rebuild_ops_seen;
  int rebuild_beats;
  bit good_valid;
  int good_sb;
  int good_page;
  bit newest_valid;
  int newest_sb;
  int newest_die;
  int newest_plane;

  function automatic void expected_die(int sb, output int die, output int plane);
    die = -1;
    plane = -1;
    for (int dic = 0; dic < int'(cfg.dies_per_channel) && die < 0; dic++) begin
      for (int ch = 0; ch < int'(cfg.channels) && die < 0; ch++) begin
        if (row_model[sb][(dic*8+ch)*4+:4] != 4'hF) begin
          die = dic * 8 + ch;
          for (int p = 3; p >= 0; p--) if (!row_model[sb][die*4+p]) plane = p;
        end
      end
    end
  endfunction

  function automatic void load_rows();
    for (int sb = 0; sb < 2; sb++) row_model[sb] = bad_mask_t'(mem_read(longint'(BbtBase) + sb * 32));
  endfunction

  // Exceptions: only a superblock that has lost every plane, once per loss
  always @(posedge clk) begin
    if (rst_n && exc_valid) begin
      int die;
      int plane;
      int sb;
      sb = int'(exc.info);
      if (exc.code != ExcNoGoodBlock || sb > 1) begin
        fail($sformatf("exception code %0d info %0d", exc.code, exc.info));
      end else begin
        expected_die(sb, die, plane);
        if (die >= 0) fail($sformatf("no-good-block exception for anchor superblock %0d, which has a good plane", sb));
        sb_dead[sb] = 1'b1;
        exc_seen[sb]++;
      end
    end
  end

  always @(posedge clk) begin
    sysop_beat_valid <= 1'b0;
    if (!rst_n) begin
      op_q.delete();
      sysop_ready <= 1'b0;
      rebuild_beat_ready <= 1'b0;
      arb_beat_ready_q <= 1'b0;
      rebuild_ready_q <= 1'b0;
    end else begin
      if (sysop_valid && sysop_ready && sysop.tag < 32) begin
        // A rebuild read: header beat and one unit beat, answered later
        if (sysop.opcode != FopRead) fail("rebuild-side op that is not a read");
        rebuild_ops_seen++;
        rb_q.push_back(sysop.tag);
        rb_due = cycle + $urandom_range(3, 20);
      end else if (sysop_valid && sysop_ready) begin
        int die;
        int plane;
        int sb;
        int d;
        if (op_q.size() != 0) fail("second system op while one is in flight");
        sb = int'(sysop.block);
        d = int'(sysop.die);
        if (sb > 1) fail("system op outside the anchor superblocks");
        if (sysop.tag < 32) fail("checkpoint op with a rebuild tag");
        if (sysop.opcode == FopProgram) begin
          int page;
          page = int'(sysop.page);
          expected_die(sb, die, plane);
          if (bad_mask_t'(mem_read(longint'(BbtBase) + sb * 32)) != row_model[sb])
            fail($sformatf("anchor program in superblock %0d before its bad-block row was written", sb));
          if (d != die) fail($sformatf("anchor program on die %0d, expected %0d", d, die));
          if (sysop.plane_mask != 4'(1 << plane) || sysop.unit_mask != 16'(1 << (plane * 4)))
            fail("anchor program on the wrong plane or unit");
          if ((sb_next[sb] >= 0 && page != sb_next[sb]) || page >= int'(Pages))
            fail($sformatf("anchor program of superblock %0d page %0d, expected page %0d", sb, page, sb_next[sb]));
          if (die >= 0 && plane >= 0 && page <= plane_last[sb][die][plane])
            fail($sformatf("anchor page %0d programmed after page %0d on die %0d plane %0d", page,
                           plane_last[sb][die][plane], die, plane));
          if (die >= 0 && plane >= 0) plane_last[sb][die][plane] = page;
          sb_next[sb] = page + 1;
          last_sb = sb;
          erasing_sb = -1;
          if (page < int'(Pages)) begin
            anchor_word0[sb][page] = mem_read(longint'(sysop.dram_base));
            anchor_spare[sb][page] = sysop.spare;
          end
          if (!stored[3].exists(0) || stored[3][0].ok_count == 0) ckpt_record_ok_at_program = 0;
        end else if (sysop.opcode == FopErase) begin
          anchor_erases++;
          if (sysop.plane_mask == '0 || sysop.plane_mask != ~row_model[sb][d*4+:4])
            fail("anchor erase planes differ from the good planes");
          // The current superblock is erased again only when it is full or has no good plane
          if (erasing_sb != sb && sb == last_sb && !(sb_next[last_sb] >= int'(Pages) || sb_dead[last_sb]))
            fail($sformatf("anchor superblock %0d erased while it has pages left", sb));
          if (newest_valid && newest_sb == sb && newest_die == d && sysop.plane_mask[newest_plane] && !sb_dead[1-sb])
            fail("anchor erase of the block that holds the newest good anchor");
          erasing_sb = sb;
          sb_next[sb] = 0;
          for (int p = 0; p < 4; p++) if (sysop.plane_mask[p]) plane_last[sb][d][p] = -1;
        end else begin
          fail("unexpected system op");
        end
        op_q.push_back(sysop);
        op_due = cycle + $urandom_range(5, 80);
      end
      arb_beat_ready_q <= arb_beat_ready;
      rebuild_ready_q <= rebuild_beat_ready;
      // Rebuild holds beats back at random while its reads run, and keeps ready low while idle
      rebuild_beat_ready <= (rb_q.size() != 0) && ($urandom_range(0, 2) != 0);
      if (rb_q.size() != 0 && rb_due <= cycle && rb_beat < 2 && arb_beat_ready_q) begin
        if (!rebuild_ready_q) fail("the arbiter took a rebuild beat while rebuild held its beats back");
        sysop_beat_valid <= 1'b1;
        sysop_beat <= '0;
        sysop_beat.tag <= rb_q[0];
        sysop_beat.header <= rb_beat == 0;
        sysop_beat.last <= rb_beat == 1;
        sysop_beat.result <= FopOk;
        rb_beat++;
        if (rb_beat == 2) begin
          void'(rb_q.pop_front());
          rb_beat = 0;
          rb_due = cycle + $urandom_range(3, 20);
        end
      end else if (op_q.size() != 0 && op_due <= cycle && arb_beat_ready_q) begin
        sysop_req_t o;
        sysop_beat_t b;
        int sb;
        int d;
        o = op_q.pop_front();
        sb = int'(o.block);
        d = int'(o.die);
        b = '0;
        b.tag = o.tag;
        b.header = 1'b1;
        b.last = 1'b1;
        b.result = FopOk;
        for (int p = 0; p < 4; p++) begin
          if (!o.plane_mask[p]) continue;
          if (o.opcode == FopProgram ? ((fail_until_exc && exc_seen[0] + exc_seen[1] == 0) ||
                                        $urandom_range(0, 99) < anchor_fail_pct) :
                                       $urandom_range(0, 99) < erase_fail_pct) begin
            b.plane_result[p] = o.opcode == FopProgram ? 3'(FopProgramFail) : 3'(FopEraseFail);
            b.result = o.opcode == FopProgram ? FopProgramFail : FopEraseFail;
            row_model[sb][d*4+p] = 1'b1;
          end
        end
        if (o.opcode == FopErase && b.result != FopOk) anchor_erase_fails++;
        if (o.opcode == FopProgram) begin
          if (b.result != FopOk) begin
            anchor_fails++;
          end else begin
            newest_valid = 1'b1;
            newest_sb = sb;
            newest_die = d;
            for (int p = 3; p >= 0; p--) if (o.plane_mask[p]) newest_plane = p;
            good_valid = 1'b1;
            good_sb = sb;
            good_page = int'(o.page);
          end
        end
        sysop_beat_valid <= 1'b1;
        sysop_beat <= b;
      end
      sysop_ready <= $urandom_range(0, 2) != 0;
    end
  end

  // Rebuild side: a few reads while the engine is idle, whose beats must come back to this side only
  logic [SysOpTagWidth-1:0] rb_sent[$];

  task automatic rebuild_reads(int n);
    for (int i = 0; i < n; i++) begin
      sysop_req_t r;
      r = '0;
      r.opcode = FopRead;
      r.die = die_t'($urandom_range(0, 9));
      r.plane_mask = 4'b0001;
      r.block = 12'd7;
      r.unit_mask = 16'h0001;
      r.spare_only = 1'b1;
      r.tag = SysOpTagWidth'($urandom_range(0, 31));
      rebuild_op_valid <= 1'b1;
      rebuild_op <= r;
      @(negedge clk);
      while (!rebuild_op_ready) @(negedge clk);
      @(posedge clk);
      rebuild_op_valid <= 1'b0;
      rb_sent.push_back(r.tag);
    end
    while (rebuild_beats < 2 * rebuild_ops_seen) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && rebuild_beat_valid) begin
      rebuild_beats++;
      if (rebuild_beat.tag >= 32 || rb_sent.size() == 0 || rebuild_beat.tag != rb_sent[0])
        fail($sformatf("rebuild side got a beat of tag %0d", rebuild_beat.tag));
      if (rebuild_beat.last) void'(rb_sent.pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // Releases
  sb_id_t released[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      release_ready <= 1'b0;
    end else begin
      if (release_valid && release_ready) released.push_back(release_sb);
      release_ready <= $urandom_range(0, 1) == 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record of the record handoff against durability
  seq_t last_part_seq;
  seq_t record_hand_durable;
  bit record_handed;
  int pad_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sys_req_valid && sys_req_ready && sys_req.spare.flags == 3'(CkptPartRecord)) begin
        record_handed = 1'b1;
        record_hand_durable = all_durable;
        if (!sys_req.flush) fail("checkpoint record handed without flush");
      end
      if (sys_cpl_valid && sys_cpl.client == SysClientCkpt && sys_cpl.ok && !record_handed) last_part_seq = seq_cur;
      if (pad_req) pad_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // One checkpoint from its trigger, checked against the models
  int expected_gen;
  int expected_page;
  int checkpoints;
  seq_t trigger_seq;

  bit dense_release;
  logic [255:0] row_snap[2];

  task automatic prepare(int lba_count);
    cfg.lba_count = 32'(lba_count);
    // Tables of 200 superblocks take two units each, and a dense release case needs every superblock
    cfg.blocks_per_plane = dense_release ? 13'd4096 : 13'd200;
    for (int w = 0; w < (lba_count + 7) / 8 + 256; w++) mem[(longint'(MapBase)>>5)+w] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    for (int sb = 0; sb < NumSuperblocks; sb++) begin
      sb_entry_t e;
      e.sb = sb_id_t'(sb);
      e.state = sb_state_e'($urandom_range(0, 6));
      e.stream = stream_e'($urandom_range(0, 3));
      e.erase_count = 16'($urandom);
      e.open_seq = {$urandom, $urandom};
      e.close_seq = 64'(seq_cur) - 64'($urandom_range(0, 3000)) + 64'($urandom_range(0, 3000));
      // Closed system superblocks only where placed, every 7th for a full release queue or every 61st
      if (e.state == SbClosed && e.stream == StreamSys) e.stream = StreamHost;
      if (sb % (dense_release ? 7 : 61) == 0) begin
        e.state = SbClosed;
        e.stream = StreamSys;
      end
      // The manager reads a superblock at or above GEO_BLOCKS as retired with every other field zero
      if (sb >= int'(cfg.blocks_per_plane)) begin
        e = '0;
        e.sb = sb_id_t'(sb);
        e.state = SbRetired;
      end
      table_model[sb] = e;
    end
    for (int sb = 0; sb < 2; sb++) row_snap[sb] = mem_read(longint'(BbtBase) + sb * 32);
    clean_finished = 1'b0;
    dumps_before_clean = 0;
    record_handed = 1'b0;
    ok_order_sb.delete();
    released.delete();
    for (int p = 0; p < 4; p++) stored[p].delete();
    ckpt_record_ok_at_program = 1;
    good_valid = 1'b0;
  endtask

  task automatic wait_done(string what);
    int n;
    n = 0;
    while (!done && n < 400000) begin
      @(posedge clk);
      n++;
    end
    if (!done) begin
      fail($sformatf("%s: checkpoint did not finish", what));
      $fatal(1, "FAIL: hang");
    end
    @(posedge clk);
  endtask

  task automatic check_checkpoint(string what, bit trim_used, seq_t trim_seq, seq_t seq_lo, seq_t seq_hi);
    seq_t c;
    seq_t c_end;
    int map_units;
    int table_units;
    logic [255:0] w0;
    logic [255:0] w1;
    sb_id_t want_list[$];
    int page;
    int sb;

    map_units = (int'(cfg.lba_count) + 1023) / 1024;
    table_units = (int'(cfg.blocks_per_plane) + 127) / 128;
    if (!stored[3].exists(0) || stored[3][0].ok_count != 2) begin
      fail($sformatf("%s: record not programmed exactly twice", what));
      return;
    end
    c = stored[3][0].spare.seq;

    // C from seq_cur at the start, or one below a walking trim
    if (trim_used) begin
      if (c != trim_seq - 1) fail($sformatf("%s: C %0d, expected %0d below the walking trim", what, c, trim_seq - 1));
    end else if (c < seq_lo || c > seq_hi) begin
      fail($sformatf("%s: C %0d outside [%0d, %0d]", what, c, seq_lo, seq_hi));
    end
    if (cleans == 0 || dumps_before_clean != 0) fail($sformatf("%s: clean missing or late", what));

    // Every unit programmed once with its spare and the DRAM data it was handed
    for (int part = 0; part < 3; part++) begin
      int n;
      n = (part == 0) ? map_units : table_units;
      if (stored[part].size() != n) fail($sformatf("%s: part %0d has %0d units, expected %0d", what, part, stored[part].size(), n));
      for (int i = 0; i < n; i++) begin
        longint base;
        if (!stored[part].exists(i) || stored[part][i].ok_count != 2) begin
          fail($sformatf("%s: unit %0d of part %0d not programmed exactly twice", what, i, part));
          continue;
        end
        if (stored[part][i].ppas[0][31:4] == stored[part][i].ppas[1][31:4])
          fail($sformatf("%s: both copies of unit %0d of part %0d in one die-page", what, i, part));
        if (stored[part][i].spare.stype != SpareCheckpoint || stored[part][i].spare.stream != StreamSys ||
            stored[part][i].spare.seq != c || stored[part][i].spare.aux != '0)
          fail($sformatf("%s: spare of unit %0d of part %0d", what, i, part));
        base = (part == 0) ? longint'(MapBase) : (part == 1) ? longint'(CkptBase) : longint'(BbtBase);
        for (int w = 0; w < 128; w++) begin
          logic [255:0] want;
          want = (part == 1) ? image_word(table_model[i*128+w]) : mem_read(base + i * 4096 + w * 32);
          // The anchor step may mark planes in the anchor rows after the table was programmed
          if (part == 2 && i == 0 && w < 2) want = row_snap[w];
          if (stored[part][i].data[w] != want) begin
            fail($sformatf("%s: word %0d of unit %0d of part %0d", what, w, i, part));
            break;
          end
        end
      end
    end

    // Record
    w0 = stored[3][0].data[0];
    w1 = stored[3][0].data[1];
    c_end = w0[255:192];
    if (w0[31:0] != 32'h4853_5743 || int'(w0[63:32]) != map_units || int'(w0[95:64]) != table_units ||
        int'(w0[127:96]) != table_units ||
        w0[191:128] != c)
      fail($sformatf("%s: record word 0 %h", what, w0));
    if (c_end < last_part_seq || c_end < c) fail($sformatf("%s: C_end %0d before the last part completed at %0d", what, c_end, last_part_seq));
    if (record_hand_durable < c_end) fail($sformatf("%s: record handed with all_durable %0d below C_end %0d", what, record_hand_durable, c_end));
    foreach (ok_order_sb[k]) begin
      sb_id_t s;
      bit seen;
      s = ok_order_sb[k][31:20];
      seen = 1'b0;
      foreach (want_list[j]) if (want_list[j] == s) seen = 1'b1;
      if (!seen) want_list.push_back(s);
    end
    want_list.sort();
    if (int'(w1[31:0]) != want_list.size() || int'(w1[63:32]) != expected_gen || w1[95:64] != cfg.lba_count)
      fail($sformatf("%s: record word 1 %h, expected %0d superblocks, generation %0d", what, w1, want_list.size(), expected_gen));
    if (w1[159:128] != 32'(cfg.channels) || w1[191:160] != 32'(cfg.dies_per_channel) ||
        w1[223:192] != 32'(cfg.blocks_per_plane) || w1[255:224] != 32'(cfg.pages_per_block))
      fail($sformatf("%s: record geometry %h, expected %0d channels of %0d dies, %0d blocks of %0d pages", what,
                     w1[255:128], cfg.channels, cfg.dies_per_channel, cfg.blocks_per_plane, cfg.pages_per_block));
    foreach (stored[p, i])
      if (int'(stored[p][i].spare.lba[31:22]) != expected_gen % 1024)
        fail($sformatf("%s: unit %0d of part %0d carries generation bits %0d, expected %0d", what, i, p,
                       stored[p][i].spare.lba[31:22], expected_gen % 1024));
    // The list follows completion order, which can differ from the order of use, so it is compared as a set
    begin
      int got_list[$];
      for (int k = 0; k < 48; k++) begin
        logic [15:0] got;
        got = stored[3][0].data[2+k/16][(k%16)*16+:16];
        if (k < int'(w1[31:0])) got_list.push_back(int'(got));
        else if (got != 16'h0) fail($sformatf("%s: record superblock %0d past the count is %0d", what, k, got));
      end
      got_list.sort();
      if (got_list.size() != want_list.size()) begin
        fail($sformatf("%s: record lists %0d superblocks %p, expected %0d %p", what, got_list.size(), got_list,
                       want_list.size(), want_list));
      end else begin
        foreach (got_list[k]) if (got_list[k] != int'(want_list[k])) fail($sformatf("%s: record superblock list", what));
      end
    end
    if (int'(w1[127:96]) != window_want.size())
      fail($sformatf("%s: record lists %0d planes retired after C, expected %0d", what, w1[127:96], window_want.size()));
    for (int k = 0; k < 16; k++) begin
      logic [31:0] field;
      field = stored[3][0].data[5 + k / 8][(k % 8) * 32+:32];
      if (field != ((k < window_want.size()) ? 32'(window_want[k]) : 32'h0))
        fail($sformatf("%s: record entry %0d of the planes retired after C is %h", what, k, field));
    end
    for (int w = 7; w < 128; w++) if (stored[3][0].data[w] != '0) fail($sformatf("%s: record word %0d not zero", what, w));

    // Anchor: the last program of this checkpoint, which the op model checked for page order and switches
    sb = good_sb;
    page = good_page;
    // Only the superblock with the new anchor holds anchors on its good planes
    if (good_valid && !sb_dead[1-sb]) begin
      for (int d = 0; d < 64; d++)
        for (int p = 0; p < 4; p++)
          if (!row_model[1-sb][d*4+p] && plane_last[1-sb][d][p] >= 0)
            fail($sformatf("%s: anchor superblock %0d still holds page %0d on die %0d plane %0d", what, 1 - sb,
                           plane_last[1-sb][d][p], d, p));
    end
    if (!good_valid || sb_next[sb] != page + 1) begin
      fail($sformatf("%s: no good anchor as the last program", what));
    end else begin
      logic [255:0] a;
      a = anchor_word0[sb][page];
      if (a[31:0] != 32'h4853_5741 || int'(a[63:32]) != expected_gen ||
          {a[127:96], a[95:64]} != {stored[3][0].ppas[1], stored[3][0].ppas[0]} &&
          {a[95:64], a[127:96]} != {stored[3][0].ppas[1], stored[3][0].ppas[0]} ||
          stored[3][0].ppas[0][31:4] == stored[3][0].ppas[1][31:4] ||
          a[191:128] != c || a[255:192] != c_end)
        fail($sformatf("%s: anchor word %h", what, a));
      if (anchor_spare[sb][page].stype != SpareAnchor || int'(anchor_spare[sb][page].lba) != expected_gen ||
          anchor_spare[sb][page].seq != c)
        fail($sformatf("%s: anchor spare", what));
    end
    if (!ckpt_record_ok_at_program) fail($sformatf("%s: anchor programmed before the record", what));
    if (last_c != c || int'(anchor_gen) != expected_gen) fail($sformatf("%s: LAST_C %0d ANCHOR_GEN %0d", what, last_c, anchor_gen));

    // Releases: system superblocks closed at or before C
    begin
      sb_id_t want_rel[$];
      for (int s = 0; s < NumSuperblocks; s++) begin
        if (table_model[s].stream == StreamSys && table_model[s].state == SbClosed && table_model[s].close_seq <= c)
          want_rel.push_back(sb_id_t'(s));
      end
      if (want_rel.size() > 64) want_rel = want_rel[0:63];
      if (released.size() != want_rel.size()) begin
        fail($sformatf("%s: %0d superblocks released, expected %0d", what, released.size(), want_rel.size()));
      end else begin
        foreach (want_rel[k]) if (released[k] != want_rel[k]) fail($sformatf("%s: release %0d", what, k));
      end
    end
    checkpoints++;
    $display("%s: C %0d, C_end %0d, generation %0d, anchor superblock %0d page %0d, %0d released", what, c, c_end,
             expected_gen, sb, page, released.size());
  endtask

  task automatic run_one(string what, int how, bit use_trim, int retires = 0);
    seq_t lo;
    seq_t hi;
    seq_t tseq;
    prepare($urandom_range(1, 9000));
    tseq = seq_cur - 64'($urandom_range(1, 50));
    trim_walk_valid <= use_trim;
    trim_walk_seq <= tseq;
    @(posedge clk);
    lo = seq_cur;
    unique case (how)
      0: begin
        request <= 1'b1;
        @(posedge clk);
        request <= 1'b0;
      end
      1: begin
        rebuild_start <= 1'b1;
        @(posedge clk);
        rebuild_start <= 1'b0;
      end
      default: begin
        cfg.ckpt_interval = 32'd40;
        cfg.ckpt_periodic = 1'b1;
        while (!busy) @(posedge clk);
        cfg.ckpt_periodic = 1'b0;
      end
    endcase
    while (!clean_valid) @(posedge clk);
    hi = seq_cur;
    // Plane retirements while the checkpoint runs, after C
    window_want.delete();
    for (int k = 0; k < retires; k++) begin
      retire_rec_t r;
      r = '0;
      r.sb = sb_id_t'($urandom_range(2, 63));
      r.die = die_t'($urandom_range(0, 63));
      r.plane = 2'($urandom_range(0, 3));
      retire_valid <= 1'b1;
      retire_in <= r;
      @(posedge clk);
      window_want.push_back({r.sb, r.die, r.plane});
    end
    retire_valid <= 1'b0;
    // More than the record holds: the checkpoint starts over with a new C and programs its units again
    if (retires > 16) begin
      window_want.delete();
      lo = seq_cur;
      while (clean_valid) @(posedge clk);
      while (!clean_valid) @(posedge clk);
      hi = seq_cur;
      for (int p = 0; p < 4; p++) stored[p].delete();
      ok_order_sb.delete();
      restarts_seen++;
    end
    trim_walk_valid <= 1'b0;
    expected_gen++;
    wait_done(what);
    check_checkpoint(what, use_trim, tseq, lo, hi);
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    checkpoints = 0;
    cleans = 0;
    units_accepted = 0;
    flush_units = 0;
    journal_cpls = 0;
    anchor_erases = 0;
    anchor_fails = 0;
    anchor_erase_fails = 0;
    pad_cycles = 0;
    slot = 0;
    prog_fail_pct = 8;
    anchor_fail_pct = 15;
    erase_fail_pct = 4;
    fail_until_exc = 1'b0;
    last_sb = -1;
    erasing_sb = -1;
    sb_dead = '{1'b0, 1'b0};
    exc_seen = '{0, 0};
    newest_valid = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.channels = 4'd2;
    cfg.dies_per_channel = 4'd2;
    cfg.blocks_per_plane = 13'd64;
    cfg.pages_per_block = 11'(Pages);
    cfg.map_base = MapBase;
    cfg.bbt_base = BbtBase;
    cfg.ckpt_base = CkptBase;
    for (int sb = 0; sb < 4096; sb++) mem[(longint'(BbtBase)>>5)+sb] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom} & {8{32'h1111_1111}};
    // Anchor superblock 1 has its first die all bad, so the anchor moves to the next die in placement order
    mem[(longint'(BbtBase)>>5)+1][3:0] = 4'hF;
    load_rows();
    // Format leaves every block erased
    for (int s = 0; s < 2; s++) for (int d = 0; d < 64; d++) for (int p = 0; p < 4; p++) plane_last[s][d][p] = -1;
    sb_next = '{0, 0};
    format_start = 1'b0;
    format_busy_in = 1'b0;
    request = 1'b0;
    rebuild_start = 1'b0;
    retire_valid = 1'b0;
    retire_in = '0;
    restarts_seen = 0;
    anchor_load_valid = 1'b0;
    anchor_load = '0;
    trim_walk_valid = 1'b0;
    trim_walk_seq = '0;
    rebuild_op_valid = 1'b0;
    rebuild_op = '0;
    rb_beat = 0;
    rebuild_ops_seen = 0;
    rebuild_beats = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Rebuild-side reads straight after reset, before any checkpoint op has passed the arbiter
    rebuild_reads(6);

    // Format: the checkpoint starts once the other units finish, and format stays busy until it is done
    prepare(3000);
    format_start <= 1'b1;
    @(posedge clk);
    format_start <= 1'b0;
    format_busy_in <= 1'b1;
    repeat ($urandom_range(20, 200)) begin
      @(posedge clk);
      if (busy) fail("checkpoint started before format finished");
      if (!format_busy) fail("format busy dropped early");
    end
    format_busy_in <= 1'b0;
    expected_gen = int'(gen_floor) + 1;
    begin
      seq_t lo;
      lo = seq_cur;
      while (!clean_valid) begin
        @(posedge clk);
        if (!format_busy) fail("format busy dropped before its checkpoint");
      end
      wait_done("format");
      if (format_busy) fail("format busy after its checkpoint");
      check_checkpoint("format", 1'b0, '0, lo - 2, seq_cur);
    end

    // Requests, rebuild starts and periodic triggers, with walking trims, across anchor switches
    for (int i = 0; i < 10; i++) begin
      dense_release = i % 5 == 0;
      run_one($sformatf("checkpoint %0d", i + 2), i % 3, i % 4 == 1);
    end

    // Planes retired after C go into the record, and more than it holds start the checkpoint over
    run_one("planes retired after C", 0, 1'b0, 5);
    run_one("more planes retired after C than the record holds", 0, 1'b0, 17);
    if (restarts_seen != 1) fail("no checkpoint started over");

    // Every anchor program in the current superblock fails, so each failure marks a plane bad until none is left.
    // The superblock raises the exception, and the anchor goes to the other one, which is then used alone.
    begin
      int lost;
      fail_until_exc = 1'b1;
      run_one("anchor superblock lost", 0, 1'b0);
      lost = exc_seen[0] != 0 ? 0 : 1;
      if (exc_seen[lost] != 1 || exc_seen[1-lost] != 0)
        fail($sformatf("anchor superblock lost: %0d and %0d exceptions", exc_seen[0], exc_seen[1]));
      if (good_sb == lost) fail("anchor superblock lost: the anchor landed in the lost superblock");
      for (int i = 0; i < int'(Pages) + 1; i++) run_one($sformatf("one anchor superblock, checkpoint %0d", i), 0, 1'b0);
      if (exc_seen[lost] != 1) fail("one anchor superblock: the lost superblock raised its exception again");
    end

    // Rebuild-side reads through the arbiter while the engine is idle
    rebuild_reads(6);

    // Rebuild hands over the anchor it found, and the next checkpoint continues from it
    anchor_load_valid <= 1'b1;
    anchor_load <= '{sb: 1'b1, next_page: 11'(Pages - 1), generation: 32'd41, c: 64'd777};
    @(posedge clk);
    anchor_load_valid <= 1'b0;
    @(posedge clk);
    if (int'(anchor_gen) != 41 || last_c != 64'd777) fail("loaded anchor not shown");
    begin
      int die;
      int plane;
      expected_die(1, die, plane);
      sb_next[1] = Pages - 1;
      // Rebuild found every page from the next one up erased
      for (int d = 0; d < 64; d++)
        for (int p = 0; p < 4; p++) if (plane_last[1][d][p] > int'(Pages) - 2) plane_last[1][d][p] = int'(Pages) - 2;
      last_sb = 1;
      erasing_sb = -1;
      newest_valid = die >= 0;
      newest_sb = 1;
      newest_die = die;
      newest_plane = plane;
      // The engine forgets which superblock was lost, and finds it again from its row
      sb_dead = '{1'b0, 1'b0};
    end
    expected_gen = 41;
    anchor_fail_pct = 0;
    run_one("after rebuild", 1, 1'b0);
    run_one("after rebuild, switch", 0, 1'b0);
    run_one("periodic after rebuild", 2, 1'b0);

    // With every program failing, the remaining superblock is lost as well. The checkpoint ends without an anchor,
    // releases nothing, and CKPT_STATUS does not count it.
    begin
      int count_before;
      int gen_before;
      count_before = int'(count);
      gen_before = int'(anchor_gen);
      anchor_fail_pct = 100;
      prepare($urandom_range(1, 9000));
      request <= 1'b1;
      @(posedge clk);
      request <= 1'b0;
      wait_done("no anchor superblock left");
      if (int'(count) != count_before || int'(anchor_gen) != gen_before)
        fail($sformatf("no anchor superblock left: count %0d generation %0d, expected %0d and %0d", count, anchor_gen,
                       count_before, gen_before));
      if (released.size() != 0) fail("no anchor superblock left: superblocks released without an anchor");
      if (!sb_dead[0] || !sb_dead[1]) fail("no anchor superblock left: an exception is missing");
      repeat (20) @(posedge clk);
      if (busy) fail("no anchor superblock left: engine still busy");
    end

    if (anchor_erases == 0 || anchor_fails == 0 || pad_cycles == 0 || journal_cpls == 0 || checkpoints != 22 ||
        rebuild_beats != 24 || exc_seen[0] + exc_seen[1] < 2) begin
      fail($sformatf("a case was never reached: erases %0d anchor fails %0d pad cycles %0d journal completions %0d checkpoints %0d exceptions %0d",
                     anchor_erases, anchor_fails, pad_cycles, journal_cpls, checkpoints, exc_seen[0] + exc_seen[1]));
    end
    if (count != 16'(checkpoints)) fail($sformatf("CKPT_STATUS count %0d, expected %0d", count, checkpoints));
    $display("checkpoints %0d, units %0d, flushed %0d, anchor erases %0d (%0d failed), anchor program fails %0d, exceptions %0d and %0d",
             checkpoints, units_accepted, flush_units, anchor_erases, anchor_erase_fails, anchor_fails, exc_seen[0],
             exc_seen[1]);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
