// Top-level testbench of hsw_ftl_top

module hsw_tb_top
  import hsw_pkg::*;
  import hsw_tb_pkg::*;
#(
  parameter bit HotColdEn   = 1'b1,
  parameter bit WearLevelEn = 1'b1,
  parameter bit RefreshEn   = 1'b1
);

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegGeoChDie = 12'h010;
  localparam logic [11:0] RegGeoBlocks = 12'h014;
  localparam logic [11:0] RegGeoPages = 12'h018;
  localparam logic [11:0] RegLbaCount = 12'h01C;
  localparam logic [11:0] RegMapBaseLo = 12'h020;
  localparam logic [11:0] RegMapBaseHi = 12'h024;
  localparam logic [11:0] RegBitmapBaseLo = 12'h028;
  localparam logic [11:0] RegBitmapBaseHi = 12'h02C;
  localparam logic [11:0] RegBbtBaseLo = 12'h030;
  localparam logic [11:0] RegBbtBaseHi = 12'h034;
  localparam logic [11:0] RegGcBufBase = 12'h038;
  localparam logic [11:0] RegGcBufCount = 12'h03C;
  localparam logic [11:0] RegWmStart = 12'h040;
  localparam logic [11:0] RegWmUrgent = 12'h044;
  localparam logic [11:0] RegWmReserve = 12'h048;
  localparam logic [11:0] RegFreeCount = 12'h04C;
  localparam logic [11:0] RegExcStatus = 12'h060;
  localparam logic [11:0] RegExcData = 12'h064;
  localparam logic [11:0] RegStatBase = 12'h100;

  localparam logic [31:0] IdValue = 32'h4853_5701;
  localparam longint unsigned MapBase = 64'h00_0000_0000;
  localparam longint unsigned BitmapBase = 64'h00_0100_0000;
  // the bitmap area below it holds 1,792 superblocks of 128 KiB
  localparam longint unsigned BbtBase = 64'h00_0F00_0000;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1;

  // Block ports
  logic                                  hcmd_valid;
  logic                                  hcmd_ready;
  host_cmd_t                             hcmd;
  logic                                  hcmd_wr_credit;
  logic                                  hcpl_valid;
  logic                                  hcpl_ready;
  host_cpl_t                             hcpl;
  logic                                  hcopy_valid;
  logic                                  hcopy_ready;
  tag_t                                  hcopy_tag;
  logic                                  axi_awvalid;
  logic                                  axi_awready;
  axi_ax_t                               axi_aw;
  logic                                  axi_wvalid;
  logic                                  axi_wready;
  axi_w_t                                axi_w;
  logic                                  axi_bvalid;
  logic                                  axi_bready;
  axi_b_t                                axi_b;
  logic                                  axi_arvalid;
  logic                                  axi_arready;
  axi_ax_t                               axi_ar;
  logic                                  axi_rvalid;
  logic                                  axi_rready;
  axi_r_t                                axi_r;
  logic          [NumChannels-1:0]       fop_req_valid;
  logic          [NumChannels-1:0]       fop_req_ready;
  fop_req_beat_t [NumChannels-1:0]       fop_req;
  logic          [NumChannels-1:0]       fop_sts_valid;
  logic          [NumChannels-1:0]       fop_sts_ready;
  fop_sts_beat_t [NumChannels-1:0]       fop_sts;
  logic                                  psel = 1'b0;
  logic                                  penable = 1'b0;
  logic                                  pwrite = 1'b0;
  logic          [ApbAddrWidth-1:0]      paddr = '0;
  logic          [ApbDataWidth-1:0]      pwdata = '0;
  logic          [ApbDataWidth/8-1:0]    pstrb = '0;
  logic          [2:0]                   pprot = '0;
  logic                                  pready;
  logic          [ApbDataWidth-1:0]      prdata;
  logic                                  pslverr;
  logic                                  irq;

  // A synthesized netlist has no parameters left, so the netlist build instantiates the default build bare
`ifdef HSW_TB_NETLIST
  `define HSW_TB_DUT_PARAMS
`else
  `define HSW_TB_DUT_PARAMS #(.HotColdEn(HotColdEn), .WearLevelEn(WearLevelEn), .RefreshEn(RefreshEn))
