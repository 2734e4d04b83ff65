  // ---------------------------------------------------------------------------
  // Closed system-stream superblocks against the count that the capacity rule holds back (+sys_bound_check)

  bit sysmon_on = 0;
  initial if ($test$plusargs("sys_bound_check")) sysmon_on = 1;

  typedef struct {
    int unsigned     issued;
    int unsigned     done;
    bit              failed;
    bit              passed;
    bit              closed;
    longint unsigned closed_at;
  } sysmon_sb_t;

  typedef struct {
    int unsigned block;
    bit          anchor;
    logic [31:0] anchor_gen;
  } sysmon_op_t;

  sysmon_sb_t sysmon_sb[int unsigned];
  sysmon_op_t sysmon_ops[int unsigned];
  int unsigned sysmon_closed = 0;

  // Port parse state
  bit sysmon_in_packet[NumChannels];
  bit sysmon_sts_first[NumChannels];
  fop_hdr_t sysmon_hdr[NumChannels];
  int unsigned sysmon_beat[NumChannels];
  bit sysmon_sys_units[NumChannels];
  bit sysmon_footer_units[NumChannels];
  bit sysmon_anchor_units[NumChannels];
  logic [31:0] sysmon_anchor_gen[NumChannels];
  logic [SpareAuxWidth-1:0] sysmon_aux[NumChannels][DiePageUnits];
  logic [DiePageUnits-1:0] sysmon_aux_seen[NumChannels];

  // A checkpoint counts as running from its first checkpoint unit at the dies until its anchor programs OK. The map
  // clean and table dump before the first unit do not show at the flash ports, so the window starts late.
  bit sysmon_ckpt_running = 0;
  logic [9:0] sysmon_ckpt_gen = '0;
  longint unsigned sysmon_ckpts = 0;

  // Results over the whole test, across restarts
  int unsigned sysmon_peak = 0;
  longint unsigned sysmon_peak_at = 0;
  int unsigned sysmon_peak_ckpt = 0;
  longint unsigned sysmon_peak_ckpt_at = 0;
  longint unsigned sysmon_sys_programs = 0;
  int unsigned sysmon_restarts = 0;
  longint unsigned sysmon_header_closes = 0;
  bit sysmon_fired = 0;

  // The one place that gives the bound. CKPT_SB is taken by its rule at the drive's LBA_COUNT, or as firmware wrote
  // it where that is larger, since the design then holds more before it requests a checkpoint.
  function automatic int unsigned sys_bound_sbs();
    int unsigned unit_total = geo_channels * geo_dies_per_channel * NumPlanes * 4 * geo_pages;
    int unsigned sb_units = unit_total - ((unit_total + 255) / 256 + 15) / 16 * 16;
    longint unsigned ckpt_sb;
    if (sb_units == 0) return 0;
    ckpt_sb = (2 * ((64'(geo_lba_count) + 1023) / 1024 + 2 * ((geo_blocks + 127) / 128)) + 64 + sb_units - 1) /
              sb_units;
    if (wm_ckpt_sb > ckpt_sb) ckpt_sb = wm_ckpt_sb;
    return int'(sys_held_sbs(ckpt_sb));
  endfunction

  function automatic int unsigned sysmon_key(int c, logic [FlashOpIdWidth-1:0] op_id);
    return c * 512 + int'(op_id);
  endfunction

  function automatic bit sysmon_tracked(int unsigned block);
    return block >= 2 && block != 4095 && block < geo_blocks;
  endfunction

  function automatic string sysmon_list();
    string list = "";
    foreach (sysmon_sb[b])
      if (sysmon_sb[b].closed) list = {list, $sformatf(" %0d (closed at cycle %0d)", b, sysmon_sb[b].closed_at)};
    return (list == "") ? " none" : list;
  endfunction

  function automatic void sysmon_restart(string why);
    sysmon_sb.delete();
    sysmon_ops.delete();
    sysmon_closed = 0;
    sysmon_ckpt_running = 0;
    for (int c = 0; c < NumChannels; c++) begin
      sysmon_in_packet[c] = 0;
      sysmon_sts_first[c] = 1;
    end
    if (cycle > 2) begin
      sysmon_restarts++;
      if (sysmon_on) $display("[%0d] sys_bound: count restarted at %s", cycle, why);
    end
  endfunction

  function automatic void sysmon_close(int unsigned block, string how);
    int unsigned bound;
    if (sysmon_sb[block].closed) return;
    sysmon_sb[block].closed = 1;
    sysmon_sb[block].closed_at = cycle;
    sysmon_closed++;
    if (how == "its successor's header") sysmon_header_closes++;
    if (sysmon_closed > sysmon_peak) begin
      sysmon_peak = sysmon_closed;
      sysmon_peak_at = cycle;
    end
    if (sysmon_ckpt_running && sysmon_closed > sysmon_peak_ckpt) begin
      sysmon_peak_ckpt = sysmon_closed;
      sysmon_peak_ckpt_at = cycle;
    end
    bound = sys_bound_sbs();
    if (sysmon_closed > bound && !sysmon_fired) begin
      sysmon_fired = 1;
      tb_error($sformatf("sys_bound: %0d closed system-stream superblocks, above the %0d that the capacity rule holds back (superblock %0d closed by %s, checkpoint %s)",
                         sysmon_closed, bound, block, how, sysmon_ckpt_running ? "running" : "idle"));
      $display("sys_bound: closed system-stream superblocks:%s", sysmon_list());
    end
  endfunction

  function automatic void sysmon_release(int unsigned block);
    if (!sysmon_sb.exists(block)) return;
    if (sysmon_sb[block].closed) sysmon_closed--;
    sysmon_sb.delete(block);
  endfunction

  // Page 0 carries the superblock header, 24 bits in each unit of a plane. A new system superblock that names a
  // superblock with a failed program as its predecessor ends that one, since its footer and any die-page left with
  // no good plane are never programmed.
  function automatic void sysmon_header(int c);
    logic [95:0] header;
    int unsigned prev;
    for (int p = 0; p < NumPlanes; p++) begin
      if (sysmon_aux_seen[c][4*p+:4] != 4'hF) continue;
      for (int u = 0; u < 4; u++) header[24*u+:24] = sysmon_aux[c][4*p+u];
      prev = int'(header[75:64]);
      if (prev == 12'hFFF || prev == int'(sysmon_hdr[c].block) || !sysmon_sb.exists(prev)) return;
      if (!sysmon_sb[prev].failed) return;
      sysmon_sb[prev].passed = 1;
      if (sysmon_sb[prev].issued == sysmon_sb[prev].done) sysmon_close(prev, "its successor's header");
      return;
    end
  endfunction

  function automatic void sysmon_request(int c);
    fop_hdr_t h;
    if (!sysmon_in_packet[c]) begin
      h = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
      sysmon_hdr[c] = h;
      sysmon_beat[c] = 0;
      sysmon_sys_units[c] = 0;
      sysmon_footer_units[c] = 0;
      sysmon_anchor_units[c] = 0;
      sysmon_aux_seen[c] = '0;
      if (h.opcode == FopErase) sysmon_release(int'(h.block));
      sysmon_in_packet[c] = !fop_req[c].last;
      return;
    end

    h = sysmon_hdr[c];
    if (h.opcode == FopProgram) begin
      fop_unit_t unit = fop_unit_t'(fop_req[c].data);
      int unsigned index = 0;
      int unsigned n = 0;
      for (int i = 0; i < DiePageUnits; i++) begin
        if (!h.unit_mask[i]) continue;
        if (n == sysmon_beat[c]) index = i;
        n++;
      end
      sysmon_aux[c][index] = unit.spare.aux;
      sysmon_aux_seen[c][index] = 1'b1;
      if (unit.spare.stream == StreamSys && unit.spare.stype != SpareAnchor) sysmon_sys_units[c] = 1;
      if (unit.spare.stype == SpareFooter) sysmon_footer_units[c] = 1;
      if (unit.spare.stype == SpareAnchor) begin
        sysmon_anchor_units[c] = 1;
        sysmon_anchor_gen[c] = unit.spare.lba;
      end
      if (unit.spare.stype == SpareCheckpoint && (!sysmon_ckpt_running || unit.spare.lba[31:22] != sysmon_ckpt_gen)) begin
        sysmon_ckpt_running = 1;
        sysmon_ckpt_gen = unit.spare.lba[31:22];
        sysmon_ckpts++;
        if (sysmon_closed > sysmon_peak_ckpt) begin
          sysmon_peak_ckpt = sysmon_closed;
          sysmon_peak_ckpt_at = cycle;
        end
      end
    end
    sysmon_beat[c]++;
    if (!fop_req[c].last) return;
    sysmon_in_packet[c] = 0;
    if (h.opcode != FopProgram) return;

    // the whole program is seen
    if (sysmon_anchor_units[c]) begin
      sysmon_ops[sysmon_key(c, h.op_id)] = '{block: h.block, anchor: 1, anchor_gen: sysmon_anchor_gen[c]};
      return;
    end
    if (!sysmon_tracked(int'(h.block))) return;
    if (sysmon_sys_units[c] && !sysmon_sb.exists(int'(h.block))) begin
      sysmon_sb[int'(h.block)] = '{default: 0};
    end
    if (!sysmon_sb.exists(int'(h.block))) return;
    sysmon_sys_programs++;
    if (h.page == 0) sysmon_header(c);
    if (sysmon_footer_units[c]) begin
      sysmon_close(int'(h.block), "its footer program");
      return;
    end
    if (u_flash.is_data_diepage(int'(h.block), int'(h.die), int'(h.page))) begin
      sysmon_sb[int'(h.block)].issued++;
      sysmon_ops[sysmon_key(c, h.op_id)] = '{block: h.block, anchor: 0, anchor_gen: '0};
    end
  endfunction

  function automatic void sysmon_status(int c);
    fop_sts_hdr_t status;
    int unsigned key;
    sysmon_op_t op;
    if (!sysmon_sts_first[c]) begin
      sysmon_sts_first[c] = fop_sts[c].last;
      return;
    end
    sysmon_sts_first[c] = fop_sts[c].last;
    status = fop_sts_hdr_t'(fop_sts[c].data[FopStsHdrWidth-1:0]);
    key = sysmon_key(c, status.op_id);
    if (!sysmon_ops.exists(key)) return;
    op = sysmon_ops[key];
    sysmon_ops.delete(key);
    if (op.anchor) begin
      if (status.result == FopOk && sysmon_ckpt_running && op.anchor_gen[9:0] == sysmon_ckpt_gen)
        sysmon_ckpt_running = 0;
      return;
    end
    if (!sysmon_sb.exists(op.block)) return;
    // a failed data die-page has completed too
    sysmon_sb[op.block].done++;
    if (status.result != FopOk) sysmon_sb[op.block].failed = 1;
    if (sysmon_sb[op.block].done >= u_flash.data_diepages(op.block))
      sysmon_close(op.block, "its last data die-page");
    else if (sysmon_sb[op.block].passed && sysmon_sb[op.block].issued == sysmon_sb[op.block].done)
      sysmon_close(op.block, "its successor's header");
  endfunction

  // FORMAT (CTRL bit 1) starts the count again, as does reset. Format erases every superblock in any case, but a
  // smaller geometry would leave entries that no erase reaches.
  bit sysmon_in_reset = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!sysmon_in_reset) sysmon_restart("reset");
      sysmon_in_reset = 1;
    end else if (sysmon_on) begin
      sysmon_in_reset = 0;
      if (psel && penable && pready && pwrite && paddr[11:0] == RegCtrl && pwdata[1]) sysmon_restart("FORMAT");
      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid[c] && fop_req_ready[c]) sysmon_request(c);
        if (fop_sts_valid[c] && fop_sts_ready[c]) sysmon_status(c);
      end
    end
  end

  // The flash model's own record of completed data die-pages, for a drive that has only been formatted once and
  // saw no program failure: after a cut or a failure the two legitimately differ
  function automatic void sysmon_cross_check();
    int unsigned count = 0;
    if (sysmon_restarts != 1 || prog_fail_log.size() != 0) begin
      $display("sys_bound: count not compared with the flash model (%0d count starts, %0d program failures)",
               sysmon_restarts, prog_fail_log.size());
      return;
    end
    foreach (u_flash.data_done[b])
      if (sysmon_tracked(b) && u_flash.block_stream.exists(b) && u_flash.block_stream[b] == StreamSys &&
          u_flash.data_done[b] >= u_flash.data_diepages(b))
        count++;
    if (count != sysmon_closed)
      tb_error($sformatf("sys_bound: %0d closed system-stream superblocks counted, the flash model holds %0d", sysmon_closed,
                         count));
  endfunction

  function automatic void sysmon_finish();
    if (!sysmon_on) return;
    $display("sys_bound: closed system-stream superblocks peak %0d (cycle %0d), peak while a checkpoint ran %0d (cycle %0d), bound %0d, now %0d, %0d checkpoints seen at the dies, count started %0d times (FORMAT or reset), %0d closed after a failed program by their successor's header",
             sysmon_peak, sysmon_peak_at, sysmon_peak_ckpt, sysmon_peak_ckpt_at, sys_bound_sbs(), sysmon_closed,
             sysmon_ckpts, sysmon_restarts, sysmon_header_closes);
    if (sysmon_sys_programs == 0)
      tb_error("sys_bound: no system-stream program reached the dies, so the bound was never checked");
    else
      sysmon_cross_check();
  endfunction
