// rtl/lcc_defs.vh is read through the include path
+incdir+rtl
rtl/lcc_top.v
rtl/lcc_engine_time.v
rtl/lcc_scrub_walk.v
rtl/lcc_skid.v
rtl/lcc_fifo.v
rtl/lcc_ram_1r1w.v
rtl/lcc_ram_tile.v
rtl/lcc_csr.v
rtl/lcc_csr_port.v
rtl/lcc_csr_commands.v
rtl/lcc_csr_profiles.v
rtl/lcc_csr_counters.v
rtl/lcc_conn_store.v
rtl/lcc_store_datapath.v
rtl/lcc_store_feedback.v
rtl/lcc_store_window.v
rtl/lcc_store_profiles.v
rtl/lcc_store_path_update.v
rtl/lcc_store_release.v
rtl/lcc_store_release_records.v
rtl/lcc_store_forward.v
rtl/lcc_store_record_fields.v
rtl/lcc_store_queue_fields.v
rtl/lcc_store_insert.v
rtl/lcc_store_maint.v
rtl/lcc_store_issue.v
rtl/lcc_issue_queues.v
rtl/lcc_issue_history.v
rtl/lcc_issue_maint.v
rtl/lcc_issue_pick.v
rtl/lcc_store_banks.v
rtl/lcc_fb_validate.v
rtl/lcc_delay_est.v
rtl/lcc_ecn_est.v
rtl/lcc_ctrl_law.v
rtl/lcc_recip.v
rtl/lcc_pace.v
rtl/lcc_release_product.v
rtl/lcc_release_time.v
rtl/lcc_sched.v
rtl/lcc_admit.v
rtl/lcc_wrr.v
rtl/lcc_path_sel.v
rtl/lcc_calendar.v
rtl/lcc_cal_find.v
rtl/lcc_cal_heads.v
rtl/lcc_cal_ready.v
rtl/lcc_cal_drain.v
rtl/lcc_cal_engine.v
rtl/lcc_out.v
rtl/lcc_timer_wheel.v
rtl/lcc_slot_occupancy.v
rtl/lcc_timeout_op.v
rtl/lcc_store_timeout.v
