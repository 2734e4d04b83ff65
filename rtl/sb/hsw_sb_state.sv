// Superblock state table of the manager
//
// One state write goes to the RAM per cycle. A rebuild load wins, close and pick events wait in small queues, the
// grant's open and the erase start each hold one pending write, and a return to the free pool (or to retired, for a
// superblock left with no good block) takes a cycle that nothing else wants. Outside format and loads every change is checked against the old state read in the same cycle.
module hsw_sb_state
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic format_i,

    // Writers
    input  logic      load_valid_i,
    input  sb_id_t    load_sb_i,
    input  sb_state_e load_state_i,
    input  logic      close_valid_i,
    input  sb_id_t    close_sb_i,
    input  logic      pick_valid_i,
    input  sb_id_t    pick_sb_i,
    input  logic      open_set_i,
    input  sb_id_t    open_sb_i,
    input  logic      erasing_set_i,
    input  sb_id_t    erasing_sb_i,
    input  logic      free_req_i,
    input  sb_id_t    free_sb_i,
    input  sb_state_e free_state_i,
    output logic      free_ack_o,
    output logic      open_pend_o,
    output logic      erasing_pend_o,

    // The write of this cycle, also to the table copies
    output logic      state_wr_o,
    output sb_id_t    state_sb_o,
    output sb_state_e state_o
);

  `include "hsw_assert.svh"

  logic                         state_wr;
  sb_id_t                       state_wr_sb;
  sb_state_e                    state_wr_value;
  logic [$bits(sb_state_e)-1:0] state_old_bits;
  sb_state_e                    state_old;
  logic                         state_check_q;
  sb_state_e                    state_new_q;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width($bits(sb_state_e))
  ) u_state_ram (
      .clk_i    (clk_i),
      .rd_req_i (state_wr),
      .rd_addr_i(state_wr_sb),
      .rd_data_o(state_old_bits),
      .wr_req_i (state_wr),
      .wr_addr_i(state_wr_sb),
      .wr_data_i(state_wr_value)
  );

  assign state_old = sb_state_e'(state_old_bits);

  // Event queues and pending writes
  logic       close_q_valid;
  sb_id_t     close_q_sb;
  logic       close_q_ready;
  logic       close_q_pop;
  logic       pick_q_valid;
  sb_id_t     pick_q_sb;
  logic       pick_q_ready;
  logic       pick_q_pop;
  logic [2:0] close_q_count;
  logic [2:0] pick_q_count;
  logic       open_pend_q;
  sb_id_t     open_pend_sb_q;
  logic       erasing_pend_q;
  sb_id_t     erasing_pend_sb_q;

  hsw_fifo #(
      .Width(SbIdWidth),
      .Depth(4)
  ) u_close_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(close_valid_i),
      .push_ready_o(close_q_ready),
      .push_data_i (close_sb_i),
      .pop_valid_o (close_q_valid),
      .pop_ready_i (close_q_pop),
      .pop_data_o  (close_q_sb),
      .count_o     (close_q_count)
  );

  hsw_fifo #(
      .Width(SbIdWidth),
      .Depth(4)
  ) u_pick_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(pick_valid_i),
      .push_ready_o(pick_q_ready),
      .push_data_i (pick_sb_i),
      .pop_valid_o (pick_q_valid),
      .pop_ready_i (pick_q_pop),
      .pop_data_o  (pick_q_sb),
      .count_o     (pick_q_count)
  );

  // Write arbitration
  always_comb begin
    state_wr       = 1'b1;
    state_wr_sb    = free_sb_i;
    state_wr_value = free_state_i;
    close_q_pop    = 1'b0;
    pick_q_pop     = 1'b0;
    free_ack_o     = 1'b0;
    if (load_valid_i) begin
      state_wr_sb    = load_sb_i;
      state_wr_value = load_state_i;
    end else if (close_q_valid) begin
      state_wr_sb    = close_q_sb;
      state_wr_value = SbClosed;
      close_q_pop    = 1'b1;
    end else if (pick_q_valid) begin
      state_wr_sb    = pick_q_sb;
      state_wr_value = SbVictim;
      pick_q_pop     = 1'b1;
    end else if (open_pend_q) begin
      state_wr_sb    = open_pend_sb_q;
      state_wr_value = SbOpen;
    end else if (erasing_pend_q) begin
      state_wr_sb    = erasing_pend_sb_q;
      state_wr_value = SbErasing;
    end else if (free_req_i) begin
      free_ack_o = 1'b1;
    end else begin
      state_wr = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_pend_q    <= 1'b0;
      erasing_pend_q <= 1'b0;
      state_check_q  <= 1'b0;
      state_new_q    <= SbFree;
    end else begin
      if (open_set_i) begin
        open_pend_q <= 1'b1;
      end else if (!load_valid_i && !close_q_valid && !pick_q_valid) begin
        open_pend_q <= 1'b0;
      end
      if (erasing_set_i) begin
        erasing_pend_q <= 1'b1;
      end else if (!load_valid_i && !close_q_valid && !pick_q_valid && !open_pend_q) begin
        erasing_pend_q <= 1'b0;
      end
      state_check_q <= state_wr && !format_i && !load_valid_i;
      state_new_q   <= state_wr_value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_set_i) open_pend_sb_q <= open_sb_i;
    if (erasing_set_i) erasing_pend_sb_q <= erasing_sb_i;
  end

  assign open_pend_o    = open_pend_q;
  assign erasing_pend_o = erasing_pend_q;
  assign state_wr_o     = state_wr;
  assign state_sb_o     = state_wr_sb;
  assign state_o        = state_wr_value;

  logic unused_counts;
  assign unused_counts = ^{close_q_count, pick_q_count};

  // Checks
  `HSW_ASSERT(CloseQueueNoOverflow, close_valid_i |-> close_q_ready)
  `HSW_ASSERT(PickQueueNoOverflow, pick_valid_i |-> pick_q_ready)
  `HSW_ASSERT(OpenNotDropped, open_set_i |-> !open_pend_q)
  `HSW_ASSERT(ErasingNotDropped, erasing_set_i |-> !erasing_pend_q)
  // Legal state changes outside format
  `HSW_ASSERT(
      StateChangeLegal,
      state_check_q |-> (state_new_q == SbOpen && state_old == SbFree) || (state_new_q == SbClosed && state_old == SbOpen) || (state_new_q == SbVictim && state_old == SbClosed) || (state_new_q == SbErasing && state_old inside {SbVictim, SbClosed}) || (state_new_q inside {SbFree, SbRetired} && state_old == SbErasing))

endmodule