`endif

  hsw_ftl_top `HSW_TB_DUT_PARAMS u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hcmd_valid_i    (hcmd_valid),
    .hcmd_ready_o    (hcmd_ready),
    .hcmd_i          (hcmd),
    .hcmd_wr_credit_o(hcmd_wr_credit),
    .hcpl_valid_o    (hcpl_valid),
    .hcpl_ready_i    (hcpl_ready),
    .hcpl_o          (hcpl),
    .hcopy_valid_i   (hcopy_valid),
    .hcopy_ready_o   (hcopy_ready),
    .hcopy_tag_i     (hcopy_tag),
    .axi_awvalid_o   (axi_awvalid),
    .axi_awready_i   (axi_awready),
    .axi_aw_o        (axi_aw),
    .axi_wvalid_o    (axi_wvalid),
    .axi_wready_i    (axi_wready),
    .axi_w_o         (axi_w),
    .axi_bvalid_i    (axi_bvalid),
    .axi_bready_o    (axi_bready),
    .axi_b_i         (axi_b),
    .axi_arvalid_o   (axi_arvalid),
    .axi_arready_i   (axi_arready),
    .axi_ar_o        (axi_ar),
    .axi_rvalid_i    (axi_rvalid),
    .axi_rready_o    (axi_rready),
    .axi_r_i         (axi_r),
    .fop_req_valid_o (fop_req_valid),
    .fop_req_ready_i (fop_req_ready),
    .fop_req_o       (fop_req),
    .fop_sts_valid_i (fop_sts_valid),
    .fop_sts_ready_o (fop_sts_ready),
    .fop_sts_i       (fop_sts),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (pprot),
    .pready_o        (pready),
    .prdata_o        (prdata),
    .pslverr_o       (pslverr),
    .irq_o           (irq)
  );

  hsw_tb_host u_host (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hcmd_valid_o    (hcmd_valid),
    .hcmd_ready_i    (hcmd_ready),
    .hcmd_o          (hcmd),
    .hcmd_wr_credit_i(hcmd_wr_credit),
    .hcpl_valid_i    (hcpl_valid),
    .hcpl_ready_o    (hcpl_ready),
    .hcpl_i          (hcpl),
    .hcopy_valid_o   (hcopy_valid),
    .hcopy_ready_i   (hcopy_ready),
    .hcopy_tag_o     (hcopy_tag)
  );

  hsw_tb_dram u_dram (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .axi_awvalid_i(axi_awvalid),
    .axi_awready_o(axi_awready),
    .axi_aw_i     (axi_aw),
    .axi_wvalid_i (axi_wvalid),
    .axi_wready_o (axi_wready),
    .axi_w_i      (axi_w),
    .axi_bvalid_o (axi_bvalid),
    .axi_bready_i (axi_bready),
    .axi_b_o      (axi_b),
    .axi_arvalid_i(axi_arvalid),
    .axi_arready_o(axi_arready),
    .axi_ar_i     (axi_ar),
    .axi_rvalid_o (axi_rvalid),
    .axi_rready_i (axi_rready),
    .axi_r_o      (axi_r)
  );

  hsw_tb_flash u_flash (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fop_req_valid_i(fop_req_valid),
    .fop_req_ready_o(fop_req_ready),
    .fop_req_i      (fop_req),
    .fop_sts_valid_o(fop_sts_valid),
    .fop_sts_ready_i(fop_sts_ready),
    .fop_sts_o      (fop_sts)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  string test_name = "smoke";
  int unsigned op_pct = 28;
  int unsigned num_cmds = 2000;
  int unsigned watchdog_cycles = 100000;
  int unsigned bad_blocks = 0;
  int unsigned bb_seed = 5;
  int unsigned cost_benefit = 0;
  int unsigned wm_start = 32'h000C_0008;
  int unsigned wm_urgent = 32'h0006_0004;
  int unsigned wm_reserve = 2;
  longint unsigned max_cycles = 64'd20_000_000;
  bit in_reset_check = 0;
  bit skip_final = 0;
  string target_missed = "";
  bit formatted = 0;

  // ---------------------------------------------------------------------------
  // Reset rules: no port may accept or offer a transfer in reset
  bit reset_flagged = 0;
  always @(posedge clk_i) begin
    if (rst_ni) reset_flagged <= 0;
    if (!rst_ni && in_reset_check && cycle > 2 && !reset_flagged) begin
      if (hcmd_ready || hcpl_valid || hcopy_ready || hcmd_wr_credit || axi_awvalid || axi_wvalid ||
          axi_arvalid || axi_bready || axi_rready || (|fop_req_valid) || (|fop_sts_ready) || pready)
        tb_error($sformatf("reset: a valid or ready output is high in reset (cmd_ready %b cpl_valid %b copy_ready %b credit %b aw %b w %b ar %b bready %b rready %b fop_req %b fop_sts_ready %b pready %b)",
                           hcmd_ready, hcpl_valid, hcopy_ready, hcmd_wr_credit, axi_awvalid, axi_wvalid,
                           axi_arvalid, axi_bready, axi_rready, fop_req_valid, fop_sts_ready, pready));
      reset_flagged <= 1;
    end
  end

  // Known outputs after reset (+known_outputs)
  // From the first rising edge after reset ends, every valid, ready and interrupt output, and the APB response, must
  // be 0 or 1, and the payload of every valid output must be known. Runs that start from X use this to find state
  // that reset does not reach.
  bit known_check = 0;
  bit known_flagged = 0;
  longint unsigned known_cycles = 0;
  initial if ($test$plusargs("known_outputs")) known_check = 1;

  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(hcmd_ready)) names = {names, " hcmd_ready_o"};
    if ($isunknown(hcmd_wr_credit)) names = {names, " hcmd_wr_credit_o"};
    if ($isunknown(hcpl_valid)) names = {names, " hcpl_valid_o"};
    if ($isunknown(hcopy_ready)) names = {names, " hcopy_ready_o"};
    if ($isunknown(axi_awvalid)) names = {names, " axi_awvalid_o"};
    if ($isunknown(axi_wvalid)) names = {names, " axi_wvalid_o"};
    if ($isunknown(axi_bready)) names = {names, " axi_bready_o"};
    if ($isunknown(axi_arvalid)) names = {names, " axi_arvalid_o"};
    if ($isunknown(axi_rready)) names = {names, " axi_rready_o"};
    if ($isunknown(fop_req_valid)) names = {names, " fop_req_valid_o"};
    if ($isunknown(fop_sts_ready)) names = {names, " fop_sts_ready_o"};
    if ($isunknown(pready)) names = {names, " pready_o"};
    if ($isunknown(irq)) names = {names, " irq_o"};
    if (psel && penable && pready === 1'b1 && $isunknown(pslverr)) names = {names, " pslverr_o"};
    if (psel && penable && pready === 1'b1 && !pwrite && $isunknown(prdata)) names = {names, " prdata_o"};
    if (hcpl_valid === 1'b1 && $isunknown(hcpl)) names = {names, " hcpl_o"};
    if (axi_awvalid === 1'b1 && $isunknown(axi_aw)) names = {names, " axi_aw_o"};
    if (axi_wvalid === 1'b1 && $isunknown(axi_w)) names = {names, " axi_w_o"};
    if (axi_arvalid === 1'b1 && $isunknown(axi_ar)) names = {names, " axi_ar_o"};
    for (int c = 0; c < NumChannels; c++) begin
      if (fop_req_valid[c] === 1'b1 && $isunknown(fop_req[c])) names = {names, $sformatf(" fop_req_o[%0d]", c)};
    end
    return names;
  endfunction

  always @(posedge clk_i) begin
    string names;
    if (known_check && rst_ni) begin
      known_cycles <= known_cycles + 1;
      names = unknown_outputs();
      if (names != "" && !known_flagged) begin
        tb_error($sformatf("known outputs: X or Z on%s, %0d cycles after reset", names, known_cycles));
        known_flagged <= 1;
      end
    end
  end

  // Progress line every heartbeat cycles
  int unsigned heartbeat = 200000;
  always @(posedge clk_i) begin
    if (heartbeat != 0 && cycle % heartbeat == 0 && cycle != 0)
      $display("[%0d] accepted %0d, completed %0d, host units %0d, GC units %0d, erases %0d", cycle,
               u_host.accepted, u_host.done_count.sum(), st_host_units, st_gc_units, st_erases);
  end

  // Watchdogs: no traffic at all, and host commands that stop completing
  longint unsigned host_wait_since = 0;
  longint unsigned host_seen_done = 0;
  bit watchdog_on = 1;
  bit hung = 0;

  // On a hang, read the block's own view over APB before ending the test
  initial begin
    logic [31:0] st, fc, ex, sl, hd;
    longint unsigned victims, erases;
    wait (hung);
    reg_read(RegStatus, st);
    reg_read(RegFreeCount, fc);
    reg_read(RegExcStatus, ex);
    reg_read(12'h050, sl);
    reg_read(12'h058, hd);
    read_stat(StatVictims, victims);
    read_stat(StatErases, erases);
    $display("hang: STATUS 0x%h, free superblocks %0d (minimum %0d), exceptions %0d, SEQ_LO %0d, HOST_DURABLE_LO %0d, victims %0d, erases %0d",
             st, fc[12:0], fc[28:16], ex[7:0], sl, hd, victims, erases);
    finish_test();
  end
  always @(posedge clk_i) begin
    if (rst_ni && watchdog_on) begin
      if (cycle - last_progress > watchdog_cycles && !hung) begin
        tb_error($sformatf("watchdog: no transfer on any port for %0d cycles (%0d host commands open, %0d queued, %0d write credits held)",
                           watchdog_cycles, u_host.outstanding.num(), u_host.stim_q.size(), u_host.credits));
        hung <= 1;
      end
      if (u_host.outstanding.num() == 0 || u_host.done_count.sum() != host_seen_done) begin
        host_seen_done <= u_host.done_count.sum();
        host_wait_since <= cycle;
      end else if (cycle - host_wait_since > 4 * watchdog_cycles && !hung) begin
        tb_error($sformatf("watchdog: %0d host commands open and none completed for %0d cycles",
                           u_host.outstanding.num(), 4 * watchdog_cycles));
        hung <= 1;
      end
    end
    if (cycle > max_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // APB master. Tasks drive at the falling edge and an always block takes the transfer at the
  // rising edge, because a task resumed by the rising edge may see either side of it in Verilator.
  int unsigned apb_done = 0;
  logic [ApbDataWidth-1:0] apb_rdata;
  logic apb_err;
  bit apb_busy = 0;
  always @(posedge clk_i) begin
    if (rst_ni && psel && penable && pready) begin
      apb_rdata <= prdata;
      apb_err <= pslverr;
      apb_done <= apb_done + 1;
      progress();
    end
  end

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            input bit now = 0);
    int unsigned waits = 0;
    int unsigned done_before;
    if (!now) @(negedge clk_i);
    // the exception handler runs beside the test, so one access at a time
    while (apb_busy) @(negedge clk_i);
    apb_busy = 1;
    done_before = apb_done;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    @(negedge clk_i);
    penable = 1'b1;
    @(negedge clk_i);
    while (apb_done == done_before) begin
      waits++;
      if (waits > 1000) begin
        tb_error($sformatf("apb: no pready for address 0x%h", addr));
        break;
      end
      @(negedge clk_i);
    end
    rdata = apb_rdata;
    err = apb_err;
    if (write && !err) u_dram.reg_written(addr, wdata, strb);
    psel = 1'b0;
    penable = 1'b0;
    apb_busy = 0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rd;
    bit err;
    apb_access(1, addr, data, 4'hF, rd, err);
    if (err) tb_error($sformatf("apb: write of 0x%h to 0x%h answered PSLVERR", data, addr));
    // CKPT_CTRL.REQUEST
    if (addr == 12'h080 && data[0]) wa_ckpt_request();
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_access(0, addr, '0, 4'h0, data, err);
    if (err) tb_error($sformatf("apb: read of 0x%h answered PSLVERR", addr));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value);
    logic [31:0] rd;
    reg_read(addr, rd);
    if ((rd & mask) != (value & mask))
      tb_error($sformatf("apb: register 0x%h reads 0x%h, expected 0x%h under mask 0x%h", addr, rd, value, mask));
  endtask

  task automatic read_stat(input int unsigned index, output longint unsigned value);
    logic [31:0] lo, hi;
    reg_read(RegStatBase + 12'(8 * index), lo);
    reg_read(RegStatBase + 12'(8 * index + 4), hi);
    value = {hi, lo};
  endtask

  // ---------------------------------------------------------------------------
  // Firmware: geometry, bases, bad blocks, format, enable
  function automatic void choose_bad_blocks();
    int unsigned dies = geo_channels * geo_dies_per_channel;
    bad_block.delete();
    for (int i = 0; i < int'(bad_blocks); i++) begin
      int unsigned h = fail_hash(bb_seed, i, 11);
      int unsigned blk = 1 + h % (geo_blocks - 1);
      int unsigned di = (h >> 8) % dies;
      int unsigned die = (di / geo_channels) * 8 + (di % geo_channels);
      int unsigned plane = (h >> 16) % NumPlanes;
      bad_block[block_key(blk, die, plane)] = 1;
    end
  endfunction

  // Closed system-stream superblocks that the capacity rule holds back
  function automatic longint unsigned sys_held_sbs(input longint unsigned ckpt_sb);
    return ckpt_sb + 1;
  endfunction

  // Capacity by the rule of the interface specification: the data units of every superblock less the open and
  // pre-opened superblocks of each write point, the reserve, the two above it and the closed system superblocks
  // held back, at the size of a superblock without bad planes
  function automatic longint unsigned capacity_units(input longint unsigned raw);
    int unsigned total = geo_channels * geo_dies_per_channel * NumPlanes * 4 * geo_pages;
    int unsigned footer = ((total + 255) / 256 + 15) / 16 * 16;
    longint unsigned sb_units = total - footer;
    longint unsigned held = 64'(2 * (HotColdEn ? 4 : 3) + wm_reserve + 2) * sb_units;
    longint unsigned lbas;
    longint unsigned ckpt_sb;
    if (geo_blocks == 4096) raw -= wa_sb_capacity(4095);

    // CKPT_SB at the capacity without its own term, which bounds it from above
    lbas = (raw > held) ? raw - held : 0;
    ckpt_sb = (2 * ((lbas + 1023) / 1024 + 2 * ((geo_blocks + 127) / 128)) + 64 + sb_units - 1) / sb_units;
    held += sys_held_sbs(ckpt_sb) * sb_units;
    return (raw > held) ? raw - held : 0;
  endfunction

  function automatic void setup_models();
    longint unsigned raw;
    wa_init(geo_channels, geo_dies_per_channel, geo_blocks, geo_pages, 0, wm_start & 16'h1FFF,
            (wm_start >> 16) & 16'h1FFF, int'(HotColdEn));
    foreach (bad_block[k]) wa_set_bad(k >> 8, (k >> 2) & 8'h3F, k & 3);
    raw = wa_raw_units();
    if (geo_lba_count == 0) geo_lba_count = 32'(capacity_units(raw) * (100 - op_pct) / 100);
    wa_init(geo_channels, geo_dies_per_channel, geo_blocks, geo_pages, geo_lba_count, wm_start & 16'h1FFF,
            (wm_start >> 16) & 16'h1FFF, int'(HotColdEn));
    foreach (bad_block[k]) wa_set_bad(k >> 8, (k >> 2) & 8'h3F, k & 3);
    wa_victim_policy(cost_benefit);
    ref_reset(geo_lba_count);
    st_host_units = 0;
    st_gc_units = 0;
    st_pad_units = 0;
    st_other_units = 0;
    $display("geometry: %0d channels x %0d dies, %0d blocks, %0d pages, %0d data units, capacity %0d, %0d LBAs (%0d%% OP), %0d bad blocks",
             geo_channels, geo_dies_per_channel, geo_blocks, geo_pages, raw, capacity_units(raw), geo_lba_count, op_pct,
             bad_block.num());
  endfunction

  task automatic preload_bbt();
    for (int sb = 0; sb < int'(geo_blocks); sb++) begin
      logic [255:0] row = '0;
      foreach (bad_block[k]) if ((k >> 8) == sb) row[k & 8'hFF] = 1'b1;
      u_dram.poke(BbtBase + 64'(sb) * 32, row);
    end
  endtask

  task automatic configure();
    logic [31:0] rd;
    reg_expect(RegId, '1, IdValue);
    reg_expect(RegBuild, 32'h7, {29'h0, RefreshEn, WearLevelEn, HotColdEn});
    reg_write(RegGeoChDie, {24'h0, 4'(geo_dies_per_channel), 4'(geo_channels)});
    reg_write(RegGeoBlocks, geo_blocks);
    reg_write(RegGeoPages, geo_pages);
    reg_write(RegLbaCount, geo_lba_count);
    reg_write(RegMapBaseLo, MapBase[31:0]);
    reg_write(RegMapBaseHi, 32'(MapBase[39:32]));
    reg_write(RegBitmapBaseLo, BitmapBase[31:0]);
    reg_write(RegBitmapBaseHi, 32'(BitmapBase[39:32]));
    reg_write(RegBbtBaseLo, BbtBase[31:0]);
    reg_write(RegBbtBaseHi, 32'(BbtBase[39:32]));
    reg_write(RegGcBufBase, gc_buf_base);
    reg_write(RegGcBufCount, gc_buf_count);
    reg_write(RegWmStart, wm_start);
    reg_write(RegWmUrgent, wm_urgent);
    reg_write(RegWmReserve, wm_reserve);
    configure_durability();
    wm_configure();
    reg_expect(RegGeoChDie, 32'hFF, {24'h0, 4'(geo_dies_per_channel), 4'(geo_channels)});
    reg_expect(RegGeoBlocks, 32'h1FFF, geo_blocks);
    reg_expect(RegGeoPages, 32'h7FF, geo_pages);
    reg_expect(RegLbaCount, '1, geo_lba_count);
    reg_expect(RegGcBufCount, 32'h1FF, gc_buf_count);
    reg_read(RegStatus, rd);
    if (rd[0]) tb_error("firmware: STATUS.READY set before format");
    if (hcmd_ready) tb_error("firmware: hcmd_ready high before format");
    // the factory-bad planes, before a rebuild too: its anchor walk reads only the planes they leave good
    preload_bbt();
  endtask

  task automatic format_and_enable();
    logic [31:0] st;
    longint unsigned start = cycle;
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b1, 1'b0});
    do begin
      repeat (64) @(posedge clk_i);
      reg_read(RegStatus, st);
      if (cycle - start > 4 * watchdog_cycles + 64'(geo_blocks) * 20000) begin
        tb_error($sformatf("firmware: format did not finish, STATUS 0x%h", st));
        finish_test();
      end
    end while (!st[0]);
    $display("firmware: format finished in %0d cycles", cycle - start);
    formatted = 1;
    reg_write(RegCtrl, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
    reg_expect(RegCtrl, 32'h1F, {27'h0, 1'(cost_benefit), 2'b00, 1'b0, 1'b1});
  endtask

  task automatic bring_up();
    setup_models();
    configure();
    format_and_enable();
  endtask

  task automatic wait_idle(input string what);
    longint unsigned start = cycle;
    while (u_host.busy_count() != 0) @(posedge clk_i);
    $display("%s: idle after %0d cycles", what, cycle - start);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // End checks: flush, buffer releases, full read-back with physical uniqueness
  task automatic final_checks();
    bit gc_idle;
    longint unsigned start;
    longint unsigned stat;
    int unsigned chunk = 512;
    u_host.push_flush();
    wait_idle("final flush");
    // the uniqueness check needs a map that GC no longer changes
    wait_gc_idle(gc_idle, 0);
    if (!gc_idle)
      $display("read-back: physical uniqueness not checked, GC still relocating (STATUS.GC_ACTIVE high, start_off out of reach)");
    start = cycle;
    while (u_host.unreleased() != 0 && cycle - start < 200000) @(posedge clk_i);
    if (u_host.unreleased() != 0)
      tb_error($sformatf("host: %0d write buffers never released after the final flush", u_host.unreleased()));

    u_host.readback_mode = gc_idle;
    ref_readback_reset();
    for (int unsigned l = 0; l < geo_lba_count; l += chunk) begin
      for (int unsigned k = l; k < l + chunk && k < geo_lba_count; k++) u_host.push_read(k);
      while (u_host.stim_q.size() > chunk / 2) @(posedge clk_i);
    end
    wait_idle("read-back");
    u_host.readback_mode = 0;
    $display("read-back: %0d LBAs, %0d from flash checked for unique PPAs, %0d buffer hits (PPA not visible)",
             geo_lba_count, u_host.readback_flash, u_host.readback_hits);

    // valid counters against the DRAM bitmaps in every test where GC ran, once GC is quiet
    read_stat(StatVictims, stat);
    if (stat != 0 || st_gc_units != 0) begin
      wait_gc_settled(gc_idle);
      if (gc_idle) begin
        int unsigned no_map[int unsigned];
        check_valid_counts("end of test", 0, no_map);
      end else begin
        $display("end of test: valid counters not compared with the DRAM bitmaps, GC did not stay idle for the settle time within 150000 cycles");
      end
    end

    // statistics against the flash model's own counts
    read_stat(StatHostUnitsProg, stat);
    if (stat != st_host_units)
      tb_error($sformatf("stats: host units programmed %0d, flash model saw %0d", stat, st_host_units));
    read_stat(StatGcUnitsProg, stat);
    if (stat != st_gc_units)
      tb_error($sformatf("stats: GC units programmed %0d, flash model saw %0d", stat, st_gc_units));
    read_stat(StatPadUnitsProg, stat);
    if (stat != st_pad_units)
      tb_error($sformatf("stats: pad units programmed %0d, flash model saw %0d", stat, st_pad_units));
    check_reserve("end of test");
  endtask

  function automatic void report();
    $display("host: accepted %0d (writes %0d), done R/W/T/F %0d/%0d/%0d/%0d, OK %0d UNMAPPED %0d HIT %0d UNCORR %0d INVALID %0d, releases %0d, credit peak %0d",
             u_host.accepted, u_host.accepted_writes, u_host.done_count[0], u_host.done_count[1],
             u_host.done_count[2], u_host.done_count[3], u_host.status_count[0], u_host.status_count[1],
             u_host.status_count[2], u_host.status_count[3], u_host.status_count[4], u_host.releases,
             u_host.credit_max);
    $display("flash: programs %0d, units host %0d gc %0d pad %0d other %0d, erases %0d, reads %0d, suspend reads %0d",
             st_programs, st_host_units, st_gc_units, st_pad_units, st_other_units, st_erases, st_reads,
             st_suspend_reads);
    $display("buffer hits: host %0d, GC %0d; read latency: %0d host reads, max GC programs behind %0d",
             st_host_hits, st_gc_hits, rdlat_reads, rdlat_max);
    $display("dram: reads %0d, writes %0d, read bursts waiting peak %0d", u_dram.reads_done, u_dram.writes_done,
             u_dram.reads_in_flight_max);
    if (u_dram.region_check) begin
      string list = "";
      foreach (u_dram.region_bursts[r]) list = {list, $sformatf(", %s %0d", r, u_dram.region_bursts[r])};
      $display("dram: write bursts by area%s; %0d outside every area", list, u_dram.region_misses);
    end
    $display("durability: %0d footer units, %0d page-0 headers, %0d journal units with %0d records and %0d anchors checked at the dies",
             u_flash.footers_checked, u_flash.headers_checked, u_flash.journals_checked, u_flash.journal_records,
             u_flash.anchors_checked);
    $display("durability: %0d trims checked for a programmed journal record at the completion of a later flush",
             u_host.flush_trim_checks);
  endfunction

  function automatic void finish_test();
    if (known_check) begin
      $display("known outputs: checked for %0d cycles after reset", known_cycles);
      if (known_cycles == 0) tb_error("known outputs: no cycle after reset was checked");
    end
    sysmon_finish();
    report();
    if (error_count == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s with %0d errors", test_name, error_count);
    end_run();
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  function automatic logic [31:0] rand_lba(int unsigned span);
    return $urandom_range(span - 1);
  endfunction

  task automatic feed(input int unsigned depth);
    while (u_host.stim_q.size() > depth) @(posedge clk_i);
  endtask

  task automatic random_traffic(input int unsigned n, input int unsigned span, input int unsigned w_pct,
                                input int unsigned r_pct, input int unsigned t_pct, input int unsigned f_pct,
                                input int unsigned fua_pct, input int unsigned trim_max);
    for (int i = 0; i < int'(n); i++) begin
      int unsigned x = $urandom_range(99);
      if (x < w_pct) u_host.push_write(rand_lba(span), $urandom_range(99) < fua_pct);
      else if (x < w_pct + r_pct) u_host.push_read(rand_lba(span));
      else if (x < w_pct + r_pct + t_pct) begin
        int unsigned cnt = 1 + $urandom_range(trim_max - 1);
        int unsigned l = rand_lba(span);
        if (l + cnt > geo_lba_count) cnt = geo_lba_count - l;
        u_host.push_trim(l, cnt);
      end else if (x < w_pct + r_pct + t_pct + f_pct) u_host.push_flush();
      else u_host.push_read(rand_lba(span));
      feed(32);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  task automatic test_smoke();
    bring_up();
    for (int i = 0; i < 96; i++) u_host.push_write(i);
    for (int i = 0; i < 96; i++) u_host.push_read(i);
    u_host.push_flush();
    for (int i = 0; i < 96; i++) u_host.push_read(i);
    u_host.push_read(200);
    u_host.push_write(geo_lba_count);
    u_host.push_read(geo_lba_count + 3);
    wait_idle("smoke");
  endtask

  task automatic test_write_read_overwrite();
    int unsigned span = 1024;
    bring_up();
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < int'(span); i++) u_host.push_write((i * 37 + round * 11) % span);
      feed(64);
      for (int i = 0; i < int'(span); i++) begin
        u_host.push_read($urandom_range(span - 1));
        feed(64);
      end
      for (int i = 0; i < int'(span) / 2; i++) begin
        int unsigned l = $urandom_range(span - 1);
        u_host.push_write(l);
        u_host.push_read(l);
        feed(64);
      end
    end
    wait_idle("overwrite rounds");
  endtask

  task automatic test_buffered_read();
    int unsigned units_per_row = geo_channels * geo_dies_per_channel * DiePageUnits;
    int unsigned hits_before;
    bring_up();
    // host stream: every die, several die-pages, read right behind each write
    for (int i = 0; i < int'(units_per_row * 4); i++) begin
      u_host.push_write(i);
      u_host.push_read(i);
      if (i % 5 == 0) u_host.push_read($urandom_range(i));
      feed(16);
    end
    wait_idle("host-stream reads");
    if (st_host_hits == 0) tb_error("buffered_read: no read was answered from a host write buffer");
    // GC stream: overwrite until GC runs, reading recent and old LBAs
    hits_before = st_gc_hits;
    for (int i = 0; i < int'(num_cmds); i++) begin
      int unsigned l = $urandom_range(geo_lba_count - 1);
      u_host.push_write(l);
      u_host.push_read(l);
      u_host.push_read($urandom_range(geo_lba_count - 1));
      u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(32);
    end
    wait_idle("GC-stream reads");
    if (st_gc_units == 0) tb_error("buffered_read: GC never ran, so no GC buffer could be hit");
    $display("%s: host buffer hits %0d, GC buffer hits %0d, cold-stream units %0d", test_name, st_host_hits,
             st_gc_hits - hits_before, st_cold_units);
  endtask

  task automatic test_random_mix();
    bring_up();
    random_traffic(num_cmds, 512, 40, 35, 6, 4, 10, 64);
    random_traffic(num_cmds, geo_lba_count, 45, 40, 5, 3, 5, 256);
    wait_idle("random mix");
  endtask

  task automatic test_trim_large();
    bring_up();
    for (int i = 0; i < 2048; i++) begin
      u_host.push_write(i);
      feed(64);
    end
    u_host.push_flush();
    // reads and writes land inside the range while it is walked
    u_host.push_trim(0, geo_lba_count);
    for (int i = 0; i < 64; i++) u_host.push_read($urandom_range(4095));
    for (int i = 0; i < 32; i++) u_host.push_write($urandom_range(4095));
    for (int i = 0; i < 64; i++) u_host.push_read($urandom_range(4095));
    wait_idle("first large trim");
    for (int i = 0; i < 1024; i++) begin
      u_host.push_write(1000 + i);
      feed(64);
    end
    u_host.push_trim(1200, 600);
    u_host.push_write(1500);
    u_host.push_trim(100, 2000);
    u_host.push_read(1500);
    u_host.push_trim(5, 7);
    random_traffic(num_cmds, 4096, 40, 40, 10, 5, 5, 1024);
    wait_idle("trim mix");
  endtask

  task automatic test_flush_fua();
    bring_up();
    for (int round = 0; round < 20; round++) begin
      int unsigned n = 1 + $urandom_range(40);
      for (int i = 0; i < int'(n); i++) u_host.push_write($urandom_range(2047), $urandom_range(9) == 0);
      if ($urandom_range(1)) u_host.push_flush();
      else u_host.push_write($urandom_range(2047), 1);
      if ($urandom_range(3) == 0) wait_idle("flush round");
      feed(32);
    end
    u_host.push_flush();
    u_host.push_flush();
    wait_idle("flush_fua");
  endtask

  // Kinds of wa_count, numbered as in hsw_ref.h
  localparam int WaHost = 0;
  localparam int WaGc = 1;
  localparam int WaCold = 2;
  localparam int WaPadHost = 3;
  localparam int WaPadGc = 4;
  localparam int WaPadCold = 5;
  localparam int WaPadJournal = 6;
  localparam int WaPadCkpt = 7;
  localparam int WaFooter = 8;
  localparam int WaFooterPad = 9;
  localparam int WaJournal = 10;
  localparam int WaCkptMap = 11;
  localparam int WaCkptSbt = 12;
  localparam int WaCkptBbt = 13;
  localparam int WaCkptRecord = 14;
  localparam int WaAnchor = 15;
  localparam int WaCkptFormat = 16;
  localparam int WaCkptInterval = 17;
  localparam int WaCkptRequest = 18;
  localparam int WaCkptRebuild = 19;
  localparam int WaCkptSysBound = 20;
  localparam int WaVictims = 21;

  // Programmed units of the block since format, numbered like the model's kinds. The block's system-stream pads
  // cannot be told apart by cause, so they all stand under WaPadJournal.
  function automatic void block_units(output longint unsigned units[WaVictims+1]);
    units = '{default: 0};
    units[WaHost] = st_host_units;
    units[WaGc] = st_gc_units;
    units[WaCold] = st_cold_units;
    units[WaPadHost] = st_pad_stream[StreamHost];
    units[WaPadGc] = st_pad_stream[StreamGc];
    units[WaPadCold] = st_pad_stream[StreamCold];
    units[WaPadJournal] = st_pad_stream[StreamSys];
    units[WaFooter] = st_footer_units;
    units[WaFooterPad] = st_footer_pad_units;
    units[WaJournal] = st_journal_units;
    units[WaCkptMap] = st_ckpt_part_units[CkptPartMap];
    units[WaCkptSbt] = st_ckpt_part_units[CkptPartSbt];
    units[WaCkptBbt] = st_ckpt_part_units[CkptPartBbt];
    units[WaCkptRecord] = st_ckpt_part_units[CkptPartRecord];
    units[WaAnchor] = st_anchor_units;
  endfunction

  function automatic void wa_row(input string name, input longint unsigned block, input longint unsigned model,
                                 input longint unsigned block_total, input longint unsigned model_total);
    $display("write amplification units: %-28s block %7d (%6.2f%%)  model %7d (%6.2f%%)", name, block,
             100.0 * real'(block) / real'(block_total), model, 100.0 * real'(model) / real'(model_total));
  endfunction

  // Precondition, then uniform random overwrite; write amplification against the model
  task automatic test_gc_steady();
    longint unsigned at_mark[WaVictims+1], at_end[WaVictims+1], block[WaVictims+1], model[WaVictims+1];
    longint unsigned acc0, block_total, model_total, block_sys_pads, model_sys_pads;
    real wa_rtl, wa_model, diff;
    bring_up();
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int i = 0; i < int'(geo_lba_count); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    wait_idle("precondition");
    block_units(at_mark);
    acc0 = u_host.accepted_writes;
    wa_mark();
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    u_host.push_flush();
    wait_idle("steady overwrite");
    block_units(at_end);
    for (int k = 0; k <= WaVictims; k++) begin
      block[k] = at_end[k] - at_mark[k];
      model[k] = wa_count(k);
    end

    // every programmed unit on both sides; cold units are part of the GC units
    block_total = 0;
    model_total = 0;
    for (int k = WaHost; k <= WaAnchor; k++) begin
      if (k == WaCold) continue;
      block_total += block[k];
      model_total += model[k];
    end
    block_sys_pads = block[WaPadJournal];
    model_sys_pads = model[WaPadJournal] + model[WaPadCkpt];
    wa_row("host", block[WaHost], model[WaHost], block_total, model_total);
    wa_row("GC (all relocations)", block[WaGc], model[WaGc], block_total, model_total);
    wa_row("  of which cold stream", block[WaCold], model[WaCold], block_total, model_total);
    wa_row("pads, host stream", block[WaPadHost], model[WaPadHost], block_total, model_total);
    wa_row("pads, GC stream", block[WaPadGc], model[WaPadGc], block_total, model_total);
    wa_row("pads, cold stream", block[WaPadCold], model[WaPadCold], block_total, model_total);
    wa_row("pads, system stream", block_sys_pads, model_sys_pads, block_total, model_total);
    wa_row("  after journal units", 0, model[WaPadJournal], block_total, model_total);
    wa_row("  after checkpoint units", 0, model[WaPadCkpt], block_total, model_total);
    wa_row("footer", block[WaFooter], model[WaFooter], block_total, model_total);
    wa_row("footer die-page pads", block[WaFooterPad], model[WaFooterPad], block_total, model_total);
    wa_row("journal", block[WaJournal], model[WaJournal], block_total, model_total);
    wa_row("checkpoint map table", block[WaCkptMap], model[WaCkptMap], block_total, model_total);
    wa_row("checkpoint superblock table", block[WaCkptSbt], model[WaCkptSbt], block_total, model_total);
    wa_row("checkpoint bad-block table", block[WaCkptBbt], model[WaCkptBbt], block_total, model_total);
    wa_row("checkpoint record", block[WaCkptRecord], model[WaCkptRecord], block_total, model_total);
    wa_row("anchor", block[WaAnchor], model[WaAnchor], block_total, model_total);
    wa_row("total", block_total, model_total, block_total, model_total);
    $display("write amplification: model checkpoints by trigger: interval %0d, request %0d, system-stream bound %0d, format %0d, rebuild %0d; model victims %0d",
             model[WaCkptInterval], model[WaCkptRequest], model[WaCkptSysBound], model[WaCkptFormat],
             model[WaCkptRebuild], model[WaVictims]);

    wa_rtl = real'(block_total) / real'(u_host.accepted_writes - acc0);
    wa_model = real'(model_total) / real'(model[WaHost]);
    diff = (wa_rtl - wa_model) / wa_model;
    $display("write amplification: block %0.3f, model %0.3f, difference %0.1f%% (target within 5%%), model free minimum %0d",
             wa_rtl, wa_model, diff * 100.0, wa_free_min());
    if (block[WaGc] == 0) tb_error("gc_steady: GC relocated nothing in the measured window");
    if (model[WaHost] == 0) tb_error("gc_steady: the model placed no host write in the measured window");
    if (diff > 0.05 || diff < -0.05) target_missed = "gc_steady: write amplification is not within 5% of the model";
  endtask

  task automatic test_reset_mid_traffic();
    logic [31:0] rd;
    bit err;
    bring_up();
    random_traffic(num_cmds / 2, geo_lba_count, 50, 40, 4, 3, 3, 32);
    wait_cycles($urandom_range(300));
    $display("reset: asserted with %0d host commands open", u_host.outstanding.num());
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (5 + $urandom_range(20)) @(posedge clk_i);
    // APB setup phase in the first cycle after reset ends
    @(negedge clk_i);
    rst_ni = 1'b1;
    apb_access(0, RegId, '0, 4'h0, rd, err, 1);
    if (err || rd != IdValue) tb_error($sformatf("reset: first APB read after reset gave 0x%h err %0b", rd, err));
    reg_expect(RegStatus, 32'h1, 32'h0);
    reg_expect(RegCtrl, 32'h1F, 32'h0);
    bring_up();
    random_traffic(num_cmds / 2, geo_lba_count, 50, 40, 4, 3, 3, 32);
    wait_idle("after reset");
  endtask

  task automatic test_read_latency_gc();
    rdlat_check = 1;
    bring_up();
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(64);
    end
    wait_idle("reads under GC");
    if (st_gc_units == 0) tb_error("read_latency_gc: GC never ran");
    $display("read latency: %0d host reads sent to dies, %0d behind one GC program, at most %0d (limit 1)",
             rdlat_reads, rdlat_behind_one, rdlat_max);
  endtask

  // Map path throughput with back-to-back commands
  // AXI beats in the throughput window, and the map cache's occupancy through the observability points that the
  // specification names (only with HSW_TB_MAP_PROBE, so other tests do not depend on internal names)
  bit probe_on = 0;
  longint unsigned probe_r_beats = 0;
  longint unsigned probe_w_beats = 0;
  int unsigned probe_mshr_peak = 0;
  int unsigned probe_fills_peak = 0;

  task automatic test_map_throughput();
    longint unsigned acc0, cyc0, acc1, cyc1, hits0, miss0, hits1, miss1;
    int unsigned hot = 2048;
    real per_cycle, hit_rate;
    bring_up();
    for (int unsigned l = 0; l < hot; l++) begin
      u_host.push_write(l);
      feed(64);
    end
    wait_idle("hot set");
    // half the commands fall in a hot set that stays cached, half spread over the whole range
    for (int i = 0; i < 2000; i++) begin
      int unsigned l = ($urandom_range(1) == 0) ? $urandom_range(hot - 1) : $urandom_range(geo_lba_count - 1);
      if ($urandom_range(1)) u_host.push_write(l);
      else u_host.push_read(l);
      feed(256);
    end
    read_stat(StatMapHits, hits0);
    read_stat(StatMapMisses, miss0);
    acc0 = u_host.accepted;
    cyc0 = cycle;
    probe_on = 1;
    for (int i = 0; i < int'(num_cmds); i++) begin
      int unsigned l = ($urandom_range(1) == 0) ? $urandom_range(hot - 1) : $urandom_range(geo_lba_count - 1);
      if ($urandom_range(1)) u_host.push_write(l);
      else u_host.push_read(l);
      feed(256);
    end
    while (u_host.stim_q.size() != 0) @(posedge clk_i);
    acc1 = u_host.accepted;
    cyc1 = cycle;
    probe_on = 0;
    read_stat(StatMapHits, hits1);
    read_stat(StatMapMisses, miss1);
    wait_idle("throughput window");
    per_cycle = real'(acc1 - acc0) / real'(cyc1 - cyc0);
    hit_rate = (hits1 + miss1 - hits0 - miss0) == 0 ? 0.0 :
               real'(hits1 - hits0) / real'(hits1 + miss1 - hits0 - miss0);
    $display("map throughput: %0d commands in %0d cycles = %0.4f per cycle (%0.2f cycles per command, target 8 or fewer), map cache hit rate %0.2f",
             acc1 - acc0, cyc1 - cyc0, per_cycle, 1.0 / per_cycle, hit_rate);
    $display("map throughput: AXI read beats %0.3f and write beats %0.3f per cycle, MSHR peak %0d, fills outstanding peak %0d%s",
             real'(probe_r_beats) / real'(cyc1 - cyc0), real'(probe_w_beats) / real'(cyc1 - cyc0),
             probe_mshr_peak, probe_fills_peak,
`ifdef HSW_TB_MAP_PROBE
             "");
`else
             " (occupancy not sampled: built without HSW_TB_MAP_PROBE)");
`endif
    vt_report("map throughput");
    if (per_cycle < 0.125) target_missed = "map_throughput: fewer than one command per 8 cycles accepted";
  endtask

  // Validity tracker in the throughput window: record queue, bitmap cache, its DRAM port and the map engine's
  // waits for a record credit
  longint unsigned vt_cycles = 0;
  longint unsigned vt_rec_full = 0;
  longint unsigned vt_rec_sum = 0;
  longint unsigned vt_records = 0;
  longint unsigned vt_credit_wait_host = 0;
  longint unsigned vt_credit_wait_gc = 0;
  longint unsigned vt_changes_sum = 0;
  longint unsigned vt_port_wait = 0;
  longint unsigned vt_table_full = 0;
  longint unsigned vt_no_write_credit = 0;
  longint unsigned vt_metered = 0;
  longint unsigned vt_host_slot_wait = 0;
  longint unsigned vt_host_cache_wait = 0;
  longint unsigned vt_host_lost = 0;
  longint unsigned vt_gc_slot_wait = 0;
  longint unsigned vt_gc_lost = 0;
  longint unsigned vt_gc_hold = 0;
  longint unsigned vt_die_busy = 0;
  longint unsigned vt_gc_no_slot = 0;
  longint unsigned vt_gc_slot_sum = 0;
  longint unsigned vt_hold_mshr = 0;
  longint unsigned vt_hold_wb = 0;
  int unsigned vt_changes_peak = 0;
  longint unsigned vt_lookups = 0;
  longint unsigned vt_misses = 0;
  longint unsigned vt_fills = 0;
  longint unsigned vt_fill_sum = 0;
  int unsigned vt_fill_peak = 0;
  longint unsigned vt_wb_pushes = 0;
  longint unsigned vt_wb_sum = 0;
  int unsigned vt_wb_peak = 0;
  longint unsigned vt_wb_full = 0;
  longint unsigned vt_op_stall = 0;
  longint unsigned vt_req_wait = 0;
  longint unsigned vt_r_beats = 0;
  longint unsigned vt_w_beats = 0;
  longint unsigned vt_axi_r = 0;
  longint unsigned vt_axi_w = 0;
  longint unsigned vt_src_hits[4] = '{default: 0};
  longint unsigned vt_src_misses[4] = '{default: 0};

`ifdef HSW_TB_MAP_PROBE
  always @(posedge clk_i) begin
    if (probe_on) begin
      int unsigned fills;
      int unsigned wbs;
      fills = hsw_valid_pkg::BmMshrs - int'(u_dut.u_valid.u_bitmap.mshr_free_q);
      wbs = int'(u_dut.u_valid.u_dram.wb_count_q);
      vt_cycles++;
      vt_rec_sum += int'(u_dut.u_valid.u_rec_queue.count_q);
      if (int'(u_dut.u_valid.u_rec_queue.count_q) == RecQueueDepth) vt_rec_full++;
      if (u_dut.u_valid.commit_valid_i) vt_records++;
      vt_changes_sum += int'(u_dut.u_map.inflight_q);
      if (u_dut.u_map.u_cache.stat_hit_o) vt_src_hits[u_dut.u_map.u_cache.s3_op_q.src]++;
      if (u_dut.u_map.u_cache.stat_miss_o) vt_src_misses[u_dut.u_map.u_cache.s3_op_q.src]++;
      if (u_dut.hcmd_valid_i && !u_dut.hcmd_ready_o) vt_port_wait++;
      if (u_dut.u_intake.cmd_valid_q && !u_dut.u_intake.free_avail_q) vt_table_full++;
      if (u_dut.u_intake.u_credit.throttle_o) vt_no_write_credit++;
      if (!u_dut.u_intake.u_credit.wr_allow_i) vt_metered++;
      if (u_dut.u_map.host_req_valid_i && u_dut.u_map.host_changes) begin
        if (!u_dut.u_map.slot_ok[StreamHost]) vt_host_slot_wait++;
        else if (!u_dut.u_map.cache_ready) vt_host_cache_wait++;
        else if (u_dut.u_map.eligible[0] && !u_dut.u_map.grant[0]) vt_host_lost++;
      end
      if (u_dut.u_map.gc_req_valid_i && u_dut.u_map.gc_changes) begin
        if (!u_dut.u_map.eligible[1]) vt_gc_slot_wait++;
        if (u_dut.u_map.slot_hold_i[u_dut.u_map.gc_req_i.stream]) vt_gc_hold++;
        else if (!u_dut.u_map.slot_ok[u_dut.u_map.gc_req_i.stream]) vt_gc_no_slot++;
        else if (!u_dut.u_map.grant[1]) vt_gc_lost++;
      end
      if (int'(u_dut.u_map.inflight_q) > vt_changes_peak) vt_changes_peak = int'(u_dut.u_map.inflight_q);
      if (u_dut.u_map.host_req_valid_i && u_dut.u_map.host_changes && !u_dut.u_map.credit_ok) vt_credit_wait_host++;
      if (u_dut.u_map.gc_req_valid_i && u_dut.u_map.gc_changes && !u_dut.u_map.credit_ok) vt_credit_wait_gc++;
      if (u_dut.u_valid.u_bitmap.p1_lookup) vt_lookups++;
      if (u_dut.u_valid.u_bitmap.p1_alloc) vt_misses++;
      if (u_dut.u_valid.u_bitmap.fill_req_valid_o) vt_fills++;
      vt_fill_sum += fills;
      if (fills > vt_fill_peak) vt_fill_peak = fills;
      if (u_dut.u_valid.u_dram.wb_push_valid_i) vt_wb_pushes++;
      vt_wb_sum += wbs;
      if (wbs > vt_wb_peak) vt_wb_peak = wbs;
      if (u_dut.u_valid.u_dram.wb_free_o == '0) vt_wb_full++;
      vt_gc_slot_sum += int'(u_dut.u_map.slot_count_i[StreamGc]);
      for (int d = 0; d < $size(u_flash.main_op); d++)
        if (u_flash.main_op[d].active || u_flash.suspend_op[d].active) vt_die_busy++;
      if (u_dut.u_valid.u_bitmap.op_valid_i && !u_dut.u_valid.u_bitmap.op_ready_o) begin
        vt_op_stall++;
        if (u_dut.u_valid.u_bitmap.mshr_free_q <= u_dut.u_valid.u_bitmap.lookups_01) vt_hold_mshr++;
        if (u_dut.u_valid.u_bitmap.wb_free_i <=
            u_dut.u_valid.u_bitmap.lookups_012 + u_dut.u_valid.u_bitmap.sweeps_012) vt_hold_wb++;
      end
      if (u_dut.u_valid.dram_req_valid_o && !u_dut.u_valid.dram_req_ready_i) vt_req_wait++;
      if (u_dut.u_valid.dram_r_valid_i) vt_r_beats++;
      if (u_dut.u_valid.dram_w_valid_o && u_dut.u_valid.dram_w_ready_i) vt_w_beats++;
      if (axi_rvalid && axi_rready) vt_axi_r++;
      if (axi_wvalid && axi_wready) vt_axi_w++;
    end
  end
`endif

  function automatic real vt_ratio(longint unsigned num, longint unsigned den);
    return den == 0 ? 0.0 : real'(num) / real'(den);
  endfunction

  function automatic void vt_report(string name);
`ifdef HSW_TB_MAP_PROBE
    $display("%s: validity tracker: %0d records (%0.3f per cycle), record queue mean %0.1f, full %0d of %0d cycles; credit wait host %0d, GC %0d cycles",
             name, vt_records, vt_ratio(vt_records, vt_cycles), vt_ratio(vt_rec_sum, vt_cycles), vt_rec_full,
             vt_cycles, vt_credit_wait_host, vt_credit_wait_gc);
    $display("%s: map engine: changes in the cache peak %0d mean %0.1f, record credits %0d",
             name, vt_changes_peak, vt_ratio(vt_changes_sum, vt_cycles), RecQueueDepth);
    $display("%s: host port held %0d cycles, command table full %0d, no write credit at the front end %0d, writes metered %0d",
             name, vt_port_wait, vt_table_full, vt_no_write_credit, vt_metered);
    $display("%s: map engine: EXCHANGE waits for a slot %0d, for the cache %0d, behind another requester %0d; CAS not eligible %0d (slot hold %0d, no slot %0d), behind another requester %0d cycles; GC stream slots mean %0.1f",
             name, vt_host_slot_wait, vt_host_cache_wait, vt_host_lost, vt_gc_slot_wait, vt_gc_hold, vt_gc_no_slot,
             vt_gc_lost, vt_ratio(vt_gc_slot_sum, vt_cycles));
    $display("%s: map cache hits by source: host %0d of %0d (%0.2f), GC %0d of %0d (%0.2f), trim and set %0d of %0d",
             name, vt_src_hits[hsw_map_pkg::MapSrcHost], vt_src_hits[hsw_map_pkg::MapSrcHost] + vt_src_misses[hsw_map_pkg::MapSrcHost],
             vt_ratio(vt_src_hits[hsw_map_pkg::MapSrcHost], vt_src_hits[hsw_map_pkg::MapSrcHost] + vt_src_misses[hsw_map_pkg::MapSrcHost]),
             vt_src_hits[hsw_map_pkg::MapSrcGc], vt_src_hits[hsw_map_pkg::MapSrcGc] + vt_src_misses[hsw_map_pkg::MapSrcGc],
             vt_ratio(vt_src_hits[hsw_map_pkg::MapSrcGc], vt_src_hits[hsw_map_pkg::MapSrcGc] + vt_src_misses[hsw_map_pkg::MapSrcGc]),
             vt_src_hits[hsw_map_pkg::MapSrcTrim] + vt_src_hits[hsw_map_pkg::MapSrcSet],
             vt_src_hits[hsw_map_pkg::MapSrcTrim] + vt_src_hits[hsw_map_pkg::MapSrcSet] + vt_src_misses[hsw_map_pkg::MapSrcTrim] + vt_src_misses[hsw_map_pkg::MapSrcSet]);
    $display("%s: dies busy %0.2f of the die cycles",
             name, vt_ratio(vt_die_busy, vt_cycles * geo_channels * geo_dies_per_channel));
    $display("%s: validity tracker: bitmap lookups %0d, misses %0d (%0.2f), fills %0d, fills outstanding peak %0d mean %0.1f of %0d MSHRs",
             name, vt_lookups, vt_misses, vt_ratio(vt_misses, vt_lookups), vt_fills, vt_fill_peak,
             vt_ratio(vt_fill_sum, vt_cycles), hsw_valid_pkg::BmMshrs);
    $display("%s: validity tracker: write-backs %0d, outstanding peak %0d mean %0.1f of %0d, buffer full %0d cycles, ops held %0d cycles (%0d for an MSHR, %0d for write-back room)",
             name, vt_wb_pushes, vt_wb_peak, vt_ratio(vt_wb_sum, vt_cycles), hsw_valid_pkg::BmWbDepth, vt_wb_full,
             vt_op_stall, vt_hold_mshr, vt_hold_wb);
    $display("%s: validity tracker: AXI share read %0.3f and write %0.3f of the beats, request held %0d cycles",
             name, vt_ratio(vt_r_beats, vt_axi_r), vt_ratio(vt_w_beats, vt_axi_w), vt_req_wait);
`else
    $display("%s: validity tracker not sampled (built without HSW_TB_MAP_PROBE)", name);
`endif
  endfunction

  always @(posedge clk_i) begin
    if (probe_on) begin
      if (axi_rvalid && axi_rready) probe_r_beats <= probe_r_beats + 1;
      if (axi_wvalid && axi_wready) probe_w_beats <= probe_w_beats + 1;
`ifdef HSW_TB_MAP_PROBE
      if (int'(u_dut.u_map.u_cache.mshr_used_q) > probe_mshr_peak)
        probe_mshr_peak <= int'(u_dut.u_map.u_cache.mshr_used_q);
      if (int'(u_dut.u_map.u_cache.fills_outstanding_q) > probe_fills_peak)
        probe_fills_peak <= int'(u_dut.u_map.u_cache.fills_outstanding_q);
`endif
    end
  end

  // Steady host reads to one die must not starve a program there
  task automatic test_read_no_starve();
    int unsigned die0_lbas[$];
    longint unsigned flush_done_before;
    longint unsigned flush_seen_at = 0;
    longint unsigned reads_left_at_flush = 0;
    bring_up();
    for (int i = 0; i < 256; i++) u_host.push_write(i);
    u_host.push_flush();
    wait_idle("preload");
    // find LBAs on die 0 through a read of each
    u_host.readback_mode = 1;
    ref_readback_reset();
    for (int i = 0; i < 256; i++) u_host.push_read(i);
    wait_idle("locate");
    u_host.readback_mode = 0;
    foreach (u_host.lba_ppa[l]) begin
      ppa_fields_t f = u_host.lba_ppa[l];
      if (f.die == 0) die0_lbas.push_back(l);
    end
    if (die0_lbas.size() == 0) begin
      tb_error("read_no_starve: no LBA was found on die 0");
      return;
    end
    for (int i = 0; i < 100; i++) u_host.push_read(die0_lbas[$urandom_range(die0_lbas.size() - 1)]);
    for (int i = 0; i < 64; i++) u_host.push_write(300 + i);
    u_host.push_flush();
    flush_done_before = u_host.done_count[HostFlush];
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_read(die0_lbas[$urandom_range(die0_lbas.size() - 1)]);
      feed(48);
      if (flush_seen_at == 0 && u_host.done_count[HostFlush] != flush_done_before) begin
        flush_seen_at = cycle;
        reads_left_at_flush = num_cmds - i;
      end
    end
    while (flush_seen_at == 0 && u_host.busy_count() != 0) begin
      @(posedge clk_i);
      if (u_host.done_count[HostFlush] != flush_done_before) begin
        flush_seen_at = cycle;
        reads_left_at_flush = u_host.stim_q.size();
      end
    end
    wait_idle("reads to die 0");
    $display("read_no_starve: %0d LBAs on die 0, flush completed at cycle %0d with %0d reads still queued",
             die0_lbas.size(), flush_seen_at, reads_left_at_flush);
    if (flush_seen_at == 0 || reads_left_at_flush == 0)
      tb_error("read_no_starve: the flush completed only after the stream of reads to die 0 ended");
  endtask

  // ---------------------------------------------------------------------------
  // Helpers for the ordering and failure tests
  localparam logic [11:0] RegExcPop = 12'h068;

  // Exception handler. Once a test turns it on it pops the queue whenever irq_o is high, as firmware's interrupt
  // handler would, because the 16-entry queue drops what arrives while it is full. The status is read before every
  // pop, since a pop also clears the overflow bit.
  bit exc_handler_on = 0;
  logic [31:0] exc_log[$];
  bit exc_overflow = 0;
  int unsigned exc_peak = 0;
  int unsigned exc_dropped = 0;

  bit exc_busy = 0;

  task automatic exc_pop_all();
    logic [31:0] st, data;
    // a variable bound keeps the linter from unrolling the APB accesses
    int unsigned limit = 64;
    // the handler and a test's own drain must not interleave their status, data and pop accesses
    while (exc_busy) @(posedge clk_i);
    exc_busy = 1;
    for (int unsigned n = 0; n < limit; n++) begin
      reg_read(RegExcStatus, st);
      if (st[31]) exc_overflow = 1;
      exc_dropped += st[23:16];
      if (st[7:0] > exc_peak) exc_peak = st[7:0];
      // entries only leave by our own pops, so a nonzero count holds irq_o high
      if (st[7:0] != 0 && !irq) tb_error($sformatf("exceptions: irq_o is low with %0d entries queued", st[7:0]));
      if (st[7:0] == 0) break;
      reg_read(RegExcData, data);
      if (data[31:28] == ExcNone) tb_error($sformatf("exceptions: EXC_DATA reads 0x%h with %0d entries queued", data, st[7:0]));
      exc_log.push_back(data);
      reg_write(RegExcPop, 32'h1);
    end
    exc_busy = 0;
  endtask

  // Pop every exception left and hand over what the handler has collected
  task automatic drain_exceptions(ref logic [31:0] seen[$], ref bit overflow);
    exc_pop_all();
    while (exc_log.size() != 0) seen.push_back(exc_log.pop_front());
    if (exc_overflow) overflow = 1;
    exc_overflow = 0;
  endtask

  // The reserve belongs to failure handling (interface.rst, Garbage collection and throttle): without an injected
  // program or erase failure the lowest free count since format stays at or above WM_RESERVE
  task automatic check_reserve(input string where);
    logic [31:0] fc;
    // the lowest free count is kept since format, and a rebuild refills the pool from zero
    if (!formatted) begin
      $display("%s: reserve not checked, the block was rebuilt rather than formatted since its last reset", where);
      return;
    end
    reg_read(RegFreeCount, fc);
    $display("%s: free superblocks %0d, lowest since format %0d, reserve %0d", where, fc[12:0], fc[28:16],
             wm_reserve);
    if (prog_fail_log.size() == 0 && erase_fail_log.size() == 0 && fc[28:16] < wm_reserve)
      tb_error($sformatf("%s: the free count fell to %0d, below the reserve of %0d, with no failure injected", where,
                         fc[28:16], wm_reserve));
  endtask

  function automatic int unsigned count_code(input logic [31:0] seen[$], input int unsigned code);
    int unsigned n = 0;
    foreach (seen[i]) if (seen[i][31:28] == code) n++;
    return n;
  endfunction

  // Offer host commands on the LBAs that GC has just read
  int unsigned gc_read_delay = 0;
  int unsigned wear_spread = 0;
  int unsigned force_gap = 4;
  int unsigned refresh_reads = 0;

  function automatic int unsigned take_gc_lbas(input int unsigned max, input int unsigned mode);
    int unsigned n = 0;
    while (gc_read_lbas.size() > 0 && n < max && gc_read_at[0] + gc_read_delay <= cycle) begin
      logic [31:0] l = gc_read_lbas.pop_front();
      void'(gc_read_blocks.pop_front());
      void'(gc_read_at.pop_front());
      n++;
      if (l >= geo_lba_count) continue;
      case (mode)
        0: u_host.push_read(l);
        default: begin
          int unsigned x = $urandom_range(99);
          if (x < 45) u_host.push_write(l);
          else if (x < 65) u_host.push_trim(l, (l + 4 <= geo_lba_count) ? 1 + $urandom_range(3) : 1);
          else begin
            u_host.push_read(l);
            u_host.push_write(l);
          end
        end
      endcase
    end
    return n;
  endfunction

  // GC is idle once STATUS.GC_ACTIVE is low, or once no GC read, program or erase has reached a die for a while
  // (GC_ACTIVE stays high when start_off is out of reach and no victim is worth collecting)
  task automatic wait_gc_idle(output bit idle, input bit required = 1);
    logic [31:0] st;
    longint unsigned start = cycle;
    longint unsigned quiet = 20 * longint'(u_flash.t_prog + u_flash.t_erase) + 20000;
    do begin
      wait_cycles(500);
      reg_read(RegStatus, st);
    end while (st[2] && cycle - last_gc_op < quiet && cycle - start < 150000);
    idle = !(st[2] && cycle - last_gc_op < quiet);
    if (!idle && required)
      tb_error("GC still relocating 150000 cycles after the host traffic ended, so the map cannot be read back");
    wait_cycles(4 * u_flash.t_prog + 4 * u_flash.t_read + 2000);
  endtask

  // GC can take a new victim at any time while the pool is low, for example when its own write point closes, and the
  // DRAM bitmaps trail the counters until the tracker has been quiet for 64 cycles and its write-backs are answered.
  // So GC must look idle, as in wait_gc_idle, at every poll 64 cycles apart for the settle time before we compare.
  task automatic wait_gc_settled(output bit settled);
    logic [31:0] st;
    longint unsigned quiet = 20 * longint'(u_flash.t_prog + u_flash.t_erase) + 20000;
    longint unsigned settle = 4 * u_flash.t_prog + 4 * u_flash.t_read + 2000;
    longint unsigned start = cycle;
    longint unsigned idle_since = cycle;
    do begin
      wait_cycles(64);
      reg_read(RegStatus, st);
      if (st[2] && cycle - last_gc_op < quiet) idle_since = cycle;
    end while (cycle - idle_since < settle && cycle - start < 150000);
    settled = cycle - idle_since >= settle;
  endtask

  task automatic fill_all();
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_write(l);
      feed(64);
    end
  endtask

  // Reads of LBAs under relocation, answered from GC buffers that the front end copies slowly
  task automatic test_gc_buffer_hit();
    longint unsigned offered = 0;
    bring_up();
    fill_all();
    gc_read_lbas.delete();
    gc_read_blocks.delete();
    gc_read_at.delete();
    gc_read_watch = 1;
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      offered += take_gc_lbas(64, 0);
      feed(32);
    end
    gc_read_watch = 0;
    wait_idle("reads under relocation");
    $display("gc_buffer_hit: %0d reads of relocated LBAs, GC buffer hits %0d, longest pin %0d cycles, %0d GC reads issued while a GC buffer was pinned",
             offered, st_gc_hits, gc_pin_max_cycles, gc_reads_while_pinned);
    if (st_gc_units == 0) tb_error("gc_buffer_hit: GC relocated nothing");
    if (st_gc_hits == 0) tb_error("gc_buffer_hit: no read was answered from a GC buffer");
    if (gc_pin_max_cycles < 1000) tb_error("gc_buffer_hit: no GC buffer stayed pinned for 1000 cycles");
    if (gc_reads_while_pinned == 0) tb_error("gc_buffer_hit: GC issued no read while a GC buffer was pinned");
    if (gc_pin.num() != 0) tb_error($sformatf("gc_buffer_hit: %0d GC buffers still pinned at idle", gc_pin.num()));
  endtask

  // Host reads of victim blocks held at the die while GC finishes the victim
  task automatic test_erase_waits_read();
    longint unsigned offered = 0;
    bring_up();
    fill_all();
    gc_read_lbas.delete();
    gc_read_blocks.delete();
    gc_read_at.delete();
    gc_read_watch = 1;
    victim_new.delete();
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      offered += take_gc_lbas(3, 0);
      // reads of data that GC has not reached yet in a newly picked victim
      while (victim_new.size() > 0) begin
        logic [31:0] lbas[$];
        u_flash.current_lbas(victim_new.pop_front(), lbas);
        lbas.shuffle();
        for (int k = 0; k < lbas.size() && k < 24; k++) u_host.push_read(lbas[k]);
        offered += (lbas.size() < 24) ? lbas.size() : 24;
      end
      feed(32);
    end
    gc_read_watch = 0;
    wait_idle("reads of victims");
    u_flash.t_host_read = 0;
    $display("erase_waits_read: %0d reads of relocated LBAs offered, %0d host reads reached a die in a block under GC, %0d erases, %0d victims with a host read returning after their last GC read (closest erase %0d cycles after such a read)",
             offered, victim_block_reads, st_erases, erase_after_late_read, erase_read_gap_min);
    if (st_gc_units == 0) tb_error("erase_waits_read: GC relocated nothing");
    if (victim_block_reads == 0) tb_error("erase_waits_read: no host read reached a block while GC collected it");
    if (erase_after_late_read == 0)
      tb_error("erase_waits_read: no host read of a victim was still in flight after GC had read the victim");
  endtask

  // Host overwrites and trims race with relocations of the same LBAs
  task automatic test_gc_overwrite_race();
    longint unsigned landed, discarded, gc_before;
    bit gc_idle;
    longint unsigned offered = 0;
    int unsigned hot;
    bring_up();
    hot = geo_lba_count / 4;
    fill_all();
    gc_read_lbas.delete();
    gc_read_blocks.delete();
    gc_read_at.delete();
    gc_read_watch = 1;
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write(($urandom_range(1) == 0) ? $urandom_range(hot - 1) : $urandom_range(geo_lba_count - 1));
      offered += take_gc_lbas(2, 1);
      feed(32);
    end
    gc_read_watch = 0;
    wait_idle("race phase");
    gc_read_lbas.delete();
    gc_read_blocks.delete();
    gc_read_at.delete();
    // GC must keep running once the race is over, so no relocation slot or GC buffer was lost
    gc_before = st_gc_units;
    for (int i = 0; i < int'(num_cmds) / 2; i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      feed(32);
    end
    u_host.push_flush();
    wait_idle("after the race");
    wait_gc_idle(gc_idle);
    read_stat(StatRelocLanded, landed);
    read_stat(StatRelocDiscarded, discarded);
    $display("gc_overwrite_race: %0d commands on relocated LBAs, GC units read %0d, relocations landed %0d, discarded %0d, GC units programmed %0d, %0d GC buffers used",
             offered, gc_units_read, landed, discarded, st_gc_units, gc_handle_used.num());
    if (st_gc_units == gc_before) tb_error("gc_overwrite_race: GC stopped after the race phase");
    if (discarded == 0) tb_error("gc_overwrite_race: no relocation was discarded, so no race took place");
    if (landed + discarded != gc_units_read)
      tb_error($sformatf("gc_overwrite_race: %0d units read by GC but %0d relocations answered (landed %0d, discarded %0d)",
                         gc_units_read, landed + discarded, landed, discarded));
    if (st_gc_units > landed)
      tb_error($sformatf("gc_overwrite_race: %0d GC units programmed, more than %0d relocations landed", st_gc_units,
                         landed));
    if (landed - st_gc_units > gc_buf_count)
      tb_error($sformatf("gc_overwrite_race: %0d landed relocations not programmed at idle, more than the %0d GC buffers",
                         landed - st_gc_units, gc_buf_count));
  endtask

  // Reads and trims keep flowing in urgent mode while writes wait for credits
  longint unsigned urgent_start[$];
  longint unsigned urgent_end[$];
  bit poll_stop = 0;

  task automatic poll_urgent();
    logic [31:0] st;
    bit urgent = 0;
    while (!poll_stop) begin
      reg_read(RegStatus, st);
      if (st[3] && !urgent) urgent_start.push_back(cycle);
      if (!st[3] && urgent) urgent_end.push_back(cycle);
      urgent = st[3];
      wait_cycles(200);
    end
    if (urgent) urgent_end.push_back(cycle);
  endtask

  function automatic bit in_urgent(longint unsigned c);
    foreach (urgent_start[i]) if (c >= urgent_start[i] && (i >= urgent_end.size() || c < urgent_end[i])) return 1;
    return 0;
  endfunction

  task automatic test_urgent_reads();
    longint unsigned throttled, reads_urgent = 0, lat_max = 0, lat_sum = 0, urgent_cycles = 0;
    longint unsigned trims0, trims_urgent = 0, reads_behind = 0;
    longint unsigned bound;
    int unsigned t_read_eff = (u_flash.t_host_read != 0) ? u_flash.t_host_read : u_flash.t_read;
    bring_up();
    fill_all();
    wait_idle("fill");
    u_host.lat_log = 1;
    fork
      poll_urgent();
    join_none
    for (int i = 0; i < int'(num_cmds); i++) begin
      int unsigned x = $urandom_range(99);
      if (x < 70) u_host.push_write($urandom_range(geo_lba_count - 1));
      else if (x < 92) u_host.push_read($urandom_range(geo_lba_count - 1));
      else u_host.push_trim($urandom_range(geo_lba_count - 2), 1);
      trims0 = u_host.done_count[HostTrim];
      feed(48);
      if (in_urgent(cycle)) trims_urgent += u_host.done_count[HostTrim] - trims0;
    end
    wait_idle("urgent traffic");
    poll_stop = 1;
    wait_cycles(400);
    u_host.lat_log = 0;
    foreach (urgent_start[i]) urgent_cycles += urgent_end[i] - urgent_start[i];
    foreach (u_host.read_lat_accept[i]) begin
      if (!in_urgent(u_host.read_lat_accept[i])) continue;
      if (u_host.read_lat_behind[i]) begin
        reads_behind++;
        continue;
      end
      reads_urgent++;
      lat_sum += u_host.read_lat_done[i] - u_host.read_lat_accept[i];
      if (u_host.read_lat_done[i] - u_host.read_lat_accept[i] > lat_max)
        lat_max = u_host.read_lat_done[i] - u_host.read_lat_accept[i];
    end
    read_stat(StatThrottleCycles, throttled);
    // a read waits for its map entry, every read queued on its die, one running op and the completion port
    bound = 64 * t_read_eff + u_flash.t_prog + u_flash.t_erase + 4000;
    $display("urgent_reads: %0d urgent periods, %0d cycles urgent, %0d reads (%0d more behind a write or trim of their LBA, not timed) and %0d trims completed in urgent mode, read latency mean %0d max %0d (bound %0d), longest write credit wait %0d, throttle cycles %0d, credit peak %0d, commands sent past a waiting write %0d",
             urgent_start.size(), urgent_cycles, reads_urgent, reads_behind, trims_urgent, reads_urgent ? lat_sum / reads_urgent : 0,
             lat_max, bound, u_host.credit_wait_max, throttled, u_host.credit_max, u_host.bypassed);
    if (urgent_start.size() == 0) tb_error("urgent_reads: the block never entered urgent mode");
    else begin
      if (reads_urgent == 0) tb_error("urgent_reads: no read completed in urgent mode");
      if (trims_urgent == 0) tb_error("urgent_reads: no trim completed in urgent mode");
      if (u_host.bypassed == 0) tb_error("urgent_reads: no read or trim was sent while a write waited for a credit");
      if (lat_max > bound)
        tb_error($sformatf("urgent_reads: a read accepted in urgent mode took %0d cycles, over %0d", lat_max, bound));
    end
  endtask

  // Injected program failures: exceptions, and data of the failed die-pages
  task automatic test_program_fail_stripe();
    logic [31:0] seen[$];
    bit overflow = 0;
    bring_up();
    exc_handler_on = 1;
    drain_exceptions(seen, overflow);
    random_traffic(num_cmds, geo_lba_count, 60, 35, 0, 5, 5, 2);
    wait_idle("traffic with program failures");
    drain_exceptions(seen, overflow);
    $display("program_fail_stripe: %0d plane program failures injected, %0d program-failure exceptions",
             prog_fail_log.size(), count_code(seen, ExcProgramFail));
    if (prog_fail_log.size() == 0) tb_error("program_fail_stripe: no program failure was injected");
    foreach (prog_fail_log[i]) begin
      bit found = 0;
      foreach (seen[k]) if (seen[k][31:28] == ExcProgramFail && seen[k][27:0] == prog_fail_log[i][27:0]) found = 1;
      if (!found && !overflow)
        tb_error($sformatf("program_fail_stripe: no exception for the program failure on die %0d block %0d page %0d",
                           prog_fail_log[i][27:22], prog_fail_log[i][21:10], prog_fail_log[i][9:0]));
    end
  endtask

  // Injected erase failures: exception, bad-block table row, block never used again
  task automatic test_erase_fail();
    logic [31:0] seen[$];
    bit overflow = 0;
    longint unsigned failed_erases;
    bring_up();
    exc_handler_on = 1;
    drain_exceptions(seen, overflow);
    fill_all();
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      if (i % 3 == 0) u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(32);
      if (i % 2000 == 1999) drain_exceptions(seen, overflow);
    end
    wait_idle("traffic with erase failures");
    drain_exceptions(seen, overflow);
    $display("erase_fail: %0d plane erase failures injected, %0d erase-failure exceptions, %0d erases",
             erase_fail_log.size(), count_code(seen, ExcEraseFail), st_erases);
    if (erase_fail_log.size() == 0) tb_error("erase_fail: no erase failure was injected");
    if (overflow) tb_error("erase_fail: the exception queue overflowed although the handler popped it at every interrupt");
    read_stat(StatEraseFails, failed_erases);
    if (failed_erases != u_flash.erase_fail_ops.size())
      tb_error($sformatf("erase_fail: %0d failed erases counted (counter 25), the dies failed %0d", failed_erases,
                         u_flash.erase_fail_ops.size()));
    if (count_code(seen, ExcEraseFail) != u_flash.erase_fail_ops.size())
      tb_error($sformatf("erase_fail: %0d erase-failure exceptions for %0d failed erases", count_code(seen, ExcEraseFail),
                         u_flash.erase_fail_ops.size()));
    foreach (seen[k])
      if (seen[k][31:28] != ExcEraseFail) tb_error($sformatf("erase_fail: unexpected exception 0x%h", seen[k]));
    foreach (erase_fail_log[i]) begin
      bit found = 0;
      int unsigned die = erase_fail_log[i][27:22];
      int unsigned blk = erase_fail_log[i][21:10];
      int unsigned plane = erase_fail_log[i][29:28];
      logic [255:0] row = u_dram.peek(BbtBase + 64'(blk) * 32);
      foreach (seen[k]) if (seen[k][31:28] == ExcEraseFail && seen[k][27:0] == erase_fail_log[i][27:0]) found = 1;
      if (!found) tb_error($sformatf("erase_fail: no exception for the erase failure of die %0d block %0d", die, blk));
      if (!row[die*4+plane])
        tb_error($sformatf("erase_fail: bad-block table row %0d has no bit for die %0d plane %0d", blk, die, plane));
    end
    foreach (seen[k]) begin
      bit found = 0;
      foreach (erase_fail_log[i]) if (seen[k][27:0] == erase_fail_log[i][27:0]) found = 1;
      if (seen[k][31:28] == ExcEraseFail && !found)
        tb_error($sformatf("erase_fail: exception 0x%h names no failed erase", seen[k]));
    end
  endtask

  // Injected uncorrectable units met by host reads and by GC
  task automatic test_uncorrectable_read();
    logic [31:0] seen[$];
    bit overflow = 0;
    int unsigned lost[$];
    bring_up();
    drain_exceptions(seen, overflow);
    fill_all();
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(32);
      if (i % 500 == 499) drain_exceptions(seen, overflow);
    end
    u_host.push_flush();
    wait_idle("traffic with uncorrectable units");
    drain_exceptions(seen, overflow);
    // LBAs whose latest data was lost under a GC read must read UNCORRECTABLE
    foreach (gc_uncorr_tag[l]) begin
      if (ref_current_mapped(l) && ref_current_value(l) == gc_uncorr_tag[l]) begin
        lost.push_back(l);
        u_host.push_read(l);
      end
    end
    wait_idle("reads of LBAs lost under GC");
    drain_exceptions(seen, overflow);
    $display("uncorrectable_read: %0d reads completed UNCORRECTABLE, %0d host-read and %0d GC exceptions, %0d LBAs lost under GC reads, overflow %0b",
             u_host.status_count[StatusUncorrectable], count_code(seen, ExcUncorrectable),
             count_code(seen, ExcGcUncorrect), lost.size(), overflow);
    foreach (lost[i]) begin
      bit found = 0;
      if (!u_host.last_read_status.exists(lost[i]) || u_host.last_read_status[lost[i]] != StatusUncorrectable)
        tb_error($sformatf("uncorrectable_read: LBA 0x%h lost under a GC read did not read UNCORRECTABLE", lost[i]));
      foreach (seen[k]) if (seen[k][31:28] == ExcGcUncorrect && seen[k][27:0] == lost[i][27:0]) found = 1;
      if (!found && !overflow)
        tb_error($sformatf("uncorrectable_read: no GC exception names LBA 0x%h", lost[i]));
    end
    foreach (seen[k]) begin
      if (seen[k][31:28] == ExcUncorrectable && !u_host.uncorr_tags.exists(seen[k][15:0]))
        tb_error($sformatf("uncorrectable_read: exception 0x%h names a tag that never completed UNCORRECTABLE", seen[k]));
      if (seen[k][31:28] == ExcGcUncorrect && !gc_uncorr_tag.exists(seen[k][27:0]))
        tb_error($sformatf("uncorrectable_read: exception 0x%h names an LBA that GC did not read uncorrectable", seen[k]));
    end
    if (u_host.status_count[StatusUncorrectable] == 0) tb_error("uncorrectable_read: no read completed UNCORRECTABLE");
    if (count_code(seen, ExcUncorrectable) == 0 && !overflow)
      tb_error("uncorrectable_read: no exception for an uncorrectable host read");
    if (gc_uncorr_tag.num() == 0) tb_error("uncorrectable_read: GC met no uncorrectable unit");
  endtask

  // Valid counters per superblock against the read-back map
  task automatic test_counts_vs_map();
    logic [31:0] st;
    int unsigned per_sb[int unsigned];
    int unsigned compared = 0, open_seen = 0;
    bit gc_idle;
    longint unsigned total = 0;
    longint unsigned start;
    bring_up();
    fill_all();
    for (int i = 0; i < int'(num_cmds); i++) begin
      u_host.push_write($urandom_range(geo_lba_count - 1));
      if (i % 8 == 0) u_host.push_trim($urandom_range(geo_lba_count - 2), 1);
      feed(64);
    end
    u_host.push_flush();
    wait_idle("overwrite");
    // quiesce: GC idle, then the last die-pages programmed
    wait_gc_idle(gc_idle);
    u_host.push_flush();
    wait_idle("quiesce flush");
    wait_cycles(4 * u_flash.t_prog + 2000);
    u_host.readback_mode = 1;
    ref_readback_reset();
    u_host.lba_ppa.delete();
    u_host.readback_hits = 0;
    u_host.readback_flash = 0;
    for (int unsigned l = 0; l < geo_lba_count; l++) begin
      u_host.push_read(l);
      feed(256);
    end
    wait_idle("map read-back");
    u_host.readback_mode = 0;
    foreach (u_host.lba_ppa[l]) begin
      ppa_fields_t f = u_host.lba_ppa[l];
      if (!per_sb.exists(f.block)) per_sb[f.block] = 0;
      per_sb[f.block]++;
    end
`ifdef HSW_TB_COUNTERS
    for (int unsigned sb = 0; sb < geo_blocks; sb++) begin
      int unsigned expect_n = per_sb.exists(sb) ? per_sb[sb] : 0;
      int unsigned count = 0;
      bit is_open = 0;
      for (int i = 0; i < $size(u_dut.u_valid.open_sb_q); i++) begin
        if (u_dut.u_valid.open_valid_q[i] && u_dut.u_valid.open_sb_q[i] == sb) begin
          is_open = 1;
          count = int'(u_dut.u_valid.open_count_q[i]);
        end
      end
      if (!is_open) count = int'(u_dut.u_valid.u_count_ram.g_array.mem_q[sb]);
      compared++;
      total += count;
      if (is_open) open_seen++;
      // buffer hits hide their PPA, and only units of open superblocks can still be staged
      if (is_open ? (count < expect_n || count > expect_n + u_host.readback_hits) : count != expect_n)
        tb_error($sformatf("counts_vs_map: superblock %0d (%s) counts %0d valid units, read-back finds %0d LBAs there (%0d buffer hits)",
                           sb, is_open ? "open" : "closed", count, expect_n, u_host.readback_hits));
    end
    if (total < u_host.lba_ppa.num() || total > u_host.lba_ppa.num() + u_host.readback_hits)
      tb_error($sformatf("counts_vs_map: the counters sum to %0d valid units for %0d LBAs read from flash", total,
                         u_host.lba_ppa.num()));
`else
    tb_error("counts_vs_map: built without HSW_TB_COUNTERS, so the valid counters cannot be read");
`endif
    $display("counts_vs_map: %0d superblocks compared (%0d open), counters sum to %0d, %0d LBAs read from flash, %0d buffer hits",
             compared, open_seen, total, u_host.lba_ppa.num(), u_host.readback_hits);
    u_host.readback_flash = 0;
  endtask

  `include "hsw_tb_tests_wm.svh"

  // ---------------------------------------------------------------------------
  // Power-cut tests
  `include "hsw_tb_tests_power.svh"

  `include "hsw_tb_tests_ckpt.svh"

  `include "hsw_tb_tests_anchor.svh"

  // ---------------------------------------------------------------------------
  // Program-failure tests
  `include "hsw_tb_tests_fail.svh"

  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("channels=%d", geo_channels));
    void'($value$plusargs("dies=%d", geo_dies_per_channel));
    void'($value$plusargs("blocks=%d", geo_blocks));
    void'($value$plusargs("pages=%d", geo_pages));
    void'($value$plusargs("lba_count=%d", geo_lba_count));
    void'($value$plusargs("op=%d", op_pct));
    void'($value$plusargs("cmds=%d", num_cmds));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("bad_blocks=%d", bad_blocks));
    void'($value$plusargs("bb_seed=%d", bb_seed));
    void'($value$plusargs("cost_benefit=%d", cost_benefit));
    void'($value$plusargs("wm_start=%h", wm_start));
    void'($value$plusargs("wm_urgent=%h", wm_urgent));
    void'($value$plusargs("wm_reserve=%d", wm_reserve));
    void'($value$plusargs("gc_bufs=%d", gc_buf_count));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("error_limit=%d", error_limit));
    void'($value$plusargs("heartbeat=%d", heartbeat));
    void'($value$plusargs("gc_read_delay=%d", gc_read_delay));
    void'($value$plusargs("wear_spread=%d", wear_spread));
    void'($value$plusargs("force_gap=%d", force_gap));
    void'($value$plusargs("refresh_reads=%d", refresh_reads));
    if ($test$plusargs("skip_final")) skip_final = 1;
    if ($test$plusargs("reset_check")) in_reset_check = 1;
    choose_bad_blocks();
    $display("test %s", test_name);

    rst_ni = 1'b0;
    repeat (10) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    last_progress = cycle;

    case (test_name)
      "smoke": test_smoke();
      "write_read_overwrite": test_write_read_overwrite();
      "buffered_read": test_buffered_read();
      "random_mix": test_random_mix();
      "trim_large": test_trim_large();
      "flush_fua": test_flush_fua();
      "gc_steady": test_gc_steady();
      "reset_mid_traffic": test_reset_mid_traffic();
      "read_latency_gc": test_read_latency_gc();
      "map_throughput": test_map_throughput();
      "read_no_starve": test_read_no_starve();
      "one_die_buffered": test_buffered_read();
      "gc_buffer_hit": test_gc_buffer_hit();
      "erase_waits_read": test_erase_waits_read();
      "gc_overwrite_race": test_gc_overwrite_race();
      "urgent_reads": test_urgent_reads();
      "program_fail_stripe": test_program_fail_stripe();
      "erase_fail": test_erase_fail();
      "uncorrectable_read": test_uncorrectable_read();
      "counts_vs_map": test_counts_vs_map();
      "ckpt_traffic": test_ckpt_traffic();
      "map_throughput_ckpt": test_map_throughput_ckpt();
      "ckpt_request_not_ready": test_ckpt_request_not_ready();
      "power_replay_one_die": test_power_replay_one_die();
      "format_cut_anchor": test_format_cut_anchor();
      "power_format_anchor_switch": test_power_format_anchor_switch();
      "ckpt_release_queued": test_ckpt_release_queued();
      "anchor_fail_cut": test_anchor_fail_cut();
      "power_random_gc", "power_footer_gap", "power_anchor_before", "power_anchor_after", "power_rebuild_cut",
      "power_trim_ckpt", "power_sb_across_c", "power_skew_footer", "power_skew_fua", "power_seq_high",
      "power_gc_uncorr", "power_gc_buffers", "reset_rebuild_exact", "power_format_cut": run_power_test(test_name);
      "power_prog_fail", "power_cex_unc_journal", "power_cex_trim_record_flush", "power_header_links", "power_chain_gap":
        run_power_test(test_name);
      "power_many_superblocks", "power_stale_header", "power_anchor_fail", "power_record_parts", "power_ckpt_duplicate",
      "power_erase_counts", "power_format_cut_mid", "power_retired_open", "ckpt_anchor_plane_dead",
      "format_journal_units", "rebuild_start_ready", "format_seq_init_high": run_review_test(test_name);
      "wear_level": test_wear_level();
      "refresh": test_refresh();
      "stats_exceptions": test_stats_exceptions();
      "dram_error": test_stats_exceptions();
      "format_twice": test_format_twice();
      "stats_throttle": test_stats_throttle();
      "power_erase_fail", "power_fail_footer", "power_fail_system", "power_fail_flush_trim", "power_fail_soak",
      "format_in_flight": run_fail_test(test_name);
      "flat_throughput": test_flat_throughput();
      "trim_urgent": test_trim_urgent();
      "map_throughput_gc", "map_throughput_gc_full": test_map_throughput_gc();
      "fail_later_pages", "fail_gc_program", "fail_flush_waits", "fail_overwrite_trim", "fail_footer", "fail_pad",
      "fail_system", "fail_die_block", "fail_soak": run_fail_test(test_name);
      "retire_no_footer", "retire_erase_journal", "retire_footer_cut", "retire_anchor_cuts",
      "retire_bad_cut":
        run_retire_test(test_name);
      "power_erase_counts_exact", "power_format_anchor", "power_bad_blocks", "power_anchor_series":
        run_durability_test(test_name);
      "review_format_buffered", "review_format_anchor", "review_erase_count_rebuilds", "review_journal_retry",
      "review_footer_retired_plane", "review_rebuild_base", "review_ckpt_same_c",
      "review_footer_erase_fail", "review_format_after_failed_rebuild", "review_format_drain_fail":
        run_review_triage_test(test_name);
      "regs_access": test_regs_access();
      "write_no_credit": test_write_no_credit();
      "status_after_reset": test_status_after_reset();
      "journal_serials": test_journal_serials();
      "journal_flush_empty_unit": test_journal_flush_empty_unit();
      "victim_choice", "refresh_series", "rebuild_start_ckpt": run_moved_test(test_name);
      "copy_done_stray_after_reset", "stats_accept_table_full": run_port_counts_test(test_name);
      "wide_traffic": test_wide_traffic();
      "settings_latch_geometry": test_settings_latch_geometry();
      "journal_one_unit_rebuild": test_journal_one_unit_rebuild();
      "gc_pool": test_gc_pool();
      "format_refused_keeps_ctrl", "format_ignored_keeps_ctrl", "settings_while_disabled", "stats_count_at_accept",
      "urgent_idle_exit_small", "format_geometry_too_small", "format_geometry_smallest":
        run_config_test(test_name);
      "journal_ring": test_journal_ring();
      "copy_done_across_reset": test_copy_done_across_reset();
      "rebuild_ckpt_copy_bad_data": test_rebuild_ckpt_copy_bad_data();
      "urgent_idle_exit": test_urgent_idle_exit();
      "reserve_soak": test_reserve_soak();
      "idle_settle": test_idle_settle();
      "urgent_traffic_exit": test_urgent_traffic_exit();
      "geo_bound": test_geo_bound();
      "later_bbt_drain_fail", "later_rebuild_geometry", "later_idle_before_format", "later_format_base_align",
      "later_wm_run_time", "later_refresh_split_reads", "later_journal_slots":
        run_later_test(test_name);
      "dry_stop_trim_resume": test_dry_stop_trim_resume();
      "dry_stop_host_writes": test_dry_stop_host_writes();
      "dry_stop_wear": test_dry_stop_wear();
      "headroom_full_victim", "headroom_retire_journal", "headroom_journal_floor", "headroom_reserve_limit":
        run_headroom_test(test_name);
      "trimwait": run_trimwait_test(test_name);
      "recfill": run_recfill_test(test_name);
      "sysbound": run_sysbound_test(test_name);
      "rplread_landing", "rplread_discard", "rplread_held", "rplread_random": run_rplread_test(test_name);
      "flushstorm": test_flushstorm();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    // the end checks run after an earlier error too, so that a listed failure cannot hide a data error behind it
    if (!skip_final) final_checks();
    // a missed target fails the test once the data checks have run
    if (target_missed != "") tb_error(target_missed);
    finish_test();
  end

  // Included after the processes above so that their random streams stay as they were
  `include "hsw_tb_tests_wear.svh"

  // ---------------------------------------------------------------------------
  // Retirement tests of the failure handling
  `include "hsw_tb_tests_retire.svh"

  // ---------------------------------------------------------------------------
  // Power-cut tests of erase counts, anchor switches, factory-bad blocks and anchor cuts
  `include "hsw_tb_tests_durability.svh"

  // ---------------------------------------------------------------------------
  // Cases of the format and rebuild reviews
  `include "hsw_tb_tests_review.svh"

  // ---------------------------------------------------------------------------
  // Cases taken over from unit benches
  `include "hsw_tb_tests_units.svh"
  `include "hsw_tb_tests_victim.svh"
  `include "hsw_tb_tests_port_counts.svh"

  `include "hsw_tb_tests_wide.svh"

  // ---------------------------------------------------------------------------
  // Settings and the journal ring
  `include "hsw_tb_tests_settings.svh"
  `include "hsw_tb_tests_gc_pool.svh"

  // ---------------------------------------------------------------------------
  // Register file, statistics and urgent GC on an idle small drive
  `include "hsw_tb_tests_config.svh"
  `include "hsw_tb_tests_restart.svh"
  `include "hsw_tb_tests_urgent.svh"
  `include "hsw_tb_tests_idle.svh"

  // ---------------------------------------------------------------------------
  // Reserve soak under urgent GC pressure
  `include "hsw_tb_tests_reserve.svh"

  // ---------------------------------------------------------------------------
  // FORMAT at the bounds of the geometry registers
  `include "hsw_tb_tests_geometry.svh"

  // ---------------------------------------------------------------------------
  // Settings written for a later format or rebuild
  `include "hsw_tb_tests_later.svh"

  // ---------------------------------------------------------------------------
  // GC with nothing to collect
  `include "hsw_tb_tests_dry.svh"

  // ---------------------------------------------------------------------------
  // Headroom above the reserve: full forced victims, retirement records at the host floor, the reserve's limit
  `include "hsw_tb_tests_headroom.svh"

  // Rebuild has loaded the checkpoint's bad-block table once its header walk starts
  always @(posedge clk_i)
    if (rst_ni && u_dut.u_rebuild.u_seq.state_q == hsw_rebuild_pkg::StHeaderWalk && u_flash.bbt_undecided.num() != 0)
      u_flash.resolve_bbt(64'(BbtBase));

  // ---------------------------------------------------------------------------
  // A trim waiting for journal room at the host floor over the victim's LBAs
  `include "hsw_tb_tests_trimwait.svh"

  // ---------------------------------------------------------------------------
  // Erase records behind padded journal units and a checkpoint at the host floor
  `include "hsw_tb_tests_recfill.svh"

  // ---------------------------------------------------------------------------
  // Closed system superblocks under frequent flushes at 7% OP
  `include "hsw_tb_tests_sysbound.svh"

  // ---------------------------------------------------------------------------
  // READs of units re-placed after a program failure
  `include "hsw_tb_tests_rplread.svh"

  // ---------------------------------------------------------------------------
  // Closed system-stream superblocks against the capacity rule
  `include "hsw_tb_sysmon.svh"

  // ---------------------------------------------------------------------------
  // Flush storms at the host floor with checkpoint requests
  `include "hsw_tb_tests_flushstorm.svh"

endmodule
