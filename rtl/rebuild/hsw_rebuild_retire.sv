// Retirements and erases from the journal, folded into the loaded tables
//
// A retirement record newer than the checkpoint names a plane whose bad bit the checkpoint's copy of the table may
// lack. We set that bit in the row at BBT_BASE with a read, modify and write of the row's word, one record at a
// time, and wait for each write to be answered before the next read, so two records of one superblock never race.
// An erase record carries the superblock's new erase count. We read its word of the loaded superblock table image
// and write back the larger of the two counts with the strobes of the count field alone. Two records can share a
// sequence and reach us in either order, and counts only rise, so the larger one is the newer.
module hsw_rebuild_retire
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
#(
    parameter logic [DramLocalIdWidth-1:0] ReadId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input dram_addr_t bbt_base_i,
    input dram_addr_t table_base_i,

    // Retirements, in journal order
    input  logic   rec_valid_i,
    output logic   rec_ready_o,
    input  sb_id_t rec_sb_i,
    input  logic [DieWidth+PlaneWidth-1:0] rec_plane_i,
    input  logic   rec_erase_i,
    input  erase_count_t rec_count_i,
    output logic   idle_o,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i
);

  `include "hsw_assert.svh"

  localparam int unsigned Depth = 8;
  localparam int unsigned CountByte = 2;

  typedef struct packed {
    sb_id_t                        sb;
    logic [DieWidth+PlaneWidth-1:0] plane;
    logic                          erase;
    erase_count_t                  count;
  } retire_t;

  typedef enum logic [2:0] {
    RtIdle,
    RtRead,
    RtWait,
    RtWrite,
    RtData,
    RtAck
  } retire_e;

  retire_e state_q;
  retire_t head;
  logic head_valid;
  logic head_pop;
  logic [AxiDataWidth-1:0] row_q;
  retire_t push;

  assign push.sb    = rec_sb_i;
  assign push.plane = rec_plane_i;
  assign push.erase = rec_erase_i;
  assign push.count = rec_count_i;

  hsw_fifo #(
      .Width($bits(retire_t)),
      .Depth(Depth)
  ) u_records (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(rec_valid_i),
      .push_ready_o(rec_ready_o),
      .push_data_i (push),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     ()
  );

  logic         my_beat;
  erase_count_t image_count;
  erase_count_t larger_count;

  assign my_beat      = dram_r_valid_i && (dram_r_i.id[DramLocalIdWidth-1:0] == ReadId);
  assign image_count  = dram_r_i.data[8*CountByte+:$bits(erase_count_t)];
  assign larger_count = (image_count > head.count) ? image_count : head.count;
  assign head_pop = (state_q == RtAck) && dram_b_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RtIdle;
      row_q   <= '0;
    end else begin
      unique case (state_q)
        RtIdle: begin
          if (head_valid) state_q <= RtRead;
        end

        RtRead: if (dram_req_ready_i) state_q <= RtWait;

        RtWait: begin
          if (my_beat) begin
            if (head.erase) begin
              row_q <= AxiDataWidth'(larger_count) << (8 * CountByte);
            end else begin
              row_q             <= dram_r_i.data;
              row_q[head.plane] <= 1'b1;
            end
            state_q <= RtWrite;
          end
        end

        RtWrite: if (dram_req_ready_i) state_q <= RtData;

        RtData: if (dram_w_ready_i) state_q <= RtAck;

        RtAck: if (dram_b_valid_i) state_q <= RtIdle;

        default: state_q <= RtIdle;
      endcase
    end
  end

  always_comb begin
    dram_req_o       = '0;
    dram_req_o.write = state_q == RtWrite;
    dram_req_o.addr  = bbt_base_i + (dram_addr_t'(head.sb) << SbtWordShift);
    if (head.erase) dram_req_o.addr = table_base_i + (dram_addr_t'(head.sb) << SbtWordShift);
    dram_req_o.id    = ReadId;
  end

  assign dram_req_valid_o = (state_q == RtRead) || (state_q == RtWrite);
  assign dram_w_valid_o   = state_q == RtData;
  assign dram_w_o.data    = row_q;
  assign dram_w_o.strb    = head.erase ? (AxiStrbWidth'(2'b11) << CountByte) : '1;
  assign dram_w_o.last    = 1'b1;
  assign idle_o           = (state_q == RtIdle) && !head_valid;

  logic unused_retire;
  assign unused_retire = ^{dram_r_i.resp, dram_r_i.last};

  `HSW_ASSERT(BeatOnlyWhenAsked, my_beat |-> (state_q == RtWait))
  `HSW_ASSERT(AnswerOnlyWhenWaiting, dram_b_valid_i |-> (state_q == RtAck))
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)

endmodule
