// AXI4 master shared by the DRAM clients
//
// Each client request is one INCR burst. Two round-robin arbiters pick the next write among clients whose head request
// is a write, and the next read among the others, and push the burst into a two-entry output buffer per channel so
// every AXI output comes from a flop. A write grant also queues the client and length in the write-order FIFO, and
// the W channel takes whole bursts from the client at its head, in AW order. R and B are registered once and steered
// back by the client field of the ID, with rready and bready held high outside reset.
module hsw_axi_mux
  import hsw_pkg::*;
#(
    parameter int unsigned NumClients = DramClients,
    parameter int unsigned WriteOrderDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Client ports
    input  logic      [NumClients-1:0] dram_req_valid_i,
    output logic      [NumClients-1:0] dram_req_ready_o,
    input  dram_req_t [NumClients-1:0] dram_req_i,
    input  logic      [NumClients-1:0] dram_w_valid_i,
    output logic      [NumClients-1:0] dram_w_ready_o,
    input  axi_w_t    [NumClients-1:0] dram_w_i,
    output logic      [NumClients-1:0] dram_r_valid_o,
    output axi_r_t    [NumClients-1:0] dram_r_o,
    output logic      [NumClients-1:0] dram_b_valid_o,
    output axi_b_t    [NumClients-1:0] dram_b_o,

    // Error responses: lane 0 an R beat, lane 1 a B response
    output logic      [           1:0] err_valid_o,
    output dram_err_t [           1:0] err_o,

    // AXI4 master
    output logic    axi_awvalid_o,
    input  logic    axi_awready_i,
    output axi_ax_t axi_aw_o,
    output logic    axi_wvalid_o,
    input  logic    axi_wready_i,
    output axi_w_t  axi_w_o,
    input  logic    axi_bvalid_i,
    output logic    axi_bready_o,
    input  axi_b_t  axi_b_i,
    output logic    axi_arvalid_o,
    input  logic    axi_arready_i,
    output axi_ax_t axi_ar_o,
    input  logic    axi_rvalid_i,
    output logic    axi_rready_o,
    input  axi_r_t  axi_r_i
);

  `include "hsw_assert.svh"

  localparam int unsigned ClientWidth = DramClientWidth;
  localparam int unsigned LenWidth = 8;
  localparam int unsigned SliceDepth = 2;

  if (NumClients > (1 << ClientWidth) || NumClients < 2) begin : g_bad_clients
    $fatal(1, "hsw_axi_mux: NumClients must be 2 to %0d", 1 << ClientWidth);
  end

  typedef logic [NumClients-1:0] client_mask_t;
  typedef logic [ClientWidth-1:0] client_t;

  typedef struct packed {
    client_t             client;
    logic [LenWidth-1:0] len;
  } write_order_t;

  // Lowest request at or above the rotating mask, else the lowest request overall
  function automatic client_mask_t round_robin(client_mask_t request, client_mask_t above_last);
    client_mask_t masked;
    masked = request & above_last;
    if (masked != '0) return masked & (~masked + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic client_mask_t mask_above(client_mask_t grant);
    return ~((grant << 1) - 1'b1);
  endfunction

  function automatic client_t encode(client_mask_t onehot);
    client_t index;
    index = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (onehot[c]) index = index | client_t'(c);
    end
    return index;
  endfunction

  function automatic axi_ax_t make_ax(client_t client, logic [DramLocalIdWidth-1:0] local_id,
                                      dram_addr_t addr, logic [LenWidth-1:0] len);
    axi_ax_t ax;
    ax.id    = {client, local_id};
    ax.addr  = addr;
    ax.len   = len;
    ax.size  = AxiSize32B;
    ax.burst = AxiBurstIncr;
    return ax;
  endfunction

  client_mask_t write_request;
  client_mask_t read_request;

  for (genvar c = 0; c < NumClients; c++) begin : g_request
    assign write_request[c] = dram_req_valid_i[c] && dram_req_i[c].write;
    assign read_request[c]  = dram_req_valid_i[c] && !dram_req_i[c].write;
  end

  // AW arbitration
  client_mask_t aw_mask_q;
  client_mask_t aw_grant;
  client_t aw_client;
  logic aw_slice_ready;
  logic order_ready;
  logic aw_push;

  assign aw_grant  = round_robin(write_request, aw_mask_q);
  assign aw_client = encode(aw_grant);
  assign aw_push   = (write_request != '0) && aw_slice_ready && order_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_mask_q <= '0;
    end else if (aw_push) begin
      aw_mask_q <= mask_above(aw_grant);
    end
  end

  hsw_fifo #(
      .Width($bits(axi_ax_t)),
      .Depth(SliceDepth)
  ) u_aw_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(aw_push),
      .push_ready_o(aw_slice_ready),
      .push_data_i(make_ax(
          aw_client, dram_req_i[aw_client].id, dram_req_i[aw_client].addr, dram_req_i[aw_client].len
      )),
      .pop_valid_o(axi_awvalid_o),
      .pop_ready_i(axi_awready_i),
      .pop_data_o(axi_aw_o),
      .count_o()
  );

  // Write order, one entry per granted write burst
  logic order_valid;
  write_order_t order_head;
  logic order_pop;

  hsw_fifo #(
      .Width($bits(write_order_t)),
      .Depth(WriteOrderDepth)
  ) u_write_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_push),
      .push_ready_o(order_ready),
      .push_data_i ({aw_client, dram_req_i[aw_client].len}),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      .count_o     ()
  );

  // W beats of the head burst
  logic [LenWidth-1:0] beat_q;
  logic w_slice_ready;
  logic w_push;
  logic w_last;
  axi_w_t w_beat;

  assign w_last = (beat_q == order_head.len);
  assign w_push = order_valid && dram_w_valid_i[order_head.client] && w_slice_ready;
  assign order_pop = w_push && w_last;

  always_comb begin
    w_beat      = dram_w_i[order_head.client];
    w_beat.last = w_last;
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_w_ready
    assign dram_w_ready_o[c] = order_valid && (order_head.client == client_t'(c)) && w_slice_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_push) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  hsw_fifo #(
      .Width($bits(axi_w_t)),
      .Depth(SliceDepth)
  ) u_w_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(w_push),
      .push_ready_o(w_slice_ready),
      .push_data_i (w_beat),
      .pop_valid_o (axi_wvalid_o),
      .pop_ready_i (axi_wready_i),
      .pop_data_o  (axi_w_o),
      .count_o     ()
  );

  // AR arbitration
  client_mask_t ar_mask_q;
  client_mask_t ar_grant;
  client_t ar_client;
  logic ar_slice_ready;
  logic ar_push;

  assign ar_grant  = round_robin(read_request, ar_mask_q);
  assign ar_client = encode(ar_grant);
  assign ar_push   = (read_request != '0) && ar_slice_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_mask_q <= '0;
    end else if (ar_push) begin
      ar_mask_q <= mask_above(ar_grant);
    end
  end

  hsw_fifo #(
      .Width($bits(axi_ax_t)),
      .Depth(SliceDepth)
  ) u_ar_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(ar_push),
      .push_ready_o(ar_slice_ready),
      .push_data_i(make_ax(
          ar_client, dram_req_i[ar_client].id, dram_req_i[ar_client].addr, dram_req_i[ar_client].len
      )),
      .pop_valid_o(axi_arvalid_o),
      .pop_ready_i(axi_arready_i),
      .pop_data_o(axi_ar_o),
      .count_o()
  );

  for (genvar c = 0; c < NumClients; c++) begin : g_req_ready
    assign dram_req_ready_o[c] = (aw_grant[c] && aw_slice_ready && order_ready) ||
                                 (ar_grant[c] && ar_slice_ready);
  end

  // Response ready, low in reset
  logic response_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_ready_q <= 1'b0;
    end else begin
      response_ready_q <= 1'b1;
    end
  end

  assign axi_rready_o = response_ready_q;
  assign axi_bready_o = response_ready_q;

  // R and B routing
  logic r_valid_q;
  axi_r_t r_q;
  logic b_valid_q;
  axi_b_t b_q;
  client_t r_client;
  client_t b_client;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rvalid_i && response_ready_q;
      b_valid_q <= axi_bvalid_i && response_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rvalid_i && response_ready_q) r_q <= axi_r_i;
    if (axi_bvalid_i && response_ready_q) b_q <= axi_b_i;
  end

  assign r_client = r_q.id[AxiIdWidth-1-:ClientWidth];
  assign b_client = b_q.id[AxiIdWidth-1-:ClientWidth];

  // SLVERR and DECERR are reported here, and the response is still delivered so the client carries on with the data
  assign err_valid_o[0] = r_valid_q && r_q.resp[1];
  assign err_valid_o[1] = b_valid_q && b_q.resp[1];
  assign err_o[0] = '{write: 1'b0, resp: r_q.resp, id: r_q.id};
  assign err_o[1] = '{write: 1'b1, resp: b_q.resp, id: b_q.id};

  for (genvar c = 0; c < NumClients; c++) begin : g_response
    assign dram_r_valid_o[c] = r_valid_q && (r_client == client_t'(c));
    assign dram_b_valid_o[c] = b_valid_q && (b_client == client_t'(c));

    // Clients see every response as OKAY, because the error has already been reported here
    always_comb begin
      dram_r_o[c]      = r_q;
      dram_r_o[c].id   = AxiIdWidth'(r_q.id[DramLocalIdWidth-1:0]);
      dram_r_o[c].resp = 2'b00;
      dram_b_o[c]      = b_q;
      dram_b_o[c].id   = AxiIdWidth'(b_q.id[DramLocalIdWidth-1:0]);
      dram_b_o[c].resp = 2'b00;
    end
  end

  // Client checks
  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    `HSW_ASSERT_KNOWN(ReqValidKnown, dram_req_valid_i[c])
    `HSW_ASSERT_KNOWN(WValidKnown, dram_w_valid_i[c])
    `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_i[c], dram_req_ready_o[c], dram_req_i[c])
    `HSW_ASSERT_HANDSHAKE(WHandshake, dram_w_valid_i[c], dram_w_ready_o[c], dram_w_i[c])
    `HSW_ASSERT(ReqAligned, dram_req_valid_i[c] |-> dram_req_i[c].addr[4:0] == '0)
    `HSW_ASSERT(ReqWithin4k,
                dram_req_valid_i[c] |->
                    ({2'b0, dram_req_i[c].addr[11:0]} + ((14'(dram_req_i[c].len) + 14'd1) << 5)) <= 14'd4096)
    `HSW_ASSERT(WLastMatchesLen,
                dram_w_valid_i[c] && dram_w_ready_o[c] |-> dram_w_i[c].last == w_last)
  end

  // AXI checks
  `HSW_ASSERT_HANDSHAKE(AwHandshake, axi_awvalid_o, axi_awready_i, axi_aw_o)
  `HSW_ASSERT_HANDSHAKE(WHandshakeOut, axi_wvalid_o, axi_wready_i, axi_w_o)
  `HSW_ASSERT_HANDSHAKE(ArHandshake, axi_arvalid_o, axi_arready_i, axi_ar_o)
  `HSW_ASSERT_KNOWN(AwReadyKnown, axi_awready_i)
  `HSW_ASSERT_KNOWN(WReadyKnown, axi_wready_i)
  `HSW_ASSERT_KNOWN(ArReadyKnown, axi_arready_i)
  `HSW_ASSERT_KNOWN(BValidKnown, axi_bvalid_i)
  `HSW_ASSERT_KNOWN(RValidKnown, axi_rvalid_i)
  `HSW_ASSERT(
      RClientInRange,
      axi_rvalid_i && axi_rready_o |-> 32'(axi_r_i.id[AxiIdWidth-1-:ClientWidth]) < NumClients)
  `HSW_ASSERT(
      BClientInRange,
      axi_bvalid_i && axi_bready_o |-> 32'(axi_b_i.id[AxiIdWidth-1-:ClientWidth]) < NumClients)
  `HSW_ASSERT(OneGrantPerChannel, $onehot0(aw_grant) && $onehot0(ar_grant))
  `HSW_ASSERT(GrantsDisjoint, (aw_grant & ar_grant) == '0)
  `HSW_ASSERT(WOnlyAfterAw, w_push |-> order_valid)

endmodule
