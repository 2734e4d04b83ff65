// Chunk reads of the bitmap cache waiting for their line, in touch order, and the slots they hold
module hsw_valid_chunks
  import hsw_pkg::*;
  import hsw_valid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   push_i,
    input logic [BmSlotWidth-1:0] push_slot_i,
    input logic                   issue_i,
    input logic                   pop_i,

    input  logic [    BmSlots-1:0] filling_i,
    output logic                   ready_o,
    output logic [BmSlotWidth-1:0] head_slot_o,
    output logic [    BmSlots-1:0] held_o
);

  `include "hsw_assert.svh"

  localparam int unsigned ChunkPtrWidth = $clog2(BmChunkDepth);

  typedef logic [BmSlotWidth-1:0] slot_t;

  slot_t [ BmChunkDepth-1:0] chunk_slot_q;
  logic  [ BmChunkDepth-1:0] chunk_valid_q;
  logic  [ChunkPtrWidth-1:0] chunk_head_q;
  logic  [ChunkPtrWidth-1:0] chunk_tail_q;
  logic  [  ChunkPtrWidth:0] chunk_count_q;
  logic                      chunk_busy_q;

  assign head_slot_o = chunk_slot_q[chunk_head_q];
  assign ready_o = (chunk_count_q != '0) && !chunk_busy_q && !filling_i[head_slot_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_head_q  <= '0;
      chunk_tail_q  <= '0;
      chunk_count_q <= '0;
      chunk_busy_q  <= 1'b0;
      chunk_valid_q <= '0;
    end else begin
      if (push_i) begin
        chunk_tail_q <= chunk_tail_q + 1'b1;
        chunk_valid_q[chunk_tail_q] <= 1'b1;
      end
      if (pop_i) begin
        chunk_head_q <= chunk_head_q + 1'b1;
        chunk_valid_q[chunk_head_q] <= 1'b0;
      end
      chunk_count_q <= chunk_count_q + (ChunkPtrWidth + 1)'(push_i) - (ChunkPtrWidth + 1)'(pop_i);
      if (issue_i) begin
        chunk_busy_q <= 1'b1;
      end else if (pop_i) begin
        chunk_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) chunk_slot_q[chunk_tail_q] <= push_slot_i;
  end

  always_comb begin
    held_o = '0;
    for (int e = 0; e < BmChunkDepth; e++) begin
      if (chunk_valid_q[e]) held_o[chunk_slot_q[e]] = 1'b1;
    end
  end

  `HSW_ASSERT(ChunkNoOverflow, push_i |-> chunk_count_q < (ChunkPtrWidth + 1)'(BmChunkDepth))
  `HSW_ASSERT(IssueOnlyReady, issue_i |-> ready_o)
  `HSW_ASSERT(PopOnlyBusy, pop_i |-> chunk_busy_q)

endmodule
