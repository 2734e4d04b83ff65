// Buffer release after program completion
//
// Completed die-pages, die-pages whose last pin was just dropped, and die-pages that reads of a re-placed unit held
// queue here. We take one at a time, check that it is programmed and unpinned, then read its handles from the handle
// RAM one per cycle, in the cycles the lookup does not use that port. Host handles go to intake through a queue; GC
// and cold handles go straight back to the GC engine. Handles on a failed plane are read but kept, because their
// units are placed again, and the planes each completion lost are kept per staging entry for this. The entry is
// marked released with its last read.
module hsw_alloc_release
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Candidates: every completion, of which data die-pages are released
    input logic                   cpl_valid_i,
    input logic                   cpl_data_i,
    input stage_id_t              cpl_id_i,
    input logic   [NumPlanes-1:0] cpl_lost_i,
    input logic      unpin_push_i,
    input stage_id_t unpin_id_i,

    // Entry state of the candidate
    output stage_id_t                 query_id_o,
    input  logic                      query_programmed_i,
    input  logic                      query_released_i,
    input  logic                      query_pinned_i,
    input  logic      [NumPlanes-1:0] query_planes_i,
    input  rank_t                     query_pad_rank_i,
    output logic                      dequeue_valid_o,
    output stage_id_t                 dequeue_id_o,
    output logic                      done_valid_o,
    output stage_id_t                 done_id_o,
    output logic                      releasing_o,
    output stage_id_t                 releasing_id_o,
    output logic      [NumPlanes-1:0] releasing_lost_o,

    // Lookup in its RAM-read stage
    input logic   lookup_busy_i,
    input local_t lookup_local_i,

    // Handle RAM read port, shared with the lookup
    output logic                          rd_req_o,
    output logic    [HandleAddrWidth-1:0] rd_addr_o,
    input  handle_t                       rd_data_i,

    // Buffers of discarded re-placements
    input  logic    drop_valid_i,
    output logic    drop_ready_o,
    input  logic    drop_host_i,
    input  handle_t drop_handle_i,

    // Handles out
    output logic    rel_valid_o,
    input  logic    rel_ready_i,
    output handle_t rel_handle_o,
    output logic    gcbuf_free_valid_o,
    output handle_t gcbuf_free_handle_o
);

  `include "hsw_assert.svh"

  localparam int unsigned CandidateDepth = 512;
  localparam int unsigned RelDepth = 16;
  localparam int unsigned RelCountWidth = $clog2(RelDepth) + 1;

  typedef enum logic [1:0] {
    RelIdle,
    RelCheck,
    RelRead
  } rel_state_e;

  rel_state_e state_q;
  stage_id_t  id_q;
  rank_t      rank_q;
  logic       prefer_unpin_q;
  logic       read_pending_q;
  logic       read_host_q;
  logic       gc_valid_q;
  handle_t    gc_handle_q;
  logic [NumPlanes-1:0] lost_q;
  logic       dequeued_q;
  logic       rel_push_ready;

  // Candidate queues
  logic       cpl_valid;
  stage_id_t  cpl_head;
  logic       cpl_pop;
  logic       cpl_ready;
  logic       unpin_valid;
  stage_id_t  unpin_head;
  logic       unpin_pop;
  logic       unpin_ready;

  hsw_fifo #(
      .Width(StageIdWidth),
      .Depth(CandidateDepth)
  ) u_cpl_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cpl_valid_i && cpl_data_i),
      .push_ready_o(cpl_ready),
      .push_data_i (cpl_id_i),
      .pop_valid_o (cpl_valid),
      .pop_ready_i (cpl_pop),
      .pop_data_o  (cpl_head),
      .count_o     ()
  );

  hsw_fifo #(
      .Width(StageIdWidth),
      .Depth(CandidateDepth)
  ) u_unpin_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(unpin_push_i),
      .push_ready_o(unpin_ready),
      .push_data_i (unpin_id_i),
      .pop_valid_o (unpin_valid),
      .pop_ready_i (unpin_pop),
      .pop_data_o  (unpin_head),
      .count_o     ()
  );

  // Lost planes of each die-page, written at its completion and read when we take it. A die-page taken in its
  // completion cycle would read the RAM's old word, so that word is bypassed.
  logic [NumPlanes-1:0] query_lost;
  logic [NumPlanes-1:0] lost_ram;
  logic                 lost_bypass_q;
  logic [NumPlanes-1:0] lost_bypass_data_q;

  hsw_ram_1r1w #(
      .Depth(1 << StageIdWidth),
      .Width(NumPlanes)
  ) u_lost_planes (
      .clk_i    (clk_i),
      .rd_req_i (dequeue_valid_o),
      .rd_addr_i(dequeue_id_o),
      .rd_data_o(lost_ram),
      .wr_req_i (cpl_valid_i),
      .wr_addr_i(cpl_id_i),
      .wr_data_i(cpl_lost_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_bypass_q      <= 1'b0;
      lost_bypass_data_q <= '0;
    end else begin
      lost_bypass_q      <= dequeue_valid_o && cpl_valid_i && (dequeue_id_o == cpl_id_i);
      lost_bypass_data_q <= cpl_lost_i;
    end
  end

  assign query_lost = lost_bypass_q ? lost_bypass_data_q : lost_ram;

  // Queue choice, alternating while both hold candidates
  logic take_unpin;
  assign take_unpin = unpin_valid && (prefer_unpin_q || !cpl_valid);
  assign unpin_pop = (state_q == RelIdle) && take_unpin;
  assign cpl_pop = (state_q == RelIdle) && cpl_valid && !take_unpin;
  assign dequeue_valid_o = unpin_pop || cpl_pop;
  assign dequeue_id_o = take_unpin ? unpin_head : cpl_head;

  // Release decision
  logic host;
  logic drop;
  logic start;
  logic collide;
  assign query_id_o = id_q;
  assign host = id_q[StageIdWidth-ChannelWidth-1-:2] == 2'(StreamHost);
  assign collide = lookup_busy_i && (lookup_local_i == local_of(id_q));
  assign drop = (state_q == RelCheck) && (!query_programmed_i || query_released_i || query_pinned_i);
  assign start = (state_q == RelCheck) && !drop && !collide;

  // Handle reads
  logic [RelCountWidth-1:0] rel_count;
  logic rel_room;
  logic read;
  logic last_read;
  assign rel_room = !host || ((rel_count + RelCountWidth'(read_pending_q)) < RelCountWidth'(RelDepth));
  assign read = (state_q == RelRead) && !lookup_busy_i && rel_room;
  assign last_read = read && ((rank_q + rank_t'(1)) == query_pad_rank_i);
  assign rd_req_o = read;
  assign rd_addr_o = {id_q, nth_plane(query_planes_i, rank_q[3:2]), rank_q[1:0]};

  // Handles of a failed plane stay held for their re-placement
  logic read_kept;
  assign read_kept = read && !lost_q[nth_plane(query_planes_i, rank_q[3:2])];
  assign done_valid_o = last_read;
  assign done_id_o = id_q;
  assign releasing_o = state_q == RelRead;
  assign releasing_id_o = id_q;
  assign releasing_lost_o = lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= RelIdle;
      id_q           <= '0;
      rank_q         <= '0;
      prefer_unpin_q <= 1'b0;
      read_pending_q <= 1'b0;
      dequeued_q     <= 1'b0;
      read_host_q    <= 1'b0;
      gc_valid_q     <= 1'b0;
    end else begin
      read_pending_q <= read_kept;
      dequeued_q     <= dequeue_valid_o;
      read_host_q    <= host;
      gc_valid_q     <= read_pending_q && !read_host_q;
      unique case (state_q)
        RelIdle: begin
          if (dequeue_valid_o) begin
            state_q        <= RelCheck;
            id_q           <= dequeue_id_o;
            prefer_unpin_q <= !take_unpin;
          end
        end
        RelCheck: begin
          if (drop) begin
            state_q <= RelIdle;
          end else if (start) begin
            state_q <= RelRead;
            rank_q  <= '0;
          end
        end
        RelRead: begin
          if (last_read) begin
            state_q <= RelIdle;
          end else if (read) begin
            rank_q <= rank_q + rank_t'(1);
          end
        end
        default: state_q <= RelIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q && !read_host_q) gc_handle_q <= rd_data_i;
    if (dequeued_q) lost_q <= query_lost;
  end

  // A discarded re-placement takes a cycle in which neither handle path is in use
  logic drop_host_push;
  assign drop_ready_o = drop_host_i ? (!read && !(read_pending_q && read_host_q) && rel_push_ready) : !gc_valid_q;
  assign drop_host_push = drop_valid_i && drop_ready_o && drop_host_i;

  assign gcbuf_free_valid_o  = gc_valid_q || (drop_valid_i && drop_ready_o && !drop_host_i);
  assign gcbuf_free_handle_o = gc_valid_q ? gc_handle_q : drop_handle_i;

  // Host release queue

  hsw_fifo #(
      .Width(HandleWidth),
      .Depth(RelDepth)
  ) u_rel_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i((read_pending_q && read_host_q) || drop_host_push),
      .push_ready_o(rel_push_ready),
      .push_data_i (drop_host_push ? drop_handle_i : rd_data_i),
      .pop_valid_o (rel_valid_o),
      .pop_ready_i (rel_ready_i),
      .pop_data_o  (rel_handle_o),
      .count_o     (rel_count)
  );

  // Checks
  `HSW_ASSERT(CplQueueRoom, cpl_valid_i && cpl_data_i |-> cpl_ready)
  `HSW_ASSERT(UnpinQueueRoom, unpin_push_i |-> unpin_ready)
  `HSW_ASSERT(RelQueueRoom, read_pending_q && read_host_q |-> rel_push_ready)
  `HSW_ASSERT(ReadPadRank, (state_q == RelRead) |-> query_pad_rank_i != '0)
  `HSW_ASSERT_HANDSHAKE(RelHandshake, rel_valid_o, rel_ready_i, rel_handle_o)

endmodule
