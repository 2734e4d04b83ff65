// Map miss waiter lists
//
// Every op that misses, or that meets a line with a miss still open, waits here on a list per MSHR in arrival order.
// Once the line is installed the lists are replayed round-robin across MSHRs, one waiter per cycle, through a
// two-entry buffer that feeds the cache pipeline. The payload sits in a RAM and the links in flops.
module hsw_map_waiters
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // New waiter from the lookup stage
    input  logic                               append_valid_i,
    input  map_mshr_id_t                       append_mshr_i,
    input  map_cache_op_t                      append_op_i,
    output logic          [MapWaiterIdWidth:0] free_count_o,

    // MSHRs whose line is installed
    input logic [MapMshrs-1:0] replaying_i,

    // Replay towards the pipeline
    output logic          replay_valid_o,
    input  logic          replay_ready_i,
    output map_cache_op_t replay_op_o,
    output map_mshr_id_t  replay_mshr_o,

    // A replay passing the lookup stage
    input  logic         pass_valid_i,
    input  map_mshr_id_t pass_mshr_i,
    output logic         pass_last_o
);

  `include "hsw_assert.svh"

  localparam int unsigned OpWidth = $bits(map_cache_op_t);
  localparam int unsigned EntryWidth = OpWidth + MapMshrIdWidth;
  localparam int unsigned ReplayCountWidth = 3;
  // Per-MSHR state is sized for the whole id, so a read by id never passes the end; rows past MapMshrs are never
  // written and stay at their reset value
  localparam int unsigned MshrRows = 2 ** MapMshrIdWidth;

  logic [MapWaiters-1:0] free_q;
  logic [MapWaiterIdWidth:0] free_count_q;
  map_waiter_id_t next_q[MapWaiters];
  map_waiter_id_t head_q[MshrRows];
  map_waiter_id_t tail_q[MshrRows];
  logic [MshrRows-1:0] nonempty_q;
  logic [ReplayCountWidth-1:0] replay_count_q[MshrRows];
  map_mshr_id_t pointer_q;
  logic read_pending_q;
  map_mshr_id_t read_mshr_q;

  // Free entry for an append
  map_waiter_id_t append_index;
  always_comb begin
    append_index = '0;
    for (int i = MapWaiters - 1; i >= 0; i--) begin
      if (free_q[i]) append_index = map_waiter_id_t'(i);
    end
  end

  // Replay pick, round-robin from the pointer
  logic [MapMshrs-1:0] ready_mask;
  logic pick_valid;
  map_mshr_id_t pick_mshr;
  logic [1:0] buffer_count;
  logic room;
  logic pop;
  map_waiter_id_t pop_index;

  assign ready_mask = replaying_i & nonempty_q[MapMshrs-1:0];

  always_comb begin
    pick_valid = 1'b0;
    pick_mshr  = '0;
    for (int i = MapMshrs - 1; i >= 0; i--) begin
      if (ready_mask[i]) begin
        pick_valid = 1'b1;
        pick_mshr  = map_mshr_id_t'(i);
      end
    end
    for (int i = MapMshrs - 1; i >= 0; i--) begin
      if (ready_mask[i] && map_mshr_id_t'(i) >= pointer_q) begin
        pick_mshr = map_mshr_id_t'(i);
      end
    end
  end

  assign room = (32'(buffer_count) + 32'(read_pending_q)) < 2;
  assign pop = pick_valid && room;
  assign pop_index = head_q[pick_mshr];

  // Payload
  logic [OpWidth-1:0] ram_rdata;

  hsw_ram_1r1w #(
      .Depth(MapWaiters),
      .Width(OpWidth)
  ) u_payload (
      .clk_i    (clk_i),
      .rd_req_i (pop),
      .rd_addr_i(pop_index),
      .rd_data_o(ram_rdata),
      .wr_req_i (append_valid_i),
      .wr_addr_i(append_index),
      .wr_data_i(append_op_i)
  );

  // Replay buffer
  logic [EntryWidth-1:0] buffer_rdata;

  hsw_fifo #(
      .Width(EntryWidth),
      .Depth(2)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(read_pending_q),
      .push_ready_o(),
      .push_data_i ({read_mshr_q, ram_rdata}),
      .pop_valid_o (replay_valid_o),
      .pop_ready_i (replay_ready_i),
      .pop_data_o  (buffer_rdata),
      .count_o     (buffer_count)
  );

  assign replay_op_o   = map_cache_op_t'(buffer_rdata[OpWidth-1:0]);
  assign replay_mshr_o = buffer_rdata[EntryWidth-1-:MapMshrIdWidth];

  // List links
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      for (int m = 0; m < MshrRows; m++) begin
        head_q[m] <= '0;
        tail_q[m] <= '0;
      end
      for (int i = 0; i < MapWaiters; i++) begin
        next_q[i] <= '0;
      end
    end else begin
      for (int m = 0; m < MapMshrs; m++) begin
        logic pop_here;
        logic append_here;
        pop_here = pop && (pick_mshr == map_mshr_id_t'(m));
        append_here = append_valid_i && (append_mshr_i == map_mshr_id_t'(m));
        if (pop_here && append_here) begin
          if (head_q[m] == tail_q[m]) begin
            head_q[m] <= append_index;
          end else begin
            head_q[m] <= next_q[head_q[m]];
            next_q[tail_q[m]] <= append_index;
          end
          tail_q[m] <= append_index;
        end else if (pop_here) begin
          if (head_q[m] == tail_q[m]) begin
            nonempty_q[m] <= 1'b0;
          end else begin
            head_q[m] <= next_q[head_q[m]];
          end
        end else if (append_here) begin
          if (!nonempty_q[m]) begin
            head_q[m] <= append_index;
            nonempty_q[m] <= 1'b1;
          end else begin
            next_q[tail_q[m]] <= append_index;
          end
          tail_q[m] <= append_index;
        end
      end
    end
  end

  // Free entries and replay counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q         <= '1;
      free_count_q   <= (MapWaiterIdWidth + 1)'(MapWaiters);
      pointer_q      <= '0;
      read_pending_q <= 1'b0;
      read_mshr_q    <= '0;
      for (int m = 0; m < MshrRows; m++) begin
        replay_count_q[m] <= '0;
      end
    end else begin
      if (append_valid_i) free_q[append_index] <= 1'b0;
      if (pop) free_q[pop_index] <= 1'b1;
      free_count_q <= free_count_q - (MapWaiterIdWidth + 1)'(append_valid_i)
                      + (MapWaiterIdWidth + 1)'(pop);
      read_pending_q <= pop;
      if (pop) begin
        read_mshr_q <= pick_mshr;
        pointer_q   <= (32'(pick_mshr) == MapMshrs - 1) ? '0 : pick_mshr + 1'b1;
      end
      for (int m = 0; m < MapMshrs; m++) begin
        logic inc;
        logic dec;
        inc = pop && (pick_mshr == map_mshr_id_t'(m));
        dec = pass_valid_i && (pass_mshr_i == map_mshr_id_t'(m));
        if (inc && !dec) replay_count_q[m] <= replay_count_q[m] + 1'b1;
        if (dec && !inc) replay_count_q[m] <= replay_count_q[m] - 1'b1;
      end
    end
  end

  assign free_count_o = free_count_q;
  assign pass_last_o  = pass_valid_i && !nonempty_q[pass_mshr_i] && (replay_count_q[pass_mshr_i] == 1);

  `HSW_ASSERT(PopMshrInRange, pop |-> 32'(pick_mshr) < MapMshrs)
  `HSW_ASSERT(PassMshrInRange, pass_valid_i |-> 32'(pass_mshr_i) < MapMshrs)
  `HSW_ASSERT(AppendMshrInRange, append_valid_i |-> 32'(append_mshr_i) < MapMshrs)
  `HSW_ASSERT(AppendHasRoom, append_valid_i |-> free_count_q != 0)
  `HSW_ASSERT(PassWasPopped, pass_valid_i |-> replay_count_q[pass_mshr_i] != 0)
  `HSW_ASSERT(AppendFreeEntry, append_valid_i |-> free_q[append_index])
  `HSW_ASSERT(ReplayOnlyInstalled, pop |-> replaying_i[pick_mshr])
  `HSW_ASSERT_KNOWN(ReplayValidKnown, replay_valid_o)
  `HSW_ASSERT_HANDSHAKE(ReplayHandshake, replay_valid_o, replay_ready_i, buffer_rdata)

endmodule
