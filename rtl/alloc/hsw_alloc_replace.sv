// Re-placement of the units of a failed program
//
// The footer writer hands us every data unit of a failed plane as it reads the die-page back. We keep the unit here
// and send a CAS (map[lba] == failed PPA) with its own handle through the map engine, which binds a fresh slot of the
// same stream and commits it like a relocation. Reads of a unit are answered from here, ahead of its staging entry,
// from the cycle after its capture until its CAS is answered and for Linger cycles after. The CAS waits until the
// staging entry's hold has ended, so no read that the staging entry answered still copies from the buffer, and a
// landed unit keeps its new slot's buffer from being released while a read it answered still holds it. While a
// failure is open the all-streams watermark is held, and the host watermark too if the failure is in the host stream.
// They go on only once every replacement is programmed, or for a discarded CAS once the all-streams watermark has
// passed the write or trim that superseded the unit.
module hsw_alloc_replace
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Failed data die-pages, counted at completion and again once the footer writer has walked them
    input logic       fail_valid_i,
    input logic [1:0] fail_stream_i,
    input logic       walked_i,
    input logic [1:0] walked_stream_i,

    // Units of failed planes
    input  logic       lost_valid_i,
    input  lost_unit_t lost_i,
    output logic       lost_room_o,
    output logic    [$clog2(ReplaceDepth+1)-1:0] room_units_o,

    // Staging entries that stopped answering lookups for their failed units
    input logic      source_clear_a_i,
    input stage_id_t source_a_i,
    input logic      source_clear_b_i,
    input stage_id_t source_b_i,

    // Re-placement CAS to the map engine
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output map_req_t req_o,
    input  logic     rsp_valid_i,
    input  map_rsp_t rsp_i,
    input  seq_t     seq_cur_i,

    // Buffer lookup, in the allocator's compare stage
    input  logic    lookup_valid_i,
    input  ppa_t    lookup_ppa_i,
    output logic                           lookup_hit_o,
    output handle_t                        lookup_handle_o,
    output logic    [$clog2(ReplaceDepth)-1:0] lookup_idx_o,
    input  logic                           pin_valid_i,
    input  logic                           unpin_valid_i,
    input  logic    [$clog2(ReplaceDepth)-1:0] unpin_idx_i,

    // Release engine: its candidate may be held by reads of a landed unit, and is queued again when they are done
    input  stage_id_t rel_query_id_i,
    output logic      rel_held_o,
    output logic      rel_retry_valid_o,
    input  logic      rel_retry_ready_i,
    output stage_id_t rel_retry_id_o,

    // Footer writer: its die-page may be held the same way
    input  stage_id_t walk_id_i,
    output logic      walk_held_o,

    // Buffers of discarded units, back to intake or the GC engine
    output logic    drop_valid_o,
    input  logic    drop_ready_i,
    output logic    drop_host_o,
    output handle_t drop_handle_o,

    // Durability
    input  seq_t [DataStreams-1:0] first_open_i,
    input  seq_t                   all_candidate_i,
    output logic                   hold_host_o,
    output logic                   hold_all_o,
    output logic [DataStreams-1:0] pad_o,

    // Streams with units still to place, whose superblock requests may take the reserve
    output logic [DataStreams-1:0] waiting_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Depth = ReplaceDepth;
  localparam int unsigned IdxWidth = $clog2(Depth);
  // Room kept for the units already between the footer writer's read and its entry stage
  localparam int unsigned RoomMargin = 3;
  localparam int unsigned PendingWidth = 8;
  // Cycles after a CAS answer before its new slot is trusted to show in the stream's open sequence
  localparam int unsigned Settle = 8;
  // Cycles an answered entry keeps answering lookups. The map engine answers its ops in order, one a cycle, and a
  // read's lookup compares here two cycles after its map answer, so a read that took the failed PPA before the CAS
  // compares at most one cycle after the CAS answer.
  localparam int unsigned Linger = 1;
  localparam int unsigned LingerWidth = $clog2(Linger + 1);
  localparam logic [MapReqIdWidth-1:0] IdTag = MapReqIdWidth'(1) << (MapReqIdWidth - 1);

  logic       [       Depth-1:0] valid_q;
  logic       [       Depth-1:0] issued_q;
  logic       [       Depth-1:0] drop_q;
  logic       [       Depth-1:0] source_live_q;
  logic       [       Depth-1:0][PinWidth-1:0] pins_q;
  logic       [       Depth-1:0][LingerWidth-1:0] linger_q;
  logic       [       Depth-1:0] hold_q;
  stage_id_t  [       Depth-1:0] hold_id_q;
  lost_unit_t [       Depth-1:0] unit_q;
  logic       [DataStreams-1:0][PendingWidth-1:0] pending_q;

  // Entries in use: waiting, lingering after their answer, read or holding their new slot's release
  logic [Depth-1:0] busy;

  for (genvar i = 0; i < Depth; i++) begin : g_busy
    assign busy[i] = valid_q[i] || (pins_q[i] != '0) || (linger_q[i] != '0) || hold_q[i];
  end

  // Free entry for a capture and next entry to issue
  logic                [IdxWidth-1:0] free_idx;
  logic                [IdxWidth-1:0] issue_idx;
  logic                               issue_any;
  logic [$clog2(Depth+1)-1:0]         used;

  always_comb begin
    free_idx  = '0;
    issue_idx = '0;
    issue_any = 1'b0;
    used      = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!busy[i]) free_idx = IdxWidth'(i);
      if (valid_q[i] && !issued_q[i] && !drop_q[i] && !source_live_q[i]) begin
        issue_idx = IdxWidth'(i);
        issue_any = 1'b1;
      end
    end
    for (int i = 0; i < Depth; i++) used = used + ($bits(used))'(busy[i]);
  end

  assign lost_room_o = 32'(used) + RoomMargin < Depth;
  assign room_units_o = lost_room_o ? ($bits(room_units_o))'(Depth - RoomMargin - 32'(used)) : '0;

  // Request register
  logic                req_valid_q;
  logic [IdxWidth-1:0] req_idx_q;
  logic                req_load;

  assign req_load = issue_any && (!req_valid_q || req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_idx_q   <= '0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
      req_idx_q   <= issue_idx;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign req_valid_o = req_valid_q;
  always_comb begin
    req_o            = '0;
    req_o.op         = MapCas;
    req_o.lba        = unit_q[req_idx_q].lba;
    req_o.expect_ppa = unit_q[req_idx_q].ppa;
    req_o.stream     = stream_e'(unit_q[req_idx_q].stream);
    req_o.handle     = unit_q[req_idx_q].handle;
    req_o.id         = IdTag | MapReqIdWidth'(req_idx_q);
  end

  // Discarded units wait here until their buffer is taken back. A reader still copying from the buffer holds it,
  // so a discarded unit waits for its linger and its pins. The pick is registered for timing: a dropped entry gets no
  // new pins once its linger is over, so the registered pick stays free until it is taken, which clears its drop flag.
  logic [IdxWidth-1:0] drop_pick;
  logic                drop_pick_any;
  logic [IdxWidth-1:0] drop_idx_q;
  logic                drop_pick_q;
  logic                drop_take;

  always_comb begin
    drop_pick     = '0;
    drop_pick_any = 1'b0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (drop_q[i] && (pins_q[i] == '0) && (linger_q[i] == '0)) begin
        drop_pick     = IdxWidth'(i);
        drop_pick_any = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pick_q <= 1'b0;
      drop_idx_q  <= '0;
    end else begin
      drop_pick_q <= drop_pick_any && !drop_take;
      drop_idx_q  <= drop_pick;
    end
  end

  assign drop_valid_o  = drop_pick_q && drop_q[drop_idx_q];
  assign drop_host_o   = unit_q[drop_idx_q].stream == 2'(StreamHost);
  assign drop_handle_o = unit_q[drop_idx_q].handle;
  assign drop_take     = drop_valid_o && drop_ready_i;

  // A landed unit's buffer belongs to its new slot's staging entry, whose release we refuse while a read that we
  // answered still copies from it. Once the linger and the pins are over, the entry goes back to the release engine's
  // queue, since a check refused meanwhile is not tried again by itself. The pick is registered like the drop pick
  // and held while it waits for the queue.
  logic [IdxWidth-1:0] retry_pick;
  logic                retry_pick_any;
  logic [IdxWidth-1:0] retry_idx_q;
  logic                retry_pick_q;
  logic                retry_take;

  always_comb begin
    retry_pick     = '0;
    retry_pick_any = 1'b0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (hold_q[i] && (pins_q[i] == '0) && (linger_q[i] == '0)) begin
        retry_pick     = IdxWidth'(i);
        retry_pick_any = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_pick_q <= 1'b0;
      retry_idx_q  <= '0;
    end else if (!(rel_retry_valid_o && !rel_retry_ready_i)) begin
      retry_pick_q <= retry_pick_any && !retry_take;
      retry_idx_q  <= retry_pick;
    end
  end

  assign rel_retry_valid_o = retry_pick_q && hold_q[retry_idx_q];
  assign rel_retry_id_o    = hold_id_q[retry_idx_q];
  assign retry_take        = rel_retry_valid_o && rel_retry_ready_i;

  always_comb begin
    rel_held_o  = 1'b0;
    walk_held_o = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (hold_q[i] && (hold_id_q[i] == rel_query_id_i)) rel_held_o = 1'b1;
      if (hold_q[i] && (hold_id_q[i] == walk_id_i)) walk_held_o = 1'b1;
    end
  end

  // Entries
  logic [IdxWidth-1:0] rsp_idx;
  stage_id_t           rsp_new_id;
  assign rsp_idx = IdxWidth'(rsp_i.id);
  assign rsp_new_id = stage_id_of(local_of_ppa(ppa_fields_t'(rsp_i.new_ppa)), unit_q[rsp_idx].stream);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      issued_q  <= '0;
      drop_q    <= '0;
      source_live_q <= '0;
      linger_q  <= '0;
      hold_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (linger_q[i] != '0) linger_q[i] <= linger_q[i] - LingerWidth'(1);
      end
      if (retry_take) hold_q[retry_idx_q] <= 1'b0;
      for (int i = 0; i < Depth; i++) begin
        if ((source_clear_a_i && (unit_q[i].source == source_a_i)) ||
            (source_clear_b_i && (unit_q[i].source == source_b_i)))
          source_live_q[i] <= 1'b0;
      end
      if (drop_take) begin
        valid_q[drop_idx_q] <= 1'b0;
        drop_q[drop_idx_q]  <= 1'b0;
      end
      if (rsp_valid_i) begin
        valid_q[rsp_idx]  <= !rsp_i.landed;
        issued_q[rsp_idx] <= 1'b0;
        drop_q[rsp_idx]   <= !rsp_i.landed;
        linger_q[rsp_idx] <= LingerWidth'(Linger);
        hold_q[rsp_idx]   <= rsp_i.landed;
      end
      if (req_load) issued_q[issue_idx] <= 1'b1;
      // The last unit of a die-page arrives in the cycle its entry may already clear
      if (lost_valid_i) begin
        valid_q[free_idx]       <= 1'b1;
        source_live_q[free_idx] <= !((source_clear_a_i && (lost_i.source == source_a_i)) ||
                                     (source_clear_b_i && (lost_i.source == source_b_i)));
      end
      for (int s = 0; s < DataStreams; s++) begin
        pending_q[s] <= pending_q[s] + PendingWidth'(fail_valid_i && (fail_stream_i == 2'(s))) -
                        PendingWidth'(walked_i && (walked_stream_i == 2'(s)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lost_valid_i) unit_q[free_idx] <= lost_i;
    if (rsp_valid_i) hold_id_q[rsp_idx] <= rsp_new_id;
  end

  // Lookup, one cycle, of the entries still waiting for their answer or lingering after it
  logic [Depth-1:0] answering;

  for (genvar i = 0; i < Depth; i++) begin : g_answering
    assign answering[i] = (valid_q[i] && !drop_q[i]) || (linger_q[i] != '0);
  end

  always_comb begin
    lookup_hit_o    = 1'b0;
    lookup_handle_o = '0;
    lookup_idx_o    = '0;
    for (int i = 0; i < Depth; i++) begin
      if (lookup_valid_i && answering[i] && (unit_q[i].ppa == lookup_ppa_i)) begin
        lookup_hit_o    = 1'b1;
        lookup_handle_o = unit_q[i].handle;
        lookup_idx_o    = IdxWidth'(i);
      end
    end
  end

  // Pins of hits answered from here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        pins_q[i] <= pins_q[i] + PinWidth'(pin_valid_i && (lookup_idx_o == IdxWidth'(i))) -
                     PinWidth'(unpin_valid_i && (unpin_idx_i == IdxWidth'(i)));
      end
    end
  end

  // Answered units: the sequence that must be durable before the watermarks may pass the failed slot
  logic [DataStreams-1:0] need_valid_q;
  seq_t [DataStreams-1:0] need_seq_q;
  logic                   need_all_valid_q;
  logic                   need_host_valid_q;
  seq_t                   need_all_q;
  logic [$clog2(Settle+1)-1:0] settle_q;
  logic [1:0]             rsp_stream;

  assign rsp_stream = unit_q[rsp_idx].stream;

  // The durability state takes each answer a cycle late, so the entry select on the answer's id does not sit in
  // front of the sequence compares. The late answer holds both watermarks in the cycle between.
  logic       answer_valid_q;
  logic       answer_landed_q;
  seq_t       answer_seq_q;
  logic [1:0] answer_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) answer_valid_q <= 1'b0;
    else answer_valid_q <= rsp_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      answer_landed_q <= rsp_i.landed;
      answer_seq_q    <= rsp_i.seq;
      answer_stream_q <= rsp_stream;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_valid_q     <= '0;
      need_seq_q       <= '0;
      need_all_valid_q <= 1'b0;
      need_host_valid_q <= 1'b0;
      need_all_q       <= '0;
      settle_q         <= '0;
    end else begin
      if (answer_valid_q) settle_q <= ($bits(settle_q))'(Settle);
      else if (settle_q != '0) settle_q <= settle_q - 1'b1;

      for (int s = 0; s < DataStreams; s++) begin
        if (answer_valid_q && answer_landed_q && (answer_stream_q == 2'(s))) begin
          need_valid_q[s] <= 1'b1;
          if (!need_valid_q[s] || (answer_seq_q > need_seq_q[s])) need_seq_q[s] <= answer_seq_q;
        end else if ((settle_q == '0) && need_valid_q[s] && (first_open_i[s] > need_seq_q[s])) begin
          need_valid_q[s] <= 1'b0;
        end
      end

      // The superseding write or trim committed before the CAS was discarded, so the current sequence covers it
      if (answer_valid_q && !answer_landed_q) begin
        need_all_valid_q <= 1'b1;
        if (answer_stream_q == 2'(StreamHost)) need_host_valid_q <= 1'b1;
        if (!need_all_valid_q || (seq_cur_i > need_all_q)) need_all_q <= seq_cur_i;
      end else if ((settle_q == '0) && need_all_valid_q && (all_candidate_i >= need_all_q)) begin
        need_all_valid_q  <= 1'b0;
        need_host_valid_q <= 1'b0;
      end
    end
  end

  // A failure in the GC or cold stream holds only the all-streams watermark: the host copy it relocated stays on
  // flash until all_durable lets its victim be erased
  logic host_units;

  always_comb begin
    host_units = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && (unit_q[i].stream == 2'(StreamHost))) host_units = 1'b1;
    end
  end

  assign hold_all_o = (pending_q != '0) || (valid_q != '0) || (need_valid_q != '0) || need_all_valid_q ||
                      (settle_q != '0) || answer_valid_q;
  assign hold_host_o = (pending_q[StreamHost] != '0) || host_units || need_valid_q[StreamHost] ||
                       need_host_valid_q || (settle_q != '0) || answer_valid_q;

  // Pad the streams whose replacement may sit in a partly filled die-page
  for (genvar s = 0; s < DataStreams; s++) begin : g_pad
    assign pad_o[s] = (need_valid_q[s] || need_all_valid_q) && ((valid_q & ~drop_q) == '0) && (pending_q == '0);
  end

  always_comb begin
    waiting_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && !drop_q[i] && (unit_q[i].stream < 2'(DataStreams))) waiting_o[unit_q[i].stream] = 1'b1;
    end
  end

  logic unused_rsp;
  assign unused_rsp = ^{rsp_i.old_ppa, rsp_i.id[MapReqIdWidth-2:IdxWidth]};

  // Checks
  `HSW_ASSERT(CaptureRoom, lost_valid_i |-> !busy[free_idx])
  `HSW_ASSERT(PinHit, pin_valid_i |-> lookup_hit_o)
  `HSW_ASSERT(DropUnpinned, drop_valid_o |-> (pins_q[drop_idx_q] == '0) && (linger_q[drop_idx_q] == '0))
  `HSW_ASSERT(RetryUnpinned, rel_retry_valid_o |-> (pins_q[retry_idx_q] == '0) && (linger_q[retry_idx_q] == '0))
  `HSW_ASSERT(HoldNotDropped, (hold_q & (valid_q | drop_q)) == '0)
  `HSW_ASSERT(HoldDataStream, rsp_valid_i && rsp_i.landed |-> unit_q[rsp_idx].stream < 2'(DataStreams))
  `HSW_ASSERT(UnpinHeld, unpin_valid_i |-> pins_q[unpin_idx_i] != '0)
  `HSW_ASSERT(AnswerIssued, rsp_valid_i |-> valid_q[rsp_idx] && issued_q[rsp_idx] && !drop_q[rsp_idx] &&
                                            (rsp_i.id[MapReqIdWidth-1] == 1'b1))
  `HSW_ASSERT(WalkCounted, walked_i |-> (pending_q[walked_stream_i] != '0) || (fail_valid_i && (fail_stream_i == walked_stream_i)))
  `HSW_ASSERT(PendingNoWrap, fail_valid_i |-> pending_q[fail_stream_i] != '1)
  `HSW_ASSERT(FailDataStream, fail_valid_i |-> fail_stream_i < 2'(DataStreams))
  `HSW_ASSERT(HostHoldInAll, hold_host_o |-> hold_all_o)
  `HSW_ASSERT(LostDataStream, lost_valid_i |-> lost_i.stream < 2'(DataStreams))
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, req_valid_o, req_ready_i, req_o)
  `HSW_ASSERT_HANDSHAKE(RetryHandshake, rel_retry_valid_o, rel_retry_ready_i, rel_retry_id_o)

`ifndef SYNTHESIS
  // Entries whose answer and linger are over. The map never gives a read their failed PPA again, because a landed
  // CAS moved the LBA, a discarded one found a newer write or a running trim that holds later reads, and the failed
  // plane is retired. A lookup of such a PPA would go on to read the failed location, so the check reports it here.
  logic [Depth-1:0] spent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if ((linger_q[i] == LingerWidth'(1)) && !(rsp_valid_i && (rsp_idx == IdxWidth'(i)))) spent_q[i] <= 1'b1;
      end
      if (lost_valid_i) spent_q[free_idx] <= 1'b0;
    end
  end

  logic spent_hit;
  always_comb begin
    spent_hit = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (spent_q[i] && (linger_q[i] == '0) && (unit_q[i].ppa == lookup_ppa_i)) spent_hit = 1'b1;
    end
  end

  `HSW_ASSERT(LookupWithinLinger, lookup_valid_i |-> !spent_hit)

  // A unit is captured again only once the reads answered by its earlier re-placement are done
  logic capture_held;
  always_comb begin
    capture_held = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (hold_q[i] && (hold_id_q[i] == lost_i.source)) capture_held = 1'b1;
    end
  end

  `HSW_ASSERT(CaptureNotHeld, lost_valid_i |-> !capture_held)
`endif

endmodule
