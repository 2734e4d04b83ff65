// Completion port of the command table, shared with buffer releases
//
// A finished entry is picked round robin into a select register and then loaded into the port register. Buffer
// releases and command completions take turns whenever both wait, so neither can starve the other.
module hsw_intake_cpl
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [CmdSlots-1:0] elig_i,
    input tag_t        [CmdSlots-1:0] tag_i,
    input cpl_status_e [CmdSlots-1:0] status_i,
    input handle_t     [CmdSlots-1:0] handle_i,

    input  logic    rel_valid_i,
    output logic    rel_ready_o,
    input  handle_t rel_handle_i,

    output logic      hcpl_valid_o,
    input  logic      hcpl_ready_i,
    output host_cpl_t hcpl_o,

    output logic [  CmdSlots-1:0] taken_o,
    output logic                  cmd_left_o,
    output logic [CmdIdWidth-1:0] left_idx_o
);

  `include "hsw_assert.svh"

  typedef logic [CmdIdWidth-1:0] slot_t;

  logic      cpl_pick_valid;
  slot_t     cpl_pick_idx;
  logic      cpl_pick;
  logic      cpl_sel_valid_q;
  slot_t     cpl_sel_idx_q;
  logic      out_valid_q;
  host_cpl_t out_q;
  logic      out_cmd_q;
  slot_t     out_idx_q;
  logic      out_take;
  logic      prefer_release_q;
  logic      load_release;
  logic      load_cmd;

  assign out_take = !out_valid_q || hcpl_ready_i;
  assign load_release = out_take && rel_valid_i && (!cpl_sel_valid_q || prefer_release_q);
  assign load_cmd = out_take && cpl_sel_valid_q && !load_release;
  assign rel_ready_o = load_release;
  assign cpl_pick = cpl_pick_valid && (!cpl_sel_valid_q || load_cmd);

  hsw_intake_pick #(
      .Count(CmdSlots)
  ) u_cpl_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (elig_i),
      .take_i (cpl_pick),
      .valid_o(cpl_pick_valid),
      .idx_o  (cpl_pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_sel_valid_q  <= 1'b0;
      cpl_sel_idx_q    <= '0;
      out_valid_q      <= 1'b0;
      out_q            <= '0;
      out_cmd_q        <= 1'b0;
      out_idx_q        <= '0;
      prefer_release_q <= 1'b0;
    end else begin
      if (cpl_pick) begin
        cpl_sel_valid_q <= 1'b1;
        cpl_sel_idx_q   <= cpl_pick_idx;
      end else if (load_cmd) begin
        cpl_sel_valid_q <= 1'b0;
      end
      if (out_take) begin
        out_valid_q <= load_release || load_cmd;
        out_cmd_q   <= load_cmd;
        if (load_release) begin
          out_q.kind       <= CplBufRelease;
          out_q.tag        <= '0;
          out_q.status     <= StatusOk;
          out_q.buf_handle <= rel_handle_i;
          prefer_release_q <= 1'b0;
        end else if (load_cmd) begin
          out_q.kind       <= CplCmdDone;
          out_q.tag        <= tag_i[cpl_sel_idx_q];
          out_q.status     <= status_i[cpl_sel_idx_q];
          out_q.buf_handle <= handle_i[cpl_sel_idx_q];
          out_idx_q        <= cpl_sel_idx_q;
          prefer_release_q <= 1'b1;
        end
      end
    end
  end

  assign hcpl_valid_o = out_valid_q;
  assign hcpl_o = out_q;
  assign cmd_left_o = out_valid_q && hcpl_ready_i && out_cmd_q;
  assign left_idx_o = out_idx_q;

  always_comb begin
    taken_o = '0;
    if (cpl_pick) taken_o[cpl_pick_idx] = 1'b1;
  end

  `HSW_ASSERT_HANDSHAKE(HcplHandshake, hcpl_valid_o, hcpl_ready_i, hcpl_o)
  `HSW_ASSERT_HANDSHAKE(RelHandshake, rel_valid_i, rel_ready_o, rel_handle_i)

endmodule
