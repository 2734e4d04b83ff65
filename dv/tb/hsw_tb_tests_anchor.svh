// Directed checkpoint and anchor tests, included in hsw_tb_top after the checkpoint tests

  // Superblocks opened: page-0 programs outside the anchor superblocks, counted at the flash ports
  longint unsigned page0_programs = 0;
  bit [NumChannels-1:0] fop_mid_q = '0;

  always @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (fop_req_valid[c] && fop_req_ready[c]) begin
        if (!fop_mid_q[c]) begin
          fop_hdr_t h = fop_hdr_t'(fop_req[c].data[FopHdrWidth-1:0]);
          if (h.opcode == FopProgram && h.page == '0 && h.block >= 2) page0_programs++;
        end
        fop_mid_q[c] <= !fop_req[c].last;
      end
    end
  end

  // With periodic checkpoints off and no trims, write LBAs in order until more than 63 superblocks have been opened
  // since format, with enough free superblocks that GC erases none of them, then flush, cut and rebuild. Only the
  // engine's own checkpoints keep rebuild's replay set within its 63 image areas.
  task automatic test_ckpt_grant_bound();
    int unsigned count0;
    int unsigned count;
    int unsigned generation;
    int unsigned next_lba = 0;
    bit busy;
    longint unsigned last_c;
    longint unsigned opened0;
    longint unsigned erases0;
    longint unsigned start;
    bring_up();
    read_ckpt(count0, busy, last_c, generation);
    opened0 = page0_programs;
    erases0 = u_flash.event_count("erase_accept");
    start = cycle;
    while (page0_programs - opened0 < 72) begin
      if (u_host.stim_q.size() < 32) begin
        u_host.push_write(next_lba);
        next_lba = (next_lba + 1) % geo_lba_count;
      end else begin
        @(posedge clk_i);
      end
      if (cycle - start > 64'(watchdog_cycles) * 40) begin
        tb_error($sformatf("ckpt_grant_bound: only %0d superblocks opened in %0d cycles", page0_programs - opened0,
                           cycle - start));
        finish_test();
      end
    end
    wait_idle("before the flush");
    flush_and_wait();
    read_ckpt(count, busy, last_c, generation);
    $display("ckpt_grant_bound: %0d superblocks opened, %0d erases and %0d checkpoints completed since format",
             page0_programs - opened0, u_flash.event_count("erase_accept") - erases0, count - count0);
    if (count == count0) tb_error("ckpt_grant_bound: no checkpoint started by itself");
    power_cut("more than 63 superblocks opened since format");
    rebuild_and_check("rebuild after more than 63 superblocks");
    report_power();
  endtask
