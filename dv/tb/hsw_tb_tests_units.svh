  // ---------------------------------------------------------------------------
  // Register file at the APB port, taken over from the register unit bench

  typedef struct {
    logic [11:0] offset;
    logic [31:0] reset;
    logic [31:0] writable;
    bit          read_only;
  } reg_row_t;

  // Registers with their reset values and writable bits, as the register table of the interface specification
  // gives them. CTRL, CKPT_CTRL, REBUILD_CTRL and EXC_POP are left out: their write-1 bits start work, so they get
  // checks of their own below.
  function automatic void reg_table(ref reg_row_t rows[$]);
    rows = '{
      '{12'h000, 32'h4853_5701, 32'h0, 1'b1},
      '{12'h004, {29'h0, RefreshEn, WearLevelEn, HotColdEn}, 32'h0, 1'b1},
      '{12'h00C, 32'h0, 32'h0, 1'b1},
      '{12'h010, 32'h0000_0088, 32'h0000_00FF, 1'b0},
      '{12'h014, 32'h0000_1000, 32'h0000_1FFF, 1'b0},
      '{12'h018, 32'h0000_0400, 32'h0000_07FF, 1'b0},
      '{12'h01C, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h020, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h024, 32'h0, 32'h0000_00FF, 1'b0},
      '{12'h028, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h02C, 32'h0, 32'h0000_00FF, 1'b0},
      '{12'h030, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h034, 32'h0, 32'h0000_00FF, 1'b0},
      '{12'h038, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h03C, 32'h0000_0080, 32'h0000_01FF, 1'b0},
      '{12'h040, 32'h000C_0008, 32'h1FFF_1FFF, 1'b0},
      '{12'h044, 32'h0006_0004, 32'h1FFF_1FFF, 1'b0},
      '{12'h048, 32'h0000_0002, 32'h0000_1FFF, 1'b0},
      '{12'h04C, 32'h0, 32'h0, 1'b1},
      '{12'h050, 32'h0, 32'h0, 1'b1},
      '{12'h054, 32'h0, 32'h0, 1'b1},
      '{12'h058, 32'h0, 32'h0, 1'b1},
      '{12'h05C, 32'h0, 32'h0, 1'b1},
      '{12'h060, 32'h0, 32'h0, 1'b1},
      '{12'h064, 32'h0, 32'h0, 1'b1},
      '{12'h070, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h074, 32'h0, 32'h0000_00FF, 1'b0},
      '{12'h078, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h07C, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h084, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h088, 32'h0, 32'h0, 1'b1},
      '{12'h090, 32'h0, 32'h0, 1'b1},
      '{12'h094, 32'h0, 32'h0, 1'b1},
      '{12'h098, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h09C, 32'h0, 32'h0000_00FF, 1'b0},
      '{12'h0A0, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h0A4, 32'h0, 32'h0000_00FF, 1'b0},
      '{12'h0A8, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h0AC, 32'h0, 32'h0000_00FF, 1'b0},
      '{12'h0B0, 32'h0000_0020, 32'hFFFF_FFFF, 1'b0},
      '{12'h0B4, 32'h0, 32'h0, 1'b1},
      '{12'h0B8, 32'h0, 32'h0, 1'b1},
      '{12'h0BC, 32'h0, 32'h0, 1'b1},
      '{12'h0C0, 32'h0, 32'hFFFF_FFFF, 1'b0},
      '{12'h0C4, 32'h0, 32'h3FFF_FFFF, 1'b0},
      '{12'h0C8, 32'h1212_1002, 32'hFFFF_FFFF, 1'b0},
      '{12'h0CC, 32'h0004_0000, 32'hFFFF_FFFF, 1'b0},
      '{12'h0D0, 32'h3301_0000, 32'hFF1F_1FFF, 1'b0},
      '{12'h0D4, 32'h0, 32'h0, 1'b1},
      '{12'h0D8, 32'h0, 32'h0, 1'b1},
      '{12'h0DC, 32'h0, 32'h0, 1'b1},
      '{12'h0E8, 32'h0, 32'h0, 1'b1}
    };
    // WEAR_SPREAD and REFRESH_READS read 0 and ignore writes in builds without their option
    rows.push_back('{12'h0E0, 32'h0000_0400, WearLevelEn ? 32'h0000_FF3F : 32'h0000_FF00, 1'b0});
    rows.push_back('{12'h0E4, 32'h0, RefreshEn ? 32'h00FF_FFFF : 32'h0, !RefreshEn});
    for (int i = 0; i < NumStats; i++) begin
      rows.push_back('{12'(12'h100 + 8 * i), 32'h0, 32'h0, 1'b1});
      rows.push_back('{12'(12'h104 + 8 * i), 32'h0, 32'h0, 1'b1});
    end
  endfunction

  task automatic apb_expect_error(input bit write, input logic [11:0] addr);
    logic [31:0] rd;
    bit err;
    apb_access(write, addr, 32'hFFFF_FFFF, 4'hF, rd, err);
    if (!err) tb_error($sformatf("regs: %s of unmapped address 0x%h answered without PSLVERR", write ? "write" : "read",
                                 addr));
    if (!write && rd != '0) tb_error($sformatf("regs: read of unmapped address 0x%h returned 0x%h", addr, rd));
  endtask

  // One exception of code 1 with info 0 after a FORMAT or START with an illegal setting, and nothing started
  task automatic expect_config_error(input string what, input logic [11:0] ctrl_addr, input logic [31:0] ctrl_value);
    logic [31:0] st, ex, data;
    int unsigned waited = 0;
    reg_write(ctrl_addr, ctrl_value);
    do begin
      wait_cycles(16);
      waited += 16;
      reg_read(RegExcStatus, ex);
    end while (ex[7:0] == 0 && waited < 4000);
    reg_read(RegExcData, data);
    reg_read(RegStatus, st);
    $display("regs: %s gave EXC_STATUS 0x%h, EXC_DATA 0x%h, STATUS 0x%h after %0d cycles", what, ex, data, st, waited);
    if (ex[7:0] != 8'd1) tb_error($sformatf("regs: %s left %0d exceptions queued, expected 1", what, ex[7:0]));
    if (data != {4'(ExcConfig), 28'h0})
      tb_error($sformatf("regs: %s gave EXC_DATA 0x%h, expected a configuration error with info 0 (0x%h)", what, data,
                         {4'(ExcConfig), 28'h0}));
    if (!irq) tb_error($sformatf("regs: irq_o low with the exception of %s queued", what));
    if (st[1:0] != 2'b00) tb_error($sformatf("regs: %s started work, STATUS 0x%h", what, st));
    reg_write(RegExcPop, 32'h1);
    reg_expect(RegExcStatus, '1, 32'h0);
    reg_expect(RegExcData, '1, 32'h0);
    wait_cycles(2);
    if (irq) tb_error($sformatf("regs: irq_o high with the queue empty after %s", what));
  endtask

  task automatic test_regs_access();
    reg_row_t rows[$];
    bit mapped[int unsigned];
    logic [31:0] rd;
    logic [31:0] value;
    bit err;
    int unsigned checked = 0;
    logic [11:0] control_regs[4] = '{12'h008, 12'h068, 12'h080, 12'h08C};
    logic [11:0] unmapped_offsets[5] = '{12'h001, 12'h00A, 12'h103, 12'h06C, 12'h1FE};
    setup_models();
    reg_table(rows);
    foreach (rows[i]) mapped[rows[i].offset] = 1;
    foreach (control_regs[i]) mapped[control_regs[i]] = 1;

    // Reset values, with nothing written since reset
    if (irq) tb_error("regs: irq_o high after reset");
    foreach (rows[i]) begin
      reg_expect(rows[i].offset, '1, rows[i].reset);
      checked++;
    end
    reg_expect(RegCtrl, '1, 32'h0);
    reg_expect(RegCkptCtrl, '1, 32'h0);
    reg_expect(RegRebuildCtrl, '1, 32'h0);
    reg_expect(RegExcPop, '1, 32'h0);

    // Writable bits, then back to the reset value
    foreach (rows[i]) begin
      if (rows[i].read_only) continue;
      reg_write(rows[i].offset, '1);
      reg_expect(rows[i].offset, '1, rows[i].writable);
      reg_write(rows[i].offset, '0);
      reg_expect(rows[i].offset, '1, 32'h0);
      reg_write(rows[i].offset, rows[i].reset);
    end

    // Byte strobes on a register with every bit writable
    value = 32'h0;
    for (int n = 0; n < 8; n++) begin
      logic [31:0] data = $urandom;
      logic [3:0] strb = 4'($urandom);
      logic [31:0] got;
      apb_access(1, RegLbaCount, data, strb, got, err);
      if (err) tb_error("regs: strobed write of LBA_COUNT answered PSLVERR");
      for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
      reg_expect(RegLbaCount, '1, value);
    end
    reg_write(RegLbaCount, 32'h0);

    // Read-only registers ignore writes and answer without error
    foreach (rows[i]) begin
      if (!rows[i].read_only) continue;
      apb_access(1, rows[i].offset, ~rows[i].reset, 4'hF, rd, err);
      if (err) tb_error($sformatf("regs: write of read-only register 0x%h answered PSLVERR", rows[i].offset));
      reg_expect(rows[i].offset, '1, rows[i].reset);
    end

    // Bits of the control registers that read 0: FORMAT and the reserved bits of CTRL, REQUEST of CKPT_CTRL.
    // A REQUEST before format is dropped.
    reg_write(RegCtrl, 32'h0000_001C);
    reg_expect(RegCtrl, '1, 32'h0000_0010);
    reg_write(RegCtrl, 32'h0);
    reg_write(RegCkptCtrl, 32'h0000_0003);
    reg_expect(RegCkptCtrl, '1, 32'h0000_0002);
    reg_write(RegCkptCtrl, 32'h0);
    reg_expect(RegCkptStatus, '1, 32'h0);

    // Unmapped and unaligned offsets
    for (logic [11:0] a = 12'h0EC; a <= 12'h0FC; a += 4) begin
      apb_expect_error(0, a);
      apb_expect_error(1, a);
    end
    for (int n = 0; n < 64; n++) begin
      logic [11:0] a = (n < 8) ? 12'(12'h200 + 32 * n) : 12'($urandom);
      if (mapped.exists(a)) continue;
      apb_expect_error(n % 2 == 0, a);
    end
    foreach (unmapped_offsets[i]) apb_expect_error(0, unmapped_offsets[i]);
    foreach (rows[i]) reg_expect(rows[i].offset, '1, rows[i].reset);
    $display("regs: %0d registers and statistics halves checked for reset value, writable bits and PSLVERR", checked);

    // Illegal settings: each FORMAT or START is refused with a configuration error and changes nothing
    configure();
    reg_write(RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'h0});
    expect_config_error("FORMAT with no channel", RegCtrl, 32'h2);
    reg_write(RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'(geo_channels)});
    reg_write(RegGeoPages, 32'd3);
    expect_config_error("FORMAT with 3 pages a block", RegCtrl, 32'h2);
    reg_write(RegGeoPages, geo_pages);
    reg_write(RegGcBufCount, 32'd15);
    expect_config_error("FORMAT with 15 GC buffers", RegCtrl, 32'h2);
    reg_write(RegGcBufCount, gc_buf_count);
    reg_write(RegGeoChDie, {24'h0, 4'h0, 4'(geo_channels)});
    expect_config_error("rebuild START with no die", RegRebuildCtrl, 32'h1);
    reg_write(RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'(geo_channels)});
    reg_expect(RegRebuildStatus, '1, 32'h0);

    // Exception queue: 16 entries, then drops counted with the overflow bit, the count saturating at 255. A pop
    // takes the head and clears both.
    reg_write(RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'h0});
    for (int n = 0; n < 16 + 260; n++) begin
      reg_write(RegCtrl, 32'h2);
      wait_cycles(16);
    end
    wait_cycles(64);
    reg_write(RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'(geo_channels)});
    reg_expect(RegExcStatus, '1, 32'h80FF_0010);
    if (!irq) tb_error("regs: irq_o low with the exception queue full");
    for (int n = 16; n > 0; n--) begin
      reg_expect(RegExcData, '1, {4'(ExcConfig), 28'h0});
      reg_write(RegExcPop, 32'h1);
      reg_expect(RegExcStatus, '1, 32'(n - 1));
    end
    wait_cycles(2);
    if (irq) tb_error("regs: irq_o high after the last pop");

    // No write credit and no ready command port before ENABLE
    if (u_host.credit_pulses != 0 || hcmd_ready)
      tb_error($sformatf("regs: %0d write credits granted and hcmd_ready %b before format", u_host.credit_pulses,
                         hcmd_ready));

    // A legal format afterwards, and traffic over it
    format_and_enable();
    reg_expect(RegRebuildStatus, '1, 32'h0);
    reg_expect(RegExcStatus, '1, 32'h0);
    for (int i = 0; i < 64; i++) u_host.push_write(i);
    for (int i = 0; i < 64; i++) u_host.push_read(i);
    u_host.push_flush();
    wait_idle("regs_access");
  endtask

  // ---------------------------------------------------------------------------
  // A WRITE without a credit, taken over from the command intake bench. With the completion port held no write can
  // complete, so the front end runs out of credits once 56 writes are open. One more WRITE must complete INVALID and
  // leave the map alone, which the read-back of the final checks sees.
  task automatic test_write_no_credit();
    int unsigned sent = 0;
    int unsigned quiet;
    longint unsigned start;
    bring_up();
    for (int i = 0; i < 128; i++) u_host.push_write(i);
    u_host.push_flush();
    wait_idle("warm-up");

    u_host.cpl_hold = 1;
    do begin
      while (u_host.credits != 0 && sent < 4 * WriteCreditLimit) begin
        u_host.push_write(sent % 128);
        sent++;
        while (u_host.stim_q.size() != 0) @(posedge clk_i);
      end
      quiet = 0;
      while (quiet < 2000 && u_host.credits == 0) begin
        @(posedge clk_i);
        quiet++;
      end
    end while (u_host.credits != 0 && sent < 4 * WriteCreditLimit);
    $display("write_no_credit: %0d writes open with the completion port held, %0d credits held, peak outstanding %0d",
             u_host.writes_in_flight, u_host.credits, u_host.credit_max);
    if (u_host.credits != 0) begin
      tb_error($sformatf("write_no_credit: credits still granted after %0d writes with no completion taken", sent));
      u_host.cpl_hold = 0;
      return;
    end

    u_host.send_without_credit(7);
    start = cycle;
    while (!u_host.no_credit_sent && cycle - start < 20000) @(posedge clk_i);
    if (!u_host.no_credit_sent) tb_error("write_no_credit: the WRITE without a credit was never accepted");
    wait_cycles(200);
    u_host.cpl_hold = 0;
    wait_idle("write_no_credit");
    start = cycle;
    while (u_host.no_credit_sent && !u_host.no_credit_done && cycle - start < 20000) @(posedge clk_i);
    if (u_host.no_credit_sent && !u_host.no_credit_done)
      tb_error("write_no_credit: the WRITE without a credit never completed");
    else if (u_host.no_credit_done)
      $display("write_no_credit: the WRITE without a credit completed with status %0d", u_host.no_credit_status);
    for (int i = 0; i < 16; i++) u_host.push_read(i);
    wait_idle("reads after");
  endtask

  // STATUS in the first cycles after reset, before anything is written: the block is idle and STATUS reads 0
  task automatic test_status_after_reset();
    logic [31:0] st;
    for (int i = 0; i < 4; i++) begin
      reg_read(RegStatus, st);
      if (st != 32'h0) tb_error($sformatf("status_after_reset: STATUS reads 0x%h %0d cycles after reset, expected 0", st,
                                          cycle));
      wait_cycles(100);
    end
    bring_up();
    for (int i = 0; i < 32; i++) u_host.push_write(i);
    u_host.push_flush();
    wait_idle("status_after_reset");
  endtask

  // ---------------------------------------------------------------------------
  // Journal units at the dies under a storm of trims, taken over from the journal bench: serial numbers from 0
  // after format with none missing or repeated, each unit at its place in the ring, one record per trim, and no unit
  // handed before it is full unless a checkpoint asked for it. The flush at the end sends the last part-filled unit.
  task automatic test_journal_serials();
    int unsigned first;
    int unsigned trims = 0;
    int unsigned part_filled = 0;
    int unsigned records = 0;
    int unsigned places;
    logic [31:0] ckpt0, ckpt1;
    longint unsigned storm_end;
    bit seen_serial[int unsigned];
    bring_up();
    first = u_flash.journal_seen.size();
    places = (journal_units < 32) ? journal_units : 32;
    for (int unsigned l = 0; l < 256; l++) u_host.push_write(l);
    u_host.push_flush();
    wait_idle("writes");

    reg_read(RegCkptStatus, ckpt0);
    for (int i = 0; i < int'(num_cmds); i++) begin
      int unsigned cnt = 1 + $urandom_range(3);
      int unsigned l = $urandom_range(geo_lba_count - 1 - cnt);
      u_host.push_trim(l, cnt);
      trims++;
      feed(32);
    end
    wait_idle("trim storm");
    reg_read(RegCkptStatus, ckpt1);
    storm_end = cycle;
    u_host.push_flush();
    wait_idle("last flush");

    for (int i = int'(first); i < u_flash.journal_seen.size(); i++) begin
      int unsigned serial = u_flash.journal_seen[i].serial;
      int unsigned unit_records = u_flash.journal_seen[i].records;
      longint unsigned addr = u_flash.journal_seen[i].addr;
      longint unsigned place = JournalBase + 64'(serial % places) * 4096;
      records += unit_records;
      if (seen_serial.exists(serial))
        tb_error($sformatf("journal_serials: serial %0d programmed twice with no program failure", serial));
      seen_serial[serial] = 1;
      if (addr != place)
        tb_error($sformatf("journal_serials: unit %0d read from DRAM 0x%h, its place in a ring of %0d is 0x%h",
                           serial, addr, places, place));
      if (unit_records < 128 && u_flash.journal_seen[i].at <= storm_end) part_filled++;
    end
    for (int unsigned k = 0; k < seen_serial.num(); k++)
      if (!seen_serial.exists(k)) tb_error($sformatf("journal_serials: serial %0d missing among %0d units", k,
                                                      seen_serial.num()));
    $display("journal_serials: %0d trims, %0d journal units with %0d records, %0d part-filled during the storm, %0d checkpoints meanwhile",
             trims, u_flash.journal_seen.size() - first, records, part_filled, ckpt1[31:16] - ckpt0[31:16]);
    if (records != trims)
      tb_error($sformatf("journal_serials: %0d records in the units for %0d trims", records, trims));
    if (part_filled > 16'(ckpt1[31:16] - ckpt0[31:16]))
      tb_error($sformatf("journal_serials: %0d units handed part-filled during a storm with no flush and %0d checkpoints",
                         part_filled, ckpt1[31:16] - ckpt0[31:16]));
  endtask

  // ---------------------------------------------------------------------------
  // The empty journal unit, taken over from the journal bench. 128 trims fill one unit, which goes out without
  // flush. A FLUSH then finds no record to send, so the journal hands one empty unit (no records, spare sequence 0)
  // with flush behind it, and the dies take both.
  task automatic test_journal_flush_empty_unit();
    int unsigned first;
    int unsigned units;
    bring_up();
    first = u_flash.journal_seen.size();
    for (int i = 0; i < 128; i++) begin
      u_host.push_trim(32'(i * 8), 1 + $urandom_range(7));
      feed(32);
    end
    wait_idle("128 trims");
    wait_cycles(2000);
    u_host.push_flush();
    wait_idle("flush");
    wait_cycles(2000);

    units = u_flash.journal_seen.size() - first;
    for (int i = int'(first); i < u_flash.journal_seen.size(); i++)
      $display("journal_flush_empty_unit: unit %0d with %0d records taken at cycle %0d", u_flash.journal_seen[i].serial,
               u_flash.journal_seen[i].records, u_flash.journal_seen[i].at);
    if (units != 2) begin
      tb_error($sformatf("journal_flush_empty_unit: %0d journal units reached the dies, expected the full one and one empty",
                         units));
    end else begin
      if (u_flash.journal_seen[first].serial != 0 || u_flash.journal_seen[first].records != 128)
        tb_error($sformatf("journal_flush_empty_unit: the first unit is serial %0d with %0d records, expected 0 with 128",
                           u_flash.journal_seen[first].serial, u_flash.journal_seen[first].records));
      if (u_flash.journal_seen[first + 1].serial != 1 || u_flash.journal_seen[first + 1].records != 0)
        tb_error($sformatf("journal_flush_empty_unit: the second unit is serial %0d with %0d records, expected 1 with none",
                           u_flash.journal_seen[first + 1].serial, u_flash.journal_seen[first + 1].records));
    end
  endtask

  // REBUILD_CTRL.START while a requested checkpoint runs is ignored like any START while ready: REBUILD_STATUS and
  // REBUILD_CYCLES keep their values, READY stays set, and the checkpoint completes
  task automatic test_rebuild_start_ckpt();
    logic [31:0] held, seen, cycles0, cycles1, status, ckpt0, ckpt;
    longint unsigned start;
    int unsigned starts = 0;
    bring_up();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 400; i++) u_host.push_write($urandom_range(geo_lba_count - 1));
      wait_idle("writes before the checkpoint");
      reg_read(RegRebuildStatus, held);
      reg_read(RegRebuildCycles, cycles0);
      request_checkpoint();
      reg_read(RegCkptStatus, ckpt0);
      start = cycle;
      while (!ckpt0[0] && cycle - start < 20000) reg_read(RegCkptStatus, ckpt0);
      if (!ckpt0[0]) begin
        tb_error("rebuild_start_ckpt: the requested checkpoint never showed BUSY");
        return;
      end
      reg_write(RegRebuildCtrl, 32'h1);
      starts++;
      reg_read(RegCkptStatus, ckpt);
      if (!ckpt[0]) tb_error("rebuild_start_ckpt: the checkpoint ended before START was written, so the case did not arise");
      for (int i = 0; i < 8; i++) begin
        wait_cycles(500);
        reg_read(RegRebuildStatus, seen);
        if (seen != held)
          tb_error($sformatf("rebuild_start_ckpt: REBUILD_STATUS 0x%h after START during a checkpoint, 0x%h before",
                             seen, held));
      end
      start = cycle;
      do begin
        wait_cycles(200);
        reg_read(RegCkptStatus, ckpt);
      end while (ckpt[0] && cycle - start < 400000);
      reg_read(RegRebuildCycles, cycles1);
      reg_read(RegStatus, status);
      $display("rebuild_start_ckpt: round %0d, checkpoints completed %0d then %0d, REBUILD_STATUS 0x%h, STATUS 0x%h",
               round, ckpt0[31:16], ckpt[31:16], seen, status);
      if (ckpt[0]) tb_error("rebuild_start_ckpt: the checkpoint did not complete");
      else if (ckpt[31:16] == ckpt0[31:16]) tb_error("rebuild_start_ckpt: the checkpoint count did not advance");
      if (cycles1 != cycles0) tb_error("rebuild_start_ckpt: REBUILD_CYCLES changed after START during a checkpoint");
      if (!status[0]) tb_error("rebuild_start_ckpt: STATUS.READY fell after START during a checkpoint");
    end
  endtask
