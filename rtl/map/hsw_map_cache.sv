// Map entry cache
//
// A 4-way, 256-set write-back cache of 64-byte map lines that executes each op atomically on its entry. Ops pass
// through one in-order pipeline (lookup, decide, data read, execute, write), so a hit takes a fixed handful of cycles
// and a later op on the same line sees the earlier result through the line bypass. A miss parks its op on an MSHR
// waiter list, the returned line is installed by its own pass through the pipeline, and the waiters are replayed in
// order behind it. Modified lines go to a one-line write buffer per way bank, which drains into the single-port RAM
// whenever the bank is not read.
module hsw_map_cache
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input dram_addr_t map_base_i,

    // Ops from the map update engine
    input  logic          req_valid_i,
    output logic          req_ready_o,
    input  map_cache_op_t req_i,

    // Slot heads, taken in the write stage
    input ppa_t [NumStreams-1:0] slot_ppa_i,

    // Write stage result, one per op
    output logic          done_valid_o,
    output map_cache_op_t done_op_o,
    output logic          done_landed_o,
    output ppa_t          done_old_o,
    output ppa_t          done_new_o,

    output logic stat_hit_o,
    output logic stat_miss_o,

    // Clean sweep
    input  logic           clean_valid_i,
    input  logic           clean_urgent_i,
    input  map_set_t       clean_set_i,
    input  map_way_t       clean_way_i,
    output logic           clean_take_o,
    input  map_line_addr_t clean_first_i,
    input  map_line_addr_t clean_last_i,
    output logic           [MapCacheWays-1:0] clean_row_o,
    output logic           clean_pass_o,
    output logic           [MapWbTrackers-1:0] wb_open_o,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i,
    input  axi_b_t    dram_b_i
);

  `include "hsw_assert.svh"

  localparam int unsigned Ways = MapCacheWays;
  localparam int unsigned Sets = MapCacheSets;
  localparam int unsigned MshrCountWidth = MapMshrIdWidth + 1;
  localparam int unsigned FillCountWidth = MapFillIdWidth + 1;

  typedef logic [Ways-1:0][MapTagWidth-1:0] tag_row_t;

  // ---------------------------------------------------------------------------
  // Declarations

  map_stamp_t cycle_q;
  logic stall_q;
  logic front_go;

  // Pipeline stages
  logic p1_valid_q;
  map_slot_e p1_slot_q;
  map_cache_op_t p1_op_q;
  map_mshr_id_t p1_mshr_q;
  map_fill_id_t p1_fid_q;
  map_stamp_t p1_stamp_q;

  logic s2_valid_q;
  map_slot_e s2_slot_q;
  map_cache_op_t s2_op_q;
  map_mshr_id_t s2_mshr_q;
  map_fill_id_t s2_fid_q;
  map_stamp_t s2_stamp_q;

  logic s3_valid_q;
  map_slot_e s3_slot_q;
  map_cache_op_t s3_op_q;
  map_mshr_id_t s3_mshr_q;
  map_fill_id_t s3_fid_q;
  map_stamp_t s3_stamp_q;
  logic [Ways-1:0] s3_hit_q;
  tag_row_t s3_tags_q;
  logic [MapMshrs-1:0] s3_match_q;
  logic s3_same_set_q;
  logic s3_same_line_q;

  logic s3_clean_range_q;

  // Recent allocations, for the stages that read state before they were made
  logic tag_alloc_q;
  map_set_t tag_alloc_set_q;
  map_way_t tag_alloc_way_q;
  map_tag_t tag_alloc_tag_q;
  logic mshr_alloc_q;
  map_mshr_id_t mshr_alloc_id_q;

  // MSHR table
  logic [MapMshrs-1:0] mshr_alive_q;
  logic [MapMshrs-1:0] mshr_replaying_q;
  map_mshr_id_t mshr_pick;
  map_way_t s3_mshr_way;
  map_line_addr_t install_line;
  logic [MshrCountWidth-1:0] mshr_used_q;
  logic [FillCountWidth-1:0] fills_outstanding_q;

  // ---------------------------------------------------------------------------
  // Neighbours

  logic append_valid;
  map_mshr_id_t append_mshr;
  logic [MapWaiterIdWidth:0] waiter_free_count;
  logic replay_valid;
  logic replay_take;
  map_cache_op_t replay_op;
  map_mshr_id_t replay_mshr;
  logic pass_valid;
  logic pass_last;

  hsw_map_waiters u_waiters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid),
      .append_mshr_i (append_mshr),
      .append_op_i   (s3_op_q),
      .free_count_o  (waiter_free_count),
      .replaying_i   (mshr_replaying_q),
      .replay_valid_o(replay_valid),
      .replay_ready_i(replay_take),
      .replay_op_o   (replay_op),
      .replay_mshr_o (replay_mshr),
      .pass_valid_i  (pass_valid),
      .pass_mshr_i   (s3_mshr_q),
      .pass_last_o   (pass_last)
  );

  logic fill_push;
  logic fill_issue;
  logic fill_return;
  logic install_valid;
  map_fill_id_t install_fid;
  map_mshr_id_t install_mshr;
  logic install_take;
  logic install_retry;
  logic fill_read;
  map_line_t fill_rdata;
  logic [MapWbIdWidth:0] wb_free_count;
  map_wb_id_t wb_pick;
  logic wb_alloc;
  map_line_addr_t wb_alloc_line;
  logic fill_release;
  map_fill_id_t fill_release_fid;
  logic evict_valid;
  map_wb_id_t evict_wb;
  map_line_t evict_line;
  logic clean_data_valid;
  map_wb_id_t clean_data_wb;
  map_line_t clean_data;

  hsw_map_dram u_dram (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .map_base_i         (map_base_i),
      .fill_push_i        (fill_push),
      .fill_mshr_i        (mshr_pick),
      .fill_line_i        (lba_line(s3_op_q.lba)),
      .fill_issue_o       (fill_issue),
      .fill_return_o      (fill_return),
      .install_valid_o    (install_valid),
      .install_fid_o      (install_fid),
      .install_mshr_o     (install_mshr),
      .install_take_i     (install_take),
      .install_retry_i    (install_retry),
      .install_retry_fid_i(s3_fid_q),
      .fill_read_i        (fill_read),
      .fill_read_fid_i    (s3_fid_q),
      .fill_rdata_o       (fill_rdata),
      .fill_release_i     (fill_release),
      .fill_release_fid_i (fill_release_fid),
      .wb_free_count_o    (wb_free_count),
      .wb_pick_o          (wb_pick),
      .wb_alloc_i         (wb_alloc),
      .wb_alloc_line_i    (wb_alloc_line),
      .wb_data_valid_i    (evict_valid),
      .wb_data_id_i       (evict_wb),
      .wb_data_i          (evict_line),
      .clean_data_valid_i (clean_data_valid),
      .clean_data_id_i    (clean_data_wb),
      .clean_data_i       (clean_data),
      .track_valid_o      (wb_open_o),
      .dram_req_valid_o   (dram_req_valid_o),
      .dram_req_ready_i   (dram_req_ready_i),
      .dram_req_o         (dram_req_o),
      .dram_w_valid_o     (dram_w_valid_o),
      .dram_w_ready_i     (dram_w_ready_i),
      .dram_w_o           (dram_w_o),
      .dram_r_valid_i     (dram_r_valid_i),
      .dram_r_i           (dram_r_i),
      .dram_b_valid_i     (dram_b_valid_i),
      .dram_b_i           (dram_b_i)
  );

  // ---------------------------------------------------------------------------
  // Entry to the pipeline

  // Room for every op already between the input and the lookup stage, so that stage never waits for a resource
  logic issue_room;
  logic install_room;
  logic internal_want;
  logic last_internal_q;
  logic accept;
  logic inject;
  logic inject_replay;

  assign front_go = !stall_q;
  assign issue_room = (32'(mshr_used_q) + MapFrontDepth <= MapMshrs) &&
                      (32'(waiter_free_count) >= MapFrontDepth);
  assign install_room = 32'(wb_free_count) >= MapFrontDepth;
  assign internal_want = replay_valid || (install_valid && install_room);

  // A clean goes into idle slots, and ahead of everything once it has waited its share
  logic clean_force;
  logic clean_take;
  assign clean_force = clean_valid_i && clean_urgent_i && install_room;

  assign req_ready_o = front_go && issue_room && !(internal_want && !last_internal_q) && !clean_force;
  assign accept = req_valid_i && req_ready_o;
  assign inject = front_go && internal_want && !accept && !clean_force;
  assign inject_replay = inject && replay_valid;
  assign replay_take = inject_replay;
  assign install_take = inject && !replay_valid;
  assign clean_take = front_go && clean_valid_i && install_room && !accept && !inject;
  assign clean_take_o = clean_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q         <= '0;
      last_internal_q <= 1'b0;
      p1_valid_q      <= 1'b0;
      p1_slot_q       <= SlotIssue;
      p1_op_q         <= '0;
      p1_mshr_q       <= '0;
      p1_fid_q        <= '0;
      p1_stamp_q      <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (front_go) begin
        last_internal_q <= inject;
        p1_valid_q <= accept || inject || clean_take;
        p1_stamp_q <= cycle_q;
        if (accept) begin
          p1_slot_q <= SlotIssue;
          p1_op_q   <= req_i;
        end else if (inject_replay) begin
          p1_slot_q <= SlotReplay;
          p1_op_q   <= replay_op;
          p1_mshr_q <= replay_mshr;
        end else if (install_take) begin
          p1_slot_q   <= SlotInstall;
          p1_op_q     <= '0;
          p1_op_q.lba <= {install_line, {MapEntryIdxWidth{1'b0}}};
          p1_mshr_q   <= install_mshr;
          p1_fid_q    <= install_fid;
        end else if (clean_take) begin
          p1_slot_q   <= SlotClean;
          p1_op_q     <= '0;
          p1_op_q.lba <= lba_t'({clean_set_i, {MapEntryIdxWidth{1'b0}}});
          p1_op_q.way <= clean_way_i;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag read and compare

  tag_row_t tag_rdata;
  logic tag_write;
  tag_row_t tag_wdata;
  map_set_t p1_set;
  map_set_t s2_set;
  map_set_t s3_set;

  assign p1_set = lba_set(p1_op_q.lba);
  assign s2_set = lba_set(s2_op_q.lba);
  assign s3_set = lba_set(s3_op_q.lba);

  // A held stage 2 reads its own row again, so the row is always one cycle old at most
  hsw_ram_1r1w #(
      .Depth(Sets),
      .Width($bits(tag_row_t))
  ) u_tags (
      .clk_i    (clk_i),
      .rd_req_i (p1_valid_q || s2_valid_q),
      .rd_addr_i(stall_q ? s2_set : p1_set),
      .rd_data_o(tag_rdata),
      .wr_req_i (tag_write),
      .wr_addr_i(s3_set),
      .wr_data_i(tag_wdata)
  );

  tag_row_t s2_tags;
  logic [Ways-1:0] s2_hit;
  logic [MapMshrs-1:0] s2_match;

  always_comb begin
    s2_tags = tag_rdata;
    if (tag_alloc_q && tag_alloc_set_q == s2_set) s2_tags[tag_alloc_way_q] = tag_alloc_tag_q;
    for (int w = 0; w < Ways; w++) begin
      s2_hit[w] = s2_tags[w] == lba_tag(s2_op_q.lba);
    end
  end

  // Clean range test on the line now in the swept way
  map_line_addr_t s2_clean_line;
  logic s2_clean_range;
  assign s2_clean_line = {s2_tags[s2_op_q.way], s2_set};
  assign s2_clean_range = s2_clean_line >= clean_first_i && s2_clean_line <= clean_last_i;

  // ---------------------------------------------------------------------------
  // Lookup stage

  tag_row_t s3_tags;
  logic [Ways-1:0] s3_hit;
  logic [MapMshrs-1:0] s3_match;
  logic [Ways-1:0] s3_valid_ways;
  logic [Ways-1:0] s3_dirty_ways;
  logic [Ways-1:0] s3_lock_ways;
  logic [Ways-1:0] s3_hit_ways;
  logic s3_fire;
  logic s3_chain;
  logic s3_tag_hit;
  map_way_t s3_hit_way;
  map_mshr_id_t s3_match_id;

  // Fold in the allocation made by the op just ahead
  always_comb begin
    s3_tags = s3_tags_q;
    s3_hit  = s3_hit_q;
    if (tag_alloc_q && s3_same_set_q) begin
      s3_tags[tag_alloc_way_q] = tag_alloc_tag_q;
      s3_hit[tag_alloc_way_q]  = s3_same_line_q;
    end
    s3_match = s3_match_q & mshr_alive_q;
    if (mshr_alloc_q && s3_same_line_q) s3_match[mshr_alloc_id_q] = 1'b1;
  end

  assign s3_hit_ways   = s3_hit & s3_valid_ways;
  assign s3_fire       = s3_valid_q && front_go;
  assign s3_chain      = |s3_match;
  assign s3_tag_hit    = |s3_hit_ways;

  always_comb begin
    s3_hit_way  = '0;
    s3_match_id = '0;
    for (int w = 0; w < Ways; w++) begin
      if (s3_hit_ways[w]) s3_hit_way = map_way_t'(w);
    end
    for (int i = 0; i < MapMshrs; i++) begin
      if (s3_match[i]) s3_match_id = map_mshr_id_t'(i);
    end
  end

  // Victim for an install: never a line with waiters still replaying, nor one an op ahead is working on
  logic [Ways-1:0] busy_ways;
  logic victim_found;
  map_way_t victim_way;

  // Decisions
  logic s3_is_issue;
  logic s3_is_replay;
  logic s3_is_install;
  logic s3_is_clean;
  logic s3_clean_wb;
  logic s3_hit_go;
  logic s3_miss_alloc;
  logic s3_install_go;
  logic s3_evict;
  logic s3_proceed;
  logic s3_read;
  map_way_t s3_way;
  logic s3_touch;

  assign s3_is_issue   = s3_slot_q == SlotIssue;
  assign s3_is_replay  = s3_slot_q == SlotReplay;
  assign s3_is_install = s3_slot_q == SlotInstall;
  assign s3_is_clean   = s3_slot_q == SlotClean;

  assign s3_hit_go     = s3_fire && s3_is_issue && !s3_chain && s3_tag_hit;
  assign s3_miss_alloc = s3_fire && s3_is_issue && !s3_chain && !s3_tag_hit;
  assign append_valid  = s3_fire && s3_is_issue && (s3_chain || !s3_tag_hit);
  assign append_mshr   = s3_chain ? s3_match_id : mshr_pick;
  assign fill_push     = s3_miss_alloc;

  assign s3_install_go = s3_fire && s3_is_install && victim_found;
  assign install_retry = s3_fire && s3_is_install && !victim_found;
  assign s3_evict      = s3_install_go && s3_valid_ways[victim_way] && s3_dirty_ways[victim_way];
  assign fill_read     = s3_install_go;
  assign tag_write     = s3_install_go;

  // The clean reads the line here and hands it to its write-back in the write stage, so the copy written out
  // carries every op that passed before it
  assign s3_clean_wb   = s3_fire && s3_is_clean && s3_clean_range_q && s3_valid_ways[s3_op_q.way] &&
                         s3_dirty_ways[s3_op_q.way];
  assign clean_pass_o  = s3_fire && s3_is_clean;
  assign wb_alloc      = s3_evict || s3_clean_wb;
  assign wb_alloc_line = s3_is_clean ? {s3_tags[s3_op_q.way], s3_set} : {s3_tags[victim_way], s3_set};

  always_comb begin
    tag_wdata = s3_tags;
    tag_wdata[victim_way] = lba_tag(s3_op_q.lba);
  end

  assign pass_valid = s3_fire && s3_is_replay;
  assign s3_proceed = s3_hit_go || pass_valid || s3_install_go || s3_clean_wb;
  always_comb begin
    unique case (s3_slot_q)
      SlotInstall: s3_way = victim_way;
      SlotReplay:  s3_way = s3_mshr_way;
      SlotClean:   s3_way = s3_op_q.way;
      default:     s3_way = s3_hit_way;
    endcase
  end
  assign s3_read = s3_hit_go || pass_valid || s3_evict || s3_clean_wb;

  // Every way the op may read is read, so the bank enables and addresses need no hit or victim decision. An install
  // reads all four, since its victim is still being chosen.
  logic [Ways-1:0] s3_read_ways;
  always_comb begin
    s3_read_ways = '0;
    if (s3_fire) begin
      unique case (s3_slot_q)
        SlotIssue:  s3_read_ways = s3_hit;
        SlotReplay: s3_read_ways[s3_mshr_way] = 1'b1;
        SlotClean:  s3_read_ways[s3_op_q.way] = 1'b1;
        default:    s3_read_ways = '1;
      endcase
    end
  end
  assign s3_touch = s3_hit_go || pass_valid || s3_install_go;

  assign stat_hit_o = s3_hit_go;
  assign stat_miss_o = append_valid;

  // ---------------------------------------------------------------------------
  // Front pipeline registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_slot_q      <= SlotIssue;
      s2_op_q        <= '0;
      s2_mshr_q      <= '0;
      s2_fid_q       <= '0;
      s2_stamp_q     <= '0;
      s3_valid_q     <= 1'b0;
      s3_slot_q      <= SlotIssue;
      s3_op_q        <= '0;
      s3_mshr_q      <= '0;
      s3_fid_q       <= '0;
      s3_stamp_q     <= '0;
      s3_hit_q       <= '0;
      s3_tags_q      <= '0;
      s3_match_q     <= '0;
      s3_same_set_q  <= 1'b0;
      s3_same_line_q <= 1'b0;
      s3_clean_range_q <= 1'b0;
    end else if (front_go) begin
      s2_valid_q     <= p1_valid_q;
      s2_slot_q      <= p1_slot_q;
      s2_op_q        <= p1_op_q;
      s2_mshr_q      <= p1_mshr_q;
      s2_fid_q       <= p1_fid_q;
      s2_stamp_q     <= p1_stamp_q;
      s3_valid_q     <= s2_valid_q;
      s3_slot_q      <= s2_slot_q;
      s3_op_q        <= s2_op_q;
      s3_mshr_q      <= s2_mshr_q;
      s3_fid_q       <= s2_fid_q;
      s3_stamp_q     <= s2_stamp_q;
      s3_hit_q       <= s2_hit;
      s3_tags_q      <= s2_tags;
      s3_match_q     <= s2_match;
      s3_same_set_q  <= s3_valid_q && s3_set == s2_set;
      s3_same_line_q <= s3_valid_q && lba_line(s3_op_q.lba) == lba_line(s2_op_q.lba);
      s3_clean_range_q <= s2_clean_range;
    end else begin
      // Keep what the last allocation changed, since it is not repeated while the front is held
      s3_hit_q   <= s3_hit;
      s3_tags_q  <= s3_tags;
      s3_match_q <= s3_match;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_alloc_q     <= 1'b0;
      tag_alloc_set_q <= '0;
      tag_alloc_way_q <= '0;
      tag_alloc_tag_q <= '0;
      mshr_alloc_q    <= 1'b0;
      mshr_alloc_id_q <= '0;
    end else begin
      tag_alloc_q  <= s3_install_go;
      mshr_alloc_q <= s3_miss_alloc;
      if (s3_install_go) begin
        tag_alloc_set_q <= s3_set;
        tag_alloc_way_q <= victim_way;
        tag_alloc_tag_q <= lba_tag(s3_op_q.lba);
      end
      if (s3_miss_alloc) mshr_alloc_id_q <= mshr_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR table

  hsw_map_mshr u_mshr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (s3_miss_alloc),
      .alloc_line_i  (lba_line(s3_op_q.lba)),
      .pick_o        (mshr_pick),
      .cur_mshr_i    (s3_mshr_q),
      .cur_valid_i   (s3_valid_q && (s3_is_replay || s3_is_install)),
      .install_i     (s3_install_go),
      .install_way_i (victim_way),
      .retire_i      (pass_last),
      .cur_way_o     (s3_mshr_way),
      .fill_valid_i  (install_take),
      .fill_mshr_i   (install_mshr),
      .fill_line_o   (install_line),
      .compare_line_i(lba_line(s2_op_q.lba)),
      .match_o       (s2_match),
      .alive_o       (mshr_alive_q),
      .replaying_o   (mshr_replaying_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_used_q         <= '0;
      fills_outstanding_q <= '0;
    end else begin
      mshr_used_q <= mshr_used_q + MshrCountWidth'(s3_miss_alloc) - MshrCountWidth'(pass_last);
      fills_outstanding_q <= fills_outstanding_q + FillCountWidth'(fill_issue)
                             - FillCountWidth'(fill_return);
    end
  end

  // ---------------------------------------------------------------------------
  // Line state: valid, dirty, lock and age

  logic mark_dirty;
  logic mark_clean;
  map_set_t mark_set;
  map_way_t mark_way;

  hsw_map_lines u_lines (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (s3_set),
      .valid_o       (s3_valid_ways),
      .dirty_o       (s3_dirty_ways),
      .lock_o        (s3_lock_ways),
      .busy_i        (busy_ways),
      .victim_found_o(victim_found),
      .victim_way_o  (victim_way),
      .touch_i       (s3_touch),
      .touch_way_i   (s3_way),
      .install_i     (s3_install_go),
      .unlock_i      (pass_last),
      .unlock_way_i  (s3_mshr_way),
      .mark_dirty_i  (mark_dirty),
      .mark_clean_i  (mark_clean),
      .mark_set_i    (mark_set),
      .mark_way_i    (mark_way),
      .clean_set_i   (clean_set_i),
      .clean_row_o   (clean_row_o)
  );

  // ---------------------------------------------------------------------------
  // Data read, execute and write stages

  logic stall_next;

  hsw_map_exec u_exec (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cycle_i           (cycle_q),
      .issue_i           (s3_proceed),
      .read_ways_i       (s3_read_ways),
      .issue_slot_i      (s3_slot_q),
      .issue_op_i        (s3_op_q),
      .issue_way_i       (s3_way),
      .issue_hit_i       (s3_hit_go),
      .issue_stamp_i     (s3_stamp_q),
      .issue_evict_i     (s3_evict),
      .issue_wb_i        (wb_pick),
      .issue_fid_i       (s3_fid_q),
      .busy_ways_o       (busy_ways),
      .conflict_o        (stall_next),
      .fill_rdata_i      (fill_rdata),
      .fill_release_o    (fill_release),
      .fill_release_fid_o(fill_release_fid),
      .evict_valid_o     (evict_valid),
      .evict_wb_o        (evict_wb),
      .evict_line_o      (evict_line),
      .mark_dirty_o      (mark_dirty),
      .mark_clean_o      (mark_clean),
      .mark_set_o        (mark_set),
      .mark_way_o        (mark_way),
      .clean_wb_o        (clean_data_wb),
      .clean_line_o      (clean_data),
      .slot_ppa_i        (slot_ppa_i),
      .done_valid_o      (done_valid_o),
      .done_op_o         (done_op_o),
      .done_landed_o     (done_landed_o),
      .done_old_o        (done_old_o),
      .done_new_o        (done_new_o)
  );

  assign clean_data_valid = mark_clean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= stall_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks

  `HSW_ASSERT(ReadWayRead, s3_read |-> s3_read_ways[s3_way])
  `HSW_ASSERT(OneHitWay, s3_valid_q |-> $onehot0(s3_hit_ways))
  `HSW_ASSERT(OneMshrPerLine, s3_valid_q |-> $onehot0(s3_match))
  `HSW_ASSERT(MshrAvailable, s3_miss_alloc |-> !mshr_alive_q[mshr_pick])
  `HSW_ASSERT(WritebackAvailable, wb_alloc |-> wb_free_count != 0)
  `HSW_ASSERT(
      ReplayFindsLockedLine,
      pass_valid |-> mshr_replaying_q[s3_mshr_q] && s3_lock_ways[s3_way] && s3_valid_ways[s3_way])
  `HSW_ASSERT(InstallIntoFillingMshr,
              s3_fire && s3_is_install |-> mshr_alive_q[s3_mshr_q] && !mshr_replaying_q[s3_mshr_q])
  `HSW_ASSERT(MshrCountMatches, mshr_used_q == MshrCountWidth'($countones(mshr_alive_q)))
  `HSW_ASSERT(FillsWithinIds, 32'(fills_outstanding_q) <= MapFills)
  `HSW_ASSERT(CleanOnlyWhenAsked, clean_take |-> clean_valid_i)
  `HSW_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `HSW_ASSERT_KNOWN(DoneValidKnown, done_valid_o)

endmodule
