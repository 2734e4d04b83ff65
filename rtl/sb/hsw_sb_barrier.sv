// Erase barrier of finished victims
//
// A finished victim waits here until all_durable has reached the sequence at which its count fell to zero, padding
// meanwhile, and until intake holds no read in it. Then it asks the manager for its bad-block row read, which starts
// its erase. A superblock released by a checkpoint holds no host data and goes straight to the row read.
module hsw_sb_barrier
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        victim_done_valid_i,
    input sb_seq_evt_t victim_done_i,
    input seq_t        all_durable_i,
    output logic       barrier_pad_o,

    // Checkpoint releases
    input  logic   release_valid_i,
    input  sb_id_t release_sb_i,
    output logic   release_pop_o,

    // Read query to intake
    output logic   rdq_valid_o,
    output sb_id_t rdq_sb_o,
    input  logic   rdq_rsp_valid_i,
    input  logic   rdq_busy_i,

    // Row read of the superblock to erase
    output logic   read_want_o,
    output sb_id_t read_sb_o,
    input  logic   read_fire_i
);

  `include "hsw_assert.svh"

  localparam int unsigned VictimDepth = 16;

  typedef enum logic [2:0] {
    VictimIdle,
    VictimBarrier,
    VictimQuery,
    VictimAnswer,
    VictimRead
  } victim_state_e;

  victim_state_e                        state_q;
  logic                                 push_ready;
  logic                                 head_valid;
  sb_seq_evt_t                          head;
  logic                                 pop;
  logic                                 releasing_q;
  logic                                 durable_hi_gt_q;
  logic                                 durable_hi_eq_q;
  logic                                 durable_lo_ge_q;
  logic                                 durable_q;
  logic          [                 1:0] barrier_wait_q;
  logic          [                 1:0] answer_wait_q;

  hsw_fifo #(
      .Width($bits(sb_seq_evt_t)),
      .Depth(VictimDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(victim_done_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (victim_done_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     ()
  );

  // 64-bit compare in two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      durable_hi_gt_q <= 1'b0;
      durable_hi_eq_q <= 1'b0;
      durable_lo_ge_q <= 1'b0;
      durable_q       <= 1'b0;
    end else begin
      durable_hi_gt_q <= all_durable_i[SeqWidth-1:32] > head.seq[SeqWidth-1:32];
      durable_hi_eq_q <= all_durable_i[SeqWidth-1:32] == head.seq[SeqWidth-1:32];
      durable_lo_ge_q <= all_durable_i[31:0] >= head.seq[31:0];
      durable_q       <= durable_hi_gt_q || (durable_hi_eq_q && durable_lo_ge_q);
    end
  end

  assign read_want_o = state_q == VictimRead;
  assign read_sb_o = releasing_q ? release_sb_i : head.sb;
  assign pop = read_fire_i && !releasing_q;
  assign release_pop_o = read_fire_i && releasing_q;
  assign rdq_valid_o = state_q == VictimQuery;
  assign rdq_sb_o = head.sb;
  assign barrier_pad_o = (state_q == VictimBarrier) && !durable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= VictimIdle;
      barrier_wait_q <= '0;
      answer_wait_q  <= '0;
      releasing_q    <= 1'b0;
    end else begin
      unique case (state_q)
        VictimIdle: begin
          if (head_valid) begin
            state_q        <= VictimBarrier;
            barrier_wait_q <= '0;
            releasing_q    <= 1'b0;
          end else if (release_valid_i) begin
            state_q     <= VictimRead;
            releasing_q <= 1'b1;
          end
        end
        VictimBarrier: begin
          // The compare result trails the head by two cycles
          if (barrier_wait_q != 2'd2) begin
            barrier_wait_q <= barrier_wait_q + 1'b1;
          end else if (durable_q) begin
            state_q <= VictimQuery;
          end
        end
        VictimQuery: begin
          state_q       <= VictimAnswer;
          answer_wait_q <= '0;
        end
        VictimAnswer: begin
          answer_wait_q <= answer_wait_q + 1'b1;
          if (rdq_rsp_valid_i) state_q <= rdq_busy_i ? VictimQuery : VictimRead;
        end
        VictimRead: if (read_fire_i) state_q <= VictimIdle;
        default: state_q <= VictimIdle;
      endcase
    end
  end

  // Checks
  `HSW_ASSERT(VictimQueueNoOverflow, victim_done_valid_i |-> push_ready)
  `HSW_ASSERT(QueryAnsweredInTwo, state_q == VictimAnswer |-> answer_wait_q < 2'd2 || rdq_rsp_valid_i)
  `HSW_ASSERT(QueryAnswerExpected, rdq_rsp_valid_i |-> state_q == VictimAnswer)
  `HSW_ASSERT(ReadFireWanted, read_fire_i |-> read_want_o)

endmodule
