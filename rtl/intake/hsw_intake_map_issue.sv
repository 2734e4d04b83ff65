// Map issue of the command table in two lanes, reads and writes
//
// Each lane picks a ready entry round robin, registers the pick, and then builds its map op in an output
// register. A write that waits for a slot would otherwise hold the single map port, and every read behind it
// would wait for GC with it, so the port goes to the write lane first but to a waiting read once the write has
// stalled for a few cycles.
module hsw_intake_map_issue
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    [CmdSlots-1:0] read_elig_i,
    input logic    [CmdSlots-1:0] write_elig_i,
    input lba_t    [CmdSlots-1:0] lba_i,
    input handle_t [CmdSlots-1:0] handle_i,
    input logic    [CmdSlots-1:0] fua_i,

    input trim_window_t [TrimWindows-1:0] trim_win_i,

    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,

    // Entries taken into a lane this cycle
    output logic [CmdSlots-1:0] taken_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Slots = CmdSlots;
  localparam int unsigned LaneRead = 0;
  localparam int unsigned LaneWrite = 1;
  localparam int unsigned Lanes = 2;
  localparam int unsigned WriteStallLimit = 4;

  typedef logic [CmdIdWidth-1:0] slot_t;
  typedef logic [Slots-1:0] slot_vec_t;

  slot_vec_t [Lanes-1:0] lane_elig;
  logic      [Lanes-1:0] lane_pick_valid;
  slot_t     [Lanes-1:0] lane_pick_idx;
  logic      [Lanes-1:0] lane_pick;
  logic      [Lanes-1:0] lane_sel_valid_q;
  slot_t     [Lanes-1:0] lane_sel_idx_q;
  logic      [Lanes-1:0] lane_out_valid_q;
  map_req_t  [Lanes-1:0] lane_out_q;
  logic      [Lanes-1:0] lane_out_free;
  logic      [Lanes-1:0] lane_sel_move;
  logic      [Lanes-1:0] lane_in_window_q;
  logic      [Lanes-1:0] sel_in_window;
  logic      [Lanes-1:0] out_in_window;
  logic      [Lanes-1:0] lane_ready;
  logic      [Lanes-1:0] lane_sent;
  logic                  port_lane;
  logic                  read_held_q;
  logic      [      2:0] write_stall_q;

  assign lane_elig[LaneRead]  = read_elig_i;
  assign lane_elig[LaneWrite] = write_elig_i;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign lane_out_free[l] = !lane_out_valid_q[l] || lane_sent[l];
    assign lane_sel_move[l] = lane_sel_valid_q[l] && lane_out_free[l];
    assign lane_pick[l] = lane_pick_valid[l] && (!lane_sel_valid_q[l] || lane_sel_move[l]);

    hsw_intake_pick #(
        .Count(Slots)
    ) u_map_pick (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (lane_elig[l]),
        .take_i (lane_pick[l]),
        .valid_o(lane_pick_valid[l]),
        .idx_o  (lane_pick_idx[l])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_sel_valid_q[l] <= 1'b0;
        lane_sel_idx_q[l]   <= '0;
        lane_out_valid_q[l] <= 1'b0;
        lane_out_q[l]       <= '0;
      end else begin
        if (lane_pick[l]) begin
          lane_sel_valid_q[l] <= 1'b1;
          lane_sel_idx_q[l]   <= lane_pick_idx[l];
        end else if (lane_sel_move[l]) begin
          lane_sel_valid_q[l] <= 1'b0;
        end
        if (lane_out_free[l]) begin
          lane_out_valid_q[l] <= lane_sel_valid_q[l];
          if (lane_sel_valid_q[l]) begin
            lane_out_q[l].op         <= (l == LaneWrite) ? MapExchange : MapRead;
            lane_out_q[l].lba        <= lba_i[lane_sel_idx_q[l]];
            lane_out_q[l].expect_ppa <= '0;
            lane_out_q[l].stream     <= StreamHost;
            lane_out_q[l].handle     <= handle_i[lane_sel_idx_q[l]];
            lane_out_q[l].fua        <= (l == LaneWrite) && fua_i[lane_sel_idx_q[l]];
            lane_out_q[l].id         <= MapReqIdWidth'(lane_sel_idx_q[l]);
          end
        end
      end
    end

    // An op whose LBA lies in the unwalked part of an active trim window is held in its lane. The check is
    // registered, so it sees the windows of the cycle before, to keep the range compares off the map port. That
    // is safe because an op that overlaps a younger trim's range keeps its dependency until the trim is done.
    always_comb begin
      sel_in_window[l] = 1'b0;
      out_in_window[l] = 1'b0;
      for (int w = 0; w < TrimWindows; w++) begin
        sel_in_window[l] |= trim_win_i[w].active && (lba_i[lane_sel_idx_q[l]] >= trim_win_i[w].cursor) &&
                            (lba_i[lane_sel_idx_q[l]] <= trim_win_i[w].last);
        out_in_window[l] |= trim_win_i[w].active && (lane_out_q[l].lba >= trim_win_i[w].cursor) &&
                            (lane_out_q[l].lba <= trim_win_i[w].last);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_in_window_q[l] <= 1'b0;
      end else if (lane_out_free[l]) begin
        lane_in_window_q[l] <= lane_sel_valid_q[l] && sel_in_window[l];
      end else begin
        lane_in_window_q[l] <= out_in_window[l];
      end
    end

    assign lane_ready[l] = lane_out_valid_q[l] && !lane_in_window_q[l];
    assign lane_sent[l]  = lane_ready[l] && (port_lane == 1'(l)) && map_req_ready_i;
  end

  // Port choice. A read on the port stays until taken. A write goes first, but once it has waited
  // WriteStallLimit cycles (no slot or no record credit behind the port) a waiting read may take the port.
  // An EXCHANGE may be withdrawn this way, a READ never.
  always_comb begin
    if (read_held_q) begin
      port_lane = 1'(LaneRead);
    end else if (lane_ready[LaneWrite] &&
                 (!lane_ready[LaneRead] || (write_stall_q < 3'(WriteStallLimit)))) begin
      port_lane = 1'(LaneWrite);
    end else begin
      port_lane = 1'(LaneRead);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held_q   <= 1'b0;
      write_stall_q <= '0;
    end else begin
      read_held_q <= lane_ready[LaneRead] && (port_lane == 1'(LaneRead)) && !map_req_ready_i;
      if (lane_sent[LaneWrite] || !lane_ready[LaneWrite]) begin
        write_stall_q <= '0;
      end else if (lane_sent[LaneRead]) begin
        write_stall_q <= 3'(WriteStallLimit - 1);
      end else if ((port_lane == 1'(LaneWrite)) && (write_stall_q < 3'(WriteStallLimit))) begin
        write_stall_q <= write_stall_q + 3'd1;
      end
    end
  end

  assign map_req_valid_o = lane_ready[port_lane];
  assign map_req_o = lane_out_q[port_lane];

  always_comb begin
    taken_o = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (lane_pick[l]) taken_o[lane_pick_idx[l]] = 1'b1;
    end
  end

  `HSW_ASSERT(LanesDisjoint, (read_elig_i & write_elig_i) == '0)
  // A READ stays on the map port until taken; a waiting EXCHANGE may give the port to a READ
  `HSW_ASSERT(
      MapReadHeld,
      map_req_valid_o && !map_req_ready_i && (map_req_o.op == MapRead) |=> map_req_valid_o && $stable
      (map_req_o))

endmodule
