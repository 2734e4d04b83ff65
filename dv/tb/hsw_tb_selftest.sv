// Self-test of the DRAM and flash models without the block

module hsw_tb_selftest;
  import hsw_pkg::*;
  import hsw_tb_pkg::*;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  logic awvalid = 0, awready, wvalid = 0, wready, bvalid, bready = 1, arvalid = 0, arready, rvalid, rready = 1;
  axi_ax_t aw = '0, ar = '0;
  axi_w_t w = '0;
  axi_b_t b;
  axi_r_t r;

  logic [NumChannels-1:0] req_valid = '0, req_ready, sts_valid, sts_ready;
  fop_req_beat_t [NumChannels-1:0] req = '0;
  fop_sts_beat_t [NumChannels-1:0] sts;

  hsw_tb_dram #(.Latency(20)) u_dram (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .axi_awvalid_i(awvalid),
    .axi_awready_o(awready),
    .axi_aw_i     (aw),
    .axi_wvalid_i (wvalid),
    .axi_wready_o (wready),
    .axi_w_i      (w),
    .axi_bvalid_o (bvalid),
    .axi_bready_i (bready),
    .axi_b_o      (b),
    .axi_arvalid_i(arvalid),
    .axi_arready_o(arready),
    .axi_ar_i     (ar),
    .axi_rvalid_o (rvalid),
    .axi_rready_i (rready),
    .axi_r_o      (r)
  );

  hsw_tb_flash u_flash (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fop_req_valid_i(req_valid),
    .fop_req_ready_o(req_ready),
    .fop_req_i      (req),
    .fop_sts_valid_o(sts_valid),
    .fop_sts_ready_i(sts_ready),
    .fop_sts_o      (sts)
  );

  // AXI master
  logic [255:0] shadow[longint unsigned];
  int unsigned b_count = 0;
  int unsigned r_bursts = 0;
  int unsigned r_beats[int unsigned];
  longint unsigned r_addr[int unsigned][$];
  int unsigned r_len[int unsigned][$];

  task automatic axi_write(input logic [7:0] id, input longint unsigned addr, input int unsigned beats);
    @(negedge clk_i);
    aw = '{id: id, addr: 40'(addr), len: 8'(beats - 1), size: AxiSize32B, burst: AxiBurstIncr};
    awvalid = 1'b1;
    while (!awready) @(negedge clk_i);
    @(negedge clk_i);
    awvalid = 1'b0;
    for (int i = 0; i < int'(beats); i++) begin
      logic [255:0] d;
      d = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      shadow[(addr>>5)+i] = d;
      w = '{data: d, strb: '1, last: (i == int'(beats) - 1)};
      wvalid = 1'b1;
      while (!wready) @(negedge clk_i);
      @(negedge clk_i);
      wvalid = 1'b0;
    end
  endtask

  task automatic axi_read(input logic [7:0] id, input longint unsigned addr, input int unsigned beats);
    @(negedge clk_i);
    ar = '{id: id, addr: 40'(addr), len: 8'(beats - 1), size: AxiSize32B, burst: AxiBurstIncr};
    arvalid = 1'b1;
    r_addr[id].push_back(addr);
    r_len[id].push_back(beats);
    while (!arready) @(negedge clk_i);
    @(negedge clk_i);
    arvalid = 1'b0;
  endtask

  int unsigned out_of_order = 0;
  int last_r_id = -1;
  always @(posedge clk_i) begin
    if (rst_ni && bvalid && bready) b_count++;
    if (rst_ni && rvalid && rready) begin
      int unsigned id;
      longint unsigned a;
      id = r.id;
      if (r_addr[id].size() == 0) tb_error("selftest: R beat with no read open on its ID");
      else begin
        a = r_addr[id][0] + 64'(r_beats.exists(id) ? r_beats[id] : 0) * 32;
        if (r.data != (shadow.exists(a >> 5) ? shadow[a>>5] : '0))
          tb_error($sformatf("selftest: DRAM read of 0x%h returned wrong data", a));
        if (!r_beats.exists(id)) r_beats[id] = 0;
        r_beats[id]++;
        if (r.last != (r_beats[id] == r_len[id][0])) tb_error("selftest: rlast misplaced");
        if (r.last) begin
          void'(r_addr[id].pop_front());
          void'(r_len[id].pop_front());
          r_beats[id] = 0;
          r_bursts++;
          if (last_r_id >= 0 && id < last_r_id) out_of_order++;
          last_r_id = id;
        end
      end
    end
  end

  // Flash driver
  fop_sts_beat_t got[$];

  function automatic spare_type_e beat_stype(input fop_sts_beat_t beat);
    fop_sts_unit_t unit;
    unit = fop_sts_unit_t'(beat.data);
    return unit.spare.stype;
  endfunction

  function automatic fop_result_e beat_result(input fop_sts_beat_t beat);
    fop_sts_unit_t unit;
    unit = fop_sts_unit_t'(beat.data);
    return unit.result;
  endfunction
  always @(posedge clk_i) if (rst_ni && |(sts_valid & sts_ready)) begin
    for (int c = 0; c < NumChannels; c++) if (sts_valid[c] && sts_ready[c]) got.push_back(sts[c]);
  end
  assign sts_ready = '1;

  task automatic send_beat(input int ch, input logic [FopUnitWidth-1:0] data, input bit last);
    @(negedge clk_i);
    req[ch] = '{last: last, data: data};
    req_valid[ch] = 1'b1;
    while (!req_ready[ch]) @(negedge clk_i);
    @(negedge clk_i);
    req_valid[ch] = 1'b0;
  endtask

  function automatic fop_hdr_t hdr(input fop_opcode_e opc, input int die, input int block, input int page,
                                   input logic [15:0] units, input logic [3:0] planes, input int op_id,
                                   input bit susp = 0);
    fop_hdr_t h;
    h.op_id = 9'(op_id);
    h.opcode = opc;
    h.die = 6'(die);
    h.plane_mask = planes;
    h.block = 12'(block);
    h.page = 10'(page);
    h.unit_mask = units;
    h.suspend_ok = susp;
    return h;
  endfunction

  task automatic program_page(input int die, input int block, input int page, input int base_lba);
    send_beat(die % 8, FopUnitWidth'(hdr(FopProgram, die, block, page, 16'hFFFF, 4'hF, 3)), 0);
    for (int u = 0; u < 16; u++) begin
      fop_unit_t fu;
      int unsigned hd = WriteHandleBase + base_lba + u;
      host_buf[hd] = {32'(base_lba + u), 32'd7};
      fu.data_ref = '{kind: DataRefHost, addr: 40'(hd)};
      fu.spare = '0;
      fu.spare.stype = SpareData;
      fu.spare.lba = base_lba + u;
      send_beat(die % 8, fu, u == 15);
    end
  endtask

  task automatic read_page(input int die, input int block, input int page, input int first_handle,
                           input bit host = 1, input bit susp = 0);
    send_beat(die % 8, FopUnitWidth'(hdr(FopRead, die, block, page, 16'h000F, 4'h1,
                                       host ? 256 + die : 5, susp)), 0);
    for (int u = 0; u < 4; u++) begin
      fop_unit_t fu = '0;
      fu.data_ref = '{kind: DataRefHost, addr: 40'(ReadHandleBase + first_handle + u)};
      read_accept_cycle[ReadHandleBase + first_handle + u] = cycle;
      send_beat(die % 8, fu, u == 3);
    end
  endtask

  task automatic erase_block(input int die, input int block);
    send_beat(die % 8, FopUnitWidth'(hdr(FopErase, die, block, 0, 16'h0, 4'hF, 4)), 1);
  endtask

  task automatic wait_sts(input int n);
    int unsigned waited = 0;
    while (got.size() < n && waited < 50000) begin
      @(posedge clk_i);
      waited++;
    end
    if (got.size() < n) tb_error($sformatf("selftest: %0d status beats of %0d arrived", got.size(), n));
  endtask

  // Die-page with unit 0 from DRAM and pads elsewhere
  task automatic program_dram(input int die, input int block, input int page, input longint unsigned addr);
    send_beat(die % 8, FopUnitWidth'(hdr(FopProgram, die, block, page, 16'hFFFF, 4'hF, 6)), 0);
    for (int u = 0; u < 16; u++) begin
      fop_unit_t fu = '0;
      fu.data_ref = (u == 0) ? '{kind: DataRefDram, addr: 40'(addr)} : '{kind: DataRefPad, addr: 40'(0)};
      fu.spare.stype = (u == 0) ? SpareCheckpoint : SparePad;
      fu.spare.stream = StreamSys;
      send_beat(die % 8, fu, u == 15);
    end
  endtask

  // Units 0 to 3 of a page: unit 0 into DRAM, the rest spare only
  task automatic read_dram(input int die, input int block, input int page, input longint unsigned addr);
    send_beat(die % 8, FopUnitWidth'(hdr(FopRead, die, block, page, 16'h000F, 4'h1, 7)), 0);
    for (int u = 0; u < 4; u++) begin
      fop_unit_t fu = '0;
      fu.data_ref = (u == 0) ? '{kind: DataRefDram, addr: 40'(addr)} : '{kind: DataRefPad, addr: 40'(0)};
      send_beat(die % 8, fu, u == 3);
    end
  endtask

  task automatic pulse_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  fop_sts_hdr_t sh;

  initial begin
    geo_channels = 2;
    geo_dies_per_channel = 2;
    geo_blocks = 8;
    geo_pages = 8;
    ref_reset(1024);
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;

    // DRAM: writes with random IDs, then reads that may return out of order
    for (int i = 0; i < 40; i++) axi_write(8'($urandom_range(7)), 64'(i) * 128, 1 + (i % 4));
    while (b_count < 40) @(posedge clk_i);
    fork
      for (int i = 0; i < 40; i++) axi_read(8'(i % 8), 64'(39 - i) * 128, 1 + ((39 - i) % 4));
    join
    while (r_bursts < 40) @(posedge clk_i);
    $display("selftest: dram 40 writes and 40 reads, %0d returned behind a higher ID", out_of_order);
    if (out_of_order == 0) tb_error("selftest: DRAM never reordered reads between IDs");

    // Flash: erase, program, read back, erased read
    erase_block(0, 1);
    wait_sts(1);
    got.delete();
    program_page(0, 1, 0, 100);
    wait_sts(1);
    sh = fop_sts_hdr_t'(got[0].data[FopStsHdrWidth-1:0]);
    if (sh.result != FopOk) tb_error("selftest: program failed");
    got.delete();
    read_page(0, 1, 0, 0);
    wait_sts(5);
    for (int u = 0; u < 4; u++) begin
      fop_sts_unit_t su;
      su = fop_sts_unit_t'(got[1+u].data);
      if (su.result != FopOk || su.spare.lba != 100 + u) tb_error("selftest: read spare mismatch");
      if (host_buf[ReadHandleBase + u] != {32'(100 + u), 32'd7}) tb_error("selftest: read data mismatch");
    end
    got.delete();
    read_page(0, 1, 1, 8);
    wait_sts(5);
    sh = fop_sts_hdr_t'(got[0].data[FopStsHdrWidth-1:0]);
    if (sh.result != FopErased) tb_error("selftest: erased page not reported");
    got.delete();

    // suspend read while an erase runs on the same die
    erase_block(1, 2);
    repeat (20) @(posedge clk_i);
    read_page(1, 1, 0, 16, 1, 1);
    wait_sts(6);
    if (st_suspend_reads != 1) tb_error("selftest: suspend read not taken");
    got.delete();

    // each of these must trip a check
    errors_expected = 1;
    program_page(0, 1, 0, 200);
    wait_sts(1);
    got.delete();
    erase_block(2, 1);
    read_page(2, 1, 0, 24);
    wait_sts(6);
    got.delete();
    ref_cmd_send(1, 1, 0, 200, 1, {32'd200, 32'd7});
    if (ref_cmd_done(1, 0) != 0) $display("%s", ref_message());
    erase_block(0, 1);
    wait_sts(1);
    got.delete();
    errors_expected = 0;
    $display("selftest: %0d deliberate violations caught", expected_hits);
    if (expected_hits < 4) tb_error("selftest: the flash checks missed a deliberate violation");

    // DRAM units: program from DRAM, read back into another address, spare-only reads
    for (int i = 0; i < int'(UnitBeats); i++) dram_poke(64'h1_0000 + 64'(i) * 32, {8{$urandom}});
    erase_block(1, 3);
    wait_sts(1);
    got.delete();
    program_dram(1, 3, 0, 64'h1_0000);
    wait_sts(1);
    got.delete();
    read_dram(1, 3, 0, 64'h2_0000);
    wait_sts(5);
    for (int i = 0; i < int'(UnitBeats); i++)
      if (dram_peek(64'h2_0000 + 64'(i) * 32) != dram_peek(64'h1_0000 + 64'(i) * 32))
        tb_error($sformatf("selftest: beat %0d of a DRAM unit read back wrong", i));
    if (beat_stype(got[1]) != SpareCheckpoint || beat_stype(got[2]) != SparePad)
      tb_error("selftest: spares of a DRAM unit and a pad read back wrong");
    got.delete();

    // Power cut with a program and an erase on their dies: both read back torn
    erase_block(8, 3);
    erase_block(9, 3);
    wait_sts(2);
    got.delete();
    program_dram(8, 3, 0, 64'h1_0000);
    erase_block(9, 3);
    repeat (20) @(posedge clk_i);
    pulse_reset();
    // the erase sent earlier to die 2, which is not in use, is still open and torn too
    if (u_flash.torn_programs != 1 || u_flash.torn_erases != 2)
      tb_error($sformatf("selftest: the cut tore %0d programs and %0d erases, expected 1 and 2", u_flash.torn_programs,
                         u_flash.torn_erases));
    read_dram(8, 3, 0, 64'h3_0000);
    read_dram(9, 3, 2, 64'h4_0000);
    wait_sts(10);
    foreach (got[i]) begin
      if (i % 5 == 0) continue;
      if (beat_result(got[i]) != FopUncorrectable ||
          beat_stype(got[i]) != SpareTorn)
        tb_error($sformatf("selftest: unit beat %0d of a torn page is not UNCORRECTABLE with a torn spare", i));
    end
    got.delete();
    dram_power_cut();
    if (dram_peek(64'h1_0000) == '0) tb_error("selftest: DRAM lost at a cut reads zero");

    // Programs into a torn block and over a torn page are caught
    errors_expected = 1;
    expected_hits = 0;
    program_page(9, 3, 3, 300);
    program_page(8, 3, 0, 400);
    wait_sts(2);
    got.delete();
    errors_expected = 0;
    if (expected_hits < 2) tb_error("selftest: a program into a torn block or page went unnoticed");

    // DRAM across a reset: a burst whose data was taken lands, unless the reset is a power cut
    axi_write(8'd1, 64'h8_0000, 2);
    pulse_reset();
    if (dram_peek(64'h8_0000) != shadow[64'h8_0000>>5] || dram_peek(64'h8_0020) != shadow[(64'h8_0020)>>5])
      tb_error("selftest: a DRAM write taken before a reset of the block did not land");
    axi_write(8'd2, 64'h9_0000, 1);
    @(posedge clk_i);
    u_dram.power_cut();
    pulse_reset();
    if (dram_peek(64'h9_0000) == shadow[64'h9_0000>>5]) tb_error("selftest: a DRAM write landed after a power cut");

    // Durability rule: a version older than the last completed flush is refused, a newer one taken
    ref_reset(64);
    ref_cmd_send(10, 1, 0, 5, 1, {32'd5, 32'd1});
    void'(ref_cmd_done(10, 0));
    ref_cmd_send(11, 1, 0, 5, 1, {32'd5, 32'd2});
    void'(ref_cmd_done(11, 0));
    ref_cmd_send(12, 3, 0, 0, 0, '0);
    void'(ref_cmd_done(12, 0));
    ref_cmd_send(13, 1, 0, 5, 1, {32'd5, 32'd3});
    ref_cmd_send(14, 1, 0, 6, 1, {32'd6, 32'd4});
    void'(ref_power_cut());
    if (ref_cut_versions(5) != 2 || ref_cut_versions(6) != 2)
      tb_error("selftest: the rule keeps the wrong versions across a cut");
    ref_cmd_send(15, 0, 0, 5, 1, '0);
    void'(ref_cmd_done(15, 0));
    if (ref_read_data(15, {32'd5, 32'd1}) == 0) tb_error("selftest: a version older than the flush was accepted");
    ref_cmd_send(16, 0, 0, 6, 1, '0);
    if (ref_cmd_done(16, 1) != 0) tb_error($sformatf("selftest: UNMAPPED refused for an unflushed LBA: %s", ref_message()));
    if (ref_cut_finish() != 62) tb_error("selftest: the read-back count after a cut is wrong");

    // FUA rule: a FUA write whose re-placement was discarded completes on the newer write or trim of its LBA
    ref_reset(64);
    ref_cmd_send(20, 1, 0, 7, 1, {32'd7, 32'd1});
    void'(ref_cmd_done(20, 0));
    void'(ref_unit_programmed({32'd7, 32'd1}, 7, 100));
    ref_cmd_send(21, 1, 1, 7, 1, {32'd7, 32'd2});
    ref_host_program_failed();
    ref_cmd_send(22, 1, 0, 7, 1, {32'd7, 32'd3});
    void'(ref_cmd_done(22, 0));
    void'(ref_unit_programmed({32'd7, 32'd3}, 7, 101));
    if (ref_cmd_done(21, 0) != 0)
      tb_error($sformatf("selftest: FUA superseded by a programmed write refused: %s", ref_message()));
    if (ref_buf_release({32'd7, 32'd2}) != 0)
      tb_error($sformatf("selftest: release of a discarded re-placement refused: %s", ref_message()));
    ref_cmd_send(23, 1, 1, 8, 1, {32'd8, 32'd1});
    ref_host_program_failed();
    ref_cmd_send(24, 2, 0, 8, 1, '0);
    u_flash.ref_trim_journaled(8, 1);
    if (ref_cmd_done(23, 0) != 0)
      tb_error($sformatf("selftest: FUA superseded by a journaled trim refused: %s", ref_message()));

    // each of these FUA completions must be refused
    ref_reset(64);
    ref_cmd_send(30, 1, 1, 9, 1, {32'd9, 32'd1});
    ref_host_program_failed();
    ref_cmd_send(31, 1, 0, 9, 1, {32'd9, 32'd2});
    void'(ref_cmd_done(31, 0));
    if (ref_cmd_done(30, 0) == 0) tb_error("selftest: FUA completed with the newer write not programmed");
    ref_reset(64);
    ref_cmd_send(32, 1, 1, 10, 1, {32'd10, 32'd1});
    ref_cmd_send(33, 1, 0, 10, 1, {32'd10, 32'd2});
    void'(ref_unit_programmed({32'd10, 32'd2}, 10, 102));
    if (ref_cmd_done(32, 0) == 0) tb_error("selftest: FUA completed early with no program failure");
    ref_reset(64);
    ref_cmd_send(34, 1, 0, 11, 1, {32'd11, 32'd1});
    ref_cmd_send(35, 1, 1, 11, 1, {32'd11, 32'd2});
    ref_host_program_failed();
    void'(ref_unit_programmed({32'd11, 32'd1}, 11, 103));
    if (ref_cmd_done(35, 0) == 0) tb_error("selftest: FUA completed on a write accepted before it");
    ref_reset(64);
    ref_cmd_send(36, 1, 1, 12, 1, {32'd12, 32'd1});
    ref_host_program_failed();
    ref_cmd_send(37, 1, 0, 12, 1, {32'd12, 32'd2});
    void'(ref_unit_programmed({32'd12, 32'd2}, 12, 104));
    if (ref_cmd_done(36, 0) != 0)
      tb_error($sformatf("selftest: FUA superseded by a programmed write refused: %s", ref_message()));
    if (ref_unit_programmed({32'd12, 32'd1}, 12, 105) == 0)
      tb_error("selftest: FUA unit programmed after an early completion");
    ref_reset(64);
    ref_cmd_send(38, 1, 0, 13, 1, {32'd13, 32'd1});
    void'(ref_cmd_done(38, 0));
    ref_cmd_send(39, 1, 1, 14, 1, {32'd14, 32'd1});
    ref_host_program_failed();
    ref_cmd_send(40, 1, 0, 14, 1, {32'd14, 32'd2});
    void'(ref_unit_programmed({32'd14, 32'd2}, 14, 106));
    if (ref_cmd_done(39, 0) == 0) tb_error("selftest: FUA completed early with an earlier write not programmed");
    ref_reset(64);
    ref_cmd_send(41, 1, 1, 15, 1, {32'd15, 32'd1});
    ref_host_program_failed();
    ref_cmd_send(42, 2, 0, 15, 1, '0);
    if (ref_cmd_done(41, 0) == 0) tb_error("selftest: FUA completed on a trim not yet journaled");

    if (error_count == 0) $display("PASS: selftest");
    else $display("FAIL: selftest");
    $finish;
  end

endmodule
