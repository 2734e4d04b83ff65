// Commit stage of the map update engine: sequence numbers, commit records and answers to the issuers
//
// Every op that leaves the cache's write stage is decoded here. A landed EXCHANGE or CAS takes the next sequence
// number and its stream's slot and emits a commit record, an UNMAP that cleared a mapped entry emits one under its
// trim's sequence, and every op answers its issuer. A trim start takes a sequence number of its own, never in the
// same cycle as a commit.
module hsw_map_commit
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sequence control
    input  logic format_i,
    input  seq_t seq_init_i,
    input  logic seq_load_valid_i,
    input  seq_t seq_load_i,
    input  logic trim_start_i,
    output seq_t seq_cur_o,
    output seq_t seq_next_o,

    // Write stage of the cache
    input logic          done_valid_i,
    input map_cache_op_t done_op_i,
    input logic          done_landed_i,
    input ppa_t          done_old_i,
    input ppa_t          done_new_i,
    input seq_t          unmap_seq_i,

    // Outcome, for the counters of the engine
    output logic                  change_o,
    output logic                  seq_taken_o,
    output logic                  unmap_o,
    output logic                  uncorrectable_o,
    output logic                  credit_back_o,
    output logic [NumStreams-1:0] release_slot_o,
    output logic [NumStreams-1:0] slot_pop_o,

    output logic        commit_valid_o,
    output commit_rec_t commit_o,

    output logic     host_rsp_valid_o,
    output map_rsp_t host_rsp_o,
    output logic     gc_rsp_valid_o,
    output map_rsp_t gc_rsp_o,
    output logic     set_done_o,

    output logic     unc_rec_valid_o,
    output unc_rec_t unc_rec_o
);

  `include "hsw_assert.svh"

  map_cache_op_t done_op;
  assign done_op = done_op_i;

  logic done_write;
  logic done_cas;
  logic done_uncorrectable;
  logic done_unmap;
  logic done_change;
  logic done_seq;
  logic done_record;
  logic done_mapped;

  assign done_write = done_op.op == MapExchange;
  assign done_cas = done_op.op == MapCas;
  assign done_uncorrectable = done_op.op == MapCasUncorrectable;
  assign done_unmap = done_op.op == MapUnmap;
  assign done_change = done_valid_i && (done_write || done_cas || done_uncorrectable);
  assign done_seq = done_change && done_landed_i;
  assign done_mapped = done_old_i != PpaUnmapped && done_old_i != PpaUncorrectable;
  assign done_record = done_seq || (done_valid_i && done_unmap && done_mapped);

  assign change_o        = done_change;
  assign seq_taken_o     = done_seq;
  assign unmap_o         = done_valid_i && done_unmap;
  assign uncorrectable_o = done_valid_i && done_uncorrectable;
  assign credit_back_o   = (done_change || (done_valid_i && done_unmap)) && !done_record;

  for (genvar s = 0; s < NumStreams; s++) begin : g_pop
    assign slot_pop_o[s] = done_valid_i && (done_write || done_cas) && done_landed_i &&
                           done_op.stream == stream_e'(s);
    assign release_slot_o[s] = done_valid_i && (done_write || done_cas) && done_op.stream == stream_e'(s);
  end

  // Sequence numbers. Sequence 0 stands for none in spares and watermarks, so a format never starts there.
  seq_t seq_cur_q;
  seq_t seq_next_q;
  seq_t seq_first;

  assign seq_first = (seq_init_i == '0) ? SeqWidth'(1) : seq_init_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_cur_q  <= '0;
      seq_next_q <= SeqWidth'(1);
    end else if (format_i) begin
      seq_cur_q  <= seq_first - 1'b1;
      seq_next_q <= seq_first;
    end else if (seq_load_valid_i) begin
      seq_cur_q  <= seq_load_i;
      seq_next_q <= seq_load_i + 1'b1;
    end else if (done_seq || trim_start_i) begin
      seq_cur_q  <= seq_next_q;
      seq_next_q <= seq_next_q + 1'b1;
    end
  end

  assign seq_cur_o  = seq_cur_q;
  assign seq_next_o = seq_next_q;

  // Records and answers
  always_comb begin
    commit_o         = '0;
    commit_o.lba     = done_op.lba;
    commit_o.old_ppa = done_old_i;
    commit_o.new_ppa = done_new_i;
    commit_o.stream  = done_op.stream;
    commit_o.handle  = done_op.handle;
    commit_o.fua     = done_op.fua;
    if (done_unmap) begin
      commit_o.kind = CommitUnmap;
      commit_o.seq  = unmap_seq_i;
    end else begin
      commit_o.kind = done_write ? CommitWrite : CommitReloc;
      commit_o.seq  = seq_next_q;
    end
  end

  assign commit_valid_o = done_record;

  map_rsp_t rsp;
  always_comb begin
    rsp.id      = done_op.id;
    rsp.landed  = done_landed_i;
    rsp.old_ppa = done_old_i;
    rsp.new_ppa = done_new_i;
    rsp.seq     = done_seq ? seq_next_q : '0;
  end

  assign host_rsp_valid_o = done_valid_i && done_op.src == MapSrcHost;
  assign host_rsp_o = rsp;
  assign gc_rsp_valid_o = done_valid_i && done_op.src == MapSrcGc;
  assign gc_rsp_o = rsp;
  assign set_done_o = done_valid_i && done_op.src == MapSrcSet;

  // Journal record of an uncorrectable mark, in the cycle its sequence number is taken
  assign unc_rec_valid_o = done_seq && done_uncorrectable;
  assign unc_rec_o.lba = done_op.lba;
  assign unc_rec_o.seq = seq_next_q;

  logic unused_done;
  assign unused_done = ^{done_op.expect_ppa, done_op.trim_hit, done_op.way, done_op.window};

  `HSW_ASSERT(OneSeqPerCycle, !(done_seq && trim_start_i))
  `HSW_ASSERT_KNOWN(CommitValidKnown, commit_valid_o)

endmodule
