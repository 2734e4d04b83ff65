// Erase barrier of finished victims
//
// A record stage takes finished victims and superblocks released by a checkpoint in turn. It raises each one's erase
// count, hands the journal an erase record with the new count and queues the superblock, so the records of a burst
// of victims share journal units. The head of that queue waits until its record is programmed, so rebuild always
// finds the count of a superblock that may have been erased. A victim also waits until all_durable has reached the
// sequence at which its count fell to zero, padding meanwhile, and until intake holds no read in it. It asks the
// journal for an early unit only once it is durable, so the records of victims that finish meanwhile share that
// unit. Then it asks the manager for its bad-block row read, which starts its erase. Rebuild raises the count of its
// own erases at the load, so these are queued without a record.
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
    input  logic   release_rebuild_i,
    output logic   release_pop_o,

    // Count raise and erase record
    input  seq_t         seq_cur_i,
    output logic         raise_rd_valid_o,
    input  logic         raise_rd_ready_i,
    output sb_id_t       raise_sb_o,
    input  erase_count_t raise_count_i,
    output logic         raise_wr_valid_o,
    input  logic         raise_wr_ready_i,
    output logic         erase_rec_valid_o,
    input  logic         erase_rec_ready_i,
    output erase_rec_t   erase_rec_o,
    input  logic         cap_valid_i,
    input  seq_t         cap_seq_i,
    input  logic         cap_own_seq_i,
    output logic         record_flush_o,
    output logic         record_wait_o,
    output logic         record_pending_o,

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
  localparam int unsigned RecordedDepth = 16;

  typedef enum logic [1:0] {
    RecordIdle,
    RecordRaise,
    RecordRaiseWait,
    RecordHand
  } record_state_e;

  typedef enum logic [2:0] {
    VictimIdle,
    VictimBarrier,
    VictimQuery,
    VictimAnswer,
    VictimRead
  } victim_state_e;

  typedef struct packed {
    sb_id_t sb;
    seq_t   seq;
    seq_t   taken_seq;
    logic   releasing;
    logic   recorded;
  } recorded_t;

  victim_state_e                        state_q;
  record_state_e                        record_state_q;
  logic                                 push_ready;
  logic                                 head_valid;
  sb_seq_evt_t                          head;
  logic                                 pop;
  logic                                 record_releasing_q;
  logic                                 durable_hi_gt_q;
  logic                                 durable_hi_eq_q;
  logic                                 durable_lo_ge_q;
  logic                                 durable_q;
  logic          [                 1:0] barrier_wait_q;
  logic                                 cap_hi_gt_q;
  logic                                 cap_hi_eq_q;
  logic                                 cap_lo_gt_q;
  logic                                 cap_lo_eq_q;
  logic                                 cap_own_q;
  logic                                 cap_none_q;
  logic                                 recorded_q;
  logic                                 hold_hi_lt_q;
  logic                                 hold_hi_eq_q;
  logic                                 hold_lo_le_q;
  logic                                 journal_holds_q;
  logic                                 record_fire;
  logic                                 queue_push;
  logic                                 queue_ready;
  recorded_t                            queue_in;
  logic                                 work_valid;
  recorded_t                            work;
  seq_t                                 record_seq;
  sb_id_t                               record_sb;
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

  // ---------------------------------------------------------------------------
  // Record stage: victims first, then releases. A rebuild erase goes to the queue at once.
  logic rebuild_direct;

  assign rebuild_direct = (record_state_q == RecordIdle) && !head_valid && release_valid_i && release_rebuild_i;
  assign record_sb = record_releasing_q ? release_sb_i : head.sb;
  assign raise_sb_o = record_sb;
  assign raise_rd_valid_o = record_state_q == RecordRaise;
  assign erase_rec_valid_o = (record_state_q == RecordHand) && raise_wr_ready_i && queue_ready;
  assign erase_rec_o = '{sb: record_sb, count: raise_count_i};
  assign record_fire = erase_rec_valid_o && erase_rec_ready_i;
  assign raise_wr_valid_o = record_fire;

  // The journal places the record one above the last sequence taken. We queue the sequence taken as it comes in and
  // add the one at the head of the queue, which keeps the increment off the path from the port.
  always_comb begin
    queue_in = '{
        sb: record_sb,
        seq: head.seq,
        taken_seq: seq_cur_i,
        releasing: record_releasing_q,
        recorded: 1'b1
    };
    if (rebuild_direct) queue_in = '{sb: release_sb_i, seq: '0, taken_seq: '0, releasing: 1'b1, recorded: 1'b0};
  end

  assign queue_push = record_fire || (rebuild_direct && queue_ready);
  assign pop = record_fire && !record_releasing_q;
  assign release_pop_o = (record_fire && record_releasing_q) || (rebuild_direct && queue_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_state_q     <= RecordIdle;
      record_releasing_q <= 1'b0;
    end else begin
      unique case (record_state_q)
        RecordIdle: begin
          if (head_valid) begin
            record_state_q     <= RecordRaise;
            record_releasing_q <= 1'b0;
          end else if (release_valid_i && !release_rebuild_i) begin
            record_state_q     <= RecordRaise;
            record_releasing_q <= 1'b1;
          end
        end
        RecordRaise: if (raise_rd_ready_i) record_state_q <= RecordRaiseWait;
        RecordRaiseWait: record_state_q <= RecordHand;
        RecordHand: if (record_fire) record_state_q <= RecordIdle;
        default: record_state_q <= RecordIdle;
      endcase
    end
  end

  hsw_fifo #(
      .Width($bits(recorded_t)),
      .Depth(RecordedDepth)
  ) u_recorded (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_data_i (queue_in),
      .pop_valid_o (work_valid),
      .pop_ready_i (read_fire_i),
      .pop_data_o  (work),
      .count_o     ()
  );

  assign record_seq = work.taken_seq + 1'b1;

  // ---------------------------------------------------------------------------
  // Durability of the queue head

  // 64-bit compare in two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      durable_hi_gt_q <= 1'b0;
      durable_hi_eq_q <= 1'b0;
      durable_lo_ge_q <= 1'b0;
      durable_q       <= 1'b0;
    end else begin
      durable_hi_gt_q <= all_durable_i[SeqWidth-1:32] > work.seq[SeqWidth-1:32];
      durable_hi_eq_q <= all_durable_i[SeqWidth-1:32] == work.seq[SeqWidth-1:32];
      durable_lo_ge_q <= all_durable_i[31:0] >= work.seq[31:0];
      durable_q       <= durable_hi_gt_q || (durable_hi_eq_q && durable_lo_ge_q);
    end
  end

  // The record is programmed once the journal's oldest unprogrammed record lies above it. A trim or uncorrectable
  // record of the same sequence lies above it too, because the journal takes it only after our record. Without that
  // tie-break such a record in a unit with no system slot would hold the erase that pays back the slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_hi_gt_q <= 1'b0;
      cap_hi_eq_q <= 1'b0;
      cap_lo_gt_q <= 1'b0;
      cap_lo_eq_q <= 1'b0;
      cap_own_q   <= 1'b0;
      cap_none_q  <= 1'b0;
      recorded_q  <= 1'b0;
    end else begin
      cap_hi_gt_q <= cap_seq_i[SeqWidth-1:32] > record_seq[SeqWidth-1:32];
      cap_hi_eq_q <= cap_seq_i[SeqWidth-1:32] == record_seq[SeqWidth-1:32];
      cap_lo_gt_q <= cap_seq_i[31:0] > record_seq[31:0];
      cap_lo_eq_q <= cap_seq_i[31:0] == record_seq[31:0];
      cap_own_q   <= cap_own_seq_i;
      cap_none_q  <= !cap_valid_i;
      recorded_q  <= cap_none_q || cap_hi_gt_q || (cap_hi_eq_q && (cap_lo_gt_q || (cap_lo_eq_q && cap_own_q)));
    end
  end

  // The journal holds all_durable below the head while its oldest unprogrammed record is at or below the head's seq
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_hi_lt_q    <= 1'b0;
      hold_hi_eq_q    <= 1'b0;
      hold_lo_le_q    <= 1'b0;
      journal_holds_q <= 1'b0;
    end else begin
      hold_hi_lt_q    <= cap_seq_i[SeqWidth-1:32] < work.seq[SeqWidth-1:32];
      hold_hi_eq_q    <= cap_seq_i[SeqWidth-1:32] == work.seq[SeqWidth-1:32];
      hold_lo_le_q    <= cap_seq_i[31:0] <= work.seq[31:0];
      journal_holds_q <= !cap_none_q && (hold_hi_lt_q || (hold_hi_eq_q && hold_lo_le_q));
    end
  end

  assign read_want_o = state_q == VictimRead;
  assign read_sb_o = work.sb;
  assign rdq_valid_o = state_q == VictimQuery;
  assign rdq_sb_o = work.sb;
  assign barrier_pad_o = (state_q == VictimBarrier) && !work.releasing && !durable_q;

  // Early journal unit. Before the head is durable its record cannot help, so it asks only while a journal record
  // holds its all_durable. Victims that finish meanwhile put their records in the same unit.
  logic record_unprogrammed;
  logic durable_wait;

  assign record_unprogrammed = (state_q == VictimBarrier) && (barrier_wait_q == 2'd2) && work.recorded && !recorded_q;
  assign durable_wait = (state_q == VictimBarrier) && (barrier_wait_q == 2'd2) && !work.releasing && !durable_q;
  assign record_flush_o = (record_unprogrammed && !durable_wait) || (durable_wait && journal_holds_q);

  // The head's record has not been programmed yet. A victim that is not durable counts too, because the oldest
  // unprogrammed journal record can be what holds all_durable.
  assign record_wait_o = record_unprogrammed;

  // The same wait as seen by the checkpoint hold, which must not lapse while the record stage hands a record over and
  // the head moves into its compare. It covers the offer, the head before its compare has settled, and the head whose
  // record is not programmed.
  assign record_pending_o = erase_rec_valid_o ||
      (work_valid && work.recorded &&
       ((state_q == VictimIdle) || ((state_q == VictimBarrier) && ((barrier_wait_q != 2'd2) || !recorded_q))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= VictimIdle;
      barrier_wait_q <= '0;
      answer_wait_q  <= '0;
    end else begin
      unique case (state_q)
        VictimIdle: begin
          if (work_valid) begin
            state_q        <= VictimBarrier;
            barrier_wait_q <= '0;
          end
        end
        VictimBarrier: begin
          // The compare results trail the head by two cycles
          if (barrier_wait_q != 2'd2) begin
            barrier_wait_q <= barrier_wait_q + 1'b1;
          end else if ((recorded_q || !work.recorded) && (work.releasing || durable_q)) begin
            state_q <= work.releasing ? VictimRead : VictimQuery;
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
  `HSW_ASSERT(RecordedQueueNoOverflow, queue_push |-> queue_ready)
  `HSW_ASSERT(QueryAnsweredInTwo, state_q == VictimAnswer |-> answer_wait_q < 2'd2 || rdq_rsp_valid_i)
  `HSW_ASSERT(QueryAnswerExpected, rdq_rsp_valid_i |-> state_q == VictimAnswer)
  `HSW_ASSERT(ReadFireWanted, read_fire_i |-> read_want_o)
  `HSW_ASSERT(RecordHeadKept, record_state_q != RecordIdle |-> (record_releasing_q ? release_valid_i : head_valid))
  `HSW_ASSERT(WorkHeadKept, state_q != VictimIdle |-> work_valid)
  // A head held back by an unprogrammed journal record must ask for the unit, or it would wait for ever
  `HSW_ASSERT(JournalHoldAsked,
              durable_wait && $past(cap_valid_i, 2) && ($past(cap_seq_i, 2) <= work.seq) |-> record_flush_o)

endmodule
