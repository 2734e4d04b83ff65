// Settings tests: FORMAT writes that are refused or ignored, settings written while disabled, the journal ring

  // Journal bursts at the AXI port, each checked against the ring of jrnl_ring_units units
  bit jrnl_watch = 0;
  int unsigned jrnl_ring_units = 0;
  int unsigned jrnl_bursts = 0;
  int unsigned jrnl_outside = 0;

  always @(posedge clk_i) begin
    if (rst_ni && jrnl_watch && axi_awvalid && axi_awready &&
        axi_aw.id[AxiIdWidth-1-:DramClientWidth] == DramClientWidth'(DramClientJournal)) begin
      longint unsigned first;
      longint unsigned last;
      first = 64'(axi_aw.addr);
      last = first + 64'(axi_aw.len + 1) * 32;
      jrnl_bursts++;
      if (first < JournalBase || last > JournalBase + 64'(jrnl_ring_units) * 4096) begin
        jrnl_outside++;
        if (jrnl_outside <= 5)
          tb_error($sformatf("journal: burst of %0d words at 0x%h (ID 0x%h) leaves the ring of %0d units at 0x%h",
                             axi_aw.len + 1, axi_aw.addr, axi_aw.id, jrnl_ring_units, JournalBase));
      end
    end
  end

  // Exceptions queued now, popped
  task automatic take_exceptions(output logic [31:0] seen[$]);
    bit overflow = 0;
    seen.delete();
    drain_exceptions(seen, overflow);
    if (overflow) tb_error("settings: the exception queue overflowed");
  endtask

  task automatic wait_ready(input string what);
    logic [31:0] st;
    longint unsigned start = cycle;
    do begin
      wait_cycles(64);
      reg_read(RegStatus, st);
      if (cycle - start > 4 * watchdog_cycles + 64'(geo_blocks) * 20000) begin
        tb_error($sformatf("%s: STATUS.READY still low, STATUS 0x%h", what, st));
        finish_test();
      end
    end while (!st[0]);
  endtask

  // The block must stay closed to the host while CTRL.ENABLE is 0
  task automatic expect_port_closed(input string what);
    for (int i = 0; i < 200; i++) begin
      @(posedge clk_i);
      if (hcmd_ready || hcmd_wr_credit) begin
        tb_error($sformatf("%s: hcmd_ready or a write credit with CTRL.ENABLE written 0", what));
        break;
      end
    end
  endtask

  // A FORMAT write ignored during a format, and one refused for an illegal geometry, change nothing. Settings that
  // firmware writes for a later format while the drive is disabled, some of them while the write points open their
  // first superblocks, leave the drive on the geometry and tables it was formatted with.
  task automatic test_settings_latch_geometry();
    logic [31:0] st, rd;
    logic [31:0] seen[$];
    logic [31:0] ctrl_off = {27'h0, 1'(cost_benefit), 4'h0};
    logic [31:0] ctrl_on = {27'h0, 1'(cost_benefit), 4'h1};
    logic [31:0] later_pages = (geo_pages == 8) ? 32'd16 : 32'd8;
    logic [31:0] later_ch_die = {24'h0, 4'd1, 4'd1};
    logic [31:0] later_blocks = geo_blocks / 2;
    logic [31:0] later_lbas = geo_lba_count / 2;
    int unsigned writes = 600;
    setup_models();
    configure();

    // FORMAT with ENABLE while the first format runs
    reg_write(RegCtrl, ctrl_off | 32'h2);
    reg_write(RegCtrl, ctrl_on | 32'h2);
    reg_read(RegStatus, st);
    if (!st[1]) tb_error($sformatf("settings: STATUS 0x%h with the first format running, FORMAT_BUSY clear", st));
    reg_expect(RegCtrl, '1, ctrl_off);
    wait_ready("first format");
    formatted = 1;
    reg_expect(RegCtrl, '1, ctrl_off);
    expect_port_closed("after a FORMAT written during a format");
    take_exceptions(seen);
    if (seen.size() != 0)
      tb_error($sformatf("settings: %0d exceptions after a FORMAT written during a format, the first 0x%h",
                         seen.size(), seen[0]));

    // ENABLE for a moment, so that the write points start to open, then pages per block flip while they do
    reg_write(RegCtrl, ctrl_on);
    reg_write(RegCtrl, ctrl_off);
    for (int i = 0; i < 300; i++) reg_write(RegGeoPages, (i % 2 == 0) ? later_pages : geo_pages);
    reg_expect(RegGeoPages, '1, geo_pages);

    // FORMAT with ENABLE and an illegal geometry on the formatted drive
    reg_write(RegCtrl, ctrl_on);
    u_host.push_write(0);
    wait_idle("one write");
    reg_write(RegCtrl, ctrl_off);
    reg_write(RegGeoPages, 32'd3);
    reg_write(RegCtrl, ctrl_on | 32'h2);
    wait_cycles(64);
    reg_expect(RegCtrl, '1, ctrl_off);
    reg_expect(RegStatus, 32'h3, 32'h1);
    expect_port_closed("after a refused FORMAT");
    take_exceptions(seen);
    if (seen.size() != 1 || seen[0] != {4'(ExcConfig), 28'h0})
      tb_error($sformatf("settings: %0d exceptions after a refused FORMAT, expected one configuration error",
                         seen.size()));

    // A later format's settings, all legal, written while disabled
    reg_write(RegGeoChDie, later_ch_die);
    reg_write(RegGeoBlocks, later_blocks);
    reg_write(RegGeoPages, later_pages);
    reg_write(RegLbaCount, later_lbas);
    reg_write(RegMapBaseLo, MapBase[31:0] + 32'h0080_0000);
    reg_write(RegGcBufCount, 32'd16);
    reg_write(RegWmStart, 32'h0001_0001);
    reg_write(RegWmUrgent, 32'h0001_0001);
    reg_write(RegWmReserve, 32'd0);
    reg_write(RegJournalUnits, 32'd1);
    reg_write(RegJournalBaseLo, JournalBase[31:0] + 32'h0010_0000);
    reg_write(RegSeqInitLo, 32'h0001_0000);
    reg_expect(RegGeoChDie, '1, later_ch_die);
    reg_expect(RegGeoPages, '1, later_pages);
    reg_expect(RegJournalUnits, '1, 32'd1);

    // The drive runs on as formatted
    reg_write(RegCtrl, ctrl_on);
    reg_expect(RegCtrl, '1, ctrl_on);
    jrnl_ring_units = journal_units_default ? 32 : journal_units;
    jrnl_watch = 1;
    for (int unsigned i = 0; i < writes; i++) begin
      u_host.push_write(i % geo_lba_count);
      if (i % 8 == 0) u_host.push_read((i * 7) % geo_lba_count);
      feed(32);
    end
    u_host.push_trim(geo_lba_count / 4, 4);
    u_host.push_flush();
    wait_idle("writes after the settings");
    jrnl_watch = 0;
    reg_read(RegStatus, rd);
    $display("settings_latch_geometry: %0d writes after the later format's settings, STATUS 0x%h, %0d journal bursts",
             writes, rd, jrnl_bursts);
  endtask

  // A power cut and a rebuild with a small journal ring (+journal_units). Every journal burst stays inside the ring,
  // and every unit that reaches the dies is read from its place.
  task automatic test_journal_one_unit_rebuild();
    int unsigned first;
    int unsigned units;
    jrnl_ring_units = journal_units;
    jrnl_watch = 1;
    bring_up();
    for (int unsigned l = 0; l < 400; l++) begin
      u_host.push_write(l % geo_lba_count);
      feed(64);
    end
    wait_idle("writes");
    for (int i = 0; i < 5; i++) begin
      u_host.push_trim(32'(i * 16), 2);
      u_host.push_flush();
      wait_idle("trim and flush before the cut");
    end
    power_cut("journal of one unit");
    rebuild_and_check("rebuild with a journal of one unit");
    first = u_flash.journal_seen.size();
    for (int i = 0; i < 5; i++) begin
      u_host.push_trim(32'(i * 16 + 8), 2);
      u_host.push_flush();
      wait_idle("trim and flush after the rebuild");
    end
    units = u_flash.journal_seen.size() - first;
    for (int i = int'(first); i < u_flash.journal_seen.size(); i++)
      if (u_flash.journal_seen[i].addr != JournalBase + 64'(u_flash.journal_seen[i].serial % journal_units) * 4096)
        tb_error($sformatf("journal_one_unit_rebuild: unit %0d read from DRAM 0x%h, outside its place in a ring of %0d at 0x%h",
                           u_flash.journal_seen[i].serial, u_flash.journal_seen[i].addr, journal_units, JournalBase));
    $display("journal_one_unit_rebuild: %0d journal bursts, %0d outside the ring, %0d units at the dies after the rebuild",
             jrnl_bursts, jrnl_outside, units);
    if (units == 0) tb_error("journal_one_unit_rebuild: no journal unit reached the dies after the rebuild");
    jrnl_watch = 0;
  endtask
