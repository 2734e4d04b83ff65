+incdir+rtl/common
rtl/common/hsw_pkg.sv
rtl/common/hsw_fifo.sv
rtl/common/hsw_ram_sp.sv
rtl/common/hsw_ram_1r1w.sv
rtl/common/hsw_axi_mux.sv
rtl/common/hsw_format.sv
rtl/common/hsw_sys_arb.sv
rtl/regs/hsw_stats.sv
rtl/regs/hsw_exc_queue.sv
rtl/regs/hsw_format_ctrl.sv
rtl/regs/hsw_regs.sv
rtl/intake/hsw_intake_credit.sv
rtl/intake/hsw_intake_pick.sv
rtl/intake/hsw_intake_insert.sv
rtl/intake/hsw_intake_map_issue.sv
rtl/intake/hsw_intake_trim_issue.sv
rtl/intake/hsw_intake_read_issue.sv
rtl/intake/hsw_intake_cpl.sv
rtl/intake/hsw_cmd_intake.sv
rtl/map/hsw_map_pkg.sv
rtl/map/hsw_map_waiters.sv
rtl/map/hsw_map_dram.sv
rtl/map/hsw_map_banks.sv
rtl/map/hsw_map_mshr.sv
rtl/map/hsw_map_lines.sv
rtl/map/hsw_map_exec.sv
rtl/map/hsw_map_cache.sv
rtl/map/hsw_map_clean.sv
rtl/map/hsw_map_commit.sv
rtl/map/hsw_map_update.sv
rtl/journal/hsw_journal.sv
rtl/valid/hsw_valid_pkg.sv
rtl/valid/hsw_valid_dram.sv
rtl/valid/hsw_valid_chunks.sv
rtl/valid/hsw_valid_victim.sv
rtl/valid/hsw_valid_sweep.sv
rtl/valid/hsw_valid_bitmap.sv
rtl/valid/hsw_valid_tracker.sv
rtl/sb/hsw_sb_free_pool.sv
rtl/sb/hsw_sb_erase.sv
rtl/sb/hsw_sb_table.sv
rtl/sb/hsw_sb_barrier.sv
rtl/sb/hsw_sb_bbt.sv
rtl/sb/hsw_sb_state.sv
rtl/sb/hsw_sb_return.sv
rtl/sb/hsw_sb_manager.sv
rtl/sb/hsw_victim_mul.sv
rtl/sb/hsw_victim_lists.sv
rtl/sb/hsw_victim_score.sv
rtl/sb/hsw_victim_select.sv
rtl/wear/hsw_wear.sv
rtl/wear/hsw_refresh.sv
rtl/gc/hsw_gc_scan.sv
rtl/gc/hsw_gc_alloc.sv
rtl/gc/hsw_gc_engine.sv
rtl/alloc/hsw_alloc_pkg.sv
rtl/alloc/hsw_alloc_sb_open.sv
rtl/alloc/hsw_alloc_slot_gen.sv
rtl/alloc/hsw_alloc_stream_bank.sv
rtl/alloc/hsw_alloc_release.sv
rtl/alloc/hsw_alloc_sb_track.sv
rtl/alloc/hsw_alloc_stream.sv
rtl/alloc/hsw_alloc_sys.sv
rtl/alloc/hsw_alloc_beat.sv
rtl/alloc/hsw_alloc_replace.sv
rtl/alloc/hsw_alloc_retire.sv
rtl/alloc/hsw_alloc_program.sv
rtl/alloc/hsw_alloc_durable.sv
rtl/alloc/hsw_alloc_lookup.sv
rtl/alloc/hsw_alloc_sb_events.sv
rtl/alloc/hsw_alloc_footer.sv
rtl/alloc/hsw_alloc_completion.sv
rtl/alloc/hsw_write_alloc.sv
rtl/sched/hsw_sched_pkg.sv
rtl/sched/hsw_sched_read_pool.sv
rtl/sched/hsw_sched_beats.sv
rtl/sched/hsw_sched_status.sv
rtl/sched/hsw_sched_channel.sv
rtl/sched/hsw_flash_sched.sv
rtl/wm/hsw_wm_calc.sv
rtl/wm/hsw_wm_meter.sv
rtl/wm/hsw_wm_ctrl.sv
rtl/ckpt/hsw_ckpt_dram.sv
rtl/ckpt/hsw_ckpt_units.sv
rtl/ckpt/hsw_ckpt_anchor.sv
rtl/ckpt/hsw_checkpoint.sv
rtl/ckpt/hsw_sysop_arb.sv
rtl/rebuild/hsw_rebuild_pkg.sv
rtl/rebuild/hsw_rebuild_walk.sv
rtl/rebuild/hsw_rebuild_scan.sv
rtl/rebuild/hsw_rebuild_order.sv
rtl/rebuild/hsw_rebuild_footer.sv
rtl/rebuild/hsw_rebuild_image.sv
rtl/rebuild/hsw_rebuild_collect.sv
rtl/rebuild/hsw_rebuild_stream.sv
rtl/rebuild/hsw_rebuild_journal.sv
rtl/rebuild/hsw_rebuild_retire.sv
rtl/rebuild/hsw_rebuild_merge.sv
rtl/rebuild/hsw_rebuild_count.sv
rtl/rebuild/hsw_rebuild_place.sv
rtl/rebuild/hsw_rebuild_presence.sv
rtl/rebuild/hsw_rebuild_seq.sv
rtl/rebuild/hsw_rebuild_share.sv
rtl/rebuild/hsw_rebuild_replay.sv
rtl/rebuild/hsw_rebuild.sv
rtl/hsw_ftl_top.sv
