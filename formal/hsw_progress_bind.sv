// Checkers of the formal properties and of the proofs' assumptions, bound to the unit ports
bind hsw_intake_credit hsw_credit_gate_sva u_credit_gate_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ready_i         (ready_i),
    .wr_allow_i      (wr_allow_i),
    .wr_credit_i     (wr_credit_i),
    .write_accept_i  (write_accept_i),
    .write_credited_o(write_credited_o),
    .write_done_i    (write_done_i),
    .credit_o        (credit_o)
);

bind hsw_wm_ctrl hsw_meter_sva u_meter_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .ready_i       (ready_i),
    .pick_valid_i  (pick_valid_i),
    .pick_count_i  (pick_i.count),
    .reloc_landed_i(reloc_landed_i),
    .gc_busy_i     (gc_busy_i),
    .ordinary_avail_i(ordinary_avail_i),
    .sys_units_i   (sys_units_i),
    .gc_run_o      (gc_run_o),
    .gc_urgent_o   (gc_urgent_o),
    .wr_allow_o    (wr_allow_o),
    .wr_credit_o   (wr_credit_o)
);

bind hsw_gc_engine hsw_reloc_sva u_reloc_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .bm_req_valid_o     (bm_req_valid_o),
    .bm_req_ready_i     (bm_req_ready_i),
    .bm_rsp_valid_i     (bm_rsp_valid_i),
    .gcr_valid_o        (gcr_valid_o),
    .gcr_ready_i        (gcr_ready_i),
    .gcr_o              (gcr_o),
    .gcr_beat_valid_i   (gcr_beat_valid_i),
    .gcr_beat_i         (gcr_beat_i),
    .map_req_valid_o    (map_req_valid_o),
    .map_req_ready_i    (map_req_ready_i),
    .map_req_o          (map_req_o),
    .map_rsp_valid_i    (map_rsp_valid_i),
    .map_rsp_id_i       (map_rsp_i.id),
    .map_rsp_landed_i   (map_rsp_i.landed),
    .gcbuf_free_valid_i (gcbuf_free_valid_i),
    .gcbuf_free_handle_i(gcbuf_free_handle_i),
    .reloc_landed_o     (reloc_landed_o),
    .discard_count_o    (stat_o[hsw_pkg::StatRelocDiscarded])
);

bind hsw_victim_select hsw_event_queue_sva u_event_queue_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .format_i       (format_i),
    .cnt_evt_valid_i(cnt_evt_valid_i),
    .cnt_evt_room_o (cnt_evt_room_o)
);

bind hsw_sb_manager hsw_grant_sva u_grant_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .wm_reserve_i        (cfg_i.wm_reserve),
    .format_i            (format_i),
    .sb_req_valid_i      (sb_req_valid_i),
    .sb_req_ready_o      (sb_req_ready_o),
    .sb_req_stream_i     (sb_req_stream_i),
    .sb_req_failure_i    (sb_req_failure_i),
    .record_wait_i       (record_wait),
    .erase_rec_valid_o   (erase_rec_valid_o),
    .erase_rec_ready_i   (erase_rec_ready_i),
    .erase_retire_valid_o(erase_retire_valid_o),
    .erase_retire_ready_i(erase_retire_ready_i),
    .free_count_o        (free_count_o)
);
