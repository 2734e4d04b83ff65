// Host-read issue of the command table for reads that missed staging: round-robin pick and request register
module hsw_intake_read_issue
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    [CmdSlots-1:0] elig_i,
    input ppa_t    [CmdSlots-1:0] ppa_i,
    input handle_t [CmdSlots-1:0] handle_i,

    output logic           hrd_valid_o,
    input  logic           hrd_ready_i,
    output host_read_req_t hrd_o,

    output logic [CmdSlots-1:0] taken_o
);

  `include "hsw_assert.svh"

  typedef logic [CmdIdWidth-1:0] slot_t;

  logic           hrd_pick_valid;
  slot_t          hrd_pick_idx;
  logic           hrd_pick;
  logic           hrd_sel_valid_q;
  slot_t          hrd_sel_idx_q;
  logic           hrd_out_valid_q;
  host_read_req_t hrd_out_q;
  logic           hrd_out_free;
  logic           hrd_sel_move;

  assign hrd_out_free = !hrd_out_valid_q || hrd_ready_i;
  assign hrd_sel_move = hrd_sel_valid_q && hrd_out_free;
  assign hrd_pick = hrd_pick_valid && (!hrd_sel_valid_q || hrd_sel_move);

  hsw_intake_pick #(
      .Count(CmdSlots)
  ) u_hrd_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (elig_i),
      .take_i (hrd_pick),
      .valid_o(hrd_pick_valid),
      .idx_o  (hrd_pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hrd_sel_valid_q <= 1'b0;
      hrd_sel_idx_q   <= '0;
      hrd_out_valid_q <= 1'b0;
      hrd_out_q       <= '0;
    end else begin
      if (hrd_pick) begin
        hrd_sel_valid_q <= 1'b1;
        hrd_sel_idx_q   <= hrd_pick_idx;
      end else if (hrd_sel_move) begin
        hrd_sel_valid_q <= 1'b0;
      end
      if (hrd_out_free) begin
        hrd_out_valid_q <= hrd_sel_valid_q;
        if (hrd_sel_valid_q) begin
          hrd_out_q.ppa        <= ppa_i[hrd_sel_idx_q];
          hrd_out_q.buf_handle <= handle_i[hrd_sel_idx_q];
          hrd_out_q.cmd_id     <= hrd_sel_idx_q;
        end
      end
    end
  end

  assign hrd_valid_o = hrd_out_valid_q;
  assign hrd_o = hrd_out_q;

  always_comb begin
    taken_o = '0;
    if (hrd_pick) taken_o[hrd_pick_idx] = 1'b1;
  end

  `HSW_ASSERT_HANDSHAKE(HrdHandshake, hrd_valid_o, hrd_ready_i, hrd_o)

endmodule
