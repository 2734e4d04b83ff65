// Proof harness for the validity tracker's count events into the victim selector's event queue
module hsw_events_proof
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tracker side
    input cfg_t          cfg_i,
    input logic          format_start_i,
    input logic          rebuild_clear_i,
    input logic          recount_i,
    input logic          commit_valid_i,
    input commit_rec_t   commit_i,
    input logic          sb_open_valid_i,
    input sb_id_t        sb_open_i,
    input logic          sb_close_valid_i,
    input sb_close_evt_t sb_close_i,
    input logic          bm_req_valid_i,
    input sb_id_t        bm_req_sb_i,
    input logic [BitmapChunkWidth-1:0] bm_req_chunk_i,
    input logic          bm_clean_req_i,
    input logic          dram_req_ready_i,
    input logic          dram_w_ready_i,
    input logic          dram_r_valid_i,
    input axi_r_t        dram_r_i,
    input logic          dram_b_valid_i,
    input axi_b_t        dram_b_i,

    // Selector side
    input wear_cfg_t wear_cfg_i,
    input seq_t      seq_cur_i,
    input logic      gc_run_i,
    input logic      gc_urgent_i,
    input logic      force_valid_i,
    input sb_id_t    force_sb_i,
    input logic      wear_force_i,
    input logic      victim_ready_i
);

  localparam int unsigned EventDepth = 64;
  localparam int unsigned EventLatency = 4;
  localparam int unsigned HoldLevel = 58;
  localparam int unsigned TallyWidth = 8;

  typedef logic [TallyWidth-1:0] tally_t;

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Units under proof, wired as in hsw_ftl_top
  logic          cnt_evt_valid;
  sb_count_evt_t cnt_evt;
  logic          cnt_evt_room;
  logic          victim_evt_valid;
  logic          valid_format;

  assign valid_format = format_start_i || rebuild_clear_i;
  assign victim_evt_valid = cnt_evt_valid && !(cnt_evt.closing && (cnt_evt.stream == StreamSys));

  hsw_valid_tracker u_valid (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .format_i        (valid_format),
      .format_busy_o   (),
      .recount_i       (recount_i),
      .commit_valid_i  (commit_valid_i),
      .commit_i        (commit_i),
      .rec_credit_o    (),
      .sb_open_valid_i (sb_open_valid_i),
      .sb_open_i       (sb_open_i),
      .sb_close_valid_i(sb_close_valid_i),
      .sb_close_i      (sb_close_i),
      .cnt_evt_valid_o (cnt_evt_valid),
      .cnt_evt_o       (cnt_evt),
      .cnt_evt_room_i  (cnt_evt_room),
      .valid_total_o   (),
      .bm_req_valid_i  (bm_req_valid_i),
      .bm_req_ready_o  (),
      .bm_req_sb_i     (bm_req_sb_i),
      .bm_req_chunk_i  (bm_req_chunk_i),
      .bm_rsp_valid_o  (),
      .bm_rsp_data_o   (),
      .bm_clean_req_i  (bm_clean_req_i),
      .bm_clean_done_o (),
      .dram_req_valid_o(),
      .dram_req_ready_i(dram_req_ready_i),
      .dram_req_o      (),
      .dram_w_valid_o  (),
      .dram_w_ready_i  (dram_w_ready_i),
      .dram_w_o        (),
      .dram_r_valid_i  (dram_r_valid_i),
      .dram_r_i        (dram_r_i),
      .dram_b_valid_i  (dram_b_valid_i),
      .dram_b_i        (dram_b_i)
  );

  hsw_victim_select u_victim (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .wear_cfg_i     (wear_cfg_i),
      .format_i       (format_start_i),
      .seq_cur_i      (seq_cur_i),
      .cnt_evt_valid_i(victim_evt_valid),
      .cnt_evt_i      (cnt_evt),
      .cnt_evt_room_o (cnt_evt_room),
      .gc_run_i       (gc_run_i),
      .gc_urgent_i    (gc_urgent_i),
      .force_valid_i  (force_valid_i),
      .force_ready_o  (),
      .force_sb_i     (force_sb_i),
      .wear_force_i   (wear_force_i),
      .victim_valid_o (),
      .victim_ready_i (victim_ready_i),
      .victim_o       (),
      .victim_reason_o(),
      .pick_valid_o   (),
      .pick_o         (),
      .stat_o         ()
  );

  // Environment. No count event reaches the selector in the cycle a format starts, because the selector empties
  // its queue in that cycle and takes no event.
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (format_start_i) assume (!victim_evt_valid);
  end

  // Events that arrive while the room flag is low, counted at the selector's port
  tally_t late_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_events_q <= '0;
    end else if (cnt_evt_room) begin
      late_events_q <= '0;
    end else if (victim_evt_valid) begin
      late_events_q <= late_events_q + 1'b1;
    end
  end

  // Events the tracker has already sequenced: its output register and counter stages C2, C1 and C0
  tally_t in_flight;
  tally_t queued;

  assign in_flight = tally_t'(cnt_evt_valid) + tally_t'(u_valid.c2_valid_q) + tally_t'(u_valid.c1_valid_q) +
      tally_t'(u_valid.c0_valid_q);
  assign queued = tally_t'(u_victim.ev_count);

  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      // The selector's own checks
      EventQueueNoOverflow : assert (!victim_evt_valid || u_victim.ev_push_ready);
      EventsAfterRoomBounded : assert (!(victim_evt_valid && !u_victim.room_q) ||
                                       32'(u_victim.late_q) < EventLatency);

      // The same bound counted at the ports
      EventsAfterRoomFall : assert (!(victim_evt_valid && !cnt_evt_room) ||
                                    late_events_q < tally_t'(EventLatency));

      // Lemmas for induction. While the flag is low nothing new is sequenced, so the late events and those in
      // flight never add up to more than the four stages held when it fell. The queue and the events in flight
      // fit in its 64 places, and a high flag means at most one event came after the count was compared.
      LemmaLateInFlight : assert (cnt_evt_room || (late_events_q + in_flight <= tally_t'(EventLatency)));
      LemmaLateCount : assert (tally_t'(u_victim.late_q) == late_events_q);
      LemmaQueueRoom : assert (queued + in_flight <= tally_t'(EventDepth));
      LemmaFlagLevel : assert (!cnt_evt_room || queued <= tally_t'(HoldLevel + 1));
      LemmaQueueCount : assert (queued == tally_t'(u_victim.u_event_fifo.g_ram.ram_count_q) +
                                tally_t'(u_victim.u_event_fifo.g_ram.read_pending_q) +
                                tally_t'(u_victim.u_event_fifo.g_ram.buffer_count_q) &&
                                u_victim.u_event_fifo.g_ram.buffer_count_q <= 2'd2);
    end
  end

  // Reach. The SMT solver had not found a cover of this case after ten minutes, so the reach task states that the
  // queue never fills with four late events and expects the bounded search to break that.
`ifdef REACH
  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      QueueFullAfterLateEvents : assert (!(queued == tally_t'(EventDepth) &&
                                           late_events_q == tally_t'(EventLatency)));
    end
  end
`endif

endmodule
