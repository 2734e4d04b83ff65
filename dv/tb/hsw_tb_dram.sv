// AXI4 DRAM slave with fixed latency, random stalls and out-of-order IDs
module hsw_tb_dram
  import hsw_pkg::*;
  import hsw_tb_pkg::*;
#(
  parameter int unsigned Latency = 150
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    axi_awvalid_i,
  output logic    axi_awready_o,
  input  axi_ax_t axi_aw_i,
  input  logic    axi_wvalid_i,
  output logic    axi_wready_o,
  input  axi_w_t  axi_w_i,
  output logic    axi_bvalid_o,
  input  logic    axi_bready_i,
  output axi_b_t  axi_b_o,
  input  logic    axi_arvalid_i,
  output logic    axi_arready_o,
  input  axi_ax_t axi_ar_i,
  output logic    axi_rvalid_o,
  input  logic    axi_rready_i,
  output axi_r_t  axi_r_o
);

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned       addr;
    int unsigned           beats;
    longint unsigned       ready_cycle;
  } burst_t;

  typedef struct {
    longint unsigned         addr;
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
  } wbeat_t;

  int unsigned latency = Latency;
  int unsigned stall_pct = 20;
  int unsigned gap_pct = 20;

  // Write path
  burst_t aw_q[$];
  wbeat_t w_q[$];
  int unsigned w_in_burst;
  burst_t wr_pend[$];
  wbeat_t wr_data[$];
  burst_t b_q[$];
  bit b_busy;
  burst_t b_cur;

  // Read path
  burst_t ar_q[$];
  bit r_busy;
  burst_t r_cur;
  int unsigned r_beat;
  logic [AxiDataWidth-1:0] r_data[$];

  // Handshake history
  logic prev_awvalid, prev_awready, prev_wvalid, prev_wready, prev_arvalid, prev_arready;
  axi_ax_t prev_aw, prev_ar;
  axi_w_t prev_w;
  int unsigned cycles_out_of_reset;

  longint unsigned reads_done;
  longint unsigned writes_done;
  int unsigned reads_in_flight_max;

  // Error responses: SLVERR or DECERR on a drawn share of B responses and R beats, per 10,000
  int unsigned err_rate = 0;
  int unsigned err_seed = 1;
  int unsigned err_draws = 0;
  logic [1:0] b_resp;
  logic [1:0] r_resp[$];
  longint unsigned err_reads = 0;
  longint unsigned err_writes = 0;
  logic [10:0] err_log[$];

  function automatic logic [1:0] draw_resp();
    int unsigned h;
    if (err_rate == 0) return 2'b00;
    h = fail_hash(err_seed, err_draws, 13);
    err_draws++;
    if (h % 10000 >= err_rate) return 2'b00;
    return h[20] ? 2'b11 : 2'b10;
  endfunction

  // Area check (+dram_regions): every beat written with a strobe set must land in a DRAM area that the
  // specification gives the block, at the register values that firmware last wrote. The top passes each APB write
  // here, and a reset brings the registers back to their reset values.
  bit region_check = 0;
  logic [31:0] reg_shadow[int unsigned];
  longint unsigned region_bursts[string];
  longint unsigned region_misses = 0;

  initial begin
    if ($test$plusargs("dram_regions")) region_check = 1;
    void'($value$plusargs("dram_err_rate=%d", err_rate));
    void'($value$plusargs("dram_err_seed=%d", err_seed));
    void'($value$plusargs("dram_latency=%d", latency));
    void'($value$plusargs("axi_stall=%d", stall_pct));
    void'($value$plusargs("axi_gap=%d", gap_pct));
  end

  // Memory is dram_mem in the testbench package, one entry per 32-byte beat
  function automatic logic [AxiDataWidth-1:0] peek(longint unsigned addr);
    return dram_peek(addr);
  endfunction

  function automatic void poke(longint unsigned addr, logic [AxiDataWidth-1:0] data);
    dram_poke(addr, data);
  endfunction

  // Contents are lost, and writes still in the pipe never land
  bit cut_pending = 0;

  function automatic void power_cut();
    dram_power_cut();
    cut_pending = 1;
  endfunction

  // A reset of the block alone leaves the DRAM running, so bursts whose data it has taken still land
  function automatic void land_pending();
    while (wr_pend.size() > 0) begin
      burst_t b = wr_pend.pop_front();
      for (int i = 0; i < int'(b.beats); i++) begin
        wbeat_t wb = wr_data.pop_front();
        logic [AxiDataWidth-1:0] old = peek(wb.addr);
        for (int k = 0; k < AxiStrbWidth; k++) if (wb.strb[k]) old[k*8+:8] = wb.data[k*8+:8];
        dram_poke(wb.addr, old);
      end
    end
  endfunction

  function automatic void check_burst(string chan, axi_ax_t ax);
    longint unsigned a = ax.addr;
    if (ax.burst != AxiBurstIncr) tb_error($sformatf("axi %s: burst type %0d is not INCR", chan, ax.burst));
    if (ax.size != AxiSize32B) tb_error($sformatf("axi %s: size %0d is not 32 bytes", chan, ax.size));
    if (a[4:0] != 0) tb_error($sformatf("axi %s: address 0x%h is not beat aligned", chan, a));
    if ((a & 64'hFFF) + (64'(ax.len) + 1) * 32 > 4096)
      tb_error($sformatf("axi %s: burst at 0x%h len %0d crosses a 4 KiB boundary", chan, a, ax.len));
  endfunction

  function automatic void reg_written(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value = reg_value(addr);
    for (int k = 0; k < 4; k++) if (strb[k]) value[k*8+:8] = data[k*8+:8];
    reg_shadow[addr] = value;
  endfunction

  function automatic logic [31:0] reg_value(logic [11:0] addr);
    if (reg_shadow.exists(addr)) return reg_shadow[addr];
    case (addr)
      12'h014: return 32'h1000;
      12'h018: return 32'h400;
      12'h0B0: return 32'd32;
      default: return '0;
    endcase
  endfunction

  function automatic longint unsigned reg_base(logic [11:0] lo);
    logic [31:0] hi = reg_value(lo + 12'h4);
    return {24'h0, hi[7:0], reg_value(lo)};
  endfunction

  function automatic bit in_area(longint unsigned a, longint unsigned base, longint unsigned size);
    return a >= base && a - base < size;
  endfunction

  // Journal ring places beyond 32 are never used, whatever JOURNAL_UNITS says
  function automatic longint unsigned journal_places();
    logic [31:0] units = reg_value(12'h0B0);
    return units < 32 ? units : 32;
  endfunction

  // Area of a written address: map table, bitmaps, bad-block table, footer staging, journal ring, checkpoint staging
  // and rebuild scratch, sized by the geometry, LBA_COUNT and JOURNAL_UNITS in use
  function automatic string region_of(longint unsigned a);
    longint unsigned blocks = reg_value(12'h014) & 32'h1FFF;
    longint unsigned pages = reg_value(12'h018) & 32'h7FF;
    longint unsigned lbas = reg_value(12'h01C);
    longint unsigned table_units = (blocks + 127) / 128;
    longint unsigned bitmap = reg_base(12'h028);
    longint unsigned ckpt = reg_base(12'h0A8);
    longint unsigned rebuild = reg_base(12'h070);
    if (in_area(a, reg_base(12'h020), 4096 * ((lbas + 1023) / 1024))) return "map table";
    if (in_area(a, bitmap, blocks * 64'h2_0000) && (a - bitmap) % 64'h2_0000 < pages * 128) return "validity bitmap";
    if (in_area(a, reg_base(12'h030), 4096 * table_units)) return "bad-block table";
    if (in_area(a, reg_base(12'h098), 64'h1000_0000)) return "footer staging";
    if (in_area(a, reg_base(12'h0A0), 4096 * journal_places())) return "journal ring";
    if (in_area(a, ckpt, 4096 * table_units) || in_area(a, ckpt + 64'h2_0000, 64'h2000)) return "checkpoint staging";
    if (in_area(a, rebuild, 64'h2_2000) || in_area(a, rebuild + 64'h80_0000, 64'h40_0040) ||
        in_area(a, rebuild + 64'h100_0000, 64'h1000_0000))
      return "rebuild scratch";
    return "";
  endfunction

  function automatic void check_regions(burst_t b, const ref wbeat_t beats[$]);
    string first = "";
    foreach (beats[i]) begin
      string r;
      if (beats[i].strb == '0) continue;
      r = region_of(beats[i].addr);
      if (r == "") begin
        longint unsigned journal = reg_base(12'h0A0);
        string note = "";
        region_misses++;
        if (in_area(beats[i].addr, journal, 64'h2_0000))
          note = $sformatf(", %0d KiB past JOURNAL_BASE 0x%h, whose ring holds %0d units", (beats[i].addr - journal) / 1024,
                           journal, journal_places());
        if (region_misses <= 5)
          tb_error($sformatf("dram: write beat at 0x%h (AXI ID 0x%h, burst at 0x%h of %0d beats) lies outside every DRAM area of the block%s",
                             beats[i].addr, b.id, b.addr, b.beats, note));
        return;
      end
      if (first == "") first = r;
    end
    if (first != "") region_bursts[first] = (region_bursts.exists(first) ? region_bursts[first] : 0) + 1;
  endfunction

  // Oldest entry of each ID is eligible once its latency has passed
  function automatic int pick_eligible(input burst_t q[$]);
    int candidates[$];
    bit seen[int unsigned];
    foreach (q[i]) begin
      if (!seen.exists(q[i].id)) begin
        seen[q[i].id] = 1;
        if (q[i].ready_cycle <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!cut_pending) land_pending();
      cut_pending = 0;
      axi_awready_o <= 1'b0;
      axi_wready_o <= 1'b0;
      axi_arready_o <= 1'b0;
      axi_bvalid_o <= 1'b0;
      axi_rvalid_o <= 1'b0;
      axi_b_o <= '0;
      axi_r_o <= '0;
      aw_q.delete();
      w_q.delete();
      wr_pend.delete();
      wr_data.delete();
      b_q.delete();
      ar_q.delete();
      r_data.delete();
      b_busy = 0;
      r_busy = 0;
      w_in_burst = 0;
      prev_awvalid = 0;
      prev_wvalid = 0;
      prev_arvalid = 0;
      cycles_out_of_reset = 0;
      reg_shadow.delete();
    end else begin
      cycles_out_of_reset++;

      // valid held with a stable payload until ready
      if (prev_awvalid && !prev_awready && (!axi_awvalid_i || axi_aw_i != prev_aw))
        tb_error("axi AW: valid dropped or payload changed before ready");
      if (prev_wvalid && !prev_wready && (!axi_wvalid_i || axi_w_i != prev_w))
        tb_error("axi W: valid dropped or payload changed before ready");
      if (prev_arvalid && !prev_arready && (!axi_arvalid_i || axi_ar_i != prev_ar))
        tb_error("axi AR: valid dropped or payload changed before ready");
      prev_awvalid = axi_awvalid_i;
      prev_awready = axi_awready_o;
      prev_aw = axi_aw_i;
      prev_wvalid = axi_wvalid_i;
      prev_wready = axi_wready_o;
      prev_w = axi_w_i;
      prev_arvalid = axi_arvalid_i;
      prev_arready = axi_arready_o;
      prev_ar = axi_ar_i;
      if (cycles_out_of_reset > 2 && (!axi_bready_i || !axi_rready_i))
        tb_error("axi: bready or rready low outside reset");

      // AW and W intake
      if (axi_awvalid_i && axi_awready_o) begin
        burst_t b;
        check_burst("AW", axi_aw_i);
        b.id = axi_aw_i.id;
        b.addr = axi_aw_i.addr;
        b.beats = axi_aw_i.len + 1;
        b.ready_cycle = 0;
        aw_q.push_back(b);
      end
      if (axi_wvalid_i && axi_wready_o) begin
        // the address field carries the wlast marker until the beat meets its AW
        wbeat_t wb;
        w_in_burst++;
        wb.addr = axi_w_i.last ? (64'h8000_0000_0000_0000 | 64'(w_in_burst)) : 64'h0;
        wb.data = axi_w_i.data;
        wb.strb = axi_w_i.strb;
        w_q.push_back(wb);
        if (axi_w_i.last) w_in_burst = 0;
      end

      // Match complete write bursts with their AW
      while (aw_q.size() > 0 && w_q.size() >= aw_q[0].beats) begin
        burst_t b;
        wbeat_t burst_beats[$];
        burst_beats.delete();
        b = aw_q.pop_front();
        for (int i = 0; i < int'(b.beats); i++) begin
          wbeat_t wb;
          bit is_last;
          wb = w_q.pop_front();
          is_last = wb.addr[63];
          if (is_last != (i == int'(b.beats) - 1))
            tb_error($sformatf("axi W: wlast on beat %0d of a %0d-beat burst at 0x%h", i, b.beats, b.addr));
          wb.addr = b.addr + 64'(i) * 32;
          wr_data.push_back(wb);
          if (region_check) burst_beats.push_back(wb);
        end
        if (region_check) check_regions(b, burst_beats);
        b.ready_cycle = cycle + latency;
        wr_pend.push_back(b);
      end

      // Writes land in memory when their latency has passed
      while (wr_pend.size() > 0 && wr_pend[0].ready_cycle <= cycle) begin
        burst_t b;
        b = wr_pend.pop_front();
        for (int i = 0; i < int'(b.beats); i++) begin
          wbeat_t wb;
          logic [AxiDataWidth-1:0] old;
          wb = wr_data.pop_front();
          old = peek(wb.addr);
          for (int k = 0; k < AxiStrbWidth; k++) if (wb.strb[k]) old[k*8+:8] = wb.data[k*8+:8];
          dram_poke(wb.addr, old);
        end
        b_q.push_back(b);
      end

      // B channel
      if (axi_bvalid_o && axi_bready_i) begin
        if (axi_b_o.resp != 2'b00) begin
          err_writes++;
          err_log.push_back({1'b1, axi_b_o.resp, axi_b_o.id});
        end
        b_busy = 0;
        writes_done++;
        progress();
      end
      if (!b_busy) begin
        int k;
        k = pick_eligible(b_q);
        if (k >= 0) begin
          b_cur = b_q[k];
          b_q.delete(k);
          b_busy = 1;
          b_resp = draw_resp();
        end
      end
      if (b_busy && (axi_bvalid_o && !axi_bready_i || $urandom_range(99) >= gap_pct)) begin
        axi_bvalid_o <= 1'b1;
        axi_b_o <= '{id: b_cur.id, resp: b_resp};
      end else begin
        axi_bvalid_o <= 1'b0;
      end

      // AR intake
      if (axi_arvalid_i && axi_arready_o) begin
        burst_t b;
        check_burst("AR", axi_ar_i);
        b.id = axi_ar_i.id;
        b.addr = axi_ar_i.addr;
        b.beats = axi_ar_i.len + 1;
        b.ready_cycle = cycle + latency;
        ar_q.push_back(b);
        if (ar_q.size() > reads_in_flight_max) reads_in_flight_max = ar_q.size();
      end

      // R channel, one burst at a time
      if (axi_rvalid_o && axi_rready_i) begin
        if (axi_r_o.resp != 2'b00) begin
          err_reads++;
          err_log.push_back({1'b0, axi_r_o.resp, axi_r_o.id});
        end
        r_beat++;
        if (r_beat == r_cur.beats) begin
          r_busy = 0;
          reads_done++;
          progress();
        end
      end
      if (!r_busy) begin
        int k;
        k = pick_eligible(ar_q);
        if (k >= 0) begin
          r_cur = ar_q[k];
          ar_q.delete(k);
          r_busy = 1;
          r_beat = 0;
          r_data.delete();
          r_resp.delete();
          for (int i = 0; i < int'(r_cur.beats); i++) begin
            r_data.push_back(peek(r_cur.addr + 64'(i) * 32));
            r_resp.push_back(draw_resp());
          end
        end
      end
      if (r_busy && (axi_rvalid_o && !axi_rready_i || $urandom_range(99) >= gap_pct)) begin
        axi_rvalid_o <= 1'b1;
        axi_r_o <= '{id: r_cur.id, data: r_data[r_beat], resp: r_resp[r_beat], last: (r_beat == r_cur.beats - 1)};
      end else begin
        axi_rvalid_o <= 1'b0;
      end

      axi_awready_o <= ($urandom_range(99) >= stall_pct);
      axi_wready_o <= ($urandom_range(99) >= stall_pct);
      axi_arready_o <= ($urandom_range(99) >= stall_pct);
    end
  end

endmodule
