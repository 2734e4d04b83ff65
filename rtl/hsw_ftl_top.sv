// Hacksaw-FTL top level
//
// Every map change enters hsw_map_update, which gives it one place in a single commit order and hands the commit
// record to the validity tracker and the stripe builder. GC, the superblock manager and the watermark controller close
// the loop from valid counts back to host credits.
module hsw_ftl_top
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
#(
  parameter bit HotColdEn   = 1'b1,
  parameter bit WearLevelEn = 1'b1,
  parameter bit RefreshEn   = 1'b1
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // Host command
  input  logic                                  hcmd_valid_i,
  output logic                                  hcmd_ready_o,
  input  host_cmd_t                             hcmd_i,
  output logic                                  hcmd_wr_credit_o,

  // Host completion
  output logic                                  hcpl_valid_o,
  input  logic                                  hcpl_ready_i,
  output host_cpl_t                             hcpl_o,

  // Copy done for BUFFER_HIT reads
  input  logic                                  hcopy_valid_i,
  output logic                                  hcopy_ready_o,
  input  tag_t                                  hcopy_tag_i,

  // AXI4 master
  output logic                                  axi_awvalid_o,
  input  logic                                  axi_awready_i,
  output axi_ax_t                               axi_aw_o,
  output logic                                  axi_wvalid_o,
  input  logic                                  axi_wready_i,
  output axi_w_t                                axi_w_o,
  input  logic                                  axi_bvalid_i,
  output logic                                  axi_bready_o,
  input  axi_b_t                                axi_b_i,
  output logic                                  axi_arvalid_o,
  input  logic                                  axi_arready_i,
  output axi_ax_t                               axi_ar_o,
  input  logic                                  axi_rvalid_i,
  output logic                                  axi_rready_o,
  input  axi_r_t                                axi_r_i,

  // Flash-op ports, one per channel
  output logic          [NumChannels-1:0]       fop_req_valid_o,
  input  logic          [NumChannels-1:0]       fop_req_ready_i,
  output fop_req_beat_t [NumChannels-1:0]       fop_req_o,
  input  logic          [NumChannels-1:0]       fop_sts_valid_i,
  output logic          [NumChannels-1:0]       fop_sts_ready_o,
  input  fop_sts_beat_t [NumChannels-1:0]       fop_sts_i,

  // APB4 slave
  input  logic                                  psel_i,
  input  logic                                  penable_i,
  input  logic                                  pwrite_i,
  input  logic          [ApbAddrWidth-1:0]      paddr_i,
  input  logic          [ApbDataWidth-1:0]      pwdata_i,
  input  logic          [ApbDataWidth/8-1:0]    pstrb_i,
  input  logic          [2:0]                   pprot_i,
  output logic                                  pready_o,
  output logic          [ApbDataWidth-1:0]      prdata_o,
  output logic                                  pslverr_o,

  output logic                                  irq_o
);

  // Configuration and control
  cfg_t        cfg;
  bbt_next_t   bbt_next;
  logic        format_start;
  logic        format_request;
  logic        format_ctrl_busy;
  logic        format_drain;
  logic        core_rst_n;
  logic        format_fill_busy;
  logic        format_valid_busy;
  logic        format_sb_busy;
  logic        block_ready;

  // DRAM clients
  logic        [DramClients-1:0] dram_req_valid;
  logic        [DramClients-1:0] dram_req_ready;
  dram_req_t   [DramClients-1:0] dram_req;
  logic        [DramClients-1:0] dram_w_valid;
  logic        [DramClients-1:0] dram_w_ready;
  axi_w_t      [DramClients-1:0] dram_w;
  logic        [DramClients-1:0] dram_r_valid;
  axi_r_t      [DramClients-1:0] dram_r;
  logic        [DramClients-1:0] dram_b_valid;
  axi_b_t      [DramClients-1:0] dram_b;

  // Intake to map update
  logic        host_map_req_valid;
  logic        host_map_req_ready;
  map_req_t    host_map_req;
  logic        host_map_rsp_valid;
  map_rsp_t    host_map_rsp;
  logic        trim_req_valid;
  logic        trim_req_ready;
  trim_req_t   trim_req;
  logic        trim_done_valid;
  logic        [CmdIdWidth-1:0] trim_done_cmd;
  trim_window_t [TrimWindows-1:0] trim_win;
  seq_t        seq_cur;

  // GC to map update
  logic        gc_map_req_valid;
  logic        gc_map_req_ready;
  map_req_t    gc_map_req;
  logic        gc_map_rsp_valid;
  map_rsp_t    gc_map_rsp;

  // Re-placement CAS after a program failure, sharing the GC port of map update. GC ids stay below RelocSlots, so the
  // top id bit, which the allocator sets, steers the answer.
  logic        rpl_req_valid;
  logic        rpl_req_ready;
  map_req_t    rpl_req;
  logic        rpl_rsp_valid;
  map_rsp_t    rpl_rsp;
  logic        cas_req_valid;
  logic        cas_req_ready;
  map_req_t    cas_req;
  logic        cas_rsp_valid;
  map_rsp_t    cas_rsp;
  logic        cas_lock_q;
  logic        cas_lock_rpl_q;
  logic        cas_pick_rpl;

  // A request already shown to map update keeps the port until it is taken
  assign cas_pick_rpl  = cas_lock_q ? cas_lock_rpl_q : rpl_req_valid;
  assign cas_req_valid = cas_pick_rpl ? rpl_req_valid : gc_map_req_valid;
  assign cas_req       = cas_pick_rpl ? rpl_req : gc_map_req;
  assign rpl_req_ready = cas_pick_rpl && cas_req_ready;
  assign gc_map_req_ready = !cas_pick_rpl && cas_req_ready;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cas_lock_q     <= 1'b0;
      cas_lock_rpl_q <= 1'b0;
    end else begin
      cas_lock_q     <= cas_req_valid && !cas_req_ready;
      cas_lock_rpl_q <= cas_pick_rpl;
    end
  end

  assign rpl_rsp_valid    = cas_rsp_valid && cas_rsp.id[MapReqIdWidth-1];
  assign gc_map_rsp_valid = cas_rsp_valid && !cas_rsp.id[MapReqIdWidth-1];
  assign rpl_rsp          = cas_rsp;
  assign gc_map_rsp       = cas_rsp;

  // Retirement of a failed plane, from the allocator
  logic          alloc_retire_valid;
  logic          alloc_retire_ready;
  retire_rec_t   alloc_retire;
  logic          sbm_retire_ready;
  logic          retire_sbm_done_q;
  logic          sbm_row_busy;
  logic          format_row_pending;
  logic          retire_jrnl_done_q;
  logic          erase_retire_valid;
  logic          erase_retire_ready;
  retire_rec_t   erase_retire;
  logic          erase_rec_valid;
  logic          erase_rec_ready;
  erase_rec_t    erase_rec;
  logic          erase_rec_flush;
  logic          retire_valid;
  logic          retire_ready;
  retire_rec_t   retire;

  // Slots and commit records
  logic        [NumStreams-1:0][SlotCountWidth-1:0] slot_count;
  ppa_t        [NumStreams-1:0] slot_ppa;
  logic        [NumStreams-1:0] slot_pop;
  logic        [NumStreams-1:0] slot_hold;
  logic        [NumStreams-1:0] slot_busy;
  logic        commit_valid;
  commit_rec_t commit;
  logic        rec_credit;

  // Staged-buffer lookup and release
  logic        lookup_valid;
  ppa_t        lookup_ppa;
  logic        lookup_rsp_valid;
  buf_lookup_rsp_t lookup_rsp;
  logic        unpin_valid;
  logic        [StageIdWidth-1:0] unpin_stage_id;
  logic        rel_valid;
  logic        rel_ready;
  handle_t     rel_handle;
  logic        pad_req;
  logic        barrier_pad;
  logic        pad_gc;
  logic        pad_cold;
  logic        [$clog2(DiePageUnits)+1:0] gc_open_units;
  seq_t        host_durable;
  seq_t        all_durable;

  // Host reads
  logic        hrd_valid;
  logic        hrd_ready;
  host_read_req_t hrd;
  logic        hrd_cpl_valid;
  host_read_cpl_t hrd_cpl;

  // Throttle
  wm_cfg_t     wm_cfg;
  wm_status_t  wm_status;
  logic        [ValidTotalWidth-1:0] valid_total;
  logic        wr_allow;
  logic        wr_credit;
  logic        gc_run;
  logic        gc_urgent;
  logic        urgent_mode;
  logic        ordinary_avail;
  logic        host_throttled;

  // In-flight read query for the erase barrier
  logic        rdq_valid;
  sb_id_t      rdq_sb;
  logic        rdq_rsp_valid;
  logic        rdq_busy;

  // Superblocks
  logic        sb_req_valid;
  logic        sb_req_ready;
  stream_e     sb_req_stream;
  logic        sb_req_failure;
  logic        sb_grant_valid;
  sb_grant_t   sb_grant;
  logic        sb_open_valid;
  sb_id_t      sb_open;
  logic        sb_first_valid;
  sb_seq_evt_t sb_first;
  logic        sb_close_valid;
  sb_close_evt_t sb_close;
  logic        [FreeCountWidth-1:0] free_count;
  logic        [FreeCountWidth-1:0] free_min;
  logic        sb_freed;
  logic        pool_refused;

  // Valid counts and victims
  logic        cnt_evt_valid;
  sb_count_evt_t cnt_evt;
  logic        cnt_evt_room;
  logic        bm_req_valid;
  logic        bm_req_ready;
  sb_id_t      bm_req_sb;
  logic        [BitmapChunkWidth-1:0] bm_req_chunk;
  logic        bm_rsp_valid;
  logic        [AxiDataWidth-1:0] bm_rsp_data;
  logic        victim_valid;
  logic        victim_ready;
  victim_t     victim;
  logic        pick_valid;
  victim_t     pick;
  logic        force_valid;
  logic        force_ready;
  sb_id_t      force_sb;
  logic        victim_done_valid;
  sb_seq_evt_t victim_done;
  logic        reloc_landed;
  logic        gc_busy;

  // GC reads and buffers
  logic        gcr_valid;
  logic        gcr_ready;
  gc_read_req_t gcr;
  logic        gcr_beat_valid;
  gc_read_beat_t gcr_beat;
  logic        gcbuf_free_valid;
  handle_t     gcbuf_free_handle;

  // Programs and erases
  logic        prog_valid;
  logic        prog_ready;
  prog_req_t   prog;
  logic        prog_cpl_valid;
  prog_cpl_t   prog_cpl;
  logic        erase_valid;
  logic        erase_ready;
  erase_req_t  erase;
  logic        erase_cpl_valid;
  erase_cpl_t  erase_cpl;
  logic        [NumChannels-1:0] stg_rd_valid;
  logic        [NumChannels-1:0][StageIdWidth-1:0] stg_rd_id;
  logic        [NumChannels-1:0][$clog2(DiePageUnits)-1:0] stg_rd_unit;
  fop_unit_t   [NumChannels-1:0] stg_rd_data;

  // Durability: checkpoints, superblock table dump, load and release, system ops, rebuild status
  logic        ckpt_format_start;
  logic        format_ckpt_busy;
  logic        ckpt_request;
  logic        ckpt_request_reg;
  logic        ckpt_request_space;
  logic        ckpt_busy;
  logic        ckpt_done;
  logic        [15:0] ckpt_count;
  seq_t        ckpt_last_c;
  logic        [31:0] ckpt_anchor_gen;
  logic        [31:0] ckpt_gen_floor;
  logic        [31:0] rebuild_seen_gen;
  logic        ckpt_anchor_pair;
  logic        ckpt_unit_valid;
  logic        ckpt_unit_ready;
  sys_unit_req_t ckpt_unit;
  logic          ckpt_unit_hold;
  logic        journal_unit_valid;
  logic        journal_unit_ready;
  sys_unit_req_t journal_unit;
  logic        alloc_ready;
  logic        ckpt_op_valid;
  logic        ckpt_op_ready;
  sysop_req_t  ckpt_op;
  logic        ckpt_op_beat_valid;
  sysop_beat_t ckpt_op_beat;
  logic        rebuild_op_valid;
  logic        rebuild_op_ready;
  sysop_req_t  rebuild_op;
  logic        rebuild_op_beat_valid;
  logic        rebuild_op_beat_ready;
  sysop_beat_t rebuild_op_beat;
  logic        rebuild_start;
  logic        rebuild_ckpt_start;
  logic        rebuild_done;
  logic        rebuild_fail;
  logic        [3:0] rebuild_info;
  logic        anchor_load_valid;
  anchor_pos_t anchor_load;
  logic        sbt_dump_valid;
  sb_id_t      sbt_dump_sb;
  logic        sbt_dump_rsp_valid;
  sb_entry_t   sbt_dump_rsp;
  logic        sbt_load_valid;
  logic        sbt_load_ready;
  sb_entry_t   sbt_load;
  sb_load_e    sbt_load_place;
  logic        sb_release_valid;
  logic        sb_release_ready;
  sb_id_t      sb_release_sb;

  // Statistics and exceptions
  stat_inc_t   stat_intake;
  stat_inc_t   stat_map;
  stat_inc_t   stat_alloc;
  stat_inc_t   stat_gc;
  stat_inc_t   stat_sbm;
  stat_inc_t   stat_victim;
  stat_inc_t   stat_all;
  logic        [ExcSources-2:0] exc_valid;
  exc_t        [ExcSources-2:0] exc;

  // Validity tracker inputs shared with rebuild's recount
  logic        valid_format;
  logic        valid_commit_valid;
  commit_rec_t valid_commit;
  logic        valid_rec_credit;
  logic        valid_close_valid;
  sb_close_evt_t valid_close;
  logic        rebuild_recount;

  // System ops to the flash scheduler
  logic        sysop_valid;
  logic        sysop_ready;
  sysop_req_t  sysop;
  logic        sysop_beat_valid;
  logic        sysop_beat_ready;
  sysop_beat_t sysop_beat;

  // System stream, footer staging and durability caps
  logic          sys_req_valid;
  logic          sys_req_ready;
  sys_unit_req_t sys_req;
  logic          sys_cpl_valid;
  sys_unit_cpl_t sys_cpl;
  logic          jrnl_cap_valid;
  seq_t          jrnl_cap_seq;
  logic          jrnl_cap_own_seq;
  logic          ckpt_pad;
  logic          victim_evt_valid;


  // System superblocks hold no mapped data, so their closes stay out of the victim buckets
  assign victim_evt_valid = cnt_evt_valid && !(cnt_evt.closing && (cnt_evt.stream == StreamSys));
  // ---------------------------------------------------------------------------
  // Journal and the map engine's durability ports
  logic        trim_rec_valid;
  trim_rec_t   trim_rec;
  logic        unc_rec_valid;
  unc_rec_t    unc_rec;
  logic        jrnl_room;
  logic        map_set_valid;
  logic        map_set_ready;
  map_set_req_t map_set;
  logic        map_set_done;
  logic        map_set_idle;
  logic        seq_load_valid;
  seq_t        seq_load;
  logic        map_clean_valid;
  logic        map_clean_ready;
  map_clean_req_t map_clean;
  logic        map_clean_done;
  logic        trim_oldest_valid;
  seq_t        trim_oldest_seq;

  // Rebuild drives the SET port and the sequence load

  logic unused_map_durability;
  assign unused_map_durability = ^{trim_rec_valid, trim_rec, unc_rec_valid, unc_rec, map_set_done,
                               trim_oldest_valid, trim_oldest_seq};
  // Wear leveling, refresh and DRAM errors
  wear_cfg_t   wear_cfg;
  logic        erase_evt_valid;
  erase_evt_t  erase_evt;
  logic        erase_dead;
  logic        wear_force;
  logic        wear_ckpt_request;
  logic        [WearCountWidth-1:0] erase_count_min;
  logic        [WearCountWidth-1:0] erase_count_max;
  victim_reason_e victim_reason;
  logic        [1:0] dram_err_valid;
  dram_err_t   [1:0] dram_err;
  stat_inc_t   stat_top;

  // Register file
  hsw_regs #(
    .HotColdEn  (HotColdEn),
    .WearLevelEn(WearLevelEn),
    .RefreshEn  (RefreshEn)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .pready_o         (pready_o),
    .prdata_o         (prdata_o),
    .pslverr_o        (pslverr_o),
    .cfg_o            (cfg),
    .bbt_next_o       (bbt_next),
    .wear_cfg_o       (wear_cfg),
    .erase_range_i    ('{max: erase_count_max, min: erase_count_min}),
    .format_start_o   (format_request),
    .format_busy_i    (format_ctrl_busy | format_fill_busy | format_valid_busy | format_sb_busy |
                       format_ckpt_busy),
    .datapath_rst_ni  (core_rst_n),
    .ready_o          (block_ready),
    .gc_active_i      (gc_run | gc_busy),
    .gc_urgent_i      (gc_urgent),
    .throttle_i       (!wr_allow),
    .free_count_i     (free_count),
    .free_min_i       (free_min),
    .seq_cur_i        (seq_cur),
    .host_durable_i   (host_durable),
    .stat_i           (stat_all),
    .exc_valid_i      (exc_valid),
    .exc_i            (exc),
    .irq_o            (irq_o),
    .wm_cfg_o         (wm_cfg),
    .wm_status_i      (wm_status),
    .ckpt_request_o   (ckpt_request_reg),
    .ckpt_busy_i      (ckpt_busy),
    .ckpt_count_i     (ckpt_count),
    .last_c_i         (ckpt_last_c),
    .anchor_gen_i     (ckpt_anchor_gen),
    .rebuild_start_o  (rebuild_start),
    .rebuild_done_i   (rebuild_done),
    .rebuild_fail_i   (rebuild_fail),
    .rebuild_info_i   (rebuild_info)
  );

  // Format: drain the ports, reset every unit but the register file and the intake, then start the walks
  logic          [DramClients-1:0] mux_req_valid;
  logic          [DramClients-1:0] mux_req_ready;
  logic          [NumChannels-1:0] sched_fop_valid;
  logic          [NumChannels-1:0] sched_fop_ready;
  logic                            mux_bready;
  logic                            mux_rready;

  hsw_format_ctrl u_format_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .request_i       (format_request),
    .anchor_pair_i   (ckpt_anchor_pair),
    .anchor_gen_i    (ckpt_anchor_gen),
    .seen_gen_i      (rebuild_seen_gen),
    .gen_floor_o     (ckpt_gen_floor),
    .busy_o          (format_ctrl_busy),
    .drain_o         (format_drain),
    .core_rst_no     (core_rst_n),
    .format_start_o  (format_start),
    .hcmd_accept_i   (hcmd_valid_i && hcmd_ready_o),
    .hcpl_fire_i     (hcpl_valid_o && hcpl_ready_i),
    .hcpl_kind_i     (hcpl_o.kind),
    .hcpl_status_i   (hcpl_o.status),
    .copy_retire_i   (unpin_valid),
    .release_pending_i(rel_valid),
    .hcpl_valid_i    (hcpl_valid_o),
    .row_pending_i   (format_row_pending),
    .dram_req_valid_i(dram_req_valid),
    .dram_req_ready_o(dram_req_ready),
    .dram_req_valid_o(mux_req_valid),
    .dram_req_ready_i(mux_req_ready),
    .axi_awvalid_i   (axi_awvalid_o),
    .axi_awready_i   (axi_awready_i),
    .axi_wvalid_i    (axi_wvalid_o),
    .axi_bvalid_i    (axi_bvalid_i),
    .axi_bready_i    (mux_bready),
    .axi_bready_o    (axi_bready_o),
    .axi_arvalid_i   (axi_arvalid_o),
    .axi_arready_i   (axi_arready_i),
    .axi_rvalid_i    (axi_rvalid_i),
    .axi_rready_i    (mux_rready),
    .axi_rready_o    (axi_rready_o),
    .axi_rlast_i     (axi_r_i.last),
    .fop_req_valid_i (sched_fop_valid),
    .fop_req_ready_o (sched_fop_ready),
    .fop_req_i       (fop_req_o),
    .fop_req_valid_o (fop_req_valid_o),
    .fop_req_ready_i (fop_req_ready_i),
    .fop_sts_fire_i  (fop_sts_valid_i & fop_sts_ready_o),
    .fop_sts_i       (fop_sts_i)
  );

  // Format fill of the DRAM tables
  hsw_format u_format (
    .clk_i         (clk_i),
    .rst_ni        (core_rst_n),
    .cfg_i         (cfg),
    .start_i       (format_start),
    .done_o        (),
    .busy_o        (format_fill_busy),
    .dram_req_valid_o(dram_req_valid[DramClientFill]),
    .dram_req_ready_i(dram_req_ready[DramClientFill]),
    .dram_req_o    (dram_req[DramClientFill]),
    .dram_w_valid_o(dram_w_valid[DramClientFill]),
    .dram_w_ready_i(dram_w_ready[DramClientFill]),
    .dram_w_o      (dram_w[DramClientFill]),
    .dram_r_valid_i(dram_r_valid[DramClientFill]),
    .dram_r_i      (dram_r[DramClientFill]),
    .dram_b_valid_i(dram_b_valid[DramClientFill]),
    .dram_b_i      (dram_b[DramClientFill])
  );

  // Command intake and hazard tracker
  hsw_cmd_intake u_intake (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .ready_i          (block_ready),
    .hcmd_valid_i     (hcmd_valid_i),
    .hcmd_ready_o     (hcmd_ready_o),
    .hcmd_i           (hcmd_i),
    .hcmd_wr_credit_o (hcmd_wr_credit_o),
    .hcpl_valid_o     (hcpl_valid_o),
    .hcpl_ready_i     (hcpl_ready_i),
    .hcpl_o           (hcpl_o),
    .hcopy_valid_i    (hcopy_valid_i),
    .hcopy_ready_o    (hcopy_ready_o),
    .hcopy_tag_i      (hcopy_tag_i),
    .map_req_valid_o  (host_map_req_valid),
    .map_req_ready_i  (host_map_req_ready),
    .map_req_o        (host_map_req),
    .map_rsp_valid_i  (host_map_rsp_valid),
    .map_rsp_i        (host_map_rsp),
    .trim_req_valid_o (trim_req_valid),
    .trim_req_ready_i (trim_req_ready),
    .trim_req_o       (trim_req),
    .trim_done_valid_i(trim_done_valid),
    .trim_done_cmd_i  (trim_done_cmd),
    .trim_win_i       (trim_win),
    .seq_cur_i        (seq_cur),
    .lookup_valid_o   (lookup_valid),
    .lookup_ppa_o     (lookup_ppa),
    .lookup_rsp_valid_i(lookup_rsp_valid),
    .lookup_rsp_i     (lookup_rsp),
    .unpin_valid_o    (unpin_valid),
    .unpin_stage_id_o (unpin_stage_id),
    .rel_valid_i      (rel_valid),
    .rel_ready_o      (rel_ready),
    .rel_handle_i     (rel_handle),
    .hrd_valid_o      (hrd_valid),
    .hrd_ready_i      (hrd_ready),
    .hrd_o            (hrd),
    .hrd_cpl_valid_i  (hrd_cpl_valid),
    .hrd_cpl_i        (hrd_cpl),
    .host_durable_i   (host_durable),
    .pad_req_o        (pad_req),
    .wr_allow_i       (wr_allow),
    .wr_credit_i      (wr_credit),
    .throttled_o      (host_throttled),
    .rdq_valid_i      (rdq_valid),
    .rdq_sb_i         (rdq_sb),
    .rdq_rsp_valid_o  (rdq_rsp_valid),
    .rdq_busy_o       (rdq_busy),
    .stat_o           (stat_intake),
    .exc_valid_o      (exc_valid[0]),
    .exc_o            (exc[0])
  );

  // Map update engine with the mapping cache
  hsw_map_update u_map (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .cfg_i            (cfg),
    .format_i         (format_start),
    .host_req_valid_i (host_map_req_valid),
    .host_req_ready_o (host_map_req_ready),
    .host_req_i       (host_map_req),
    .host_rsp_valid_o (host_map_rsp_valid),
    .host_rsp_o       (host_map_rsp),
    .gc_req_valid_i   (cas_req_valid),
    .gc_req_ready_o   (cas_req_ready),
    .gc_req_i         (cas_req),
    .gc_rsp_valid_o   (cas_rsp_valid),
    .gc_rsp_o         (cas_rsp),
    .trim_req_valid_i (trim_req_valid),
    .trim_req_ready_o (trim_req_ready),
    .trim_req_i       (trim_req),
    .trim_done_valid_o(trim_done_valid),
    .trim_done_cmd_o  (trim_done_cmd),
    .trim_win_o       (trim_win),
    .slot_count_i     (slot_count),
    .slot_ppa_i       (slot_ppa),
    .slot_pop_o       (slot_pop),
    .slot_hold_i      (slot_hold),
    .slot_busy_o      (slot_busy),
    .commit_valid_o   (commit_valid),
    .commit_o         (commit),
    .rec_credit_i     (rec_credit),
    .seq_cur_o        (seq_cur),
    .trim_rec_valid_o (trim_rec_valid),
    .trim_rec_o       (trim_rec),
    .unc_rec_valid_o  (unc_rec_valid),
    .unc_rec_o        (unc_rec),
    .jrnl_room_i      (jrnl_room),
    .set_req_valid_i  (map_set_valid),
    .set_req_ready_o  (map_set_ready),
    .set_req_i        (map_set),
    .set_done_o       (map_set_done),
    .set_idle_o       (map_set_idle),
    .seq_load_valid_i (seq_load_valid),
    .seq_load_i       (seq_load),
    .clean_req_valid_i(map_clean_valid),
    .clean_req_ready_o(map_clean_ready),
    .clean_req_i      (map_clean),
    .clean_done_o     (map_clean_done),
    .trim_oldest_valid_o(trim_oldest_valid),
    .trim_oldest_seq_o(trim_oldest_seq),
    .dram_req_valid_o (dram_req_valid[DramClientMapCache]),
    .dram_req_ready_i (dram_req_ready[DramClientMapCache]),
    .dram_req_o       (dram_req[DramClientMapCache]),
    .dram_w_valid_o   (dram_w_valid[DramClientMapCache]),
    .dram_w_ready_i   (dram_w_ready[DramClientMapCache]),
    .dram_w_o         (dram_w[DramClientMapCache]),
    .dram_r_valid_i   (dram_r_valid[DramClientMapCache]),
    .dram_r_i         (dram_r[DramClientMapCache]),
    .dram_b_valid_i   (dram_b_valid[DramClientMapCache]),
    .dram_b_i         (dram_b[DramClientMapCache]),
    .stat_o           (stat_map)
  );

  // Bitmap clean: no checkpoint engine asks for one yet
  logic bm_clean_req;
  logic bm_clean_done;
  logic unused_bm_clean;

  assign bm_clean_req    = 1'b0;
  assign unused_bm_clean = bm_clean_done;

  // Validity tracker
  hsw_valid_tracker u_valid (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .cfg_i            (cfg),
    .format_i         (valid_format),
    .format_busy_o    (format_valid_busy),
    .recount_i        (rebuild_recount),
    .commit_valid_i   (valid_commit_valid),
    .commit_i         (valid_commit),
    .rec_credit_o     (valid_rec_credit),
    .sb_open_valid_i  (sb_open_valid),
    .sb_open_i        (sb_open),
    .sb_close_valid_i (valid_close_valid),
    .sb_close_i       (valid_close),
    .cnt_evt_valid_o  (cnt_evt_valid),
    .cnt_evt_o        (cnt_evt),
    .cnt_evt_room_i   (cnt_evt_room),
    .valid_total_o    (valid_total),
    .bm_req_valid_i   (bm_req_valid),
    .bm_req_ready_o   (bm_req_ready),
    .bm_req_sb_i      (bm_req_sb),
    .bm_req_chunk_i   (bm_req_chunk),
    .bm_rsp_valid_o   (bm_rsp_valid),
    .bm_rsp_data_o    (bm_rsp_data),
    .bm_clean_req_i   (bm_clean_req),
    .bm_clean_done_o  (bm_clean_done),
    .dram_req_valid_o (dram_req_valid[DramClientValid]),
    .dram_req_ready_i (dram_req_ready[DramClientValid]),
    .dram_req_o       (dram_req[DramClientValid]),
    .dram_w_valid_o   (dram_w_valid[DramClientValid]),
    .dram_w_ready_i   (dram_w_ready[DramClientValid]),
    .dram_w_o         (dram_w[DramClientValid]),
    .dram_r_valid_i   (dram_r_valid[DramClientValid]),
    .dram_r_i         (dram_r[DramClientValid]),
    .dram_b_valid_i   (dram_b_valid[DramClientValid]),
    .dram_b_i         (dram_b[DramClientValid])
  );

  // Superblock manager
  hsw_sb_manager u_sbm (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .cfg_i              (cfg),
    .bbt_next_i         (bbt_next),
    .format_i           (format_start),
    .format_busy_o      (format_sb_busy),
    .sb_req_valid_i     (sb_req_valid),
    .sb_req_ready_o     (sb_req_ready),
    .sb_req_stream_i    (sb_req_stream),
    .sb_req_failure_i   (sb_req_failure),
    .sb_grant_valid_o   (sb_grant_valid),
    .sb_grant_o         (sb_grant),
    .sb_open_valid_o    (sb_open_valid),
    .sb_open_o          (sb_open),
    .sb_first_valid_i   (sb_first_valid),
    .sb_first_i         (sb_first),
    .sb_close_valid_i   (sb_close_valid),
    .sb_close_i         (sb_close),
    .pick_valid_i       (pick_valid),
    .pick_i             (pick),
    .victim_done_valid_i(victim_done_valid),
    .victim_done_i      (victim_done),
    .all_durable_i      (all_durable),
    .barrier_pad_o      (barrier_pad),
    .rdq_valid_o        (rdq_valid),
    .rdq_sb_o           (rdq_sb),
    .rdq_rsp_valid_i    (rdq_rsp_valid),
    .rdq_busy_i         (rdq_busy),
    .erase_valid_o      (erase_valid),
    .erase_ready_i      (erase_ready),
    .erase_o            (erase),
    .erase_cpl_valid_i  (erase_cpl_valid),
    .erase_cpl_i        (erase_cpl),
    .free_count_o       (free_count),
    .free_min_o         (free_min),
    .sb_freed_o         (sb_freed),
    .pool_refused_o     (pool_refused),
    .erase_evt_valid_o  (erase_evt_valid),
    .erase_evt_o        (erase_evt),
    .erase_dead_o       (erase_dead),
    .dram_req_valid_o   (dram_req_valid[DramClientSbMgr]),
    .dram_req_ready_i   (dram_req_ready[DramClientSbMgr]),
    .dram_req_o         (dram_req[DramClientSbMgr]),
    .dram_w_valid_o     (dram_w_valid[DramClientSbMgr]),
    .dram_w_ready_i     (dram_w_ready[DramClientSbMgr]),
    .dram_w_o           (dram_w[DramClientSbMgr]),
    .dram_r_valid_i     (dram_r_valid[DramClientSbMgr]),
    .dram_r_i           (dram_r[DramClientSbMgr]),
    .dram_b_valid_i     (dram_b_valid[DramClientSbMgr]),
    .dram_b_i           (dram_b[DramClientSbMgr]),
    .seq_cur_i          (seq_cur),
    .dump_valid_i       (sbt_dump_valid),
    .dump_sb_i          (sbt_dump_sb),
    .dump_rsp_valid_o   (sbt_dump_rsp_valid),
    .dump_rsp_o         (sbt_dump_rsp),
    .load_valid_i       (sbt_load_valid),
    .load_ready_o       (sbt_load_ready),
    .load_i             (sbt_load),
    .load_place_i       (sbt_load_place),
    .release_valid_i    (sb_release_valid),
    .release_ready_o    (sb_release_ready),
    .release_sb_i       (sb_release_sb),
    .retire_valid_i     (alloc_retire_valid && !retire_sbm_done_q),
    .retire_ready_o     (sbm_retire_ready),
    .retire_i           (alloc_retire),
    .erase_retire_valid_o(erase_retire_valid),
    .erase_retire_ready_i(erase_retire_ready),
    .erase_retire_o     (erase_retire),
    .erase_rec_valid_o  (erase_rec_valid),
    .erase_rec_ready_i  (erase_rec_ready),
    .erase_rec_o        (erase_rec),
    .cap_valid_i        (jrnl_cap_valid),
    .cap_seq_i          (jrnl_cap_seq),
    .cap_own_seq_i      (jrnl_cap_own_seq),
    .record_flush_o     (erase_rec_flush),
    .ckpt_hold_o        (ckpt_unit_hold),
    .row_busy_o         (sbm_row_busy),
    .stat_o             (stat_sbm),
    .exc_valid_o        (exc_valid[1]),
    .exc_o              (exc[1])
  );

  // Static wear leveling. Rebuild starts the histogram again from the erase counts it loads into the table. The
  // superblock manager never takes a load in the cycle of an erase event, so the two never share the event stage.
  logic       wear_add;
  logic       rebuild_busy;
  erase_evt_t wear_evt;

  assign wear_add = sbt_load_valid && sbt_load_ready && !(sbt_load.state inside {SbReserved, SbRetired});
  assign wear_evt = erase_evt_valid ? erase_evt :
                    '{sb: sbt_load.sb, count: WearCountWidth'(sbt_load.erase_count)};

  if (WearLevelEn) begin : g_wear
    hsw_wear u_wear (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .wear_cfg_i       (wear_cfg),
      .format_i         (format_start || rebuild_start),
      .erase_evt_valid_i(erase_evt_valid || wear_add),
      .erase_evt_i      (wear_evt),
      .add_i            (wear_add),
      .remove_i         (erase_evt_valid && erase_dead),
      .hold_i           (rebuild_busy),
      .grant_take_i     (sb_req_valid && sb_req_ready),
      .grant_stream_i   (sb_req_stream),
      .grant_valid_i    (sb_grant_valid),
      .grant_sb_i       (sb_grant.sb),
      .grant_count_i    (sb_grant.erase_count),
      .wear_force_o     (wear_force),
      .ckpt_request_o   (wear_ckpt_request),
      .count_min_o      (erase_count_min),
      .count_max_o      (erase_count_max)
    );
  end else begin : g_no_wear
    assign wear_force      = 1'b0;
    assign wear_ckpt_request = 1'b0;
    assign erase_count_min = '0;
    assign erase_count_max = '0;

    logic unused_wear;
    assign unused_wear = wear_add ^ (|wear_evt) ^ erase_dead;
  end

  // Read-disturb refresh, counting host reads and GC reads as they go to the scheduler
  if (RefreshEn) begin : g_refresh
    hsw_refresh u_refresh (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .wear_cfg_i       (wear_cfg),
      .host_read_valid_i(hrd_valid && hrd_ready),
      .host_read_sb_i   (hrd.ppa[PpaWidth-1-:BlockWidth]),
      .gc_read_valid_i  (gcr_valid && gcr_ready),
      .gc_read_sb_i     (gcr.block),
      .erase_valid_i    (erase_evt_valid),
      .erase_sb_i       (erase_evt.sb),
      .refresh_valid_o  (force_valid),
      .refresh_ready_i  (force_ready),
      .refresh_sb_o     (force_sb)
    );
  end else begin : g_no_refresh
    assign force_valid = 1'b0;
    assign force_sb    = '0;
  end

  // Victim selector
  hsw_victim_select u_victim (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .cfg_i          (cfg),
    .wear_cfg_i     (wear_cfg),
    .format_i       (format_start),
    .seq_cur_i      (seq_cur),
    .cnt_evt_valid_i(victim_evt_valid),
    .cnt_evt_i      (cnt_evt),
    .cnt_evt_room_o (cnt_evt_room),
    .gc_run_i       (gc_run),
    .gc_urgent_i    (urgent_mode),
    .force_valid_i  (force_valid),
    .force_ready_o  (force_ready),
    .force_sb_i     (force_sb),
    .wear_force_i   (wear_force),
    .victim_valid_o (victim_valid),
    .victim_ready_i (victim_ready),
    .victim_o       (victim),
    .victim_reason_o(victim_reason),
    .pick_valid_o   (pick_valid),
    .pick_o         (pick),
    .ordinary_avail_o(ordinary_avail),
    .stat_o         (stat_victim)
  );

  // GC relocation engine
  hsw_gc_engine #(
    .HotColdEn(HotColdEn)
  ) u_gc (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .cfg_i              (cfg),
    .victim_valid_i     (victim_valid),
    .victim_ready_o     (victim_ready),
    .victim_i           (victim),
    .victim_reason_i    (victim_reason),
    .bm_req_valid_o     (bm_req_valid),
    .bm_req_ready_i     (bm_req_ready),
    .bm_req_sb_o        (bm_req_sb),
    .bm_req_chunk_o     (bm_req_chunk),
    .bm_rsp_valid_i     (bm_rsp_valid),
    .bm_rsp_data_i      (bm_rsp_data),
    .gcr_valid_o        (gcr_valid),
    .gcr_ready_i        (gcr_ready),
    .gcr_o              (gcr),
    .gcr_beat_valid_i   (gcr_beat_valid),
    .gcr_beat_i         (gcr_beat),
    .map_req_valid_o    (gc_map_req_valid),
    .map_req_ready_i    (gc_map_req_ready),
    .map_req_o          (gc_map_req),
    .map_rsp_valid_i    (gc_map_rsp_valid),
    .map_rsp_i          (gc_map_rsp),
    .gcbuf_free_valid_i (gcbuf_free_valid),
    .gcbuf_free_handle_i(gcbuf_free_handle),
    .open_units_i       (gc_open_units),
    .pad_gc_o           (pad_gc),
    .pad_cold_o         (pad_cold),
    .cnt_evt_valid_i    (cnt_evt_valid),
    .cnt_evt_i          (cnt_evt),
    .victim_done_valid_o(victim_done_valid),
    .victim_done_o      (victim_done),
    .reloc_landed_o     (reloc_landed),
    .busy_o             (gc_busy),
    .stat_o             (stat_gc),
    .exc_valid_o        (exc_valid[2]),
    .exc_o              (exc[2])
  );

  // Write-point allocator and stripe builder
  hsw_write_alloc #(
    .HotColdEn(HotColdEn)
  ) u_alloc (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .cfg_i              (cfg),
    .ready_i            (alloc_ready),
    .sys_only_i         (!block_ready),
    .slot_count_o       (slot_count),
    .slot_ppa_o         (slot_ppa),
    .slot_pop_i         (slot_pop),
    .slot_hold_o        (slot_hold),
    .slot_busy_i        (slot_busy),
    .commit_valid_i     (commit_valid),
    .commit_i           (commit),
    .seq_cur_i          (seq_cur),
    .sb_req_valid_o     (sb_req_valid),
    .sb_req_ready_i     (sb_req_ready),
    .sb_req_stream_o    (sb_req_stream),
    .sb_req_failure_o   (sb_req_failure),
    .sb_grant_valid_i   (sb_grant_valid),
    .sb_grant_i         (sb_grant),
    .sb_first_valid_o   (sb_first_valid),
    .sb_first_o         (sb_first),
    .sb_close_valid_o   (sb_close_valid),
    .sb_close_o         (sb_close),
    .prog_valid_o       (prog_valid),
    .prog_ready_i       (prog_ready),
    .prog_o             (prog),
    .prog_cpl_valid_i   (prog_cpl_valid),
    .prog_cpl_i         (prog_cpl),
    .stg_rd_valid_i     (stg_rd_valid),
    .stg_rd_id_i        (stg_rd_id),
    .stg_rd_unit_i      (stg_rd_unit),
    .stg_rd_data_o      (stg_rd_data),
    .lookup_valid_i     (lookup_valid),
    .lookup_ppa_i       (lookup_ppa),
    .lookup_rsp_valid_o (lookup_rsp_valid),
    .lookup_rsp_o       (lookup_rsp),
    .unpin_valid_i      (unpin_valid),
    .unpin_stage_id_i   (unpin_stage_id),
    .rel_valid_o        (rel_valid),
    .rel_ready_i        (rel_ready),
    .rel_handle_o       (rel_handle),
    .gcbuf_free_valid_o (gcbuf_free_valid),
    .gcbuf_free_handle_o(gcbuf_free_handle),
    .sys_req_valid_i    (sys_req_valid),
    .sys_req_ready_o    (sys_req_ready),
    .sys_req_i          (sys_req),
    .sys_cpl_valid_o    (sys_cpl_valid),
    .sys_cpl_o          (sys_cpl),
    .dram_req_valid_o   (dram_req_valid[DramClientFooter]),
    .dram_req_ready_i   (dram_req_ready[DramClientFooter]),
    .dram_req_o         (dram_req[DramClientFooter]),
    .dram_w_valid_o     (dram_w_valid[DramClientFooter]),
    .dram_w_ready_i     (dram_w_ready[DramClientFooter]),
    .dram_w_o           (dram_w[DramClientFooter]),
    .dram_r_valid_i     (dram_r_valid[DramClientFooter]),
    .dram_r_i           (dram_r[DramClientFooter]),
    .dram_b_valid_i     (dram_b_valid[DramClientFooter]),
    .dram_b_i           (dram_b[DramClientFooter]),
    .pad_req_i          (pad_req),
    .barrier_pad_i      (barrier_pad),
    .ckpt_pad_i         (ckpt_pad),
    .pad_gc_i           (pad_gc),
    .pad_cold_i         (pad_cold),
    .gc_open_units_o    (gc_open_units),
    .cap_valid_i        (jrnl_cap_valid),
    .cap_seq_i          (jrnl_cap_seq),
    .host_durable_o     (host_durable),
    .all_durable_o      (all_durable),
    .retire_valid_o     (alloc_retire_valid),
    .retire_ready_i     (alloc_retire_ready),
    .retire_o           (alloc_retire),
    .rpl_req_valid_o    (rpl_req_valid),
    .rpl_req_ready_i    (rpl_req_ready),
    .rpl_req_o          (rpl_req),
    .rpl_rsp_valid_i    (rpl_rsp_valid),
    .rpl_rsp_i          (rpl_rsp),
    .stat_o             (stat_alloc),
    .exc_valid_o        (exc_valid[3]),
    .exc_o              (exc[3])
  );

  // Flash scheduler and channel port drivers
  hsw_flash_sched u_sched (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .cfg_i            (cfg),
    .hrd_valid_i      (hrd_valid),
    .hrd_ready_o      (hrd_ready),
    .hrd_i            (hrd),
    .hrd_cpl_valid_o  (hrd_cpl_valid),
    .hrd_cpl_o        (hrd_cpl),
    .gcr_valid_i      (gcr_valid),
    .gcr_ready_o      (gcr_ready),
    .gcr_i            (gcr),
    .gcr_beat_valid_o (gcr_beat_valid),
    .gcr_beat_o       (gcr_beat),
    .prog_valid_i     (prog_valid),
    .prog_ready_o     (prog_ready),
    .prog_i           (prog),
    .prog_cpl_valid_o (prog_cpl_valid),
    .prog_cpl_o       (prog_cpl),
    .erase_valid_i    (erase_valid),
    .erase_ready_o    (erase_ready),
    .erase_i          (erase),
    .erase_cpl_valid_o(erase_cpl_valid),
    .erase_cpl_o      (erase_cpl),
    .sysop_valid_i    (sysop_valid),
    .sysop_ready_o    (sysop_ready),
    .sysop_i          (sysop),
    .sysop_beat_valid_o(sysop_beat_valid),
    .sysop_beat_ready_i(sysop_beat_ready),
    .sysop_beat_o     (sysop_beat),
    .stg_rd_valid_o   (stg_rd_valid),
    .stg_rd_id_o      (stg_rd_id),
    .stg_rd_unit_o    (stg_rd_unit),
    .stg_rd_data_i    (stg_rd_data),
    .fop_req_valid_o  (sched_fop_valid),
    .fop_req_ready_i  (sched_fop_ready),
    .fop_req_o        (fop_req_o),
    .fop_sts_valid_i  (fop_sts_valid_i),
    .fop_sts_ready_o  (fop_sts_ready_o),
    .fop_sts_i        (fop_sts_i)
  );

  // Watermark controller and host throttle. Pads and journal and checkpoint units are charged as host cost, the
  // footer units themselves (one in 256) are not. It also asks for a checkpoint when closed system-stream superblocks
  // pile up, since only a checkpoint releases them.
  assign ckpt_request = ckpt_request_reg || ckpt_request_space;

  hsw_wm_ctrl #(.HotColdEn(HotColdEn)) u_wm (
    .clk_i         (clk_i),
    .rst_ni        (core_rst_n),
    .cfg_i         (cfg),
    .wm_cfg_i      (wm_cfg),
    .ready_i       (block_ready),
    .free_count_i  (free_count),
    .valid_total_i (valid_total),
    .pick_valid_i  (pick_valid),
    .pick_i        (pick),
    .reloc_landed_i(reloc_landed),
    .victim_done_i (victim_done_valid),
    .sb_freed_i    (sb_freed),
    .pool_refused_i(pool_refused),
    .gc_busy_i     (gc_busy),
    .ordinary_avail_i(ordinary_avail),
    .host_write_i  (hcmd_valid_i && hcmd_ready_o && (hcmd_i.opcode == HostWrite)),
    .host_throttled_i(host_throttled),
    .trim_done_i   (trim_done_valid),
    .sys_units_i   (stat_alloc[StatPadUnitsProg] + StatIncWidth'(sys_cpl_valid)),
    .sys_close_i   (sb_close_valid && (sb_close.stream == StreamSys)),
    .sys_release_i (sb_release_valid && sb_release_ready),
    .ckpt_busy_i   (ckpt_busy),
    .ckpt_request_o(ckpt_request_space),
    .gc_run_o      (gc_run),
    .gc_urgent_o   (gc_urgent),
    .urgent_mode_o (urgent_mode),
    .wr_allow_o    (wr_allow),
    .wr_credit_o   (wr_credit),
    .status_o      (wm_status),
    .exc_valid_o   (exc_valid[4]),
    .exc_o         (exc[4])
  );

  // DRAM port
  hsw_axi_mux u_axi_mux (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .dram_req_valid_i(mux_req_valid),
    .dram_req_ready_o(mux_req_ready),
    .dram_req_i      (dram_req),
    .dram_w_valid_i  (dram_w_valid),
    .dram_w_ready_o  (dram_w_ready),
    .dram_w_i        (dram_w),
    .dram_r_valid_o  (dram_r_valid),
    .dram_r_o        (dram_r),
    .dram_b_valid_o  (dram_b_valid),
    .dram_b_o        (dram_b),
    .err_valid_o     (dram_err_valid),
    .err_o           (dram_err),
    .axi_awvalid_o   (axi_awvalid_o),
    .axi_awready_i   (axi_awready_i),
    .axi_aw_o        (axi_aw_o),
    .axi_wvalid_o    (axi_wvalid_o),
    .axi_wready_i    (axi_wready_i),
    .axi_w_o         (axi_w_o),
    .axi_bvalid_i    (axi_bvalid_i),
    .axi_bready_o    (mux_bready),
    .axi_b_i         (axi_b_i),
    .axi_arvalid_o   (axi_arvalid_o),
    .axi_arready_i   (axi_arready_i),
    .axi_ar_o        (axi_ar_o),
    .axi_rvalid_i    (axi_rvalid_i),
    .axi_rready_o    (mux_rready),
    .axi_r_i         (axi_r_i)
  );

  // ---------------------------------------------------------------------------
  // Map clean requests of rebuild and the checkpoint
  logic           ckpt_clean_valid;
  logic           ckpt_clean_ready;
  map_clean_req_t ckpt_clean;
  logic           ckpt_clean_done;
  logic           rebuild_clean_valid;
  logic           rebuild_clean_ready;
  map_clean_req_t rebuild_clean;
  logic           rebuild_clean_done;
  logic           clean_owner_rebuild_q;

  // Durability: checkpoints
  hsw_checkpoint u_ckpt (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .cfg_i              (cfg),
    .format_start_i     (ckpt_format_start),
    .gen_floor_i        (ckpt_gen_floor),
    .format_busy_i      (format_fill_busy | format_valid_busy | format_sb_busy),
    .format_busy_o      (format_ckpt_busy),
    .request_i          (ckpt_request || wear_ckpt_request),
    .host_write_i       (commit_valid && commit.kind == CommitWrite),
    .rebuild_start_i    (rebuild_ckpt_start),
    .retire_valid_i     (retire_valid && retire_ready),
    .retire_i           (retire),
    .anchor_load_valid_i(anchor_load_valid),
    .anchor_load_i      (anchor_load),
    .busy_o             (ckpt_busy),
    .done_o             (ckpt_done),
    .count_o            (ckpt_count),
    .last_c_o           (ckpt_last_c),
    .anchor_gen_o       (ckpt_anchor_gen),
    .anchor_pair_o      (ckpt_anchor_pair),
    .seq_cur_i          (seq_cur),
    .trim_walk_valid_i  (trim_oldest_valid),
    .trim_walk_seq_i    (trim_oldest_seq),
    .all_durable_i      (all_durable),
    .pad_req_o          (ckpt_pad),
    .clean_valid_o      (ckpt_clean_valid),
    .clean_ready_i      (ckpt_clean_ready),
    .clean_o            (ckpt_clean),
    .clean_done_i       (ckpt_clean_done),
    .dump_valid_o       (sbt_dump_valid),
    .dump_sb_o          (sbt_dump_sb),
    .dump_rsp_valid_i   (sbt_dump_rsp_valid),
    .dump_rsp_i         (sbt_dump_rsp),
    .release_valid_o    (sb_release_valid),
    .release_ready_i    (sb_release_ready),
    .release_sb_o       (sb_release_sb),
    .sys_req_valid_o    (ckpt_unit_valid),
    .sys_req_ready_i    (ckpt_unit_ready),
    .sys_req_o          (ckpt_unit),
    .sys_cpl_valid_i    (sys_cpl_valid),
    .sys_cpl_i          (sys_cpl),
    .sysop_valid_o      (ckpt_op_valid),
    .sysop_ready_i      (ckpt_op_ready),
    .sysop_o            (ckpt_op),
    .sysop_beat_valid_i (ckpt_op_beat_valid),
    .sysop_beat_i       (ckpt_op_beat),
    .dram_req_valid_o   (dram_req_valid[DramClientCkpt]),
    .dram_req_ready_i   (dram_req_ready[DramClientCkpt]),
    .dram_req_o         (dram_req[DramClientCkpt]),
    .dram_w_valid_o     (dram_w_valid[DramClientCkpt]),
    .dram_w_ready_i     (dram_w_ready[DramClientCkpt]),
    .dram_w_o           (dram_w[DramClientCkpt]),
    .dram_r_valid_i     (dram_r_valid[DramClientCkpt]),
    .dram_r_i           (dram_r[DramClientCkpt]),
    .dram_b_valid_i     (dram_b_valid[DramClientCkpt]),
    .dram_b_i           (dram_b[DramClientCkpt]),
    .exc_valid_o        (exc_valid[7]),
    .exc_o              (exc[7])
  );

  // System ops of rebuild and the checkpoint share the scheduler's port
  hsw_sysop_arb u_sysop_arb (
    .clk_i               (clk_i),
    .rst_ni              (core_rst_n),
    .rebuild_valid_i     (rebuild_op_valid),
    .rebuild_ready_o     (rebuild_op_ready),
    .rebuild_req_i       (rebuild_op),
    .rebuild_beat_valid_o(rebuild_op_beat_valid),
    .rebuild_beat_ready_i(rebuild_op_beat_ready),
    .rebuild_beat_o      (rebuild_op_beat),
    .ckpt_valid_i        (ckpt_op_valid),
    .ckpt_ready_o        (ckpt_op_ready),
    .ckpt_req_i          (ckpt_op),
    .ckpt_beat_valid_o   (ckpt_op_beat_valid),
    .ckpt_beat_o         (ckpt_op_beat),
    .sysop_valid_o       (sysop_valid),
    .sysop_ready_i       (sysop_ready),
    .sysop_o             (sysop),
    .sysop_beat_valid_i  (sysop_beat_valid),
    .sysop_beat_ready_o  (sysop_beat_ready),
    .sysop_beat_i        (sysop_beat)
  );

  // Journal and checkpoint units share the system stream
  hsw_sys_arb u_sys_arb (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .journal_valid_i(journal_unit_valid),
    .journal_ready_o(journal_unit_ready),
    .journal_req_i  (journal_unit),
    .ckpt_valid_i   (ckpt_unit_valid),
    .ckpt_ready_o   (ckpt_unit_ready),
    .ckpt_req_i     (ckpt_unit),
    .ckpt_hold_i    (ckpt_unit_hold),
    .sys_valid_o    (sys_req_valid),
    .sys_ready_i    (sys_req_ready),
    .sys_req_o      (sys_req)
  );

  // A checkpoint before READY (format's or rebuild's) needs the system stream's write point. So do the host writes
  // that a FORMAT lets finish, which can need a new superblock after READY has fallen.
  assign alloc_ready = block_ready || ckpt_busy || format_drain;

  // Format ends with a checkpoint
  assign ckpt_format_start  = format_start;

  // The map clean serves rebuild and the checkpoint, which never ask at once. Its done pulse goes to the one whose
  // request was taken last.

  assign map_clean_valid     = rebuild_clean_valid || ckpt_clean_valid;
  assign map_clean           = rebuild_clean_valid ? rebuild_clean : ckpt_clean;
  assign rebuild_clean_ready = map_clean_ready;
  assign ckpt_clean_ready    = map_clean_ready && !rebuild_clean_valid;
  assign rebuild_clean_done  = map_clean_done && clean_owner_rebuild_q;
  assign ckpt_clean_done     = map_clean_done && !clean_owner_rebuild_q;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      clean_owner_rebuild_q <= 1'b0;
    end else if (map_clean_valid && map_clean_ready) begin
      clean_owner_rebuild_q <= rebuild_clean_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Journal
  logic          jrnl_sys_valid;
  logic          jrnl_sys_ready;
  sys_unit_req_t jrnl_sys;
  logic          jrnl_cpl_valid;
  sys_unit_cpl_t jrnl_cpl;
  logic          jrnl_ckpt_req;

  // Retirement of a failed plane goes to the superblock manager (bad-block row) and to the journal. Each side takes
  // the record once, and the allocator moves on when both have it.
  // Once the format holds the ports, retirements skip the journal. Its ring writes and programs are held until the
  // datapath reset, so a full journal would otherwise hold the row that the reset waits for, and the format keeps
  // the row in DRAM anyway.
  logic format_hold;

  assign format_hold        = format_ctrl_busy && !format_drain;
  assign alloc_retire_ready = (retire_sbm_done_q || sbm_retire_ready) &&
                              (retire_jrnl_done_q || retire_ready || format_hold);

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      retire_sbm_done_q  <= 1'b0;
      retire_jrnl_done_q <= 1'b0;
    end else if (alloc_retire_valid && alloc_retire_ready) begin
      retire_sbm_done_q  <= 1'b0;
      retire_jrnl_done_q <= 1'b0;
    end else if (alloc_retire_valid) begin
      if (sbm_retire_ready) retire_sbm_done_q <= 1'b1;
      if (retire_ready) retire_jrnl_done_q <= 1'b1;
    end
  end

  // A bad-block row still to be written holds the format's datapath reset, so a failure seen in the drain keeps its row
  assign format_row_pending = sbm_row_busy || (alloc_retire_valid && !retire_sbm_done_q);

  // Erase failures journal their retirements too, behind the allocator's records
  logic alloc_retire_jrnl;

  assign alloc_retire_jrnl  = alloc_retire_valid && !retire_jrnl_done_q;
  assign retire_valid       = (alloc_retire_jrnl || erase_retire_valid) && !format_hold;
  assign retire             = alloc_retire_jrnl ? alloc_retire : erase_retire;
  assign erase_retire_ready = (retire_ready && !alloc_retire_jrnl) || format_hold;

  // A checkpoint waiting on durability asks for a flush
  assign jrnl_ckpt_req  = ckpt_pad;

  // The journal opens its first unit straight after reset, on the reset JOURNAL_UNITS, so START restarts its ring as
  // a format does
  hsw_journal u_journal (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .cfg_i           (cfg),
    .format_i        (format_start || rebuild_start),
    .seq_cur_i       (seq_cur),
    .trim_rec_valid_i(trim_rec_valid),
    .trim_rec_i      (trim_rec),
    .unc_rec_valid_i (unc_rec_valid),
    .unc_rec_i       (unc_rec),
    .retire_valid_i  (retire_valid),
    .retire_ready_o  (retire_ready),
    .retire_i        (retire),
    .erase_rec_valid_i(erase_rec_valid),
    .erase_rec_ready_o(erase_rec_ready),
    .erase_rec_i     (erase_rec),
    .room_o          (jrnl_room),
    .flush_req_i     (pad_req),
    .barrier_req_i   (erase_rec_flush),
    .ckpt_req_i      (jrnl_ckpt_req),
    .sys_req_valid_o (jrnl_sys_valid),
    .sys_req_ready_i (jrnl_sys_ready),
    .sys_req_o       (jrnl_sys),
    .sys_cpl_valid_i (jrnl_cpl_valid),
    .sys_cpl_i       (jrnl_cpl),
    .cap_valid_o     (jrnl_cap_valid),
    .cap_seq_o       (jrnl_cap_seq),
    .cap_own_seq_o   (jrnl_cap_own_seq),
    .dram_req_valid_o(dram_req_valid[DramClientJournal]),
    .dram_req_ready_i(dram_req_ready[DramClientJournal]),
    .dram_req_o      (dram_req[DramClientJournal]),
    .dram_w_valid_o  (dram_w_valid[DramClientJournal]),
    .dram_w_ready_i  (dram_w_ready[DramClientJournal]),
    .dram_w_o        (dram_w[DramClientJournal]),
    .dram_r_valid_i  (dram_r_valid[DramClientJournal]),
    .dram_r_i        (dram_r[DramClientJournal]),
    .dram_b_valid_i  (dram_b_valid[DramClientJournal]),
    .dram_b_i        (dram_b[DramClientJournal])
  );

  // The journal shares the system stream with the checkpoint engine through the arbiter above
  assign journal_unit_valid = jrnl_sys_valid;
  assign journal_unit       = jrnl_sys;
  assign jrnl_sys_ready     = journal_unit_ready;
  assign jrnl_cpl_valid     = sys_cpl_valid && (sys_cpl.client == SysClientJournal);
  assign jrnl_cpl           = sys_cpl;


  // ---------------------------------------------------------------------------
  // Rebuild and the scheduler's system-op port
  logic [31:0] rebuild_cycles;
  seq_t        rebuild_c;
  seq_t        rebuild_c_end;
  logic [31:0] rebuild_generation;
  sb_link_t    rebuild_link;
  logic        [NumStreams-1:0] rebuild_chain_valid;
  sb_id_t      [NumStreams-1:0] rebuild_chain_head;
  sb_id_t      [NumStreams-1:0] rebuild_chain_tail;
  logic        rebuild_set_valid;
  logic        rebuild_set_ready;
  map_set_req_t rebuild_set;
  seq_t        rebuild_max_seq;
  logic [31:0] rebuild_sets;

  assign map_set_valid     = rebuild_set_valid;
  assign map_set           = rebuild_set;
  assign rebuild_set_ready = map_set_ready;

  // Recount: rebuild clears the tracker's counters with its format walk and sends its records while the map engine
  // is idle. Queue credits go back to rebuild while it counts, so the map engine's own count is not disturbed.
  logic        rebuild_clear;
  logic        rebuild_rec_valid;
  commit_rec_t rebuild_rec;

  assign valid_format       = format_start || rebuild_clear;
  assign valid_commit_valid = commit_valid || rebuild_rec_valid;
  assign valid_commit       = rebuild_rec_valid ? rebuild_rec : commit;
  assign rec_credit         = valid_rec_credit && !rebuild_recount;

  // Placement announces recounted superblocks to the tracker with close events; the allocator closes none meanwhile
  logic          rebuild_close_valid;
  sb_close_evt_t rebuild_close;
  logic          rebuild_ckpt_done;

  assign rebuild_ckpt_done = ckpt_done;

  assign valid_close_valid = sb_close_valid || rebuild_close_valid;
  assign valid_close       = rebuild_close_valid ? rebuild_close : sb_close;

  hsw_rebuild u_rebuild (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .cfg_i             (cfg),
    .start_i           (rebuild_start),
    .busy_o            (rebuild_busy),
    .done_o            (rebuild_done),
    .failed_o          (rebuild_fail),
    .info_o            (rebuild_info),
    .cycles_o          (rebuild_cycles),
    .c_o               (rebuild_c),
    .c_end_o           (rebuild_c_end),
    .generation_o      (rebuild_generation),
    .seen_gen_o        (rebuild_seen_gen),
    .chain_valid_o     (rebuild_chain_valid),
    .chain_head_o      (rebuild_chain_head),
    .chain_tail_o      (rebuild_chain_tail),
    .set_valid_o       (rebuild_set_valid),
    .set_ready_i       (rebuild_set_ready),
    .set_o             (rebuild_set),
    .max_seq_o         (rebuild_max_seq),
    .sets_o            (rebuild_sets),
    .set_idle_i        (map_set_idle),
    .clean_valid_o     (rebuild_clean_valid),
    .clean_ready_i     (rebuild_clean_ready),
    .clean_o           (rebuild_clean),
    .clean_done_i      (rebuild_clean_done),
    .seq_load_valid_o  (seq_load_valid),
    .seq_load_o        (seq_load),
    .count_clear_o     (rebuild_clear),
    .count_clear_busy_i(format_valid_busy),
    .recount_o         (rebuild_recount),
    .count_rec_valid_o (rebuild_rec_valid),
    .count_rec_o       (rebuild_rec),
    .count_rec_credit_i(valid_rec_credit && rebuild_recount),
    .count_close_valid_o(rebuild_close_valid),
    .count_close_o     (rebuild_close),
    .sb_load_valid_o   (sbt_load_valid),
    .sb_load_ready_i   (sbt_load_ready),
    .sb_load_o         (sbt_load),
    .sb_load_place_o   (sbt_load_place),
    .anchor_valid_o    (anchor_load_valid),
    .anchor_o          (anchor_load),
    .ckpt_start_o      (rebuild_ckpt_start),
    .ckpt_done_i       (rebuild_ckpt_done),
    .link_rd_valid_i   (1'b0),
    .link_rd_sb_i      ('0),
    .link_rd_data_o    (rebuild_link),
    .sysop_valid_o     (rebuild_op_valid),
    .sysop_ready_i     (rebuild_op_ready),
    .sysop_o           (rebuild_op),
    .sysop_beat_valid_i(rebuild_op_beat_valid),
    .sysop_beat_ready_o(rebuild_op_beat_ready),
    .sysop_beat_i      (rebuild_op_beat),
    .dram_req_valid_o  (dram_req_valid[DramClientRebuild]),
    .dram_req_ready_i  (dram_req_ready[DramClientRebuild]),
    .dram_req_o        (dram_req[DramClientRebuild]),
    .dram_w_valid_o    (dram_w_valid[DramClientRebuild]),
    .dram_w_ready_i    (dram_w_ready[DramClientRebuild]),
    .dram_w_o          (dram_w[DramClientRebuild]),
    .dram_r_valid_i    (dram_r_valid[DramClientRebuild]),
    .dram_r_i          (dram_r[DramClientRebuild]),
    .dram_b_valid_i    (dram_b_valid[DramClientRebuild]),
    .dram_b_i          (dram_b[DramClientRebuild])
  );

  logic unused_rebuild;
  assign unused_rebuild = ^{rebuild_busy, rebuild_cycles, rebuild_c, rebuild_c_end, rebuild_generation,
                            rebuild_link, rebuild_chain_valid, rebuild_chain_head, rebuild_chain_tail,
                            rebuild_max_seq, rebuild_sets};
  // DRAM error responses raise one exception each, with the AXI ID naming the client
  assign exc_valid[5] = dram_err_valid[0];
  assign exc[5]       = '{code: ExcDramError, info: 28'({dram_err[0].write, dram_err[0].resp, dram_err[0].id})};
  assign exc_valid[6] = dram_err_valid[1];
  assign exc[6]       = '{code: ExcDramError, info: 28'({dram_err[1].write, dram_err[1].resp, dram_err[1].id})};

  // Counters taken from the exception lanes. Cold units are counted in the GC lane by the stripe builder, and the
  // system stream, footers and retirements are not built, so their lanes stay zero.
  always_comb begin
    stat_top = '0;
    stat_top[StatProgramFails] = StatIncWidth'(exc_valid[3] && (exc[3].code == ExcProgramFail));
    stat_top[StatEraseFails]   = StatIncWidth'(exc_valid[1] && (exc[1].code == ExcEraseFail));
    stat_top[StatGcUncorrect]  = StatIncWidth'(exc_valid[2] && (exc[2].code == ExcGcUncorrect));
    stat_top[StatDramErrors]   = StatIncWidth'(dram_err_valid[0]) + StatIncWidth'(dram_err_valid[1]);
  end

  // Statistics lanes are owned by one unit each, so a bitwise OR merges them
  assign stat_all = stat_intake | stat_map | stat_alloc | stat_gc | stat_sbm | stat_victim | stat_top;

  // Idle clients ignore their handshakes and responses
  logic unused_top;
  assign unused_top = force_ready ^ erase_evt_valid ^ (|erase_evt);

endmodule
