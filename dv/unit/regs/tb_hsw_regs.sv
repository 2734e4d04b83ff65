// Testbench of hsw_regs: register map from the C header, statistics, exception queue and format control over APB
//
// Every task leaves an idle cycle after its last drive, because the Verilator version in use drops the second of two
// nonblocking writes to one signal in the same time step after a timing control.
module tb_hsw_regs;
  import hsw_pkg::*;

  import "DPI-C" function int hsw_dpi_reg_count();
  import "DPI-C" function int hsw_dpi_reg_offset(int i);
  import "DPI-C" function int hsw_dpi_reg_reset(int i);
  import "DPI-C" function int hsw_dpi_reg_rw_mask(int i);
  import "DPI-C" function int hsw_dpi_reg_kind(int i);
  import "DPI-C" function int hsw_dpi_const(string name);

  localparam int KindRw = 0;
  localparam int KindRo = 1;
  localparam int KindLive = 2;
  localparam int KindWo = 3;
  localparam int MaxCycles = 400000;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  cfg_t cfg;
  logic format_start;
  logic format_busy;
  logic block_ready;
  logic gc_active;
  logic gc_urgent;
  logic throttle;
  logic [FreeCountWidth-1:0] free_count;
  logic [FreeCountWidth-1:0] free_min;
  seq_t seq_cur;
  seq_t host_durable;
  stat_inc_t stat;
  logic [ExcSources-2:0] exc_valid;
  exc_t [ExcSources-2:0] exc;
  logic irq;
  logic ckpt_request;
  logic ckpt_busy;
  logic [15:0] ckpt_count;
  seq_t last_c;
  logic [31:0] anchor_gen;
  logic rebuild_start;
  logic rebuild_done;
  logic rebuild_fail;
  logic [3:0] rebuild_info;

  hsw_regs dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (3'b000),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .cfg_o         (cfg),
      .wear_cfg_o    (),
      .erase_range_i ('0),
      .format_start_o(format_start),
      .format_busy_i (format_busy),
      .ready_o       (block_ready),
      .gc_active_i   (gc_active),
      .gc_urgent_i   (gc_urgent),
      .throttle_i    (throttle),
      .free_count_i  (free_count),
      .free_min_i    (free_min),
      .seq_cur_i     (seq_cur),
      .host_durable_i(host_durable),
      .stat_i        (stat),
      .exc_valid_i   (exc_valid),
      .exc_i         (exc),
      .irq_o         (irq),
      .ckpt_request_o (ckpt_request),
      .ckpt_busy_i    (ckpt_busy),
      .ckpt_count_i   (ckpt_count),
      .last_c_i       (last_c),
      .anchor_gen_i   (anchor_gen),
      .rebuild_start_o(rebuild_start),
      .rebuild_done_i (rebuild_done),
      .rebuild_fail_i (rebuild_fail),
      .rebuild_info_i (rebuild_info),
      .wm_cfg_o       (),
      .wm_status_i    ('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int format_starts;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  function automatic int hdr(string name);
    int value;
    value = hsw_dpi_const(name);
    if (value == -1) $fatal(1, "header constant %s missing", name);
    return value;
  endfunction

  always @(posedge clk) if (format_start) format_starts++;

  int ckpt_requests;
  int rebuild_starts;
  always @(posedge clk) if (ckpt_request) ckpt_requests++;
  always @(posedge clk) if (rebuild_start) rebuild_starts++;

  // ---------------------------------------------------------------------------
  // APB master

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           output logic err);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= strb;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (!pready) fail("pready low");
    err = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic err);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= addr;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (!pready) fail("pready low");
    data = prdata;
    err  = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic err;
    apb_write(addr, data, strb, err);
    if (err) fail($sformatf("PSLVERR on write to %h", addr));
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("PSLVERR on read of %h", addr));
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected)
      fail($sformatf("%s: %h reads %h, expected %h", what, addr, data, expected));
  endtask

  function automatic bit is_mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    for (int i = 0; i < hsw_dpi_reg_count(); i++) if (addr == 12'(hsw_dpi_reg_offset(i))) return 1;
    return (addr >= 12'(hdr(
        "STAT_BASE_OFFSET"
    ))) && (addr < 12'(hdr(
        "STAT_BASE_OFFSET"
    ) + hdr(
        "STAT_STRIDE"
    ) * hdr(
        "STAT_COUNT"
    )));
  endfunction

  // ---------------------------------------------------------------------------
  // Checks

  task automatic check_reset_values(string when);
    for (int i = 0; i < hsw_dpi_reg_count(); i++) begin
      if (hsw_dpi_reg_kind(i) != KindWo) begin
        expect_read(12'(hsw_dpi_reg_offset(i)), 32'(hsw_dpi_reg_reset(i)), {"reset value ", when});
      end
    end
    for (int s = 0; s < hdr("STAT_COUNT"); s++) begin
      expect_read(12'(hdr("STAT_BASE_OFFSET") + hdr("STAT_STRIDE") * s), 0, "statistic reset");
      expect_read(12'(hdr("STAT_BASE_OFFSET") + hdr("STAT_STRIDE") * s + 4), 0, "statistic reset");
    end
    if (irq) fail("irq after reset");
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb,
                                        logic [31:0] mask);
    logic [31:0] v;
    for (int b = 0; b < 4; b++) v[b*8+:8] = strb[b] ? data[b*8+:8] : old_value[b*8+:8];
    return v & mask;
  endfunction

  task automatic check_rw();
    int ctrl;
    ctrl = hdr("CTRL_OFFSET");
    for (int i = 0; i < hsw_dpi_reg_count(); i++) begin
      logic [11:0] addr;
      logic [31:0] mask;
      logic [31:0] value;
      logic [31:0] prior;
      addr = 12'(hsw_dpi_reg_offset(i));
      mask = 32'(hsw_dpi_reg_rw_mask(i));
      rd(addr, prior);
      if (hsw_dpi_reg_kind(i) == KindRw) begin
        // FORMAT would start a format, so CTRL writes keep it clear
        logic [31:0] safe;
        safe = (addr == 12'(ctrl)) ? ~32'(hdr("CTRL_FORMAT_MASK")) : '1;
        wr(addr, '1 & safe);
        expect_read(addr, mask, "all ones");
        wr(addr, '0);
        expect_read(addr, 0, "all zeros");
        value = 0;
        repeat (8) begin
          logic [31:0] data;
          logic [ 3:0] strb;
          data = $urandom & safe;
          strb = 4'($urandom);
          wr(addr, data, strb);
          value = merge(value, data, strb, mask);
          expect_read(addr, value, "byte strobes");
        end
        wr(addr, prior);
      end else if (hsw_dpi_reg_kind(i) == KindRo) begin
        wr(addr, ~prior);
        expect_read(addr, prior, "read-only write ignored");
      end
    end
  endtask

  task automatic check_cfg();
    wr(12'(hdr("GEO_CH_DIE_OFFSET")), 32'h0000_0035);
    wr(12'(hdr("GEO_BLOCKS_OFFSET")), 32'd777);
    wr(12'(hdr("GEO_PAGES_OFFSET")), 32'd129);
    wr(12'h01C, 32'h1234_5678);
    wr(12'h020, 32'hAABB_CCC0);
    wr(12'h024, 32'h0000_0012);
    wr(12'h028, 32'h1111_0000);
    wr(12'h02C, 32'h0000_0034);
    wr(12'h030, 32'h2222_0000);
    wr(12'h034, 32'h0000_0056);
    wr(12'h038, 32'h0000_4000);
    wr(12'(hdr("GC_BUF_COUNT_OFFSET")), 32'd200);
    wr(12'h040, 32'h0011_000A);
    wr(12'h044, 32'h0009_0005);
    wr(12'h048, 32'h0000_0003);
    wr(12'(hdr("CTRL_OFFSET")), 32'(hdr("CTRL_COST_BENEFIT_MASK")));
    if (cfg.channels != 4'd5 || cfg.dies_per_channel != 4'd3 || cfg.blocks_per_plane != 13'd777 ||
        cfg.pages_per_block != 11'd129 || cfg.lba_count != 32'h1234_5678 || cfg.map_base != 40'h12_AABB_CCC0 ||
        cfg.bitmap_base != 40'h34_1111_0000 || cfg.bbt_base != 40'h56_2222_0000 || cfg.gc_buf_base != 32'h4000 ||
        cfg.gc_buf_count != 9'd200 || cfg.wm_start_on != 13'd10 || cfg.wm_start_off != 13'd17 ||
        cfg.wm_urgent_on != 13'd5 || cfg.wm_urgent_off != 13'd9 || cfg.wm_reserve != 13'd3 ||
        !cfg.victim_cost_benefit || cfg.enable)
      fail("cfg_o does not follow the registers");
  endtask

  task automatic check_pslverr();
    logic [31:0] data;
    logic err;
    for (int n = 0; n < 300; n++) begin
      logic [11:0] addr;
      addr = (n < 64) ? 12'(n) : 12'($urandom);
      if (n % 2 == 0) begin
        apb_read(addr, data, err);
        if (err !== !is_mapped(addr)) fail($sformatf("read of %h: PSLVERR %b", addr, err));
        if (err && data !== 0) fail($sformatf("read of %h with error returns %h", addr, data));
      end else if (!(addr == 12'(hdr(
              "CTRL_OFFSET"
          ))) && !(addr == 12'(hdr(
              "EXC_POP_OFFSET"
          )))) begin
        apb_write(addr, 32'h0, 4'hF, err);
        if (err !== !is_mapped(addr)) fail($sformatf("write of %h: PSLVERR %b", addr, err));
      end
    end
  endtask

  task automatic check_live_inputs();
    gc_active = 1'b1;
    gc_urgent = 1'b0;
    throttle = 1'b1;
    free_count = 13'h0ABC;
    free_min = 13'h0123;
    seq_cur = 64'h0123_4567_89AB_CDEF;
    host_durable = 64'hFEDC_BA98_7654_3210;
    expect_read(12'(hdr("STATUS_OFFSET")), 32'(hdr("STATUS_GC_ACTIVE_MASK")), "throttle before ready");
    gc_active = 1'b0;
    gc_urgent = 1'b1;
    throttle  = 1'b0;
    expect_read(12'(hdr("STATUS_OFFSET")), 32'(hdr("STATUS_GC_URGENT_MASK")), "status inputs");
    expect_read(12'(hdr("FREE_COUNT_OFFSET")), (32'h0123 << hdr("FREE_COUNT_MIN_SHIFT")) | 32'h0ABC,
                "free count");
    expect_read(12'(hdr("SEQ_LO_OFFSET")), 32'h89AB_CDEF, "sequence");
    expect_read(12'(hdr("SEQ_HI_OFFSET")), 32'h0123_4567, "sequence");
    expect_read(12'(hdr("HOST_DURABLE_LO_OFFSET")), 32'h7654_3210, "host durable");
    expect_read(12'(hdr("HOST_DURABLE_HI_OFFSET")), 32'hFEDC_BA98, "host durable");
    gc_urgent = 1'b0;
    free_count = '0;
    free_min = '0;
    seq_cur = '0;
    host_durable = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Statistics

  longint unsigned stat_model[NumStats];
  bit stat_run;

  always @(posedge clk) begin
    if (!rst_n || format_start) begin
      for (int s = 0; s < NumStats; s++) stat_model[s] <= 0;
    end else begin
      for (int s = 0; s < NumStats; s++) stat_model[s] <= stat_model[s] + longint'(stat[s]);
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NumStats; s++) stat[s] <= stat_run ? StatIncWidth'($urandom) : '0;
  end

  // Reads LO and HI of a counter with increments still running; the pair is the value at the LO read
  task automatic read_counter(int s, output longint unsigned value, output longint unsigned model);
    logic [31:0] lo;
    logic [31:0] hi;
    logic err;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= 12'(hdr("STAT_BASE_OFFSET") + hdr("STAT_STRIDE") * s);
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    lo = prdata;
    model = stat_model[s];
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat ($urandom_range(1, 5)) @(posedge clk);
    apb_read(12'(hdr("STAT_BASE_OFFSET") + hdr("STAT_STRIDE") * s + 4), hi, err);
    if (err) fail("PSLVERR on statistic");
    value = {hi, lo};
  endtask

  task automatic check_stats();
    longint unsigned value;
    longint unsigned model;
    stat_run = 1;
    repeat (500) @(posedge clk);
    for (int n = 0; n < 48; n++) begin
      int s;
      s = $urandom_range(0, NumStats - 1);
      read_counter(s, value, model);
      if (value != model) fail($sformatf("statistic %0d reads %0d, expected %0d", s, value, model));
    end

    // Carry into the high word: start counter 6 just below a wrap
    // Deposit between edges so that no register update is pending
    stat_run = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    dut.u_stats.low_q[6] = 32'hFFFF_FFF0;
    stat_model[6] = 64'h0000_0000_FFFF_FFF0;
    stat_run = 1;
    repeat (10) @(posedge clk);
    for (int n = 0; n < 8; n++) begin
      read_counter(6, value, model);
      if (value != model)
        fail($sformatf("statistic 6 across the wrap reads %h, expected %h", value, model));
    end
    if (model < 64'h1_0000_0000) fail("statistic 6 did not wrap");

    // A FORMAT starts every counter again from 0
    set_geometry(2, 2, 64, 64, 128);
    try_format(1, 3);
    read_counter(6, value, model);
    if (value != model || value >= 64'h1_0000_0000)
      fail($sformatf("statistic 6 reads %h after a format, expected %h", value, model));
    for (int n = 0; n < 16; n++) begin
      int s;
      s = $urandom_range(0, NumStats - 1);
      read_counter(s, value, model);
      if (value != model) fail($sformatf("statistic %0d reads %0d after a format, expected %0d", s, value, model));
    end
    stat_run = 0;
    repeat (3) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Exceptions

  exc_t exc_model[$];
  bit exc_overflow_model;
  int unsigned exc_dropped_model;

  task automatic model_push(exc_t e);
    if (exc_model.size() < hdr("EXC_QUEUE_DEPTH")) exc_model.push_back(e);
    else begin
      exc_overflow_model = 1;
      if (exc_dropped_model < 255) exc_dropped_model++;
    end
  endtask

  // One cycle of random exception lanes
  task automatic fire_exceptions(int pct);
    exc_t lane[ExcSources-1];
    logic [ExcSources-2:0] valid;
    for (int l = 0; l < ExcSources - 1; l++) begin
      valid[l] = $urandom_range(0, 99) < pct;
      lane[l].code = exc_code_e'($urandom_range(2, 7));
      lane[l].info = 28'($urandom);
      exc[l] <= lane[l];
    end
    exc_valid <= valid;
    @(posedge clk);
    exc_valid <= '0;
    @(posedge clk);
    for (int l = 0; l < ExcSources - 1; l++) if (valid[l]) model_push(lane[l]);
  endtask

  task automatic check_exc_state(string when);
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] expected;
    rd(12'(hdr("EXC_STATUS_OFFSET")), status);
    expected = 32'(exc_model.size()) |
        (exc_overflow_model ? 32'(hdr("EXC_STATUS_OVERFLOW_MASK")) : 0) |
        ((32'(exc_dropped_model) << hdr("EXC_STATUS_DROPPED_SHIFT")) & 32'(hdr("EXC_STATUS_DROPPED_MASK")));
    if (status !== expected)
      fail($sformatf("%s: EXC_STATUS %h, expected %h", when, status, expected));
    rd(12'(hdr("EXC_DATA_OFFSET")), data);
    expected = (exc_model.size() > 0) ? 32'(exc_model[0]) : 0;
    if (data !== expected) fail($sformatf("%s: EXC_DATA %h, expected %h", when, data, expected));
    if (irq !== (exc_model.size() > 0))
      fail($sformatf("%s: irq %b with %0d entries", when, irq, exc_model.size()));
  endtask

  task automatic pop_exception();
    wr(12'(hdr("EXC_POP_OFFSET")), $urandom);
    if (exc_model.size() > 0) void'(exc_model.pop_front());
    exc_overflow_model = 0;
    exc_dropped_model = 0;
  endtask

  task automatic check_exceptions();
    check_exc_state("empty");
    for (int round = 0; round < 40; round++) begin
      repeat ($urandom_range(0, 4)) fire_exceptions($urandom_range(10, 90));
      check_exc_state("after pushes");
      repeat ($urandom_range(
          0, 6
      )) begin
        pop_exception();
        check_exc_state("after pop");
      end
    end
    while (exc_model.size() > 0 || exc_overflow_model) begin
      pop_exception();
      check_exc_state("drain");
    end

    // Lanes firing while a pop is written land behind the popped head
    repeat (2) fire_exceptions(100);
    fork
      pop_exception();
      begin
        @(posedge clk);
        fire_exceptions(100);
      end
    join
    check_exc_state("pop beside pushes");
    while (exc_model.size() > 0 || exc_overflow_model) pop_exception();
    check_exc_state("drained");
  endtask

  // ---------------------------------------------------------------------------
  // Format

  task automatic set_geometry(int channels, int dies, int blocks, int pages, int gc_bufs);
    wr(12'(hdr("GEO_CH_DIE_OFFSET")), 32'((channels << hdr("GEO_CHANNELS_SHIFT")) | (dies << hdr(
       "GEO_DIES_SHIFT"))));
    wr(12'(hdr("GEO_BLOCKS_OFFSET")), 32'(blocks));
    wr(12'(hdr("GEO_PAGES_OFFSET")), 32'(pages));
    wr(12'(hdr("GC_BUF_COUNT_OFFSET")), 32'(gc_bufs));
  endtask

  task automatic try_format(bit legal, int busy_cycles);
    int starts;
    starts = format_starts;
    wr(12'(hdr("CTRL_OFFSET")), 32'(hdr("CTRL_FORMAT_MASK") | hdr("CTRL_ENABLE_MASK")));
    if (legal) begin
      repeat (2) @(posedge clk);
      if (format_starts != starts + 1) fail("no format start pulse");
      expect_read(12'(hdr("STATUS_OFFSET")), 32'(hdr("STATUS_FORMAT_BUSY_MASK")), "format busy");
      format_busy <= 1'b1;
      repeat (busy_cycles) @(posedge clk);
      expect_read(12'(hdr("STATUS_OFFSET")), 32'(hdr("STATUS_FORMAT_BUSY_MASK")),
                  "format still busy");
      if (block_ready) fail("ready during format");
      format_busy <= 1'b0;
      repeat (2) @(posedge clk);
      expect_read(12'(hdr("STATUS_OFFSET")), 32'(hdr("STATUS_READY_MASK")), "format done");
      if (!block_ready) fail("ready_o low after format with ENABLE set");
      throttle = 1'b1;
      expect_read(12'(hdr("STATUS_OFFSET")), 32'(hdr("STATUS_READY_MASK") | hdr("STATUS_THROTTLE_MASK")),
                  "throttle while ready");
      throttle = 1'b0;
      expect_read(12'(hdr("CTRL_OFFSET")), 32'(hdr("CTRL_ENABLE_MASK")), "FORMAT reads 0");
      wr(12'(hdr("CTRL_OFFSET")), 0);
      @(posedge clk);
      if (block_ready) fail("ready_o high with ENABLE clear");
    end else begin
      repeat (3) @(posedge clk);
      if (format_starts != starts) fail("format started with an illegal geometry");
      model_push('{code: exc_code_e'(hdr("EXC_CONFIG")), info: '0});
      check_exc_state("config error");
      pop_exception();
      wr(12'(hdr("CTRL_OFFSET")), 0);
    end
  endtask

  task automatic check_format();
    // One legal case per bound, then one step past each bound
    set_geometry(hdr("CHANNELS_MIN"), hdr("DIES_MAX"), hdr("BLOCKS_MIN"), hdr("PAGES_MAX"), hdr(
                 "GC_BUF_COUNT_MIN"));
    try_format(1, 5);
    set_geometry(hdr("CHANNELS_MAX"), hdr("DIES_MIN"), hdr("BLOCKS_MAX"), hdr("PAGES_MIN"), 511);
    try_format(1, 1);
    set_geometry(hdr("CHANNELS_MIN") - 1, 2, 64, 64, 128);
    try_format(0, 0);
    set_geometry(hdr("CHANNELS_MAX") + 1, 2, 64, 64, 128);
    try_format(0, 0);
    set_geometry(2, hdr("DIES_MIN") - 1, 64, 64, 128);
    try_format(0, 0);
    set_geometry(2, hdr("DIES_MAX") + 1, 64, 64, 128);
    try_format(0, 0);
    set_geometry(2, 2, hdr("BLOCKS_MIN") - 1, 64, 128);
    try_format(0, 0);
    set_geometry(2, 2, hdr("BLOCKS_MAX") + 1, 64, 128);
    try_format(0, 0);
    set_geometry(2, 2, 64, hdr("PAGES_MIN") - 1, 128);
    try_format(0, 0);
    set_geometry(2, 2, 64, hdr("PAGES_MAX") + 1, 128);
    try_format(0, 0);
    set_geometry(2, 2, 64, 64, hdr("GC_BUF_COUNT_MIN") - 1);
    try_format(0, 0);
    set_geometry(2, 2, 64, 64, 128);
    try_format(1, 20);

    // A journal of no units and a first sequence at or above 2^63 are refused like an illegal geometry
    wr(12'(hdr("JOURNAL_UNITS_OFFSET")), 0);
    try_format(0, 0);
    wr(12'(hdr("JOURNAL_UNITS_OFFSET")), 32'(hdr("JOURNAL_UNITS_RESET")));
    wr(12'(hdr("SEQ_INIT_HI_OFFSET")), 32'(hdr("SEQ_INIT_HI_LIMIT_MASK")));
    try_format(0, 0);
    wr(12'(hdr("SEQ_INIT_HI_OFFSET")), 32'(hdr("SEQ_INIT_HI_LIMIT_MASK")) - 1);
    try_format(1, 2);
    wr(12'(hdr("SEQ_INIT_HI_OFFSET")), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Checkpoint and rebuild control and status

  task automatic check_durability();
    int requests;
    int starts;
    int formats;
    int busy_cycles;
    logic [31:0] cycles;
    int ctrl;
    int rctrl;
    int rstatus;
    ctrl = hdr("CKPT_CTRL_OFFSET");
    rctrl = hdr("REBUILD_CTRL_OFFSET");
    rstatus = hdr("REBUILD_STATUS_OFFSET");

    // REQUEST pulses once and reads 0, PERIODIC holds
    requests = ckpt_requests;
    wr(12'(ctrl), 32'(hdr("CKPT_CTRL_REQUEST_MASK") | hdr("CKPT_CTRL_PERIODIC_MASK")));
    @(posedge clk);
    if (ckpt_requests != requests + 1) fail("CKPT_CTRL.REQUEST did not pulse once");
    if (!cfg.ckpt_periodic) fail("PERIODIC not in cfg_o");
    expect_read(12'(ctrl), 32'(hdr("CKPT_CTRL_PERIODIC_MASK")), "REQUEST reads 0");
    wr(12'(ctrl), 0);

    // Status inputs
    ckpt_busy = 1'b1;
    ckpt_count = 16'hBEEF;
    last_c = 64'h1122_3344_5566_7788;
    anchor_gen = 32'hCAFE_0001;
    expect_read(12'(hdr("CKPT_STATUS_OFFSET")), (32'hBEEF << hdr("CKPT_STATUS_COUNT_SHIFT")) | 32'h1, "ckpt status");
    expect_read(12'(hdr("LAST_C_LO_OFFSET")), 32'h5566_7788, "LAST_C");
    expect_read(12'(hdr("LAST_C_HI_OFFSET")), 32'h1122_3344, "LAST_C");
    expect_read(12'(hdr("ANCHOR_GEN_OFFSET")), 32'hCAFE_0001, "ANCHOR_GEN");

    // START is ignored while a checkpoint runs, and FORMAT is taken, since format resets the datapath first
    set_geometry(2, 2, 64, 64, 128);
    starts = rebuild_starts;
    wr(12'(rctrl), 32'(hdr("REBUILD_CTRL_START_MASK")));
    repeat (2) @(posedge clk);
    if (rebuild_starts != starts) fail("rebuild started during a checkpoint");
    check_exc_state("busy refusal");
    try_format(1, 3);
    ckpt_busy = 1'b0;
    ckpt_count = '0;
    last_c = '0;
    anchor_gen = '0;

    // START is ignored while the block is ready, and REBUILD_STATUS keeps its value
    wr(12'(hdr("CTRL_OFFSET")), 32'(hdr("CTRL_ENABLE_MASK")));
    starts = rebuild_starts;
    wr(12'(rctrl), 32'(hdr("REBUILD_CTRL_START_MASK")));
    repeat (2) @(posedge clk);
    if (rebuild_starts != starts) fail("rebuild started while the block was ready");
    expect_read(12'(rstatus), 0, "rebuild status after START while ready");
    if (!block_ready) fail("ready dropped by START while ready");
    check_exc_state("START while ready");

    // A reset leaves the block not ready, so START is taken again
    do_reset();
    set_geometry(2, 2, 64, 64, 128);
    wr(12'(hdr("CTRL_OFFSET")), 32'(hdr("CTRL_ENABLE_MASK")));

    // START with no journal units is a configuration error
    starts = rebuild_starts;
    wr(12'(hdr("JOURNAL_UNITS_OFFSET")), 0);
    wr(12'(rctrl), 32'(hdr("REBUILD_CTRL_START_MASK")));
    repeat (3) @(posedge clk);
    if (rebuild_starts != starts) fail("rebuild started with no journal units");
    model_push('{code: exc_code_e'(hdr("EXC_CONFIG")), info: '0});
    check_exc_state("rebuild config error, no journal units");
    pop_exception();
    wr(12'(hdr("JOURNAL_UNITS_OFFSET")), 32'(hdr("JOURNAL_UNITS_RESET")));

    // A rebuild that succeeds: BUSY, cycles counted, READY after DONE, FORMAT refused meanwhile
    starts = rebuild_starts;
    wr(12'(rctrl), 32'(hdr("REBUILD_CTRL_START_MASK")));
    repeat (2) @(posedge clk);
    if (rebuild_starts != starts + 1) fail("no rebuild start pulse");
    expect_read(12'(rctrl), 0, "START reads 0");
    expect_read(12'(rstatus), 32'(hdr("REBUILD_STATUS_BUSY_MASK")), "rebuild busy");
    if (block_ready) fail("ready during rebuild");
    formats = format_starts;
    wr(12'(hdr("CTRL_OFFSET")), 32'(hdr("CTRL_FORMAT_MASK") | hdr("CTRL_ENABLE_MASK")));
    repeat (2) @(posedge clk);
    if (format_starts != formats) fail("format started during rebuild");
    busy_cycles = $urandom_range(50, 300);
    repeat (busy_cycles) @(posedge clk);
    rebuild_done <= 1'b1;
    @(posedge clk);
    rebuild_done <= 1'b0;
    @(posedge clk);
    expect_read(12'(rstatus), 32'(hdr("REBUILD_STATUS_DONE_MASK")), "rebuild done");
    if (!block_ready) fail("ready low after rebuild");
    rd(12'(hdr("REBUILD_CYCLES_OFFSET")), cycles);
    if (int'(cycles) < busy_cycles || int'(cycles) > busy_cycles + 40)
      fail($sformatf("REBUILD_CYCLES %0d for a rebuild of about %0d cycles", cycles, busy_cycles));
    expect_read(12'(hdr("REBUILD_CYCLES_OFFSET")), cycles, "REBUILD_CYCLES holds after the rebuild");

    // A rebuild that fails: FAILED with info, the exception, READY stays low. A reset first, since START is ignored
    // while the block is ready.
    do_reset();
    set_geometry(2, 2, 64, 64, 128);
    wr(12'(rctrl), 32'(hdr("REBUILD_CTRL_START_MASK")));
    repeat (20) @(posedge clk);
    rebuild_fail <= 1'b1;
    rebuild_info <= 4'd2;
    @(posedge clk);
    rebuild_fail <= 1'b0;
    rebuild_info <= 4'd0;
    @(posedge clk);
    expect_read(12'(rstatus), 32'(hdr("REBUILD_STATUS_FAILED_MASK") | (2 << hdr("REBUILD_STATUS_INFO_SHIFT"))),
                "rebuild failed");
    if (block_ready) fail("ready after a failed rebuild");
    model_push('{code: exc_code_e'(hdr("EXC_REBUILD_FAIL")), info: 28'd2});
    check_exc_state("rebuild failure");
    pop_exception();

    // START with an illegal geometry is a configuration error
    starts = rebuild_starts;
    set_geometry(2, 2, 64, hdr("PAGES_MIN") - 1, 128);
    wr(12'(rctrl), 32'(hdr("REBUILD_CTRL_START_MASK")));
    repeat (3) @(posedge clk);
    if (rebuild_starts != starts) fail("rebuild started with an illegal geometry");
    model_push('{code: exc_code_e'(hdr("EXC_CONFIG")), info: '0});
    check_exc_state("rebuild config error");
    pop_exception();

    // FORMAT clears the rebuild status
    set_geometry(2, 2, 64, 64, 128);
    try_format(1, 3);
    expect_read(12'(rstatus), 0, "rebuild status after format");
  endtask

  // ---------------------------------------------------------------------------

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (pready) fail("pready high in reset");
    rst_n <= 1'b1;
    exc_model.delete();
    exc_overflow_model = 0;
    exc_dropped_model = 0;
    @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    format_starts = 0;
    stat_run = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    format_busy = 1'b0;
    gc_active = 1'b0;
    gc_urgent = 1'b0;
    throttle = 1'b0;
    free_count = '0;
    free_min = '0;
    seq_cur = '0;
    host_durable = '0;
    exc_valid = '0;
    exc = '0;
    exc_overflow_model = 0;
    exc_dropped_model = 0;
    ckpt_requests = 0;
    rebuild_starts = 0;
    ckpt_busy = 1'b0;
    ckpt_count = '0;
    last_c = '0;
    anchor_gen = '0;
    rebuild_done = 1'b0;
    rebuild_fail = 1'b0;
    rebuild_info = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    do_reset();

    check_reset_values("after reset");
    check_rw();
    check_pslverr();
    check_cfg();
    check_live_inputs();
    check_stats();
    check_exceptions();
    check_format();
    check_durability();

    // Reset in mid-traffic: counters running and exceptions queued
    stat_run = 1;
    repeat (4) fire_exceptions(80);
    wr(12'(hdr("GEO_BLOCKS_OFFSET")), 32'd99);
    stat_run = 0;
    do_reset();
    repeat (2) @(posedge clk);
    check_reset_values("after a reset in traffic");

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(MaxCycles * 10);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
