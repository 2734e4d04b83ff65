// NVMe front end: commands with tags, buffers, completions and buffer-hit copies
module hsw_tb_host
  import hsw_pkg::*;
  import hsw_tb_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  output logic      hcmd_valid_o,
  input  logic      hcmd_ready_i,
  output host_cmd_t hcmd_o,
  input  logic      hcmd_wr_credit_i,
  input  logic      hcpl_valid_i,
  output logic      hcpl_ready_o,
  input  host_cpl_t hcpl_i,
  output logic      hcopy_valid_o,
  input  logic      hcopy_ready_i,
  output tag_t      hcopy_tag_o
);

  typedef struct {
    host_op_e    op;
    bit          fua;
    logic [31:0] lba;
    logic [31:0] count;
  } stim_t;

  typedef struct {
    int unsigned     id;
    host_op_e        op;
    bit              fua;
    logic [31:0]     lba;
    logic [31:0]     count;
    logic [31:0]     handle;
    logic [63:0]     data;
    longint unsigned sent_cycle;
    bit              behind_update;
  } cmd_t;

  typedef struct {
    tag_t            tag;
    int unsigned     id;
    logic [31:0]     lba;
    logic [31:0]     handle;
    longint unsigned due;
  } copy_t;

  int unsigned max_tags = 128;
  int unsigned issue_gap_pct = 10;
  int unsigned cpl_stall_pct = 20;
  int unsigned copy_delay_max = 40;
  int unsigned copy_delay_gc = 0;
  int unsigned cpl_burst = 0;
  bit write_bypass = 0;
  // Set by the test sequences: every buffer-hit copy takes exactly copy_time cycles, and with copy_owed the
  // copy-dones of hits still being copied at a reset are sent 1 to 40 cycles after its release
  int unsigned copy_time = 0;
  bit copy_owed = 0;
  tag_t owed_q[$];
  // Set by the test sequences: the next buffer-hit copy of each listed LBA takes the listed number of cycles
  int unsigned copy_hold_next[int unsigned];
  int unsigned owed_wait;
  bit owed_on_port;
  longint unsigned owed_sent;

  stim_t stim_q[$];
  cmd_t outstanding[int unsigned];
  tag_t free_tags[$];
  copy_t copy_q[$];
  tag_t copydone_q[$];

  int unsigned credits;
  int unsigned writes_in_flight;
  int unsigned cmd_id;
  int unsigned write_seq;
  int unsigned write_handle_next;
  int unsigned read_handle_next;
  cmd_t cur;

  // Trims completed and not yet seen in a programmed journal unit, and the copy each open flush took at arrival
  longint unsigned trims_unjournaled[$];
  longint unsigned flush_trims[int unsigned][$];
  longint unsigned flush_trim_checks;
  bit readback_mode;
  logic [31:0] lba_ppa[int unsigned];
  longint unsigned cpl_hold_until;

  // Copies of GC buffers in progress, by tag
  logic [31:0] hit_handle[int unsigned];
  longint unsigned hit_cycle[int unsigned];

  // Read results for the test sequences
  bit lat_log;
  longint unsigned read_lat_accept[$];
  longint unsigned read_lat_done[$];
  bit read_lat_behind[$];
  logic [31:0] uncorr_tags[int unsigned];
  cpl_status_e last_read_status[int unsigned];
  longint unsigned credit_wait_start;
  longint unsigned credit_wait_max;
  longint unsigned bypassed;

  // Counters
  longint unsigned accepted;
  longint unsigned accepted_writes;
  longint unsigned done_count[4];
  longint unsigned status_count[8];
  longint unsigned releases;
  longint unsigned fua_done;
  longint unsigned credit_pulses;
  longint unsigned readback_hits;
  longint unsigned readback_flash;
  int unsigned credit_max;

  // A WRITE sent on purpose without a credit, kept out of the reference model, and a hold on the completion port
  bit cpl_hold;
  bit no_credit_pending;
  logic [31:0] no_credit_lba;
  bit no_credit_sent;
  bit no_credit_on_port;
  tag_t no_credit_tag;
  bit no_credit_done;
  cpl_status_e no_credit_status;
  // Copy-dones owed across a reset, whose tags are already back in the pool
  bit owed_copy[int unsigned];
  longint unsigned owed_copies_sent;
  logic prev_cmd_valid, prev_cmd_ready, prev_copy_valid, prev_copy_ready;
  host_cmd_t prev_cmd;
  tag_t prev_copy_tag;

  initial begin
    void'($value$plusargs("max_tags=%d", max_tags));
    void'($value$plusargs("issue_gap=%d", issue_gap_pct));
    void'($value$plusargs("cpl_stall=%d", cpl_stall_pct));
    void'($value$plusargs("copy_delay=%d", copy_delay_max));
    void'($value$plusargs("copy_delay_gc=%d", copy_delay_gc));
    void'($value$plusargs("cpl_burst=%d", cpl_burst));
    if ($test$plusargs("write_bypass")) write_bypass = 1;
    if ($test$plusargs("pin_trace")) pin_trace = 1;
    write_handle_next = 0;
    read_handle_next = 0;
    write_seq = 0;
    cmd_id = 0;
    clear_state();
  end

  // Stimulus entry points for the test sequences
  function automatic void push_write(logic [31:0] lba, bit fua = 0);
    stim_q.push_back('{op: HostWrite, fua: fua, lba: lba, count: 1});
  endfunction

  function automatic void push_read(logic [31:0] lba);
    stim_q.push_back('{op: HostRead, fua: 0, lba: lba, count: 1});
  endfunction

  function automatic void push_trim(logic [31:0] lba, logic [31:0] count);
    stim_q.push_back('{op: HostTrim, fua: 0, lba: lba, count: count});
  endfunction

  function automatic void push_flush();
    stim_q.push_back('{op: HostFlush, fua: 0, lba: 0, count: 0});
  endfunction

  function automatic void send_without_credit(logic [31:0] lba);
    no_credit_lba = lba;
    no_credit_pending = 1;
    no_credit_sent = 0;
    no_credit_done = 0;
  endfunction

  // Copy-done of a read that completed before a reset, sent once rst_ni is released
  function automatic void send_owed_copy_done(tag_t t);
    owed_copy[t] = 1;
    copydone_q.push_back(t);
  endfunction

  function automatic int unsigned busy_count();
    return stim_q.size() + outstanding.num() + copy_q.size() + copydone_q.size() + owed_q.size() +
           (hcmd_valid_o ? 1 : 0);
  endfunction

  function automatic int unsigned unreleased();
    int unsigned n = 0;
    foreach (host_buf[h]) if (is_write_handle(h)) n++;
    return n;
  endfunction

  function automatic void clear_state();
    stim_q.delete();
    outstanding.delete();
    copy_q.delete();
    copydone_q.delete();
    free_tags.delete();
    for (int t = 0; t < int'(max_tags); t++) free_tags.push_back(tag_t'(t));
    credits = 0;
    writes_in_flight = 0;
    hit_handle.delete();
    hit_cycle.delete();
    gc_pin.delete();
    gc_pin_lba.delete();
    cpl_hold_until = 0;
    credit_wait_start = 0;
    cpl_hold = 0;
    no_credit_pending = 0;
    no_credit_sent = 0;
    no_credit_on_port = 0;
    no_credit_done = 0;
    foreach (host_buf[h]) if (is_write_handle(h)) host_released[h] = 1;
    host_buf.delete();
    host_read_ppa.delete();
    read_accept_cycle.delete();
    gc_buf.delete();
    trims_unjournaled.delete();
    flush_trims.delete();
    owed_copy.delete();
  endfunction

  function automatic void check(int result);
    if (result != 0) tb_error(ref_message());
  endfunction

  // Data of a read is in its own buffer, named buffer for a hit
  function automatic void finish_read_data(int unsigned id, logic [31:0] lba, logic [63:0] data);
    check(ref_read_data(id, data));
  endfunction

  function automatic void on_cmd_done(host_cpl_t c);
    cmd_t cmd;
    int unsigned t = c.tag;
    if (no_credit_sent && !no_credit_done && t == int'(no_credit_tag)) begin
      no_credit_done = 1;
      no_credit_status = c.status;
      if (c.status != StatusInvalid)
        tb_error($sformatf("host: WRITE of LBA 0x%h sent without a credit completed with status %0d, not INVALID",
                           no_credit_lba, c.status));
      free_tags.push_back(c.tag);
      return;
    end
    if (!outstanding.exists(t)) begin
      tb_error($sformatf("host: CMD_DONE for tag %0d, which is not outstanding", t));
      return;
    end
    cmd = outstanding[t];
    outstanding.delete(t);
    done_count[cmd.op]++;
    status_count[c.status]++;
    check(ref_cmd_done(cmd.id, c.status));

    case (cmd.op)
      HostRead: begin
        last_read_status[cmd.lba] = c.status;
        if (c.status == StatusUncorrectable) uncorr_tags[t] = cmd.lba;
        if (lat_log) begin
          read_lat_accept.push_back(cmd.sent_cycle);
          read_lat_done.push_back(cycle);
          read_lat_behind.push_back(cmd.behind_update);
        end
        if (c.status == StatusOk) begin
          if (!host_buf.exists(cmd.handle)) begin
            tb_error($sformatf("host: read of LBA 0x%h completed OK but no data reached buffer 0x%h", cmd.lba,
                               cmd.handle));
            check(ref_read_data(cmd.id, 64'hFFFF_FFFF_FFFF_FFFF));
          end else begin
            finish_read_data(cmd.id, cmd.lba, host_buf[cmd.handle]);
          end
          if (readback_mode) begin
            if (host_read_ppa.exists(cmd.handle)) begin
              check(ref_readback_ppa(cmd.lba, host_read_ppa[cmd.handle]));
              lba_ppa[cmd.lba] = host_read_ppa[cmd.handle];
              readback_flash++;
            end else begin
              tb_error($sformatf("host: read of LBA 0x%h completed OK with no flash read seen", cmd.lba));
            end
          end
        end
        if (c.status == StatusBufferHit) begin
          longint unsigned due = cycle + $urandom_range(copy_delay_max);
          if (is_gc_handle(c.buf_handle)) begin
            if (copy_delay_gc != 0) due = cycle + copy_delay_gc / 2 + $urandom_range(copy_delay_gc / 2);
            if (!gc_pin.exists(c.buf_handle)) gc_pin[c.buf_handle] = 0;
            gc_pin[c.buf_handle]++;
            gc_pin_lba[c.buf_handle] = cmd.lba;
            hit_handle[t] = c.buf_handle;
            hit_cycle[t] = cycle;
            if (pin_trace) $display("[%0d] GC buffer 0x%h pinned by LBA 0x%h, copy due at %0d", cycle, c.buf_handle,
                                    cmd.lba, due);
          end
          if (copy_time != 0) due = cycle + copy_time;
          if (copy_hold_next.exists(cmd.lba)) begin
            due = cycle + copy_hold_next[cmd.lba];
            copy_hold_next.delete(cmd.lba);
          end
          copy_q.push_back('{tag: c.tag, id: cmd.id, lba: cmd.lba, handle: c.buf_handle, due: due});
          if (readback_mode) readback_hits++;
        end
        host_buf.delete(cmd.handle);
        host_read_ppa.delete(cmd.handle);
        read_accept_cycle.delete(cmd.handle);
      end
      HostTrim: if (c.status == StatusOk) trims_unjournaled.push_back({cmd.lba, cmd.count});
      HostFlush: check_flush_trims(t);
      HostWrite: begin
        if (writes_in_flight > 0) writes_in_flight--;
        if (cmd.fua && c.status == StatusOk) fua_done++;
        if (c.status == StatusInvalid) host_buf.delete(cmd.handle);
      end
      default: ;
    endcase
    if (!(cmd.op == HostRead && c.status == StatusBufferHit)) free_tags.push_back(c.tag);
  endfunction

  // A flush covers every trim completed before it arrived, so their journal records must be programmed by now
  function automatic void check_flush_trims(int unsigned t);
    longint unsigned keys[$];
    if (!flush_trims.exists(t)) return;
    keys = flush_trims[t];
    foreach (keys[i]) begin
      flush_trim_checks++;
      if (!trim_journaled.exists(keys[i]))
        tb_error($sformatf("host: flush completed before the journal record of trim 0x%h+%0d, which completed before the flush arrived, was programmed",
                           keys[i][63:32], keys[i][31:0]));
    end
    flush_trims.delete(t);
    for (int i = 0; i < trims_unjournaled.size(); i++)
      if (trim_journaled.exists(trims_unjournaled[i])) begin
        trims_unjournaled.delete(i);
        i--;
      end
  endfunction

  function automatic void on_release(host_cpl_t c);
    int unsigned h = c.buf_handle;
    releases++;
    if (!is_write_handle(h) || host_released.exists(h) || !host_buf.exists(h)) begin
      tb_error($sformatf("host: BUF_RELEASE of handle 0x%h, which is not a live write buffer", h));
      return;
    end
    check(ref_buf_release(host_buf[h]));
    host_released[h] = 1;
    host_buf.delete(h);
  endfunction

  function automatic void do_copy(copy_t cp);
    logic [63:0] data;
    if (is_gc_handle(cp.handle)) begin
      st_gc_hits++;
      if (!gc_buf.exists(cp.handle)) begin
        tb_error($sformatf("host: BUFFER_HIT names GC buffer 0x%h, which holds no data", cp.handle));
        data = '1;
      end else begin
        data = gc_buf[cp.handle];
      end
    end else begin
      st_host_hits++;
      if (host_released.exists(cp.handle)) begin
        tb_error($sformatf("host: BUFFER_HIT for LBA 0x%h names handle 0x%h after its release", cp.lba, cp.handle));
        data = '1;
      end else if (!is_write_handle(cp.handle) || !host_buf.exists(cp.handle)) begin
        tb_error($sformatf("host: BUFFER_HIT for LBA 0x%h names handle 0x%h, which is no write buffer", cp.lba,
                           cp.handle));
        data = '1;
      end else begin
        data = host_buf[cp.handle];
      end
    end
    finish_read_data(cp.id, cp.lba, data);
    copydone_q.push_back(cp.tag);
  endfunction

  // A GC buffer stays pinned until the copy-done of its hit has been taken
  function automatic void unpin_gc(tag_t t);
    int unsigned h;
    if (!hit_handle.exists(t)) return;
    h = hit_handle[t];
    if (cycle - hit_cycle[t] > gc_pin_max_cycles) gc_pin_max_cycles = cycle - hit_cycle[t];
    if (gc_pin.exists(h) && gc_pin[h] > 0) gc_pin[h]--;
    if (gc_pin.exists(h) && gc_pin[h] == 0) gc_pin.delete(h);
    hit_handle.delete(t);
    hit_cycle.delete(t);
  endfunction

  // Next command to send: the head, or with write_bypass the first non-write while the head waits for a credit
  function automatic int next_stim();
    if (stim_q.size() == 0) return -1;
    if (stim_q[0].op != HostWrite || credits > 0) return 0;
    if (!write_bypass) return -1;
    for (int i = 1; i < stim_q.size(); i++) if (stim_q[i].op != HostWrite) return i;
    return -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hcmd_valid_o <= 1'b0;
      hcmd_o <= '0;
      hcpl_ready_o <= 1'b0;
      hcopy_valid_o <= 1'b0;
      hcopy_tag_o <= '0;
      prev_cmd_valid = 0;
      prev_copy_valid = 0;
      // copies cut short by the reset still end in their copy-done, and their tags stay out of use until then
      if (copy_owed && copy_q.size() + copydone_q.size() != 0) begin
        foreach (copy_q[i]) owed_q.push_back(copy_q[i].tag);
        foreach (copydone_q[i]) owed_q.push_back(copydone_q[i]);
        owed_wait = 1 + $urandom_range(39);
      end
      owed_on_port = 0;
      clear_state();
      foreach (owed_q[i])
        for (int k = 0; k < free_tags.size(); k++)
          if (free_tags[k] == owed_q[i]) begin
            free_tags.delete(k);
            break;
          end
    end else begin
      // handshake rules on our own outputs are checked against the block's ready
      if (hcmd_wr_credit_i) begin
        credits++;
        credit_pulses++;
        if (credits + writes_in_flight > credit_max) credit_max = credits + writes_in_flight;
        if (credits + writes_in_flight > WriteCreditLimit)
          tb_error($sformatf("host: %0d write credits outstanding, more than %0d", credits + writes_in_flight,
                             WriteCreditLimit));
      end

      // time the head write waits for a credit
      if (stim_q.size() > 0 && stim_q[0].op == HostWrite && credits == 0) begin
        if (credit_wait_start == 0) credit_wait_start = cycle;
        if (cycle - credit_wait_start > credit_wait_max) credit_wait_max = cycle - credit_wait_start;
      end else begin
        credit_wait_start = 0;
      end

      // command accepted
      if (hcmd_valid_o && hcmd_ready_i && no_credit_on_port) begin
        no_credit_on_port = 0;
        no_credit_pending = 0;
        no_credit_sent = 1;
        progress();
      end else if (hcmd_valid_o && hcmd_ready_i) begin
        accepted++;
        ref_cmd_send(cur.id, int'(cur.op), cur.fua, cur.lba, cur.count, cur.data);
        if (cur.op == HostWrite) begin
          accepted_writes++;
          writes_in_flight++;
          wa_host_write(cur.lba);
        end
        if (cur.op == HostTrim) begin
          wa_trim(cur.lba, cur.count);
          trim_accepted[{cur.lba, cur.count}] = 1;
        end
        if (cur.op == HostRead) read_accept_cycle[cur.handle] = cycle;
        if (cur.op == HostFlush) flush_trims[int'(hcmd_o.tag)] = trims_unjournaled;
        cur.sent_cycle = cycle;
        // a read ordered behind an open write or trim of its LBA waits for that update by rule
        cur.behind_update = 0;
        if (cur.op == HostRead)
          foreach (outstanding[k])
            if ((outstanding[k].op == HostWrite && outstanding[k].lba == cur.lba) ||
                (outstanding[k].op == HostTrim && cur.lba >= outstanding[k].lba &&
                 cur.lba < outstanding[k].lba + outstanding[k].count))
              cur.behind_update = 1;
        outstanding[int'(hcmd_o.tag)] = cur;
        progress();
      end

      // next command
      if (!hcmd_valid_o || hcmd_ready_i) begin
        int pick;
        pick = -1;
        if (free_tags.size() > 0 && $urandom_range(99) >= issue_gap_pct) pick = next_stim();
        if (no_credit_pending && !no_credit_sent && free_tags.size() > 0 && credits == 0) begin
          host_cmd_t hc;
          no_credit_tag = free_tags.pop_front();
          no_credit_on_port = 1;
          hc = '0;
          hc.opcode = HostWrite;
          hc.tag = no_credit_tag;
          hc.lba = no_credit_lba;
          // a write handle that holds no data, so a release or a hit naming it is an error
          hc.buf_handle = WriteHandleBase + write_handle_next;
          write_handle_next++;
          hcmd_valid_o <= 1'b1;
          hcmd_o <= hc;
        end else if (pick >= 0) begin
          stim_t s;
          host_cmd_t hc;
          tag_t tg;
          s = stim_q[pick];
          stim_q.delete(pick);
          if (pick > 0) bypassed++;
          tg = free_tags.pop_front();
          cur.id = ++cmd_id;
          cur.op = s.op;
          cur.fua = s.fua;
          cur.lba = s.lba;
          cur.count = s.count;
          cur.handle = '0;
          cur.data = '0;
          if (s.op == HostWrite) begin
            credits--;
            write_seq++;
            cur.handle = WriteHandleBase + write_handle_next;
            write_handle_next++;
            cur.data = {s.lba, write_seq};
            host_buf[cur.handle] = cur.data;
          end else if (s.op == HostRead) begin
            cur.handle = ReadHandleBase + read_handle_next;
            read_handle_next++;
          end
          hc.opcode = s.op;
          hc.fua = s.fua;
          hc.tag = tg;
          hc.lba = s.lba;
          hc.count = (s.op == HostTrim) ? s.count : '0;
          hc.buf_handle = cur.handle;
          hcmd_valid_o <= 1'b1;
          hcmd_o <= hc;
        end else begin
          hcmd_valid_o <= 1'b0;
        end
      end

      // completions
      if (hcpl_valid_i && hcpl_ready_o) begin
        progress();
        if (hcpl_i.kind == CplCmdDone) on_cmd_done(hcpl_i);
        else on_release(hcpl_i);
      end
      if (cpl_burst != 0 && cpl_hold_until < cycle && $urandom_range(999) == 0)
        cpl_hold_until = cycle + $urandom_range(cpl_burst);
      hcpl_ready_o <= ($urandom_range(99) >= cpl_stall_pct) && cycle >= cpl_hold_until && !cpl_hold;

      // buffer-hit copies
      for (int i = 0; i < copy_q.size(); i++) begin
        if (copy_q[i].due <= cycle) begin
          do_copy(copy_q[i]);
          copy_q.delete(i);
          i--;
        end
      end

      // copy-done
      if (hcopy_valid_o && hcopy_ready_i && owed_on_port) begin
        tag_t done_tag;
        done_tag = owed_q.pop_front();
        owed_sent++;
        $display("[%0d] host: copy-done of tag %0d, owed from before the reset, taken", cycle, done_tag);
        free_tags.push_back(done_tag);
        progress();
      end else if (hcopy_valid_o && hcopy_ready_i) begin
        tag_t done_tag;
        done_tag = copydone_q.pop_front();
        if (owed_copy.exists(done_tag)) begin
          owed_copy.delete(done_tag);
          owed_copies_sent++;
        end else begin
          unpin_gc(done_tag);
          free_tags.push_back(done_tag);
        end
        progress();
      end
      owed_on_port = 0;
      if (owed_wait > 0) owed_wait--;
      if (owed_q.size() > 0 && owed_wait == 0) begin
        hcopy_valid_o <= 1'b1;
        hcopy_tag_o <= owed_q[0];
        owed_on_port = 1;
      end else if (copydone_q.size() > 0) begin
        hcopy_valid_o <= 1'b1;
        hcopy_tag_o <= copydone_q[0];
      end else begin
        hcopy_valid_o <= 1'b0;
      end
    end
  end

endmodule
