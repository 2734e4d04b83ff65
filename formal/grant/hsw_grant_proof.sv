// Proof harness for the superblock manager's grant levels and the free pool count behind them
module hsw_grant_proof
  import hsw_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input cfg_t          cfg_i,
    input bbt_next_t     bbt_next_i,
    input logic          format_i,
    input logic          sb_req_valid_i,
    input stream_e       sb_req_stream_i,
    input logic          sb_req_failure_i,
    input logic          sb_first_valid_i,
    input sb_seq_evt_t   sb_first_i,
    input logic          sb_close_valid_i,
    input sb_close_evt_t sb_close_i,
    input logic          pick_valid_i,
    input victim_t       pick_i,
    input logic          victim_done_valid_i,
    input sb_seq_evt_t   victim_done_i,
    input seq_t          all_durable_i,
    input logic          rdq_rsp_valid_i,
    input logic          rdq_busy_i,
    input logic          erase_ready_i,
    input logic          erase_cpl_valid_i,
    input erase_cpl_t    erase_cpl_i,
    input logic          dram_req_ready_i,
    input logic          dram_w_ready_i,
    input logic          dram_r_valid_i,
    input axi_r_t        dram_r_i,
    input logic          dram_b_valid_i,
    input axi_b_t        dram_b_i,
    input seq_t          seq_cur_i,
    input logic          dump_valid_i,
    input sb_id_t        dump_sb_i,
    input logic          load_valid_i,
    input sb_entry_t     load_i,
    input sb_load_e      load_place_i,
    input logic          release_valid_i,
    input sb_id_t        release_sb_i,
    input logic          retire_valid_i,
    input retire_rec_t   retire_i,
    input logic          erase_retire_ready_i,
    input logic          erase_rec_ready_i,
    input logic          cap_valid_i,
    input seq_t          cap_seq_i,
    input logic          cap_own_seq_i
);

  localparam int unsigned LevelWidth = FreeCountWidth + 2;

  typedef logic [LevelWidth-1:0] level_t;

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Unit under proof
  logic sb_req_ready;
  logic erase_retire_valid;
  logic erase_rec_valid;
  logic [FreeCountWidth-1:0] free_count;

  hsw_sb_manager u_sbm (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .bbt_next_i          (bbt_next_i),
      .format_i            (format_i),
      .format_busy_o       (),
      .sb_req_valid_i      (sb_req_valid_i),
      .sb_req_ready_o      (sb_req_ready),
      .sb_req_stream_i     (sb_req_stream_i),
      .sb_req_failure_i    (sb_req_failure_i),
      .sb_grant_valid_o    (),
      .sb_grant_o          (),
      .sb_open_valid_o     (),
      .sb_open_o           (),
      .sb_first_valid_i    (sb_first_valid_i),
      .sb_first_i          (sb_first_i),
      .sb_close_valid_i    (sb_close_valid_i),
      .sb_close_i          (sb_close_i),
      .pick_valid_i        (pick_valid_i),
      .pick_i              (pick_i),
      .victim_done_valid_i (victim_done_valid_i),
      .victim_done_i       (victim_done_i),
      .all_durable_i       (all_durable_i),
      .barrier_pad_o       (),
      .rdq_valid_o         (),
      .rdq_sb_o            (),
      .rdq_rsp_valid_i     (rdq_rsp_valid_i),
      .rdq_busy_i          (rdq_busy_i),
      .erase_valid_o       (),
      .erase_ready_i       (erase_ready_i),
      .erase_o             (),
      .erase_cpl_valid_i   (erase_cpl_valid_i),
      .erase_cpl_i         (erase_cpl_i),
      .free_count_o        (free_count),
      .free_min_o          (),
      .sb_freed_o          (),
      .pool_refused_o      (),
      .erase_evt_valid_o   (),
      .erase_evt_o         (),
      .erase_dead_o        (),
      .dram_req_valid_o    (),
      .dram_req_ready_i    (dram_req_ready_i),
      .dram_req_o          (),
      .dram_w_valid_o      (),
      .dram_w_ready_i      (dram_w_ready_i),
      .dram_w_o            (),
      .dram_r_valid_i      (dram_r_valid_i),
      .dram_r_i            (dram_r_i),
      .dram_b_valid_i      (dram_b_valid_i),
      .dram_b_i            (dram_b_i),
      .seq_cur_i           (seq_cur_i),
      .dump_valid_i        (dump_valid_i),
      .dump_sb_i           (dump_sb_i),
      .dump_rsp_valid_o    (),
      .dump_rsp_o          (),
      .load_valid_i        (load_valid_i),
      .load_ready_o        (),
      .load_i              (load_i),
      .load_place_i        (load_place_i),
      .release_valid_i     (release_valid_i),
      .release_ready_o     (),
      .release_sb_i        (release_sb_i),
      .retire_valid_i      (retire_valid_i),
      .retire_ready_o      (),
      .retire_i            (retire_i),
      .erase_retire_valid_o(erase_retire_valid),
      .erase_retire_ready_i(erase_retire_ready_i),
      .erase_retire_o      (),
      .erase_rec_valid_o   (erase_rec_valid),
      .erase_rec_ready_i   (erase_rec_ready_i),
      .erase_rec_o         (),
      .cap_valid_i         (cap_valid_i),
      .cap_seq_i           (cap_seq_i),
      .cap_own_seq_i       (cap_own_seq_i),
      .record_flush_o      (),
      .ckpt_hold_o         (),
      .row_busy_o          (),
      .stat_o              (),
      .exc_valid_o         (),
      .exc_o               ()
  );

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Kind of each grant, from the ports and the erase barrier's record wait. A record or retirement offer counts
  // as held from the cycle after it was refused.
  logic record_held_q;
  logic retire_held_q;
  logic system;
  logic grant;
  logic failure;
  logic record;
  logic gc_or_cold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_held_q <= 1'b0;
      retire_held_q <= 1'b0;
    end else begin
      record_held_q <= erase_rec_valid && !erase_rec_ready_i;
      retire_held_q <= erase_retire_valid && !erase_retire_ready_i;
    end
  end

  assign system     = sb_req_stream_i == StreamSys;
  assign grant      = sb_req_valid_i && sb_req_ready;
  assign failure    = sb_req_failure_i || (retire_held_q && system);
  assign record     = (u_sbm.record_wait || record_held_q) && system;
  assign gc_or_cold = (sb_req_stream_i == StreamGc) || (sb_req_stream_i == StreamCold);

  // Levels of the grant, and the pool count the cycle after it
  level_t reserve;
  level_t count;
  level_t floor_now;
  logic   checked_q;
  level_t floor_q;

  assign reserve = level_t'(cfg_i.wm_reserve);
  assign count   = level_t'(free_count);

  always_comb begin
    if (record) floor_now = reserve;
    else if (gc_or_cold) floor_now = reserve + level_t'(1);
    else floor_now = reserve + level_t'(2);
  end

  // A format in the grant's cycle empties the pool, so that grant is not followed
  logic                      grant_q;
  logic                      format_q;
  logic [FreeCountWidth-1:0] free_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
      floor_q   <= '0;
      grant_q      <= 1'b0;
      format_q     <= 1'b0;
      free_count_q <= '0;
    end else begin
      checked_q <= grant && !failure && !format_i;
      floor_q   <= floor_now;
      grant_q      <= grant;
      format_q     <= format_i;
      free_count_q <= free_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      // The unit's own checks
      ReserveKept : assert (!(grant && !failure) || count > reserve);
      RecordHeadroomKept : assert (!(grant && !failure && !record) || count > reserve + level_t'(1));
      HostHeadroomKept : assert (!(grant && !failure && !record && !gc_or_cold) || count > reserve + level_t'(2));

      // The pool after the grant holds at least its level. Apart from a format, its count goes down by one after
      // each grant and otherwise stays or goes up by one (modulo its width, which holds every superblock).
      PoolKeepsLevel : assert (!checked_q || count >= floor_q);
      PoolFallsOnlyByGrant : assert (format_q || (grant_q ? free_count == free_count_q - 1'b1 :
                                                  (free_count == free_count_q || free_count == free_count_q + 1'b1)));

      // Lemma: our view of the two waits is the unit's own
      LemmaWaits : assert (failure == u_sbm.failure_grant && record == u_sbm.record_waits);
    end
  end

  // Reach: a grant at each level with the pool one above it, and a failure grant of the last superblock
  always_ff @(posedge clk_i) begin
    if (!first_q && rst_ni) begin
      RecordGrantAtReserve : cover (grant && !failure && record && count == reserve + level_t'(1));
      GcGrantAtFloor : cover (grant && !failure && !record && gc_or_cold && count == reserve + level_t'(2));
      HostGrantAtFloor : cover (grant && !failure && !record && !gc_or_cold && count == reserve + level_t'(3));
      FailureGrantOfLast : cover (grant && failure && count == level_t'(1));
    end
  end

endmodule
