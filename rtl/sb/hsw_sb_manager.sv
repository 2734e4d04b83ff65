// Superblock manager
//
// The manager owns the superblock table, the free pool and the bad-block table in DRAM. Format reads every
// superblock's bad-block row, erases its good blocks and fills the pool. A grant pops the pool and returns the row
// read from DRAM as the bad mask. The reserve goes only to failure handling, and above it we keep headroom for the
// system stream's erase records and for the GC and cold write points. A finished victim waits for all_durable to reach
// its barrier seq and for intake to hold no read in it, is erased and goes back to the pool. Erase failures set their
// bit in the DRAM row. Format keeps the anchor superblocks 0 and 1 out of the pool. The durability ports dump the
// table for a checkpoint, load it for rebuild, and take system superblocks back through the erase path.
module hsw_sb_manager
  import hsw_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cfg_t                               cfg_i,
    input  bbt_next_t                          bbt_next_i,
    input  logic                               format_i,
    output logic                               format_busy_o,
    // Grants
    input  logic                               sb_req_valid_i,
    output logic                               sb_req_ready_o,
    input  stream_e                            sb_req_stream_i,
    input  logic                               sb_req_failure_i,
    output logic                               sb_grant_valid_o,
    output sb_grant_t                          sb_grant_o,
    output logic                               sb_open_valid_o,
    output sb_id_t                             sb_open_o,
    input  logic                               sb_first_valid_i,
    input  sb_seq_evt_t                        sb_first_i,
    input  logic                               sb_close_valid_i,
    input  sb_close_evt_t                      sb_close_i,
    input  logic                               pick_valid_i,
    input  victim_t                            pick_i,
    // Victims to erase
    input  logic                               victim_done_valid_i,
    input  sb_seq_evt_t                        victim_done_i,
    input  seq_t                               all_durable_i,
    output logic                               barrier_pad_o,
    output logic                               rdq_valid_o,
    output sb_id_t                             rdq_sb_o,
    input  logic                               rdq_rsp_valid_i,
    input  logic                               rdq_busy_i,
    // Scheduler
    output logic                               erase_valid_o,
    input  logic                               erase_ready_i,
    output erase_req_t                         erase_o,
    input  logic                               erase_cpl_valid_i,
    input  erase_cpl_t                         erase_cpl_i,
    // Pool state
    output logic          [FreeCountWidth-1:0] free_count_o,
    output logic          [FreeCountWidth-1:0] free_min_o,
    output logic                               sb_freed_o,
    output logic                               pool_refused_o,
    output logic                               erase_evt_valid_o,
    output erase_evt_t                         erase_evt_o,
    output logic                               erase_dead_o,
    // DRAM client
    output logic                               dram_req_valid_o,
    input  logic                               dram_req_ready_i,
    output dram_req_t                          dram_req_o,
    output logic                               dram_w_valid_o,
    input  logic                               dram_w_ready_i,
    output axi_w_t                             dram_w_o,
    input  logic                               dram_r_valid_i,
    input  axi_r_t                             dram_r_i,
    input  logic                               dram_b_valid_i,
    input  axi_b_t                             dram_b_i,
    // Durability: grant sequence, table dump and load, release
    input  seq_t                               seq_cur_i,
    input  logic                               dump_valid_i,
    input  sb_id_t                             dump_sb_i,
    output logic                               dump_rsp_valid_o,
    output sb_entry_t                          dump_rsp_o,
    input  logic                               load_valid_i,
    output logic                               load_ready_o,
    input  sb_entry_t                          load_i,
    input  sb_load_e                           load_place_i,
    input  logic                               release_valid_i,
    output logic                               release_ready_o,
    input  sb_id_t                             release_sb_i,
    input  logic                               retire_valid_i,
    output logic                               retire_ready_o,
    input  retire_rec_t                        retire_i,
    output logic                               erase_retire_valid_o,
    input  logic                               erase_retire_ready_i,
    output retire_rec_t                        erase_retire_o,
    // Erase records and their durability
    output logic                               erase_rec_valid_o,
    input  logic                               erase_rec_ready_i,
    output erase_rec_t                         erase_rec_o,
    input  logic                               cap_valid_i,
    input  seq_t                               cap_seq_i,
    input  logic                               cap_own_seq_i,
    output logic                               record_flush_o,
    output logic                               ckpt_hold_o,
    output logic                               row_busy_o,
    output stat_inc_t                          stat_o,
    output logic                               exc_valid_o,
    output exc_t                               exc_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Jobs = 16;
  localparam int unsigned JobWidth = $clog2(Jobs);
  localparam int unsigned RowDepth = 4;
  localparam int unsigned TagDepth = 8;
  localparam int unsigned RowBytesLog2 = 5;
  // Pool headroom above the reserve, one superblock for an erase record and one above it for GC and cold
  localparam int unsigned SysHeadroom = 1;
  localparam int unsigned GcHeadroom = 1;
  localparam int unsigned ReleaseDepth = 4;


  typedef enum logic [1:0] {
    ReadGrant,
    ReadFormat,
    ReadVictim,
    ReadFix
  } read_kind_e;

  typedef struct packed {
    read_kind_e kind;
    sb_id_t     sb;
  } read_tag_t;

  typedef struct packed {
    sb_id_t    sb;
    logic      victim;
    bad_mask_t bad;
  } row_t;

  typedef struct packed {
    stream_e stream;
    seq_t    seq;
  } close_entry_t;

  typedef enum logic [1:0] {
    GrantIdle,
    GrantRead,
    GrantWait
  } grant_state_e;

  // ---------------------------------------------------------------------------
  // Format sequence
  logic   format_q;
  sb_id_t format_sb_q;
  logic   format_reads_done_q;
  logic   format_read_fire;
  logic   format_all_idle;

  assign format_busy_o = format_q;

  // Durability signals
  logic load_take;
  sb_state_e load_state;
  logic load_free;
  logic release_q_valid;
  sb_id_t release_head;
  logic release_rebuild;
  logic raise_rd_valid;
  logic raise_rd_ready;
  sb_id_t raise_sb;
  erase_count_t raise_count;
  logic raise_wr_valid;
  logic raise_wr_ready;
  logic release_pop;
  sb_id_t erase_head_sb;
  logic return_anchor;
  logic grant_open;
  stream_e grant_stream_q;
  logic grant_count_busy;
  erase_count_t grant_count_q;

  // ---------------------------------------------------------------------------
  // DRAM requests: one register, reads in order under one ID, so a tag queue routes every returned beat
  logic req_valid_q;
  dram_req_t req_q;
  logic req_free;
  logic tag_push;
  read_tag_t tag_in;
  logic tag_push_ready;
  logic tag_valid;
  read_tag_t tag_head;
  logic [$clog2(TagDepth):0] tag_count;

  assign req_free = !req_valid_q || dram_req_ready_i;
  assign dram_req_valid_o = req_valid_q;
  assign dram_req_o = req_q;

  hsw_fifo #(
      .Width($bits(read_tag_t)),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(tag_push),
      .push_ready_o(tag_push_ready),
      .push_data_i (tag_in),
      .pop_valid_o (tag_valid),
      .pop_ready_i (dram_r_valid_i),
      .pop_data_o  (tag_head),
      .count_o     (tag_count)
  );

  // Rows for erase jobs, with room reserved before their reads go out
  logic row_push;
  row_t row_in;
  logic row_push_ready;
  logic row_valid;
  logic row_pop;
  row_t row_head;
  logic [$clog2(RowDepth):0] row_count;
  logic [$clog2(RowDepth):0] row_reads_q;
  logic row_credit;
  logic row_read_fire;

  assign row_credit = (row_reads_q + row_count) < ($clog2(RowDepth) + 1)'(RowDepth);

  hsw_fifo #(
      .Width($bits(row_t)),
      .Depth(RowDepth)
  ) u_row_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(row_push),
      .push_ready_o(row_push_ready),
      .push_data_i (row_in),
      .pop_valid_o (row_valid),
      .pop_ready_i (row_pop),
      .pop_data_o  (row_head),
      .count_o     (row_count)
  );

  assign row_push = dram_r_valid_i && (tag_head.kind == ReadFormat || tag_head.kind == ReadVictim);
  assign row_in   = '{sb: tag_head.sb, victim: tag_head.kind == ReadVictim, bad: dram_r_i.data};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_reads_q <= '0;
    end else begin
      row_reads_q <= row_reads_q + ($clog2(RowDepth) + 1)'(row_read_fire) -
          ($clog2(RowDepth) + 1)'(row_push);
    end
  end

  // Request sources
  sb_id_t fix_sb;
  logic fix_next;
  logic fix_read_want;
  logic fix_write_want;
  logic fix_blocking;
  grant_state_e grant_state_q;
  sb_id_t grant_sb_q;
  logic pool_pop;
  sb_id_t pool_pop_sb;

  logic erasing_pend_q;
  logic victim_read_want;
  logic fix_write_pick;
  logic fix_read_pick;
  logic grant_read_pick;
  logic victim_read_pick;
  logic format_read_pick;
  logic fix_write_fire;
  logic fix_read_fire;
  logic grant_read_fire;
  logic victim_read_fire;
  logic reads_blocked;

  // Reads wait while a bad-block row write is on its way, so a later read of that row sees the update
  assign reads_blocked = fix_blocking || !tag_push_ready;
  // Format erases the anchor superblocks first and waits for them, so a cut during format leaves no valid anchor
  // beside erased data blocks
  logic format_anchor_wait;

  assign format_anchor_wait = (format_sb_q == sb_id_t'(2)) && !format_all_idle;

  // The picks leave out req_free, and the address and tag below are built from them. The DRAM port's ready then
  // only gates the load of the request register and no longer runs through the address adder.
  assign fix_write_pick = fix_write_want;
  assign fix_read_pick = !fix_write_pick && !reads_blocked && fix_read_want;
  assign grant_read_pick = !fix_write_pick && !reads_blocked && !fix_read_pick && (grant_state_q == GrantRead);
  assign victim_read_pick = !fix_write_pick && !reads_blocked && !fix_read_pick && !grant_read_pick &&
      victim_read_want && row_credit && !erasing_pend_q;
  assign format_read_pick = !fix_write_pick && !reads_blocked && !fix_read_pick && !grant_read_pick &&
      !victim_read_pick && format_q && !format_reads_done_q && row_credit && !format_anchor_wait;

  assign fix_write_fire = req_free && fix_write_pick;
  assign fix_read_fire = req_free && fix_read_pick;
  assign grant_read_fire = req_free && grant_read_pick;
  assign victim_read_fire = req_free && victim_read_pick;
  assign format_read_fire = req_free && format_read_pick;
  assign row_read_fire = victim_read_fire || format_read_fire;

  // Each source's row address is summed on its own, and the picks only choose among the sums, so the pick logic
  // does not sit in front of the adder
  function automatic dram_addr_t row_addr(dram_addr_t base, sb_id_t sb);
    return base + dram_addr_t'({sb, {RowBytesLog2{1'b0}}});
  endfunction

  dram_addr_t fix_row_addr;
  dram_addr_t grant_row_addr;
  dram_addr_t victim_row_addr;
  dram_addr_t format_row_addr;
  dram_addr_t request_addr;

  assign fix_row_addr = row_addr(fix_next ? bbt_next_i.base : cfg_i.bbt_base, fix_sb);
  assign grant_row_addr = row_addr(cfg_i.bbt_base, grant_sb_q);
  assign victim_row_addr = row_addr(cfg_i.bbt_base, erase_head_sb);
  assign format_row_addr = row_addr(cfg_i.bbt_base, format_sb_q);

  always_comb begin
    request_addr = format_row_addr;
    if (fix_write_pick || fix_read_pick) begin
      request_addr = fix_row_addr;
    end else if (grant_read_pick) begin
      request_addr = grant_row_addr;
    end else if (victim_read_pick) begin
      request_addr = victim_row_addr;
    end
  end

  assign tag_push   = fix_read_fire || grant_read_fire || victim_read_fire || format_read_fire;

  always_comb begin
    tag_in = '{kind: ReadFormat, sb: format_sb_q};
    if (fix_read_pick) begin
      tag_in = '{kind: ReadFix, sb: fix_sb};
    end else if (grant_read_pick) begin
      tag_in = '{kind: ReadGrant, sb: grant_sb_q};
    end else if (victim_read_pick) begin
      tag_in = '{kind: ReadVictim, sb: erase_head_sb};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (fix_write_fire || tag_push) begin
      req_valid_q <= 1'b1;
      req_q.write <= fix_write_pick;
      req_q.addr  <= request_addr;
      req_q.len   <= '0;
      req_q.id    <= '0;
    end else if (dram_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Superblock table
  logic      state_wr;
  sb_id_t    state_wr_sb;
  sb_state_e state_wr_value;
  logic      open_pend_q;
  logic      free_state_req;
  sb_id_t    free_state_sb;
  logic      free_state_ack;
  sb_state_e free_state_value;
  logic      open_set;
  logic      erasing_set;

  hsw_sb_state u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .format_i       (format_q),
      .load_valid_i   (load_take),
      .load_sb_i      (load_i.sb),
      .load_state_i   (load_state),
      .close_valid_i  (sb_close_valid_i),
      .close_sb_i     (sb_close_i.sb),
      .pick_valid_i   (pick_valid_i),
      .pick_sb_i      (pick_i.sb),
      .open_set_i     (open_set),
      .open_sb_i      (pool_pop_sb),
      .erasing_set_i  (erasing_set),
      .erasing_sb_i   (erase_head_sb),
      .free_req_i     (free_state_req),
      .free_sb_i      (free_state_sb),
      .free_state_i   (free_state_value),
      .free_ack_o     (free_state_ack),
      .open_pend_o    (open_pend_q),
      .erasing_pend_o (erasing_pend_q),
      .state_wr_o     (state_wr),
      .state_sb_o     (state_wr_sb),
      .state_o        (state_wr_value)
  );

  // Erase-count writes of the return path
  logic         count_wr;
  sb_id_t       count_wr_sb;
  erase_count_t count_wdata;

  // ---------------------------------------------------------------------------
  // Free pool
  logic pool_push_valid;
  logic pool_push_ready;
  sb_id_t pool_push_sb;
  erase_count_t pool_push_count;
  logic pool_pop_ready;
  logic [FreeCountWidth-1:0] free_count;

  hsw_sb_free_pool #(
      .PoolCountWidth(EraseCountWidth)
  ) u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (format_i),
      .push_valid_i (pool_push_valid),
      .push_ready_o (pool_push_ready),
      .push_sb_i    (pool_push_sb),
      .push_count_i (pool_push_count),
      .pop_ready_o  (pool_pop_ready),
      .pop_i        (pool_pop),
      .pop_sb_o     (pool_pop_sb),
      .count_o      (free_count),
      .min_restart_i(format_q),
      .min_o        (free_min_o)
  );

  assign free_count_o = free_count;

  // ---------------------------------------------------------------------------
  // Grants
  logic                    grant_take;
  logic                    grant_allowed;
  logic                    grant_rsp;

  // A request is taken only while the pool holds more than its level. Failure handling (re-placement, the retirement
  // record of an erase failure waiting for the journal, and the checkpoint before READY) may empty the pool. The
  // system stream goes down to the reserve while an erase record waits, GC and cold down to the reserve plus
  // SysHeadroom, and the host and the system stream otherwise GcHeadroom further up.
  //
  // Every erase needs its record programmed, and only an erase refills the pool, so GC must never take the record's
  // superblock. Only a waiting record takes the pool down to the reserve, and the erase behind it pays the superblock
  // back. A running checkpoint gets no system slot meanwhile (see the hold below), so it cannot fill the record's
  // superblock. GC and cold share one superblock of headroom. Each victim goes to one of them, so the one granted
  // finishes its victim, and its erase brings the other one a superblock. The host floor must stay below urgent_on,
  // whose least value is the reserve plus three, so the host keeps to the reserve plus two. The record offer is taken
  // a cycle late, because it depends on the table's write port, which a grant uses.
  logic [FreeCountWidth+1:0] gc_floor;
  logic [FreeCountWidth+1:0] host_floor;
  logic                      above_reserve;
  logic                      above_gc_floor;
  logic                      above_host_floor;
  logic                      record_held_q;
  logic                      retire_held_q;
  logic                      record_wait;
  logic                      record_pending;
  logic                      record_waits;
  logic                      retire_waits;
  logic                      failure_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_held_q <= 1'b0;
      retire_held_q <= 1'b0;
    end else begin
      record_held_q <= erase_rec_valid_o && !erase_rec_ready_i;
      retire_held_q <= erase_retire_valid_o && !erase_retire_ready_i;
    end
  end

  assign gc_floor = (FreeCountWidth + 2)'(cfg_i.wm_reserve) + (FreeCountWidth + 2)'(SysHeadroom);
  assign host_floor = gc_floor + (FreeCountWidth + 2)'(GcHeadroom);
  assign above_reserve = free_count > cfg_i.wm_reserve;
  assign above_gc_floor = (FreeCountWidth + 2)'(free_count) > gc_floor;
  assign above_host_floor = (FreeCountWidth + 2)'(free_count) > host_floor;
  assign record_waits = (record_wait || record_held_q) && (sb_req_stream_i == StreamSys);
  assign retire_waits = retire_held_q && (sb_req_stream_i == StreamSys);
  assign failure_grant = sb_req_failure_i || retire_waits;

  always_comb begin
    if (failure_grant) grant_allowed = free_count != '0;
    else if (record_waits) grant_allowed = above_reserve;
    else if ((sb_req_stream_i == StreamGc) || (sb_req_stream_i == StreamCold)) grant_allowed = above_gc_floor;
    else grant_allowed = above_host_floor;
  end

  // Checkpoint hold at the floor. On a small drive the superblock that a record takes down to the reserve holds only
  // a few system die-pages (three on one die of 4 pages), and a checkpoint's flushed units can fill it before the
  // journal unit with the record gets a slot. So while a record waits and the pool is at GC's floor or below, we keep
  // checkpoint units off the system stream. The hold is registered, which is safe because a grant's slots come
  // many cycles after the grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ckpt_hold_o <= 1'b0;
    else ckpt_hold_o <= (record_pending || record_held_q) && !above_gc_floor;
  end

  assign sb_req_ready_o = (grant_state_q == GrantIdle) && !format_q && pool_pop_ready && grant_allowed &&
      !open_pend_q;
  assign grant_take = sb_req_valid_i && sb_req_ready_o;

  // Host or system request turned away by the pool floor alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pool_refused_o <= 1'b0;
    else pool_refused_o <= sb_req_valid_i && !grant_allowed &&
        ((sb_req_stream_i == StreamHost) || (sb_req_stream_i == StreamSys));
  end
  assign pool_pop = grant_take;
  assign open_set = grant_take;
  assign grant_rsp = dram_r_valid_i && tag_head.kind == ReadGrant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_state_q    <= GrantIdle;
      grant_sb_q       <= '0;
      grant_stream_q   <= StreamHost;
      sb_grant_valid_o <= 1'b0;
      sb_grant_o       <= '0;
    end else begin
      sb_grant_valid_o <= 1'b0;
      unique case (grant_state_q)
        GrantIdle: begin
          if (grant_take) begin
            grant_sb_q     <= pool_pop_sb;
            grant_stream_q <= sb_req_stream_i;
            grant_state_q  <= GrantRead;
          end
        end
        GrantRead: if (grant_read_fire) grant_state_q <= GrantWait;
        GrantWait: begin
          if (grant_rsp) begin
            sb_grant_valid_o <= 1'b1;
            sb_grant_o       <= '{
                sb: grant_sb_q,
                bad_mask: dram_r_i.data,
                erase_count: grant_count_q,
                open_seq: seq_cur_i
            };
            grant_state_q    <= GrantIdle;
          end
        end
        default:   grant_state_q <= GrantIdle;
      endcase
    end
  end

  assign sb_open_valid_o = sb_grant_valid_o;
  assign sb_open_o = sb_grant_o.sb;

  // ---------------------------------------------------------------------------
  // Durability: rebuild load, release queue and the table copies
  // The grant writes the open sequence it hands out, so the table and the header agree
  assign grant_open = grant_rsp;

  hsw_sb_table #(
      .ReleaseDepth(ReleaseDepth)
  ) u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .format_i        (format_q),
      .pool_ready_i    (pool_push_ready),
      .open_valid_i    (grant_open),
      .open_sb_i       (grant_sb_q),
      .open_stream_i   (grant_stream_q),
      .open_seq_i      (seq_cur_i),
      .close_valid_i   (sb_close_valid_i),
      .close_i         (sb_close_i),
      .state_wr_i      (state_wr),
      .state_sb_i      (state_wr_sb),
      .state_i         (state_wr_value),
      .count_wr_i      (count_wr),
      .count_sb_i      (count_wr_sb),
      .count_i         (count_wdata),
      .load_valid_i    (load_valid_i),
      .load_ready_o    (load_ready_o),
      .load_i          (load_i),
      .load_place_i    (load_place_i),
      .load_take_o     (load_take),
      .load_state_o    (load_state),
      .load_free_o     (load_free),
      .release_valid_i (release_valid_i),
      .release_ready_o (release_ready_o),
      .release_sb_i    (release_sb_i),
      .release_valid_o (release_q_valid),
      .release_sb_o    (release_head),
      .release_rebuild_o(release_rebuild),
      .release_pop_i   (release_pop),
      .dump_valid_i    (dump_valid_i),
      .dump_sb_i       (dump_sb_i),
      .dump_rsp_valid_o(dump_rsp_valid_o),
      .dump_rsp_o      (dump_rsp_o)
  );

  // ---------------------------------------------------------------------------
  // Finished victims and released superblocks, up to their row read
  hsw_sb_barrier u_barrier (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .victim_done_valid_i(victim_done_valid_i),
      .victim_done_i      (victim_done_i),
      .all_durable_i      (all_durable_i),
      .barrier_pad_o      (barrier_pad_o),
      .release_valid_i    (release_q_valid),
      .release_sb_i       (release_head),
      .release_rebuild_i  (release_rebuild),
      .release_pop_o      (release_pop),
      .seq_cur_i          (seq_cur_i),
      .raise_rd_valid_o   (raise_rd_valid),
      .raise_rd_ready_i   (raise_rd_ready),
      .raise_sb_o         (raise_sb),
      .raise_count_i      (raise_count),
      .raise_wr_valid_o   (raise_wr_valid),
      .raise_wr_ready_i   (raise_wr_ready),
      .erase_rec_valid_o  (erase_rec_valid_o),
      .erase_rec_ready_i  (erase_rec_ready_i),
      .erase_rec_o        (erase_rec_o),
      .cap_valid_i        (cap_valid_i),
      .cap_seq_i          (cap_seq_i),
      .cap_own_seq_i      (cap_own_seq_i),
      .record_flush_o     (record_flush_o),
      .record_wait_o      (record_wait),
      .record_pending_o   (record_pending),
      .rdq_valid_o        (rdq_valid_o),
      .rdq_sb_o           (rdq_sb_o),
      .rdq_rsp_valid_i    (rdq_rsp_valid_i),
      .rdq_busy_i         (rdq_busy_i),
      .read_want_o        (victim_read_want),
      .read_sb_o          (erase_head_sb),
      .read_fire_i        (victim_read_fire)
  );

  assign erasing_set = victim_read_fire;

  // ---------------------------------------------------------------------------
  // Format reads walk every superblock in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_q            <= 1'b0;
      format_sb_q         <= '0;
      format_reads_done_q <= 1'b0;
    end else if (format_i) begin
      format_q            <= 1'b1;
      format_sb_q         <= '0;
      format_reads_done_q <= 1'b0;
    end else if (format_q) begin
      if (format_read_fire) begin
        format_sb_q <= format_sb_q + 1'b1;
        if ((BlockWidth + 1)'(format_sb_q) + 1'b1 >= cfg_i.blocks_per_plane)
          format_reads_done_q <= 1'b1;
      end
      if (format_reads_done_q && format_all_idle) format_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Erase jobs
  logic fail_valid;
  logic [JobWidth-1:0] fail_job;
  sb_id_t fail_sb;
  die_t fail_die;
  logic [NumPlanes-1:0] fail_planes;
  logic fix_done;
  logic [JobWidth-1:0] fix_done_job;
  logic done_valid;
  logic done_ready;
  sb_id_t done_sb;
  logic done_victim;
  logic done_dead;
  logic erase_idle;

  hsw_sb_erase #(
      .Jobs(Jobs)
  ) u_erase (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .job_valid_i      (row_valid),
      .job_ready_o      (row_pop),
      .job_sb_i         (row_head.sb),
      .job_victim_i     (row_head.victim),
      .job_bad_i        (row_head.bad),
      .erase_valid_o    (erase_valid_o),
      .erase_ready_i    (erase_ready_i),
      .erase_o          (erase_o),
      .erase_cpl_valid_i(erase_cpl_valid_i),
      .erase_cpl_i      (erase_cpl_i),
      .fail_valid_o     (fail_valid),
      .fail_job_o       (fail_job),
      .fail_sb_o        (fail_sb),
      .fail_die_o       (fail_die),
      .fail_planes_o    (fail_planes),
      .fix_done_valid_i (fix_done),
      .fix_done_job_i   (fix_done_job),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_sb_o        (done_sb),
      .done_victim_o    (done_victim),
      .done_dead_o      (done_dead),
      .idle_o           (erase_idle)
  );

  // Bad-block row updates
  logic retired_exc_valid;
  exc_t retired_exc;
  logic retire_take;

  assign retire_take = retire_valid_i && retire_ready_o;

  hsw_sb_bbt #(
      .JobWidth(JobWidth)
  ) u_bbt (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .erase_fail_valid_i (fail_valid),
      .erase_fail_job_i   (fail_job),
      .erase_fail_sb_i    (fail_sb),
      .erase_fail_die_i   (fail_die),
      .erase_fail_planes_i(fail_planes),
      .fix_done_o         (fix_done),
      .fix_done_job_o     (fix_done_job),
      .journal_en_i       (!format_q),
      .jrnl_valid_o       (erase_retire_valid_o),
      .jrnl_ready_i       (erase_retire_ready_i),
      .jrnl_o             (erase_retire_o),
      .retire_valid_i     (retire_valid_i),
      .retire_ready_o     (retire_ready_o),
      .retire_i           (retire_i),
      .row_sb_o           (fix_sb),
      .read_want_o        (fix_read_want),
      .read_fire_i        (fix_read_fire),
      .read_data_valid_i  (dram_r_valid_i && (tag_head.kind == ReadFix)),
      .read_data_i        (dram_r_i),
      .write_want_o       (fix_write_want),
      .write_fire_i       (fix_write_fire),
      .reads_blocked_o    (fix_blocking),
      .write_request_out_i(req_valid_q && req_q.write),
      .row_next_o         (fix_next),
      .dram_w_valid_o     (dram_w_valid_o),
      .dram_w_ready_i     (dram_w_ready_i),
      .dram_w_o           (dram_w_o),
      .dram_b_valid_i     (dram_b_valid_i),
      .next_valid_i       (bbt_next_i.valid),
      .next_blocks_i      (bbt_next_i.blocks),
      .busy_o             (row_busy_o),
      .lane_busy_i        (fail_valid),
      .exc_valid_o        (retired_exc_valid),
      .exc_o              (retired_exc)
  );

  // Finished jobs: read the erase count, then return to the pool
  logic return_fire;
  logic return_victim_q;
  logic return_idle;

  hsw_sb_return u_return (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .grant_take_i      (grant_take),
      .grant_sb_i        (grant_sb_q),
      .grant_count_o     (grant_count_q),
      .grant_count_busy_o(grant_count_busy),
      .raise_rd_valid_i  (raise_rd_valid),
      .raise_rd_ready_o  (raise_rd_ready),
      .raise_sb_i        (raise_sb),
      .raise_count_o     (raise_count),
      .raise_wr_valid_i  (raise_wr_valid),
      .raise_wr_ready_o  (raise_wr_ready),
      .done_valid_i      (done_valid),
      .done_ready_o      (done_ready),
      .done_sb_i         (done_sb),
      .done_victim_i     (done_victim),
      .done_dead_i       (done_dead),
      .load_valid_i      (load_take),
      .load_free_i       (load_free),
      .load_erase_i      (load_place_i == SbLoadErase),
      .load_sb_i         (load_i.sb),
      .load_count_i      (load_i.erase_count),
      .free_req_o        (free_state_req),
      .free_sb_o         (free_state_sb),
      .free_state_o      (free_state_value),
      .free_anchor_o     (return_anchor),
      .free_ack_i        (free_state_ack),
      .pool_ready_i      (pool_push_ready),
      .pool_push_valid_o (pool_push_valid),
      .pool_push_sb_o    (pool_push_sb),
      .pool_push_count_o (pool_push_count),
      .count_wr_o        (count_wr),
      .count_sb_o        (count_wr_sb),
      .count_o           (count_wdata),
      .return_o          (return_fire),
      .return_victim_o   (return_victim_q),
      .erase_evt_o       (erase_evt_o),
      .erase_dead_o      (erase_dead_o),
      .idle_o            (return_idle)
  );

  assign erase_evt_valid_o = return_fire;
  assign format_all_idle = erase_idle && (row_count == '0) && (row_reads_q == '0) && return_idle && !done_valid;

  // ---------------------------------------------------------------------------
  // Statistics and exceptions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o      <= '0;
      sb_freed_o  <= 1'b0;
      exc_valid_o <= 1'b0;
      exc_o       <= '0;
    end else begin
      stat_o             <= '0;
      stat_o[StatErases] <= StatIncWidth'(return_fire);
      stat_o[StatRetirements] <= StatIncWidth'(retire_take);
      sb_freed_o         <= return_fire && return_victim_q && !return_anchor;
      exc_valid_o        <= fail_valid || retired_exc_valid;
      if (fail_valid) begin
        exc_o <= '{code: ExcEraseFail, info: {fail_die, fail_sb, {PageWidth{1'b0}}}};
      end else if (retired_exc_valid) begin
        exc_o <= retired_exc;
      end
    end
  end

  logic unused_signals;
  assign unused_signals = ^{
    retire_i.page,
    cfg_i.enable,
    cfg_i.pages_per_block,
    cfg_i.lba_count,
    cfg_i.map_base,
    cfg_i.bitmap_base,
    cfg_i.gc_buf_base,
    cfg_i.gc_buf_count,
    cfg_i.wm_start_on,
    cfg_i.wm_start_off,
    cfg_i.wm_urgent_on,
    cfg_i.wm_urgent_off,
    cfg_i.victim_cost_benefit,
    pick_i.count,
    pick_i.stream,
    pick_i.seq,
    dram_r_i.id,
    dram_r_i.resp,
    dram_r_i.last,
    dram_b_i,
    tag_count,
    row_push_ready,
    sb_first_valid_i,
    sb_first_i
  };

  // ---------------------------------------------------------------------------
  // Checks
  `HSW_ASSERT(ResponseHasTag, dram_r_valid_i |-> tag_valid)
  `HSW_ASSERT(RowBufferNoOverflow, row_push |-> row_push_ready)
  `HSW_ASSERT(TagQueueNoOverflow, tag_push |-> tag_push_ready)
  `HSW_ASSERT(ReserveKept, grant_take && !failure_grant |-> free_count > cfg_i.wm_reserve)
  `HSW_ASSERT(RecordHeadroomKept, grant_take && !failure_grant && !record_waits |-> above_gc_floor)
  `HSW_ASSERT(RecordFloorHoldsCheckpoint,
              grant_take && !failure_grant && record_waits && !above_gc_floor |=> ckpt_hold_o)
  `HSW_ASSERT(
      HostHeadroomKept,
      grant_take && !failure_grant && !record_waits && (sb_req_stream_i != StreamGc) &&
          (sb_req_stream_i != StreamCold) |-> above_host_floor)
  `HSW_ASSERT(GrantCountReady, grant_rsp |-> !grant_count_busy)
  `HSW_ASSERT(AnchorOnlyAtFormat, return_fire && return_anchor |-> format_q)
  `HSW_ASSERT_HANDSHAKE(DramRequestHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_HANDSHAKE(DramWriteHandshake, dram_w_valid_o, dram_w_ready_i, dram_w_o)
  `HSW_ASSERT_KNOWN(ReqValidKnown, sb_req_valid_i)
  `HSW_ASSERT_KNOWN(VictimDoneValidKnown, victim_done_valid_i)
  `HSW_ASSERT_KNOWN(DramReadValidKnown, dram_r_valid_i)

endmodule
