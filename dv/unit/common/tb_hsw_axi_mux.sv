// Testbench of hsw_axi_mux: eight random clients against a random-backpressure AXI slave
module tb_hsw_axi_mux;
  import hsw_pkg::*;

  localparam int NumClients = DramClients;
  localparam int RequestsPerPhase = 200;
  localparam int NumLocalIds = 1 << DramLocalIdWidth;
  localparam int MaxCycles = 200000;
  localparam int NumIds = 1 << AxiIdWidth;
  localparam int SlaveMaxOpen = 48;

  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    int len;
    logic [DramLocalIdWidth-1:0] id;
    int serial;
  } burst_t;

  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    int len;
    logic [AxiIdWidth-1:0] id;
    int beat;
    int ready_at;
  } slave_burst_t;

  logic clk;
  logic rst_n;

  logic [NumClients-1:0] dram_req_valid;
  logic [NumClients-1:0] dram_req_ready;
  dram_req_t [NumClients-1:0] dram_req;
  logic [NumClients-1:0] dram_w_valid;
  logic [NumClients-1:0] dram_w_ready;
  axi_w_t [NumClients-1:0] dram_w;
  logic [NumClients-1:0] dram_r_valid;
  axi_r_t [NumClients-1:0] dram_r;
  logic [NumClients-1:0] dram_b_valid;
  axi_b_t [NumClients-1:0] dram_b;

  logic axi_awvalid;
  logic axi_awready;
  axi_ax_t axi_aw;
  logic axi_wvalid;
  logic axi_wready;
  axi_w_t axi_w;
  logic axi_bvalid;
  logic axi_bready;
  axi_b_t axi_b;
  logic axi_arvalid;
  logic axi_arready;
  axi_ax_t axi_ar;
  logic axi_rvalid;
  logic axi_rready;
  axi_r_t axi_r;

  hsw_axi_mux dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dram_req_valid_i(dram_req_valid),
      .dram_req_ready_o(dram_req_ready),
      .dram_req_i      (dram_req),
      .dram_w_valid_i  (dram_w_valid),
      .dram_w_ready_o  (dram_w_ready),
      .dram_w_i        (dram_w),
      .dram_r_valid_o  (dram_r_valid),
      .dram_r_o        (dram_r),
      .dram_b_valid_o  (dram_b_valid),
      .dram_b_o        (dram_b),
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
      .err_valid_o     (),
      .err_o           ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Read-area contents, independent of anything the DUT does
  function automatic logic [AxiDataWidth-1:0] background(logic [AxiAddrWidth-1:0] addr);
    logic [AxiDataWidth-1:0] word;
    for (int k = 0; k < AxiDataWidth / 32; k++) begin
      word[k*32+:32] = 32'(addr[AxiAddrWidth-1:5]) * 32'h9E37_79B1 + 32'(k) * 32'h7F4A_7C15;
    end
    return word;
  endfunction

  // Write beats carry their own address and client, so the slave can check where each beat landed
  function automatic logic [AxiDataWidth-1:0] write_word(int client, logic [AxiAddrWidth-1:0] addr);
    logic [AxiDataWidth-1:0] word;
    word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    word[AxiAddrWidth-1:0] = addr;
    word[AxiAddrWidth+:8] = 8'(client);
    return word;
  endfunction

  // Test state
  int cycle = 0;
  int phase_requests;
  bit traffic_on;
  int errors;
  int issued[NumClients];
  int reads_done[NumClients];
  int writes_done[NumClients];
  int total_reads;
  int total_writes;
  int total_r_beats;

  // Client state
  burst_t write_data_queue[NumClients][$];
  int write_beat[NumClients];
  burst_t reads_open[NumClients][NumLocalIds][$];
  int read_beat[NumClients][NumLocalIds];
  burst_t writes_open[NumClients][NumLocalIds][$];
  logic [AxiDataWidth-1:0] expect_mem[logic [AxiAddrWidth-1:0]];

  // Slave state
  slave_burst_t slave_aw[$];
  axi_w_t slave_w[$];
  slave_burst_t slave_b[NumIds][$];
  slave_burst_t slave_r[NumIds][$];
  int slave_b_count;
  int slave_r_count;
  logic [AxiDataWidth-1:0] slave_mem[logic [AxiAddrWidth-1:0]];
  int aw_ready_pct;
  int w_ready_pct;
  int ar_ready_pct;
  int response_pct;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic dram_req_t new_request(int client);
    dram_req_t request;
    int page;
    int first_beat;
    request.write = $urandom_range(1, 0) == 1;
    request.id = DramLocalIdWidth'($urandom_range(3, 0));
    request.len = ($urandom_range(9, 0) == 0) ? 8'($urandom_range(63, 0)) :
        8'($urandom_range(15, 0));
    page = $urandom_range(255, 0);
    first_beat = $urandom_range(127 - int'(request.len), 0);
    request.addr = {8'(client), 7'd0, request.write, page[7:0], 16'(first_beat * 32)};
    return request;
  endfunction

  // A random ID whose oldest burst may answer now, or -1
  function automatic int ready_id(ref slave_burst_t lists[NumIds][$]);
    int start;
    start = $urandom_range(NumIds - 1, 0);
    for (int k = 0; k < NumIds; k++) begin
      int id;
      id = (start + k) % NumIds;
      if (lists[id].size() != 0 && lists[id][0].ready_at <= cycle) return id;
    end
    return -1;
  endfunction

  task automatic clear_state();
    for (int c = 0; c < NumClients; c++) begin
      write_data_queue[c].delete();
      write_beat[c] = 0;
      for (int id = 0; id < NumLocalIds; id++) begin
        reads_open[c][id].delete();
        writes_open[c][id].delete();
        read_beat[c][id] = 0;
      end
      issued[c] = 0;
    end
    slave_aw.delete();
    slave_w.delete();
    for (int id = 0; id < NumIds; id++) begin
      slave_b[id].delete();
      slave_r[id].delete();
    end
    slave_b_count = 0;
    slave_r_count = 0;
    slave_mem.delete();
    expect_mem.delete();
  endtask

  // Clients
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !traffic_on) begin
      dram_req_valid <= '0;
      dram_w_valid <= '0;
      dram_req <= '0;
      dram_w <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        // Request port
        if (dram_req_valid[c] && dram_req_ready[c]) begin
          burst_t burst;
          burst.addr = dram_req[c].addr;
          burst.len = int'(dram_req[c].len);
          burst.id = dram_req[c].id;
          burst.serial = issued[c];
          if (dram_req[c].write) begin
            write_data_queue[c].push_back(burst);
            writes_open[c][burst.id].push_back(burst);
          end else begin
            reads_open[c][burst.id].push_back(burst);
          end
          issued[c]++;
        end
        if (!dram_req_valid[c] || dram_req_ready[c]) begin
          if (issued[c] < phase_requests && $urandom_range(3, 0) != 0) begin
            dram_req_valid[c] <= 1'b1;
            dram_req[c] <= new_request(c);
          end else begin
            dram_req_valid[c] <= 1'b0;
          end
        end

        // Write data
        if (dram_w_valid[c] && dram_w_ready[c]) begin
          burst_t head;
          head = write_data_queue[c][0];
          expect_mem[head.addr+AxiAddrWidth'(write_beat[c]*32)] = dram_w[c].data;
          if (dram_w[c].last != (write_beat[c] == head.len))
            fail("client last flag wrong in bench");
          if (write_beat[c] == head.len) begin
            void'(write_data_queue[c].pop_front());
            write_beat[c] = 0;
          end else begin
            write_beat[c]++;
          end
        end
        if (!dram_w_valid[c] || dram_w_ready[c]) begin
          if (write_data_queue[c].size() != 0 && $urandom_range(9, 0) < 7) begin
            burst_t head;
            logic [AxiAddrWidth-1:0] beat_addr;
            head = write_data_queue[c][0];
            beat_addr = head.addr + AxiAddrWidth'(write_beat[c] * 32);
            dram_w_valid[c] <= 1'b1;
            dram_w[c].data  <= write_word(c, beat_addr);
            dram_w[c].strb  <= '1;
            dram_w[c].last  <= (write_beat[c] == head.len);
          end else begin
            dram_w_valid[c] <= 1'b0;
          end
        end

        // Read data
        if (dram_r_valid[c]) begin
          int id;
          id = int'(dram_r[c].id);
          if (dram_r[c].id >= AxiIdWidth'(NumLocalIds)) begin
            fail($sformatf("client %0d R id %0h not zero-extended", c, dram_r[c].id));
          end else if (reads_open[c][id].size() == 0) begin
            fail($sformatf("client %0d R beat for id %0d with no read open", c, id));
          end else begin
            burst_t head;
            logic [AxiAddrWidth-1:0] beat_addr;
            head = reads_open[c][id][0];
            beat_addr = head.addr + AxiAddrWidth'(read_beat[c][id] * 32);
            if (dram_r[c].data != background(beat_addr)) begin
              fail($sformatf("client %0d R data wrong at %0h", c, beat_addr));
            end
            if (dram_r[c].last != (read_beat[c][id] == head.len)) begin
              fail($sformatf("client %0d R last wrong at beat %0d", c, read_beat[c][id]));
            end
            if (dram_r[c].resp != 2'b00) fail("R resp not OKAY");
            total_r_beats++;
            if (read_beat[c][id] == head.len) begin
              void'(reads_open[c][id].pop_front());
              read_beat[c][id] = 0;
              reads_done[c]++;
              total_reads++;
            end else begin
              read_beat[c][id]++;
            end
          end
        end

        // Write responses
        if (dram_b_valid[c]) begin
          int id;
          id = int'(dram_b[c].id);
          if (dram_b[c].id >= AxiIdWidth'(NumLocalIds)) begin
            fail($sformatf("client %0d B id %0h not zero-extended", c, dram_b[c].id));
          end else if (writes_open[c][id].size() == 0) begin
            fail($sformatf("client %0d B for id %0d with no write open", c, id));
          end else begin
            burst_t head;
            head = writes_open[c][id].pop_front();
            if (write_data_queue[c].size() != 0 && write_data_queue[c][0].serial <= head.serial) begin
              fail($sformatf("client %0d B before its write data was sent", c));
            end
            writes_done[c]++;
            total_writes++;
          end
        end
      end
    end
  end

  // AXI slave
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !traffic_on) begin
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_arready <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_rvalid <= 1'b0;
      axi_b <= '0;
      axi_r <= '0;
    end else begin
      // AW
      if (axi_awvalid && axi_awready) begin
        slave_burst_t burst;
        if (axi_aw.burst != AxiBurstIncr || axi_aw.size != AxiSize32B) fail("AW not INCR of 32 B");
        burst.addr = axi_aw.addr;
        burst.len = int'(axi_aw.len);
        burst.id = axi_aw.id;
        burst.beat = 0;
        burst.ready_at = 0;
        slave_aw.push_back(burst);
      end
      axi_awready <= ($urandom_range(99, 0) < aw_ready_pct) && (slave_b_count < SlaveMaxOpen);

      // W, matched to AW in order
      if (axi_wvalid && axi_wready) slave_w.push_back(axi_w);
      axi_wready <= $urandom_range(99, 0) < w_ready_pct;
      while (slave_aw.size() != 0 && slave_w.size() > slave_aw[0].len) begin
        slave_burst_t burst;
        burst = slave_aw.pop_front();
        for (int beat = 0; beat <= burst.len; beat++) begin
          axi_w_t w;
          logic [AxiAddrWidth-1:0] beat_addr;
          w = slave_w.pop_front();
          beat_addr = burst.addr + AxiAddrWidth'(beat * 32);
          if (w.last != (beat == burst.len)) fail($sformatf("W last wrong at beat %0d", beat));
          if (w.strb != '1) fail("W strobe not full");
          if (w.data[AxiAddrWidth-1:0] != beat_addr) begin
            fail($sformatf("W beat for %0h carries address %0h", beat_addr, w.data[AxiAddrWidth-1:0]
                 ));
          end
          if (w.data[AxiAddrWidth+:8] != 8'(burst.id[AxiIdWidth-1-:DramClientWidth])) begin
            fail("W beat from another client than its AW");
          end
          if (beat_addr[AxiAddrWidth-1-:8] != 8'(burst.id[AxiIdWidth-1-:DramClientWidth])) begin
            fail("AW address outside its client's region");
          end
          slave_mem[beat_addr] = w.data;
        end
        burst.ready_at = cycle + $urandom_range(40, 1);
        slave_b[burst.id].push_back(burst);
        slave_b_count++;
      end

      // AR
      if (axi_arvalid && axi_arready) begin
        slave_burst_t burst;
        if (axi_ar.burst != AxiBurstIncr || axi_ar.size != AxiSize32B) fail("AR not INCR of 32 B");
        burst.addr = axi_ar.addr;
        burst.len = int'(axi_ar.len);
        burst.id = axi_ar.id;
        burst.beat = 0;
        burst.ready_at = cycle + $urandom_range(60, 2);
        slave_r[burst.id].push_back(burst);
        slave_r_count++;
      end
      axi_arready <= ($urandom_range(99, 0) < ar_ready_pct) && (slave_r_count < SlaveMaxOpen);

      // B, any order between IDs, in order per ID
      if (axi_bvalid && !axi_bready) fail("bready low outside reset");
      axi_bvalid <= 1'b0;
      if ($urandom_range(99, 0) < response_pct) begin
        int pick;
        pick = ready_id(slave_b);
        if (pick >= 0) begin
          slave_burst_t burst;
          burst = slave_b[pick].pop_front();
          slave_b_count--;
          axi_bvalid <= 1'b1;
          axi_b.id   <= burst.id;
          axi_b.resp <= 2'b00;
        end
      end

      // R beats, interleaved between IDs
      if (axi_rvalid && !axi_rready) fail("rready low outside reset");
      axi_rvalid <= 1'b0;
      if ($urandom_range(99, 0) < response_pct) begin
        int pick;
        pick = ready_id(slave_r);
        if (pick >= 0) begin
          logic [AxiAddrWidth-1:0] beat_addr;
          beat_addr = slave_r[pick][0].addr + AxiAddrWidth'(slave_r[pick][0].beat * 32);
          axi_rvalid <= 1'b1;
          axi_r.id   <= slave_r[pick][0].id;
          axi_r.data <= slave_mem.exists(beat_addr) ? slave_mem[beat_addr] : background(beat_addr);
          axi_r.resp <= 2'b00;
          axi_r.last <= (slave_r[pick][0].beat == slave_r[pick][0].len);
          if (slave_r[pick][0].beat == slave_r[pick][0].len) begin
            void'(slave_r[pick].pop_front());
            slave_r_count--;
          end else begin
            slave_r[pick][0].beat++;
          end
        end
      end
    end
  end

  // Backpressure changes every few hundred cycles, with whole stalls now and then
  function automatic int pick_pct();
    case ($urandom_range(
        5, 0
    ))
      0: return 0;
      1: return 10;
      2: return 40;
      3: return 70;
      default: return 100;
    endcase
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 300 == 0) begin
      aw_ready_pct <= pick_pct();
      w_ready_pct  <= pick_pct();
      ar_ready_pct <= pick_pct();
      response_pct <= 20 + $urandom_range(80, 0);
    end
    if (cycle > MaxCycles) begin
      for (int c = 0; c < NumClients; c++) begin
        $display("client %0d: issued %0d valid %0b write data %0d", c, issued[c],
                 dram_req_valid[c], write_data_queue[c].size());
        for (int id = 0; id < NumLocalIds; id++) begin
          if (reads_open[c][id].size() != 0 || writes_open[c][id].size() != 0) begin
            $display("  id %0d: reads %0d writes %0d", id, reads_open[c][id].size(),
                     writes_open[c][id].size());
          end
        end
      end
      $display("slave aw %0d w %0d b %0d r %0d", slave_aw.size(), slave_w.size(), slave_b_count,
               slave_r_count);
    end
    if (cycle > MaxCycles) $fatal(1, "watchdog: traffic did not finish in %0d cycles", MaxCycles);
  end

  // Checks during reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi_awvalid || axi_wvalid || axi_arvalid) fail("AXI valid high in reset");
      if (axi_rready || axi_bready) fail("rready or bready high in reset");
      if (dram_r_valid != '0 || dram_b_valid != '0) fail("client response in reset");
    end
  end

  function automatic bit all_done();
    for (int c = 0; c < NumClients; c++) begin
      if (issued[c] < phase_requests || dram_req_valid[c]) return 1'b0;
      if (write_data_queue[c].size() != 0) return 1'b0;
      for (int id = 0; id < NumLocalIds; id++) begin
        if (reads_open[c][id].size() != 0 || writes_open[c][id].size() != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_memory();
    foreach (expect_mem[addr]) begin
      if (!slave_mem.exists(addr)) fail($sformatf("write to %0h never reached the slave", addr));
      else if (slave_mem[addr] != expect_mem[addr]) fail($sformatf("memory at %0h differs", addr));
    end
    if (slave_mem.size() != expect_mem.size()) fail("slave holds writes nobody sent");
  endtask

  task automatic run_to_completion();
    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (slave_aw.size() != 0 || slave_w.size() != 0 || slave_b_count != 0 || slave_r_count != 0) begin
      fail("slave still holds work after the clients finished");
    end
    check_memory();
  endtask

  initial begin
    errors = 0;

    traffic_on = 1'b0;
    phase_requests = RequestsPerPhase;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    ar_ready_pct = 100;
    response_pct = 100;
    total_reads = 0;
    total_writes = 0;
    total_r_beats = 0;
    // Reset falls after time zero so that it is an edge also from a random start state
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    clear_state();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Phase 1: random traffic to completion
    @(posedge clk);
    traffic_on <= 1'b1;
    run_to_completion();
    $display("phase 1: %0d reads, %0d writes, %0d R beats", total_reads, total_writes,
             total_r_beats);

    // Phase 2: reset in mid-traffic
    traffic_on <= 1'b0;
    @(posedge clk);
    clear_state();
    @(posedge clk);
    traffic_on <= 1'b1;
    repeat (400 + $urandom_range(200, 0)) @(posedge clk);
    rst_n <= 1'b0;
    traffic_on <= 1'b0;
    @(posedge clk);
    clear_state();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Phase 3: traffic from the first cycle after reset
    traffic_on <= 1'b1;
    run_to_completion();
    $display("after reset: %0d reads, %0d writes, %0d R beats", total_reads, total_writes,
             total_r_beats);

    if (total_reads < NumClients * 20 || total_writes < NumClients * 20)
      fail("too little traffic completed");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
