// First-commit and close events of the write streams, merged for the superblock manager
module hsw_alloc_sb_events
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [ DataStreams-1:0] first_valid_i,
    input sb_seq_evt_t [ DataStreams-1:0] first_i,
    input logic        [WriteStreams-1:0] close_valid_i,
    input sb_id_t      [WriteStreams-1:0] close_sb_i,
    input seq_t        [WriteStreams-1:0] close_seq_i,
    output logic       [WriteStreams-1:0] close_ready_o,

    output logic          sb_first_valid_o,
    output sb_seq_evt_t   sb_first_o,
    output logic          sb_close_valid_o,
    output sb_close_evt_t sb_close_o
);

  `include "hsw_assert.svh"

  logic                first_valid_q;
  sb_seq_evt_t         first_q;
  logic                close_valid_q;
  sb_close_evt_t       close_q;
  logic          [1:0] close_pick;

  always_comb begin
    close_pick = '0;
    for (int s = WriteStreams - 1; s >= 0; s--) begin
      if (close_valid_i[s]) close_pick = 2'(s);
    end
  end

  // A system superblock's close carries StreamSys, which keeps it out of the victim buckets
  for (genvar s = 0; s < WriteStreams; s++) begin : g_close
    assign close_ready_o[s] = close_valid_i[s] && (close_pick == 2'(s));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      close_valid_q <= 1'b0;
    end else begin
      first_valid_q <= first_valid_i != '0;
      close_valid_q <= close_valid_i != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < DataStreams; s++) begin
      if (first_valid_i[s]) first_q <= first_i[s];
    end
    if (close_valid_i != '0) begin
      close_q.sb     <= close_sb_i[close_pick];
      close_q.seq    <= close_seq_i[close_pick];
      close_q.stream <= stream_e'(close_pick);
    end
  end

  assign sb_first_valid_o = first_valid_q;
  assign sb_first_o = first_q;
  assign sb_close_valid_o = close_valid_q;
  assign sb_close_o = close_q;

  `HSW_ASSERT(OneFirstPerCycle, $onehot0(first_valid_i))

endmodule
