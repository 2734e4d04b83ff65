// Retirement queue of failed planes, handed out one plane at a time
module hsw_alloc_retire
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A completed program with planes that reported a failure
    input logic                   fail_valid_i,
    input sb_id_t                 fail_sb_i,
    input die_t                   fail_die_i,
    input logic   [PageWidth-1:0] fail_page_i,
    input logic   [NumPlanes-1:0] fail_planes_i,

    output logic        retire_valid_o,
    input  logic        retire_ready_i,
    output retire_rec_t retire_o
);

  `include "hsw_assert.svh"

  localparam int unsigned RetireDepth = 8;

  typedef struct packed {
    sb_id_t               sb;
    die_t                 die;
    logic [PageWidth:0]   page;
    logic [NumPlanes-1:0] planes;
  } retire_evt_t;

  logic                  push_ready;
  logic                  head_valid;
  retire_evt_t           head;
  logic                  pop;
  logic [NumPlanes-1:0]  done_q;
  logic [NumPlanes-1:0]  left;
  logic [PlaneWidth-1:0] plane;

  // The plane leaves the superblock two pages above the failure, and that page is what the record names
  hsw_fifo #(
      .Width($bits(retire_evt_t)),
      .Depth(RetireDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fail_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (retire_evt_t'{
          sb: fail_sb_i,
          die: fail_die_i,
          page: {1'b0, fail_page_i} + (PageWidth + 1)'(2),
          planes: fail_planes_i
      }),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     ()
  );

  assign left = head.planes & ~done_q;

  always_comb begin
    plane = '0;
    for (int p = NumPlanes - 1; p >= 0; p--) begin
      if (left[p]) plane = PlaneWidth'(p);
    end
  end

  assign retire_valid_o = head_valid && (left != '0);
  assign retire_o = '{sb: head.sb, die: head.die, plane: plane, page: head.page};
  assign pop = head_valid && ((left == '0) || (retire_ready_i && ((left & ~(NumPlanes'(1) << plane)) == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (pop) begin
      done_q <= '0;
    end else if (retire_valid_o && retire_ready_i) begin
      done_q[plane] <= 1'b1;
    end
  end

  `HSW_ASSERT(RetireRoom, fail_valid_i |-> push_ready)
  `HSW_ASSERT(RetireHasPlanes, fail_valid_i |-> fail_planes_i != '0)
  `HSW_ASSERT_HANDSHAKE(RetireHandshake, retire_valid_o, retire_ready_i, retire_o)

endmodule
