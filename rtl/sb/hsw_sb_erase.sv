// Superblock erase jobs
//
// A job is one superblock with its bad-block row. The issuer walks the dies in use, channel first, and sends one
// erase per die that has a good plane. Up to 16 jobs wait for their completions, matched by block number. A job is
// done when every erase has completed and every bad-block update it caused has been written back. A job that ends
// with no good plane left on the dies in use reports its superblock dead, so it never goes back to the pool.
module hsw_sb_erase
  import hsw_pkg::*;
#(
    parameter int unsigned Jobs = 16,
    localparam int unsigned JobWidth = $clog2(Jobs)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_t                       cfg_i,
    // New jobs
    input  logic                       job_valid_i,
    output logic                       job_ready_o,
    input  sb_id_t                     job_sb_i,
    input  logic                       job_victim_i,
    input  bad_mask_t                  job_bad_i,
    // Scheduler
    output logic                       erase_valid_o,
    input  logic                       erase_ready_i,
    output erase_req_t                 erase_o,
    input  logic                       erase_cpl_valid_i,
    input  erase_cpl_t                 erase_cpl_i,
    // Failed planes, and their bad-block updates written back
    output logic                       fail_valid_o,
    output logic       [ JobWidth-1:0] fail_job_o,
    output sb_id_t                     fail_sb_o,
    output die_t                       fail_die_o,
    output logic       [NumPlanes-1:0] fail_planes_o,
    input  logic                       fix_done_valid_i,
    input  logic       [ JobWidth-1:0] fix_done_job_i,
    // Finished jobs
    output logic                       done_valid_o,
    input  logic                       done_ready_i,
    output sb_id_t                     done_sb_o,
    output logic                       done_victim_o,
    output logic                       done_dead_o,
    output logic                       idle_o
);

  `include "hsw_assert.svh"

  localparam int unsigned PendWidth = DieWidth + 1;
  localparam int unsigned FixWidth = DieWidth + 1;
  localparam int unsigned GoodWidth = $clog2(NumDies * NumPlanes + 1);

  logic [Jobs-1:0] valid_q;
  logic [Jobs-1:0] issuing_q;
  sb_id_t [Jobs-1:0] sb_q;
  logic [Jobs-1:0] victim_q;
  logic [Jobs-1:0][PendWidth-1:0] pending_q;
  logic [Jobs-1:0][FixWidth-1:0] fixes_q;
  logic [Jobs-1:0][GoodWidth-1:0] good_q;

  function automatic logic [2:0] plane_total(logic [NumPlanes-1:0] planes);
    return 3'(planes[0]) + 3'(planes[1]) + 3'(planes[2]) + 3'(planes[3]);
  endfunction

  // Free entry and finished entry
  logic [JobWidth-1:0] free_idx;
  logic [JobWidth-1:0] done_idx;
  logic [Jobs-1:0] finished;
  logic free_any;

  always_comb begin
    free_idx = '0;
    done_idx = '0;
    for (int j = Jobs - 1; j >= 0; j--) begin
      if (!valid_q[j]) free_idx = JobWidth'(j);
      finished[j] = valid_q[j] && !issuing_q[j] && (pending_q[j] == '0) && (fixes_q[j] == '0);
      if (finished[j]) done_idx = JobWidth'(j);
    end
  end

  assign free_any = !(&valid_q);
  assign done_valid_o = |finished;
  assign done_sb_o = sb_q[done_idx];
  assign done_victim_o = victim_q[done_idx];
  assign done_dead_o = good_q[done_idx] == '0;
  assign idle_o = (valid_q == '0) && !erase_valid_o;

  // Issuer
  logic active_q;
  logic [JobWidth-1:0] job_q;
  bad_mask_t bad_q;
  logic [ChannelWidth-1:0] channel_q;
  logic [DieInChannelWidth-1:0] die_in_channel_q;
  die_t die;
  logic [NumPlanes-1:0] good_planes;
  logic last_die;
  logic out_free;
  logic step;
  logic issue;
  logic job_take;

  assign die = {die_in_channel_q, channel_q};
  assign good_planes = ~bad_q[die*NumPlanes+:NumPlanes];
  assign last_die = (4'(channel_q) + 4'd1 >= cfg_i.channels) && (4'(die_in_channel_q) + 4'd1 >= cfg_i.dies_per_channel);
  assign out_free = !erase_valid_o || erase_ready_i;
  assign step = active_q && (good_planes == '0 || out_free);
  assign issue = step && (good_planes != '0);
  assign job_ready_o = !active_q && free_any;
  assign job_take = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      job_q            <= '0;
      channel_q        <= '0;
      die_in_channel_q <= '0;
    end else if (job_take) begin
      active_q         <= 1'b1;
      job_q            <= free_idx;
      channel_q        <= '0;
      die_in_channel_q <= '0;
    end else if (step) begin
      if (last_die) begin
        active_q <= 1'b0;
      end else if (4'(channel_q) + 4'd1 >= cfg_i.channels) begin
        channel_q        <= '0;
        die_in_channel_q <= die_in_channel_q + 1'b1;
      end else begin
        channel_q <= channel_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) bad_q <= job_bad_i;
  end

  // Erase request register
  logic erase_valid_q;
  erase_req_t erase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_valid_q <= 1'b0;
      erase_q       <= '0;
    end else if (issue) begin
      erase_valid_q <= 1'b1;
      erase_q       <= '{die: die, plane_mask: good_planes, block: sb_q[job_q]};
    end else if (erase_ready_i) begin
      erase_valid_q <= 1'b0;
    end
  end

  assign erase_valid_o = erase_valid_q;
  assign erase_o = erase_q;

  // Completions, registered then matched by block
  logic cpl_valid_q;
  erase_cpl_t cpl_q;
  logic [Jobs-1:0] cpl_hit;
  logic [JobWidth-1:0] cpl_job;
  logic [NumPlanes-1:0] cpl_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= erase_cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (erase_cpl_valid_i) cpl_q <= erase_cpl_i;
  end

  always_comb begin
    cpl_job = '0;
    for (int j = 0; j < Jobs; j++) begin
      cpl_hit[j] = cpl_valid_q && valid_q[j] && (sb_q[j] == cpl_q.block);
      if (cpl_hit[j]) cpl_job = JobWidth'(j);
    end
    for (int p = 0; p < NumPlanes; p++) begin
      cpl_failed[p] = cpl_q.plane_result[p] == FopEraseFail;
    end
  end

  // Job table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      issuing_q <= '0;
      pending_q <= '0;
      fixes_q   <= '0;
      good_q    <= '0;
    end else begin
      for (int j = 0; j < Jobs; j++) begin
        pending_q[j] <= pending_q[j] + PendWidth'(issue && job_q == JobWidth'(j)) - PendWidth'(cpl_hit[j]);
        fixes_q[j] <= fixes_q[j] + FixWidth'(cpl_hit[j] && cpl_failed != '0) -
            FixWidth'(fix_done_valid_i && fix_done_job_i == JobWidth'(j));
        // Good planes erased so far, less those whose erase failed
        if (job_take && (free_idx == JobWidth'(j))) begin
          good_q[j] <= '0;
        end else begin
          good_q[j] <= good_q[j] + (issue && (job_q == JobWidth'(j)) ? GoodWidth'(plane_total(good_planes)) : '0) -
                       (cpl_hit[j] ? GoodWidth'(plane_total(cpl_failed)) : '0);
        end
      end
      if (step && last_die) issuing_q[job_q] <= 1'b0;
      if (done_valid_o && done_ready_i) valid_q[done_idx] <= 1'b0;
      if (job_take) begin
        valid_q[free_idx]   <= 1'b1;
        issuing_q[free_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      sb_q[free_idx]     <= job_sb_i;
      victim_q[free_idx] <= job_victim_i;
    end
  end

  assign fail_valid_o = (cpl_hit != '0) && (cpl_failed != '0);
  assign fail_job_o = cpl_job;
  assign fail_sb_o = cpl_q.block;
  assign fail_die_o = cpl_q.die;
  assign fail_planes_o = cpl_failed;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.blocks_per_plane, cfg_i.pages_per_block, cfg_i.lba_count,
                        cfg_i.map_base, cfg_i.bitmap_base, cfg_i.bbt_base, cfg_i.gc_buf_base, cfg_i.gc_buf_count,
                        cfg_i.wm_start_on, cfg_i.wm_start_off, cfg_i.wm_urgent_on, cfg_i.wm_urgent_off,
                        cfg_i.wm_reserve, cfg_i.victim_cost_benefit, cpl_q.result};

  // Checks
  `HSW_ASSERT(CompletionMatchesJob, cpl_valid_q |-> $onehot(cpl_hit))
  `HSW_ASSERT(NoPendingUnderflow, cpl_valid_q |-> pending_q[cpl_job] != '0)
  `HSW_ASSERT(NoGoodUnderflow, cpl_valid_q |-> good_q[cpl_job] >= GoodWidth'(plane_total(cpl_failed)))
  `HSW_ASSERT(NoFixUnderflow, fix_done_valid_i |-> fixes_q[fix_done_job_i] != '0)
  `HSW_ASSERT(FailedResultFlagged, cpl_valid_q && cpl_failed != '0 |-> cpl_q.result == FopEraseFail)
  `HSW_ASSERT_HANDSHAKE(EraseHandshake, erase_valid_o, erase_ready_i, erase_o)
  `HSW_ASSERT_KNOWN(EraseCplValidKnown, erase_cpl_valid_i)

endmodule
