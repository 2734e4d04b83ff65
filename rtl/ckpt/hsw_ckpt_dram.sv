// Checkpoint DRAM client: staging writes in 16-beat bursts, single-beat writes and single-beat reads
module hsw_ckpt_dram
  import hsw_pkg::*;
#(
    localparam int unsigned BurstBeats = 16,
    localparam int unsigned MaxBursts = 256,
    localparam int unsigned BurstCountWidth = $clog2(MaxBursts + 1),
    localparam int unsigned WordIndexWidth = $clog2(MaxBursts * BurstBeats)
) (
    input logic clk_i,
    input logic rst_ni,

    // Write job: words arrive in order and word_index_o names the next one
    input  logic                             write_start_i,
    input  logic                             write_single_i,
    input  dram_addr_t                       write_base_i,
    input  logic       [BurstCountWidth-1:0] write_bursts_i,
    output logic       [ WordIndexWidth-1:0] word_index_o,
    input  logic                             word_valid_i,
    output logic                             word_ready_o,
    input  logic       [   AxiDataWidth-1:0] word_i,
    output logic                             write_done_o,

    // Read of one word
    input  logic                    read_start_i,
    input  dram_addr_t              read_addr_i,
    output logic                    read_valid_o,
    output logic [AxiDataWidth-1:0] read_data_o,

    // DRAM client
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i,
    input  axi_b_t    dram_b_i
);

  `include "hsw_assert.svh"

  localparam int unsigned BurstBytesLog2 = 9;

  // Job state
  logic                       writing_q;
  logic                       reading_q;
  logic                       single_q;
  dram_addr_t                 base_q;
  logic [BurstCountWidth-1:0] bursts_q;
  logic [BurstCountWidth-1:0] requested_q;
  logic [BurstCountWidth-1:0] acked_q;
  logic [ WordIndexWidth:0]   sent_q;
  logic                       read_pend_q;

  // Requests: the burst requests of a write, or the one read
  logic req_valid_q;
  logic req_free;
  logic write_req;
  logic read_req;

  assign req_free  = !req_valid_q || dram_req_ready_i;
  assign write_req = writing_q && req_free && (requested_q != bursts_q);
  assign read_req  = read_pend_q && req_free && !write_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      dram_req_o  <= '0;
    end else if (write_req || read_req) begin
      req_valid_q      <= 1'b1;
      dram_req_o.write <= write_req;
      dram_req_o.addr  <= write_req ? base_q + (dram_addr_t'(requested_q) << BurstBytesLog2) : read_addr_i;
      dram_req_o.len   <= (write_req && !single_q) ? 8'(BurstBeats - 1) : 8'd0;
      dram_req_o.id    <= '0;
    end else if (dram_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign dram_req_valid_o = req_valid_q;

  // Write data
  logic beat;

  assign word_index_o   = sent_q[WordIndexWidth-1:0];
  assign dram_w_valid_o = writing_q && word_valid_i && (sent_q < {bursts_q, 4'b0});
  assign dram_w_o       = '{data: word_i, strb: '1, last: sent_q[3:0] == 4'hF};
  assign word_ready_o   = writing_q && dram_w_ready_i && (sent_q < {bursts_q, 4'b0});
  assign beat           = dram_w_valid_o && dram_w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q   <= 1'b0;
      reading_q   <= 1'b0;
      single_q    <= 1'b0;
      read_pend_q <= 1'b0;
      base_q      <= '0;
      bursts_q    <= '0;
      requested_q <= '0;
      acked_q     <= '0;
      sent_q      <= '0;
    end else begin
      if (write_start_i) begin
        writing_q   <= 1'b1;
        single_q    <= write_single_i;
        base_q      <= write_base_i;
        bursts_q    <= write_bursts_i;
        requested_q <= '0;
        acked_q     <= '0;
        // A single write is one burst of one beat at the base. Its count starts at the last beat of a burst, so the
        // beat carries last and the burst count still ends the job.
        sent_q      <= write_single_i ? (WordIndexWidth + 1)'(BurstBeats - 1) : '0;
      end else if (writing_q) begin
        if (write_req) requested_q <= requested_q + 1'b1;
        if (beat) sent_q <= sent_q + 1'b1;
        if (dram_b_valid_i) acked_q <= acked_q + 1'b1;
        if (write_done_o) writing_q <= 1'b0;
      end
      if (read_start_i) begin
        read_pend_q <= 1'b1;
        reading_q   <= 1'b1;
      end else begin
        if (read_req) read_pend_q <= 1'b0;
        if (dram_r_valid_i) reading_q <= 1'b0;
      end
    end
  end

  assign write_done_o = writing_q && (acked_q == bursts_q) && (requested_q == bursts_q);

  // Read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o <= 1'b0;
    end else begin
      read_valid_o <= dram_r_valid_i && reading_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dram_r_valid_i) read_data_o <= dram_r_i.data;
  end

  logic unused_dram;
  assign unused_dram = ^{dram_r_i.id, dram_r_i.resp, dram_r_i.last, dram_b_i};

  // Checks
  `HSW_ASSERT(WriteStartIdle, write_start_i |-> !writing_q)
  `HSW_ASSERT(ReadStartIdle, read_start_i |-> !reading_q)
  `HSW_ASSERT(SingleIsOneBurst, write_start_i && write_single_i |-> write_bursts_i == BurstCountWidth'(1))
  `HSW_ASSERT(AckExpected, dram_b_valid_i |-> writing_q && acked_q < requested_q)
  `HSW_ASSERT(ReadExpected, dram_r_valid_i |-> reading_q)
  `HSW_ASSERT_HANDSHAKE(DramReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_HANDSHAKE(DramWriteHandshake, dram_w_valid_o, dram_w_ready_i, dram_w_o)

endmodule
