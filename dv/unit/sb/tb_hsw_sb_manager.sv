// Unit testbench for the superblock manager
module tb_hsw_sb_manager;
  import hsw_pkg::*;

  localparam int unsigned Blocks = 24;
  localparam int unsigned Reserve = 2;
  localparam logic [39:0] BbtBase = 40'h00_0004_0000;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic format_start;
  logic format_busy;
  logic sb_req_valid;
  logic sb_req_ready;
  stream_e sb_req_stream;
  logic sb_req_failure;
  logic erase_retire_valid;
  logic erase_retire_ready;
  retire_rec_t erase_retire;
  logic [BlockWidth+DieWidth+1:0] journal_want[$];
  int journal_records;
  logic erase_rec_valid;
  logic erase_rec_ready;
  erase_rec_t erase_rec;
  logic cap_valid;
  seq_t cap_seq;
  logic record_flush;
  logic sb_grant_valid;
  sb_grant_t sb_grant;
  logic sb_open_valid;
  sb_id_t sb_open;
  logic sb_first_valid;
  sb_seq_evt_t sb_first;
  logic sb_close_valid;
  sb_close_evt_t sb_close;
  logic pick_valid;
  victim_t pick;
  logic victim_done_valid;
  sb_seq_evt_t victim_done;
  seq_t all_durable;
  logic barrier_pad;
  logic rdq_valid;
  sb_id_t rdq_sb;
  logic rdq_rsp_valid;
  logic rdq_busy;
  logic erase_valid;
  logic erase_ready;
  erase_req_t erase;
  logic erase_cpl_valid;
  erase_cpl_t erase_cpl;
  logic [FreeCountWidth-1:0] free_count;
  logic [FreeCountWidth-1:0] free_min;
  logic sb_freed;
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
  logic exc_valid;
  exc_t exc;
  seq_t seq_cur;
  seq_t seq_cur_d;
  logic dump_valid;
  sb_id_t dump_sb;
  logic dump_rsp_valid;
  sb_entry_t dump_rsp;
  logic load_valid;
  logic load_ready;
  sb_entry_t load;
  sb_load_e load_place;
  bit stop_at_close;
  logic release_valid;
  logic release_ready;
  sb_id_t release_sb;

  hsw_sb_manager dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .format_i           (format_start),
      .format_busy_o      (format_busy),
      .sb_req_valid_i     (sb_req_valid),
      .sb_req_ready_o     (sb_req_ready),
      .sb_req_stream_i    (sb_req_stream),
      .sb_req_failure_i   (sb_req_failure),
      .sb_grant_valid_o   (sb_grant_valid),
      .sb_grant_o         (sb_grant),
      .sb_open_valid_o    (sb_open_valid),
      .sb_open_o          (sb_open),
      .sb_first_valid_i   (sb_first_valid),
      .sb_first_i         (sb_first),
      .sb_close_valid_i   (sb_close_valid),
      .sb_close_i         (sb_close),
      .pick_valid_i       (pick_valid),
      .pick_i             (pick),
      .victim_done_valid_i(victim_done_valid),
      .victim_done_i      (victim_done),
      .all_durable_i      (all_durable),
      .barrier_pad_o      (barrier_pad),
      .rdq_valid_o        (rdq_valid),
      .rdq_sb_o           (rdq_sb),
      .rdq_rsp_valid_i    (rdq_rsp_valid),
      .rdq_busy_i         (rdq_busy),
      .erase_valid_o      (erase_valid),
      .erase_ready_i      (erase_ready),
      .erase_o            (erase),
      .erase_cpl_valid_i  (erase_cpl_valid),
      .erase_cpl_i        (erase_cpl),
      .free_count_o       (free_count),
      .free_min_o         (free_min),
      .sb_freed_o         (sb_freed),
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
      .seq_cur_i          (seq_cur),
      .dump_valid_i       (dump_valid),
      .dump_sb_i          (dump_sb),
      .dump_rsp_valid_o   (dump_rsp_valid),
      .dump_rsp_o         (dump_rsp),
      .load_valid_i       (load_valid),
      .load_ready_o       (load_ready),
      .load_i             (load),
      .load_place_i       (load_place),
      .release_valid_i    (release_valid),
      .release_ready_o    (release_ready),
      .release_sb_i       (release_sb),
      .stat_o             (stat),
      .retire_valid_i     (1'b0),
      .retire_ready_o     (),
      .retire_i           ('0),
      .erase_retire_valid_o(erase_retire_valid),
      .erase_retire_ready_i(erase_retire_ready),
      .erase_retire_o     (erase_retire),
      .erase_rec_valid_o  (erase_rec_valid),
      .erase_rec_ready_i  (erase_rec_ready),
      .erase_rec_o        (erase_rec),
      .cap_valid_i        (cap_valid),
      .cap_seq_i          (cap_seq),
      .record_flush_o     (record_flush),
      .exc_valid_o        (exc_valid),
      .exc_o              (exc),
      .erase_evt_valid_o  (),
      .erase_evt_o        (),
      .erase_dead_o       ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model state
  typedef enum int {
    StFree,
    StGranted,
    StVictimDone,
    StErasing,
    StReserved,
    StClosed
  } st_e;

  localparam int unsigned Anchors = 2;

  int errors;
  int cycle;
  bad_mask_t dram_row[Blocks];
  bad_mask_t expected_row[Blocks];
  bad_mask_t snapshot[Blocks];
  st_e state[Blocks];
  int erase_count[Blocks];
  // The count is raised by the erase record, or by a load for erase, before the erase
  bit raised[Blocks];
  bit record_done[Blocks];
  int erase_records;
  int reserve_record_grants;
  int erases_left[Blocks];
  bit erased_die[Blocks][64];
  bit erase_ok[Blocks];
  longint unsigned barrier_seq[Blocks];
  int model_free;
  bit formatting;
  int format_erases;
  int stat_erases;
  int freed_pulses;
  int victims_freed;
  int returns;
  int fails;
  int exceptions;
  int grants;
  int rdq_busy_answers;
  int reserve_grants;
  int headroom_grants;
  int hold_cycles;
  int pad_cycles;
  int min_seen;
  longint unsigned seq_ctr;
  bit erase_started[Blocks];
  int free_time[Blocks];
  logic [DieWidth+BlockWidth-1:0] fail_q[$];
  stream_e model_stream[Blocks];
  seq_t model_open[Blocks];
  seq_t model_close[Blocks];
  stream_e stream_at_take;
  int dumps_checked;
  int releases;

  always @(posedge clk) cycle++;

  function automatic bit die_in_use(int die);
    return (die % 8) < int'(cfg.channels) && (die / 8) < int'(cfg.dies_per_channel);
  endfunction

  function automatic int good_dies(int sb);
    int n;
    n = 0;
    for (int d = 0; d < 64; d++) begin
      if (die_in_use(d) && dram_row[sb][d*4+:4] != 4'hF) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM model: reads in order, one write at a time
  typedef struct {
    int sb;
    int due;
    bit round;
  } dram_read_t;
  dram_read_t read_q[$];
  bit write_wait;
  int write_sb;
  int b_due;
  bit b_pending;

  always @(posedge clk) begin
    dram_r_valid <= 1'b0;
    dram_b_valid <= 1'b0;
    if (!rst_n) begin
      read_q.delete();
      write_wait = 1'b0;
      b_pending  = 1'b0;
      dram_req_ready <= 1'b0;
      dram_w_ready   <= 1'b0;
    end else begin
      if (dram_req_valid && dram_req_ready) begin
        int sb;
        sb = int'((dram_req.addr - BbtBase) >> 5);
        if (dram_req.addr[4:0] != 0 || sb >= Blocks || dram_req.addr < BbtBase || dram_req.len != 0) begin
          $error("DRAM request address %h len %0d", dram_req.addr, dram_req.len);
          errors++;
        end else if (dram_req.write) begin
          if (write_wait || b_pending) begin
            $error("second DRAM write while one is open");
            errors++;
          end
          write_wait = 1'b1;
          write_sb   = sb;
        end else begin
          if (write_wait || b_pending) begin
            $error("DRAM read issued while a row write is open");
            errors++;
          end
          // A read for an erase round fixes the planes that round must erase
          read_q.push_back('{sb: sb, due: cycle + $urandom_range(4, 30),
                           round: (formatting || state[sb] == StErasing) && !erase_started[sb]});
          if ((formatting || state[sb] == StErasing) && !erase_started[sb]) begin
            erase_started[sb] = 1'b1;
            for (int d = 0; d < 64; d++) erased_die[sb][d] = 1'b0;
          end
        end
      end
      if (dram_w_valid && dram_w_ready) begin
        if (!write_wait) begin
          $error("write data without a write request");
          errors++;
        end else begin
          if ((dram_w.data & ~expected_row[write_sb]) != '0 || (dram_row[write_sb] & ~dram_w.data) != '0) begin
            $error("bad-block row %0d written with unexpected bits", write_sb);
            errors++;
          end
          if (!dram_w.last || dram_w.strb != '1) begin
            $error("row write must be one full beat");
            errors++;
          end
          dram_row[write_sb] = dram_w.data;
          write_wait = 1'b0;
          b_pending = 1'b1;
          b_due = cycle + $urandom_range(2, 10);
        end
      end
      if (b_pending && b_due <= cycle) begin
        b_pending = 1'b0;
        dram_b_valid <= 1'b1;
        dram_b <= '0;
      end
      if (read_q.size() != 0 && read_q[0].due <= cycle) begin
        dram_read_t r;
        r = read_q.pop_front();
        if (r.round) snapshot[r.sb] = dram_row[r.sb];
        dram_r_valid <= 1'b1;
        dram_r <= '0;
        dram_r.data <= dram_row[r.sb];
        dram_r.last <= 1'b1;
      end
      dram_req_ready <= ($urandom_range(0, 2) != 0);
      dram_w_ready   <= ($urandom_range(0, 2) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler model: erases complete out of order, a few planes fail
  typedef struct {
    erase_req_t req;
    int due;
  } erase_pending_t;
  erase_pending_t erase_q[$];

  task automatic finish_sb(int sb);
    returns++;
    if (formatting && sb < Anchors) begin
      state[sb] = StReserved;
      return;
    end
    state[sb] = StFree;
    free_time[sb] = cycle;
    model_free++;
    if (!formatting) begin
      if (!raised[sb]) begin
        $error("superblock %0d returned without an erase record or a load for erase", sb);
        errors++;
      end
      victims_freed++;
    end
    raised[sb] = 1'b0;
  endtask

  always @(posedge clk) begin
    erase_cpl_valid <= 1'b0;
    if (!rst_n) begin
      erase_q.delete();
      erase_ready <= 1'b0;
    end else begin
      if (erase_valid && erase_ready) begin
        int sb;
        int die;
        sb  = int'(erase.block);
        die = int'(erase.die);
        if (sb >= Blocks || !die_in_use(die)) begin
          $error("erase of block %0d die %0d outside the geometry", sb, die);
          errors++;
        end else begin
          if (!formatting && !erase_ok[sb]) begin
            $error("erase of superblock %0d before its barrier and read query", sb);
            errors++;
          end
          if (!formatting && !record_done[sb]) begin
            $error("erase of superblock %0d before its erase record was programmed", sb);
            errors++;
          end
          if (erase.plane_mask != ~snapshot[sb][die*4+:4] || erase.plane_mask == '0) begin
            $error("erase of %0d die %0d planes %b, row says %b bad", sb, die, erase.plane_mask,
                   snapshot[sb][die*4+:4]);
            errors++;
          end
          if (erased_die[sb][die]) begin
            $error("die %0d of superblock %0d erased twice", die, sb);
            errors++;
          end
          erased_die[sb][die] = 1'b1;
          if (formatting) format_erases++;
        end
        erase_q.push_back('{req: erase, due: cycle + $urandom_range(2, 60)});
      end
      for (int i = 0; i < erase_q.size(); i++) begin
        if (erase_q[i].due <= cycle) begin
          erase_pending_t p;
          logic [NumPlanes-1:0] failed;
          int sb;
          p = erase_q[i];
          erase_q.delete(i);
          sb = int'(p.req.block);
          failed = '0;
          if ($urandom_range(0, 40) == 0) failed = p.req.plane_mask & 4'($urandom_range(1, 15));
          erase_cpl_valid <= 1'b1;
          erase_cpl.die <= p.req.die;
          erase_cpl.block <= p.req.block;
          erase_cpl.result <= (failed != '0) ? FopEraseFail : FopOk;
          for (int pl = 0; pl < NumPlanes; pl++) begin
            erase_cpl.plane_result[pl] <= failed[pl] ? FopEraseFail : FopOk;
          end
          if (failed != '0) begin
            fails++;
            if (!formatting)
              for (int pl = 0; pl < NumPlanes; pl++)
                if (failed[pl]) journal_want.push_back({p.req.block, p.req.die, 2'(pl)});
            expected_row[sb][int'(p.req.die)*4+:4] = expected_row[sb][int'(p.req.die)*4+:4] | failed;
            fail_q.push_back({p.req.die, p.req.block});
          end
          erases_left[sb]--;
          break;
        end
      end
      erase_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // A superblock is back once its erases are done and its failed blocks are recorded in DRAM

  always @(posedge clk) begin
    if (rst_n) begin
      for (int sb = 0; sb < Blocks; sb++) begin
        if ((state[sb] == StErasing || (formatting && state[sb] == StGranted)) && erases_left[sb] == 0 &&
            dram_row[sb] == expected_row[sb] && erase_started[sb]) begin
          erase_started[sb] = 1'b0;
          finish_sb(sb);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Journal: one retirement record with page 0 per plane of an erase that failed outside format, before the
  // superblock can come back

  always @(posedge clk) begin
    if (rst_n && erase_retire_valid && erase_retire_ready) begin
      int k[$];
      journal_records++;
      k = journal_want.find_first_index(x) with (x == {erase_retire.sb, erase_retire.die, erase_retire.plane});
      if (k.size() == 0 || erase_retire.page != '0) begin
        $error("retirement record of superblock %0d die %0d plane %0d page %0d names no failed erase",
               erase_retire.sb, erase_retire.die, erase_retire.plane, erase_retire.page);
        errors++;
      end else begin
        journal_want.delete(k[0]);
      end
    end
    erase_retire_ready <= ($urandom_range(0, 2) != 0);
  end

  // Journal of erase records: records are programmed in order, each a drawn delay after the one before, and the cap
  // is the sequence of the oldest one not yet programmed. A record names a finished victim or a released superblock
  // with one more than its count.
  typedef struct {
    int   sb;
    seq_t seq;
  } record_t;
  record_t records_q[$];
  int record_wait;
  bit journal_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
      records_q.delete();
      record_wait = $urandom_range(5, 200);
    end else begin
      if (records_q.size() != 0 && !journal_hold) begin
        if (record_wait == 0) begin
          if (records_q[0].sb < Blocks) record_done[records_q[0].sb] = 1'b1;
          void'(records_q.pop_front());
          record_wait = $urandom_range(5, 200);
        end else begin
          record_wait--;
        end
      end
      if (erase_rec_valid && erase_rec_ready) begin
        int sb;
        sb = int'(erase_rec.sb);
        erase_records++;
        if (sb >= Blocks || !(state[sb] inside {StVictimDone, StErasing}) || raised[sb]) begin
          $error("erase record of %0d, which is neither a finished victim nor a release", sb);
          errors++;
        end else begin
          if (int'(erase_rec.count) != erase_count[sb] + 1) begin
            $error("erase record of %0d carries count %0d, expected %0d", sb, erase_rec.count, erase_count[sb] + 1);
            errors++;
          end
          erase_count[sb]++;
          raised[sb] = 1'b1;
          record_done[sb] = 1'b0;
        end
        records_q.push_back('{sb: sb, seq: seq_cur + 1'b1});
      end
      cap_valid <= records_q.size() != 0;
      if (records_q.size() != 0) cap_seq <= records_q[0].seq;
    end
    erase_rec_ready <= ($urandom_range(0, 2) != 0);
  end

  // ---------------------------------------------------------------------------
  // Exceptions, statistics, pool minimum
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat[StatErases] != '0) stat_erases++;
      if (sb_freed) freed_pulses++;
      if (barrier_pad) pad_cycles++;
      if (int'(free_count) < min_seen) min_seen = int'(free_count);
      if (exc_valid) begin
        logic [DieWidth+BlockWidth-1:0] expected;
        exceptions++;
        expected = fail_q.pop_front();
        if (exc.code != ExcEraseFail || exc.info != {expected, 10'b0}) begin
          $error("exception %0d info %h, expected erase fail %h", exc.code, exc.info, {expected,
                                                                                       10'b0});
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator, GC and intake models
  int open_q[$];
  int least_at_take;
  bit grant_wait;

  always @(posedge clk) begin
    if (rst_n && sb_req_valid && !sb_req_failure && int'(free_count) <= int'(cfg.wm_reserve) && sb_req_ready &&
        !(sb_req_stream == StreamSys && record_flush)) begin
      $error("normal request taken with %0d free and reserve %0d", free_count, cfg.wm_reserve);
      errors++;
    end
    // Host grants leave two superblocks above the reserve for the GC and cold write points
    if (rst_n && sb_req_valid && !sb_req_failure && sb_req_stream == StreamHost &&
        int'(free_count) <= int'(cfg.wm_reserve) + 2 && sb_req_ready) begin
      $error("host request taken with %0d free and reserve %0d", free_count, cfg.wm_reserve);
      errors++;
    end
    if (rst_n && sb_req_valid && sb_req_ready) begin
      if (int'(free_count) <= int'(cfg.wm_reserve)) reserve_grants++;
      if (!sb_req_failure && sb_req_stream != StreamHost && int'(free_count) <= int'(cfg.wm_reserve) + 2)
        headroom_grants++;
      stream_at_take = sb_req_stream;
      least_at_take = -1;
      for (int sb = 0; sb < Blocks; sb++) begin
        if (state[sb] == StFree && cycle - free_time[sb] > 200) begin
          if (least_at_take < 0 || erase_count[sb] < least_at_take) least_at_take = erase_count[sb];
        end
      end
    end
    if (rst_n && sb_grant_valid) begin
      int sb;
      sb = int'(sb_grant.sb);
      grants++;
      if (!sb_open_valid || sb_open != sb_grant.sb) begin
        $error("open event does not go with the grant");
        errors++;
      end
      if (sb >= Blocks || state[sb] != StFree) begin
        $error("granted superblock %0d is not free", sb);
        errors++;
      end else begin
        if (sb_grant.bad_mask != dram_row[sb]) begin
          $error("grant of %0d carries a bad mask that differs from its row", sb);
          errors++;
        end
        if (int'(sb_grant.erase_count) != erase_count[sb]) begin
          $error("grant of %0d carries erase count %0d, expected %0d", sb, sb_grant.erase_count, erase_count[sb]);
          errors++;
        end
        if (sb_grant.open_seq != seq_cur_d) begin
          $error("grant of %0d carries open seq %0d, expected %0d", sb, sb_grant.open_seq, seq_cur_d);
          errors++;
        end
        model_stream[sb] = stream_at_take;
        model_open[sb] = sb_grant.open_seq;
        // every stream takes the least worn free superblock, exact to one erase
        if (least_at_take >= 0 && erase_count[sb] > least_at_take) begin
          $error("granted %0d with erase count %0d while a free superblock had %0d", sb, erase_count[sb],
                 least_at_take);
          errors++;
        end
        state[sb] = StGranted;
        model_free--;
        open_q.push_back(sb);
      end
    end
  end

  // Intake answers read queries two cycles later
  logic [1:0] rdq_pipe;
  sb_id_t rdq_sb_pipe[2];
  bit busy_mode;

  always @(posedge clk) begin
    rdq_rsp_valid <= 1'b0;
    if (!rst_n) begin
      rdq_pipe <= '0;
    end else begin
      rdq_pipe <= {rdq_pipe[0], rdq_valid};
      rdq_sb_pipe[0] <= rdq_sb;
      rdq_sb_pipe[1] <= rdq_sb_pipe[0];
      if (rdq_valid) begin
        int sb;
        sb = int'(rdq_sb);
        if (sb >= Blocks || state[sb] != StVictimDone) begin
          $error("read query for %0d, which is not a finished victim", sb);
          errors++;
        end else if (all_durable < barrier_seq[sb]) begin
          $error("read query for %0d before all_durable reached its seq", sb);
          errors++;
        end
      end
      if (rdq_pipe[1]) begin
        bit busy;
        int sb;
        busy = busy_mode && ($urandom_range(0, 2) == 0);
        sb   = int'(rdq_sb_pipe[1]);
        rdq_rsp_valid <= 1'b1;
        rdq_busy <= busy;
        if (busy) rdq_busy_answers++;
        else if (sb < Blocks) begin
          state[sb] = StErasing;
          erase_ok[sb] = 1'b1;
        end
      end
    end
  end

  // Retry wait: after a busy answer the next read query waits RetryWait cycles
  localparam int RetryWait = 8;
  int since_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_busy = -1;
    end else begin
      if (rdq_valid && since_busy >= 0 && since_busy < RetryWait) begin
        $error("read query %0d cycles after a busy answer, expected at least %0d", since_busy, RetryWait);
        errors++;
      end
      if (rdq_valid) since_busy = -1;
      else if (since_busy >= 0) since_busy++;
      if (rdq_rsp_valid && rdq_busy) since_busy = 0;
    end
  end

  always @(posedge clk) begin
    seq_cur   <= seq_ctr;
    seq_cur_d <= seq_cur;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      all_durable <= '0;
    end else if (all_durable < seq_ctr && $urandom_range(0, 3) == 0) begin
      all_durable <= (all_durable + 32 > seq_ctr) ? seq_ctr : all_durable + $urandom_range(1, 32);
    end
  end

  // Lifecycles queue their events and one process drives each port
  sb_seq_evt_t first_q[$];
  sb_close_evt_t close_q[$];
  victim_t pick_q[$];
  sb_seq_evt_t done_q[$];

  always @(posedge clk) begin
    sb_first_valid <= 1'b0;
    sb_close_valid <= 1'b0;
    pick_valid <= 1'b0;
    victim_done_valid <= 1'b0;
    if (rst_n) begin
      if (first_q.size() != 0) begin
        sb_first_valid <= 1'b1;
        sb_first <= first_q.pop_front();
      end
      if (close_q.size() != 0) begin
        sb_close_valid <= 1'b1;
        sb_close <= close_q.pop_front();
      end
      if (pick_q.size() != 0) begin
        pick_valid <= 1'b1;
        pick <= pick_q.pop_front();
      end
      if (done_q.size() != 0) begin
        victim_done_valid <= 1'b1;
        victim_done <= done_q.pop_front();
      end
    end
  end

  // One superblock's life after its grant: first write, close, pick, done
  task automatic lifecycle(int sb);
    repeat ($urandom_range(1, 10)) @(posedge clk);
    seq_ctr++;
    first_q.push_back('{sb: sb_id_t'(sb), seq: seq_ctr});
    repeat ($urandom_range(2, 40)) @(posedge clk);
    seq_ctr += 5;
    model_close[sb] = seq_ctr;
    close_q.push_back('{sb: sb_id_t'(sb), seq: seq_ctr, stream: model_stream[sb]});
    if (stop_at_close) begin
      repeat (8) @(posedge clk);
      state[sb] = StClosed;
      return;
    end
    repeat ($urandom_range(2, 40)) @(posedge clk);
    repeat ($urandom_range(hold_cycles / 2, hold_cycles)) @(posedge clk);
    pick_q.push_back('{sb: sb_id_t'(sb), count: '0, stream: StreamHost, seq: seq_ctr});
    repeat ($urandom_range(2, 60)) @(posedge clk);
    seq_ctr += $urandom_range(1, 20);
    barrier_seq[sb] = seq_ctr;
    erase_ok[sb] = 1'b0;
    erases_left[sb] = good_dies(sb);
    state[sb] = StVictimDone;
    done_q.push_back('{sb: sb_id_t'(sb), seq: seq_ctr});
  endtask

  int lifecycles_running;

  task automatic traffic(int requests);
    for (int i = 0; i < requests; i++) begin
      int wait_cycles;
      sb_req_valid <= 1'b1;
      sb_req_stream <= stream_e'($urandom_range(0, 2));
      // Failure handling asks more often when the pool is down to the reserve
      sb_req_failure <= (int'(free_count) <= int'(cfg.wm_reserve)) ? ($urandom_range(
          0, 1
      ) == 0) : ($urandom_range(
          0, 7
      ) == 0);
      // Ready is sampled mid-cycle, so the handshake edge is known before it comes
      @(negedge clk);
      wait_cycles = 0;
      while (!sb_req_ready) begin
        @(negedge clk);
        wait_cycles++;
      end
      @(posedge clk);
      sb_req_valid <= 1'b0;
      while (open_q.size() == 0) @(posedge clk);
      begin
        int sb;
        sb = open_q.pop_front();
        lifecycles_running++;
        fork
          automatic int life_sb = sb;
          begin
            lifecycle(life_sb);
            lifecycles_running--;
          end
        join_none
      end
      repeat ($urandom_range(1, 30)) @(posedge clk);
    end
  endtask

  task automatic do_format();
    formatting = 1'b1;
    for (int sb = 0; sb < Blocks; sb++) begin
      state[sb] = StGranted;
      erase_count[sb] = 0;
      raised[sb] = 1'b0;
      record_done[sb] = 1'b0;
      erases_left[sb] = good_dies(sb);
      erase_started[sb] = 1'b0;
    end
    model_free = 0;
    format_start <= 1'b1;
    @(posedge clk);
    format_start <= 1'b0;
    @(posedge clk);
    if (!format_busy) begin
      $error("format_busy not raised");
      errors++;
    end
    while (format_busy) @(posedge clk);
    formatting = 1'b0;
    min_seen   = int'(free_count);
    if (int'(free_count) != Blocks - Anchors || model_free != Blocks - Anchors) begin
      $error("after format %0d free, model %0d, expected %0d", free_count, model_free, Blocks - Anchors);
      errors++;
    end
    if (free_min != free_count) begin
      $error("free minimum %0d after format, count %0d", free_min, free_count);
      errors++;
    end
  endtask

  task automatic drain();
    int n;
    n = 0;
    while ((lifecycles_running != 0 || model_free != Blocks - Anchors || int'(free_count) != Blocks - Anchors) &&
           n < 50000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 50000) begin
      $error("pool did not refill: %0d free, model %0d", free_count, model_free);
      errors++;
    end
    repeat (20) @(posedge clk);
    check_counters();
    if (int'(free_min) != min_seen) begin
      $error("free minimum %0d, seen %0d", free_min, min_seen);
      errors++;
    end
    for (int sb = 0; sb < Blocks; sb++) begin
      if (dram_row[sb] != expected_row[sb]) begin
        $error("bad-block row %0d not updated", sb);
        errors++;
      end
    end
  endtask

  task automatic check_counters();
    if (stat_erases != returns) begin
      $error("erase statistic %0d, superblocks erased %0d", stat_erases, returns);
      errors++;
    end
    if (freed_pulses != victims_freed) begin
      $error("freed pulses %0d, victims freed %0d", freed_pulses, victims_freed);
      errors++;
    end
    if (exceptions != fails) begin
      $error("%0d exceptions for %0d failed erases", exceptions, fails);
      errors++;
    end
  endtask

  // Dump every superblock and compare with the model
  task automatic dump_check();
    int expect_rsp;
    expect_rsp = 0;
    fork
      begin
        for (int sb = 0; sb < NumSuperblocks; sb++) begin
          dump_valid <= 1'b1;
          dump_sb <= sb_id_t'(sb);
          @(posedge clk);
        end
        dump_valid <= 1'b0;
      end
      begin
        while (expect_rsp < NumSuperblocks) begin
          @(posedge clk);
          if (dump_rsp_valid) begin
            check_entry(expect_rsp, dump_rsp);
            expect_rsp++;
          end
        end
      end
    join
    dumps_checked++;
  endtask

  task automatic check_entry(int sb, sb_entry_t e);
    sb_state_e want_state;
    seq_t want_open;
    seq_t want_close;
    stream_e want_stream;
    int want_count;
    want_open = '0;
    want_close = '0;
    want_stream = StreamHost;
    want_count = (sb < Blocks) ? erase_count[sb] : 0;
    if (sb >= Blocks) begin
      want_state = SbRetired;
    end else begin
      unique case (state[sb])
        StFree: want_state = SbFree;
        StReserved: want_state = SbReserved;
        StGranted: want_state = SbOpen;
        StClosed: want_state = SbClosed;
        default: want_state = SbErasing;
      endcase
      if (want_state inside {SbOpen, SbClosed}) begin
        want_open = model_open[sb];
        want_stream = model_stream[sb];
      end
      if (want_state == SbClosed) want_close = model_close[sb];
    end
    if (e.sb != sb_id_t'(sb) || e.state != want_state || e.open_seq != want_open || e.close_seq != want_close ||
        e.stream != want_stream || int'(e.erase_count) != want_count) begin
      $error("dump of %0d: sb %0d state %0d stream %0d count %0d open %0d close %0d, expected state %0d stream %0d count %0d open %0d close %0d",
             sb, e.sb, e.state, e.stream, e.erase_count, e.open_seq, e.close_seq, want_state, want_stream,
             want_count, want_open, want_close);
      errors++;
    end
  endtask

  // Grant superblocks that stop once closed, dump, then release them all
  task automatic take_one(stream_e stream, output int sb);
    sb_req_valid <= 1'b1;
    sb_req_stream <= stream;
    sb_req_failure <= 1'b0;
    @(negedge clk);
    while (!sb_req_ready) @(negedge clk);
    @(posedge clk);
    sb_req_valid <= 1'b0;
    while (open_q.size() == 0) @(posedge clk);
    sb = open_q.pop_front();
  endtask

  task automatic run_life(int sb);
    lifecycles_running++;
    fork
      automatic int life_sb = sb;
      begin
        lifecycle(life_sb);
        lifecycles_running--;
      end
    join_none
  endtask

  // Pool at the reserve with an erase record that is not programmed
  task automatic reserve_record();
    int sb;
    int victim;
    int n;
    stop_at_close = 1'b1;
    while (int'(free_count) > int'(cfg.wm_reserve) + 1) begin
      take_one(StreamGc, sb);
      run_life(sb);
    end
    while (lifecycles_running != 0) @(posedge clk);
    stop_at_close = 1'b0;
    journal_hold = 1'b1;
    take_one(StreamGc, sb);
    victim = sb;
    run_life(sb);
    n = 0;
    while (!record_flush && n < 20000) begin
      @(posedge clk);
      n++;
    end
    if (!record_flush || int'(free_count) > int'(cfg.wm_reserve)) begin
      $error("no erase record waits at the reserve: flush %0b, %0d free", record_flush, free_count);
      errors++;
    end

    // GC is still refused, the system stream is not
    sb_req_valid <= 1'b1;
    sb_req_stream <= StreamGc;
    sb_req_failure <= 1'b0;
    @(negedge clk);
    if (sb_req_ready) begin
      $error("GC request at the reserve was ready");
      errors++;
    end
    @(posedge clk);
    sb_req_valid <= 1'b0;
    sb_req_stream <= StreamSys;
    @(negedge clk);
    if (!sb_req_ready) begin
      $error("system request at the reserve was refused while an erase record waited");
      errors++;
    end else begin
      reserve_record_grants++;
    end
    @(posedge clk);
    // The system superblock stays closed until it is released
    while (lifecycles_running != 0) @(posedge clk);
    stop_at_close = 1'b1;
    take_one(StreamSys, sb);
    run_life(sb);
    journal_hold = 1'b0;
    while (lifecycles_running != 0) @(posedge clk);
    n = 0;
    while (state[victim] != StFree && n < 20000) begin
      @(posedge clk);
      n++;
    end
    close_and_release(0);
  endtask

  task automatic close_and_release(int requests);
    stop_at_close = 1'b1;
    traffic(requests);
    while (lifecycles_running != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    stop_at_close = 1'b0;
    dump_check();
    for (int sb = 0; sb < Blocks; sb++) begin
      if (state[sb] == StClosed) begin
        erase_ok[sb] = 1'b1;
        erases_left[sb] = good_dies(sb);
        state[sb] = StErasing;
        releases++;
        release_valid <= 1'b1;
        release_sb <= sb_id_t'(sb);
        @(negedge clk);
        while (!release_ready) @(negedge clk);
        @(posedge clk);
        release_valid <= 1'b0;
      end
    end
    drain();
  endtask

  // After a reset with no format, load the whole table as rebuild would
  task automatic load_table();
    for (int sb = 0; sb < Blocks; sb++) begin
      sb_entry_t e;
      int pick_place;
      e = '0;
      e.sb = sb_id_t'(sb);
      e.stream = stream_e'($urandom_range(0, 3));
      e.erase_count = erase_count_t'($urandom_range(0, 40));
      e.open_seq = seq_t'($urandom_range(1, 1000));
      e.close_seq = e.open_seq + 10;
      erase_count[sb] = int'(e.erase_count);
      raised[sb] = 1'b0;
      record_done[sb] = 1'b0;
      model_stream[sb] = e.stream;
      model_open[sb] = e.open_seq;
      model_close[sb] = e.close_seq;
      pick_place = (sb < Anchors) ? 3 : $urandom_range(0, 2);
      e.state = SbClosed;
      load_place <= SbLoadKeep;
      if (pick_place == 3) begin
        e.state = SbReserved;
        state[sb] = StReserved;
      end else if (pick_place == 0) begin
        state[sb] = StClosed;
      end else if (pick_place == 1) begin
        load_place <= SbLoadFree;
        state[sb] = StFree;
        free_time[sb] = cycle;
        model_free++;
      end else begin
        load_place <= SbLoadErase;
        erase_ok[sb] = 1'b1;
        erases_left[sb] = good_dies(sb);
        state[sb] = StErasing;
        releases++;
        // rebuild's own erase needs no record, and the load raises the count
        erase_count[sb]++;
        raised[sb] = 1'b1;
        record_done[sb] = 1'b1;
      end
      load_valid <= 1'b1;
      load <= e;
      @(negedge clk);
      while (!load_ready) @(negedge clk);
      @(posedge clk);
      load_valid <= 1'b0;
    end
    // Wait for the loaded erases to finish so the dump sees settled states
    begin
      int n;
      bit busy;
      n = 0;
      do begin
        @(posedge clk);
        n++;
        busy = 1'b0;
        for (int sb = 0; sb < Blocks; sb++) if (state[sb] == StErasing) busy = 1'b1;
      end while (busy && n < 50000);
      repeat (20) @(posedge clk);
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    sb_req_valid <= 1'b0;
    repeat (3) @(posedge clk);
    disable fork;
    lifecycles_running = 0;
    first_q.delete();
    journal_want.delete();
    close_q.delete();
    pick_q.delete();
    done_q.delete();
    open_q.delete();
    fail_q.delete();
    // Rows whose update was lost in the reset stay as DRAM has them
    for (int sb = 0; sb < Blocks; sb++) expected_row[sb] = dram_row[sb];
    // Work cut off by the reset is not counted on either side
    returns = stat_erases;
    victims_freed = freed_pulses;
    fails = exceptions;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    stat_erases = 0;
    freed_pulses = 0;
    victims_freed = 0;
    returns = 0;
    fails = 0;
    exceptions = 0;
    grants = 0;
    rdq_busy_answers = 0;
    reserve_grants = 0;
    reserve_record_grants = 0;
    journal_hold = 1'b0;
    headroom_grants = 0;
    pad_cycles = 0;
    format_erases = 0;
    lifecycles_running = 0;
    formatting = 1'b0;
    busy_mode = 1'b1;
    seq_ctr = 64'd100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.channels = 4'd2;
    cfg.dies_per_channel = 4'd2;
    cfg.blocks_per_plane = 13'(Blocks);
    cfg.pages_per_block = 11'd16;
    cfg.bbt_base = BbtBase;
    cfg.wm_reserve = 13'(Reserve);
    for (int sb = 0; sb < Blocks; sb++) begin
      dram_row[sb] = '0;
      for (int d = 0; d < 64; d++) begin
        for (int p = 0; p < 4; p++) begin
          if ($urandom_range(0, 15) == 0) dram_row[sb][d*4+p] = 1'b1;
        end
      end
      expected_row[sb] = dram_row[sb];
      state[sb] = StFree;
      free_time[sb] = 0;
    end
    // A superblock with one die bad on every plane
    dram_row[3][8*4+:4] = 4'hF;
    expected_row[3] = dram_row[3];
    format_start = 1'b0;
    dump_valid = 1'b0;
    dump_sb = '0;
    load_valid = 1'b0;
    load = '0;
    load_place = SbLoadKeep;
    release_valid = 1'b0;
    release_sb = '0;
    stop_at_close = 1'b0;
    dumps_checked = 0;
    releases = 0;
    sb_req_valid = 1'b0;
    sb_req_stream = StreamHost;
    sb_req_failure = 1'b0;
    sb_first_valid = 1'b0;
    sb_first = '0;
    sb_close_valid = 1'b0;
    sb_close = '0;
    pick_valid = 1'b0;
    pick = '0;
    victim_done_valid = 1'b0;
    victim_done = '0;
    rdq_busy = 1'b0;
    erase_cpl = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    do_format();
    hold_cycles = 0;
    traffic(60);
    drain();

    // Superblocks held long enough that the pool reaches the reserve
    hold_cycles = 3000;
    traffic(48);
    drain();
    hold_cycles = 0;

    reserve_record();

    // Reset in mid-traffic, format again, more traffic
    traffic(8);
    do_reset();
    do_format();
    busy_mode = 1'b0;
    traffic(40);
    drain();
    dump_check();

    // System superblocks closed and released, with a dump of them closed
    close_and_release(10);
    dump_check();

    // Rebuild load after a reset, then release what stayed closed
    do_reset();
    model_free = 0;
    load_table();
    close_and_release(0);
    traffic(20);
    drain();

    repeat (10) @(posedge clk);
    if (journal_want.size() != 0) begin
      $error("%0d planes of failed erases were never journaled", journal_want.size());
      errors++;
    end
    if (reserve_record_grants == 0) begin
      $error("the system stream never took the reserve for an erase record");
      errors++;
    end
    if (fails == 0 || rdq_busy_answers == 0 || pad_cycles == 0 || reserve_grants == 0 ||
        headroom_grants == 0 || dumps_checked < 3 || releases == 0 || erase_records == 0) begin
      $error(
          "a case was never reached: fails %0d busy answers %0d pad cycles %0d reserve grants %0d headroom grants %0d erase records %0d",
          fails, rdq_busy_answers, pad_cycles, reserve_grants, headroom_grants, erase_records);
      errors++;
    end
    $display(
        "grants %0d, returns %0d, format erases %0d, fails %0d, journal records %0d, erase records %0d, busy answers %0d, reserve grants %0d, headroom grants %0d",
        grants, returns, format_erases, fails, journal_records, erase_records, rdq_busy_answers, reserve_grants,
        headroom_grants);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
