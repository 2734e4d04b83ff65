// Trim issue of the command table: round-robin pick, range register and trim request
module hsw_intake_trim_issue
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [CmdSlots-1:0] elig_i,
    input lba_t [CmdSlots-1:0] lba_i,
    input lba_t [CmdSlots-1:0] last_i,

    output logic      trim_req_valid_o,
    input  logic      trim_req_ready_i,
    output trim_req_t trim_req_o,

    output logic [CmdSlots-1:0] taken_o
);

  `include "hsw_assert.svh"

  typedef logic [CmdIdWidth-1:0] slot_t;

  logic      trim_pick_valid;
  slot_t     trim_pick_idx;
  logic      trim_pick;
  logic      trim_sel_valid_q;
  slot_t     trim_sel_idx_q;
  logic      trim_range_valid_q;
  lba_t      trim_range_lba_q;
  lba_t      trim_range_last_q;
  slot_t     trim_range_idx_q;
  logic      trim_out_valid_q;
  trim_req_t trim_out_q;
  logic      trim_out_free;
  logic      trim_range_free;
  logic      trim_sel_move;

  // The selected trim's range is registered before its count is formed, to keep the 64-way select and the
  // subtract in separate cycles
  assign trim_out_free   = !trim_out_valid_q || trim_req_ready_i;
  assign trim_range_free = !trim_range_valid_q || trim_out_free;
  assign trim_sel_move   = trim_sel_valid_q && trim_range_free;
  assign trim_pick = trim_pick_valid && (!trim_sel_valid_q || trim_sel_move);

  hsw_intake_pick #(
      .Count(CmdSlots)
  ) u_trim_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (elig_i),
      .take_i (trim_pick),
      .valid_o(trim_pick_valid),
      .idx_o  (trim_pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_sel_valid_q   <= 1'b0;
      trim_sel_idx_q     <= '0;
      trim_range_valid_q <= 1'b0;
      trim_range_lba_q   <= '0;
      trim_range_last_q  <= '0;
      trim_range_idx_q   <= '0;
      trim_out_valid_q   <= 1'b0;
      trim_out_q         <= '0;
    end else begin
      if (trim_pick) begin
        trim_sel_valid_q <= 1'b1;
        trim_sel_idx_q   <= trim_pick_idx;
      end else if (trim_sel_move) begin
        trim_sel_valid_q <= 1'b0;
      end
      if (trim_range_free) begin
        trim_range_valid_q <= trim_sel_valid_q;
        if (trim_sel_valid_q) begin
          trim_range_lba_q  <= lba_i[trim_sel_idx_q];
          trim_range_last_q <= last_i[trim_sel_idx_q];
          trim_range_idx_q  <= trim_sel_idx_q;
        end
      end
      if (trim_out_free) begin
        trim_out_valid_q <= trim_range_valid_q;
        if (trim_range_valid_q) begin
          trim_out_q.lba    <= trim_range_lba_q;
          trim_out_q.count  <= trim_range_last_q - trim_range_lba_q + 1'b1;
          trim_out_q.cmd_id <= trim_range_idx_q;
        end
      end
    end
  end

  assign trim_req_valid_o = trim_out_valid_q;
  assign trim_req_o = trim_out_q;

  always_comb begin
    taken_o = '0;
    if (trim_pick) taken_o[trim_pick_idx] = 1'b1;
  end

  `HSW_ASSERT(RangeInOrder, trim_range_valid_q |-> trim_range_last_q >= trim_range_lba_q)
  `HSW_ASSERT_HANDSHAKE(TrimReqHandshake, trim_req_valid_o, trim_req_ready_i, trim_req_o)

endmodule
