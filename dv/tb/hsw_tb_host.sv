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
  bit readback_mode;
  logic [31:0] lba_ppa[int unsigned];

  // Counters
  longint unsigned accepted;
  longint unsigned accepted_writes;
  longint unsigned done_count[4];
  longint unsigned status_count[8];
  longint unsigned releases;
  longint unsigned credit_pulses;
  longint unsigned readback_hits;
  longint unsigned readback_flash;
  int unsigned credit_max;
  logic prev_cmd_valid, prev_cmd_ready, prev_copy_valid, prev_copy_ready;
  host_cmd_t prev_cmd;
  tag_t prev_copy_tag;

  initial begin
    void'($value$plusargs("max_tags=%d", max_tags));
    void'($value$plusargs("issue_gap=%d", issue_gap_pct));
    void'($value$plusargs("cpl_stall=%d", cpl_stall_pct));
    void'($value$plusargs("copy_delay=%d", copy_delay_max));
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

  function automatic int unsigned busy_count();
    return stim_q.size() + outstanding.num() + copy_q.size() + copydone_q.size() + (hcmd_valid_o ? 1 : 0);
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
    foreach (host_buf[h]) if (is_write_handle(h)) host_released[h] = 1;
    host_buf.delete();
    host_read_ppa.delete();
    read_accept_cycle.delete();
    gc_buf.delete();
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
          copy_q.push_back('{tag: c.tag, id: cmd.id, lba: cmd.lba, handle: c.buf_handle,
                             due: cycle + $urandom_range(copy_delay_max)});
          if (readback_mode) readback_hits++;
        end
        host_buf.delete(cmd.handle);
        host_read_ppa.delete(cmd.handle);
        read_accept_cycle.delete(cmd.handle);
      end
      HostWrite: begin
        if (writes_in_flight > 0) writes_in_flight--;
        if (c.status == StatusInvalid) host_buf.delete(cmd.handle);
      end
      default: ;
    endcase
    if (!(cmd.op == HostRead && c.status == StatusBufferHit)) free_tags.push_back(c.tag);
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

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hcmd_valid_o <= 1'b0;
      hcmd_o <= '0;
      hcpl_ready_o <= 1'b0;
      hcopy_valid_o <= 1'b0;
      hcopy_tag_o <= '0;
      prev_cmd_valid = 0;
      prev_copy_valid = 0;
      clear_state();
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

      // command accepted
      if (hcmd_valid_o && hcmd_ready_i) begin
        accepted++;
        ref_cmd_send(cur.id, int'(cur.op), cur.fua, cur.lba, cur.count, cur.data);
        if (cur.op == HostWrite) begin
          accepted_writes++;
          writes_in_flight++;
          wa_host_write(cur.lba);
        end
        if (cur.op == HostTrim) wa_trim(cur.lba, cur.count);
        if (cur.op == HostRead) read_accept_cycle[cur.handle] = cycle;
        cur.sent_cycle = cycle;
        outstanding[int'(hcmd_o.tag)] = cur;
        progress();
      end

      // next command
      if (!hcmd_valid_o || hcmd_ready_i) begin
        bit go;
        go = 0;
        if (stim_q.size() > 0 && free_tags.size() > 0 && $urandom_range(99) >= issue_gap_pct) begin
          go = (stim_q[0].op != HostWrite) || credits > 0;
        end
        if (go) begin
          stim_t s;
          host_cmd_t hc;
          tag_t tg;
          s = stim_q.pop_front();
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
      hcpl_ready_o <= ($urandom_range(99) >= cpl_stall_pct);

      // buffer-hit copies
      for (int i = 0; i < copy_q.size(); i++) begin
        if (copy_q[i].due <= cycle) begin
          do_copy(copy_q[i]);
          copy_q.delete(i);
          i--;
        end
      end

      // copy-done
      if (hcopy_valid_o && hcopy_ready_i) begin
        free_tags.push_back(copydone_q.pop_front());
        progress();
      end
      if (copydone_q.size() > 0) begin
        hcopy_valid_o <= 1'b1;
        hcopy_tag_o <= copydone_q[0];
      end else begin
        hcopy_valid_o <= 1'b0;
      end
    end
  end

endmodule
