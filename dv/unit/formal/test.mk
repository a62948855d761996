FORMAL_STORE_FILES := rtl/lcc_conn_store.v rtl/lcc_store_datapath.v rtl/lcc_store_feedback.v \
  rtl/lcc_store_release.v rtl/lcc_store_window.v rtl/lcc_store_profiles.v rtl/lcc_store_path_update.v \
  rtl/lcc_store_release_records.v \
  rtl/lcc_store_issue.v rtl/lcc_issue_queues.v rtl/lcc_issue_history.v \
  rtl/lcc_issue_maint.v rtl/lcc_issue_pick.v rtl/lcc_store_banks.v rtl/lcc_store_maint.v rtl/lcc_store_insert.v \
  rtl/lcc_store_forward.v rtl/lcc_store_record_fields.v rtl/lcc_store_queue_fields.v \
  rtl/lcc_ram_1r1w.v \
  rtl/lcc_ram_tile.v rtl/lcc_fb_validate.v rtl/lcc_delay_est.v rtl/lcc_ecn_est.v rtl/lcc_ctrl_law.v \
  rtl/lcc_pace.v rtl/lcc_recip.v rtl/lcc_sched.v rtl/lcc_path_sel.v rtl/lcc_release_time.v \
  rtl/lcc_release_product.v rtl/lcc_store_timeout.v rtl/lcc_timeout_op.v rtl/lcc_timer_wheel.v \
  rtl/lcc_slot_occupancy.v \
  rtl/lcc_cal_find.v rtl/lcc_cal_heads.v rtl/lcc_cal_ready.v rtl/lcc_cal_drain.v \
  dv/checkers/lcc_conn_store_checker.sv dv/checkers/lcc_store_issue_checker.sv \
  dv/checkers/lcc_store_forward_formal_checker.sv dv/unit/store/lcc_store_tb_profile_pkg.sv \
  dv/unit/store/tb_store.sv

$(eval $(call lcc_test,formal_store_forward,tb_store,$(FORMAL_STORE_FILES),+cycles=5000 +seed=1,))
$(eval $(call lcc_test,formal_skid,tb_skid,rtl/lcc_skid.v dv/checkers/lcc_axis_checker.sv \
  dv/checkers/lcc_skid_checker.sv dv/checkers/lcc_skid_formal_checker.sv dv/unit/skid/tb_skid.sv))
$(eval $(call lcc_test,formal_fifo,tb_fifo,rtl/lcc_fifo.v dv/checkers/lcc_axis_checker.sv \
  dv/checkers/lcc_fifo_checker.sv dv/checkers/lcc_fifo_formal_checker.sv dv/unit/fifo/tb_fifo.sv))
$(eval $(call lcc_test,formal_out,tb_out,rtl/lcc_out.v dv/checkers/lcc_axis_checker.sv \
  dv/checkers/lcc_out_checker.sv dv/checkers/lcc_out_formal_checker.sv dv/unit/txpath/tb_out.sv))
# The timer wheel and store issue proofs' claims as bound checkers, which
# only these tests bind.
FORMAL_TIMER_WHEEL_FILES := $(sort $(wildcard rtl/*.v)) dv/checkers/lcc_timer_wheel_formal_checker.sv \
  dv/unit/timer_wheel/tb_timer_wheel.sv
$(eval $(call lcc_test,formal_timer_wheel_bound,tb_timer_wheel,$(FORMAL_TIMER_WHEEL_FILES),+wheel_test=bound,LCC_TIMER_WHEEL_FORMAL_CHECKER))
$(eval $(call lcc_test,formal_timer_wheel_random,tb_timer_wheel,$(FORMAL_TIMER_WHEEL_FILES),+wheel_test=random,LCC_TIMER_WHEEL_FORMAL_CHECKER))
$(eval $(call lcc_test,formal_timer_wheel_overflow,tb_timer_wheel,$(FORMAL_TIMER_WHEEL_FILES),+wheel_test=overflow,LCC_TIMER_WHEEL_FORMAL_CHECKER))
$(eval $(call lcc_test,formal_timer_wheel_reopen,tb_timer_wheel,$(FORMAL_TIMER_WHEEL_FILES),+wheel_test=reopen,LCC_TIMER_WHEEL_FORMAL_CHECKER))
FORMAL_STORE_ISSUE_RTL := $(filter rtl/%,$(FORMAL_STORE_FILES)) dv/checkers/lcc_conn_store_checker.sv \
  dv/checkers/lcc_store_issue_checker.sv dv/checkers/lcc_store_issue_formal_checker.sv \
  dv/unit/store/lcc_store_tb_profile_pkg.sv
FORMAL_STORE_SCRUB_FILES := $(FORMAL_STORE_ISSUE_RTL) rtl/lcc_scrub_walk.v dv/checkers/lcc_scrub_walk_checker.sv \
  dv/unit/store/tb_store_scrub.sv
FORMAL_STORE_TAKES_FILES := $(FORMAL_STORE_ISSUE_RTL) rtl/lcc_skid.v dv/unit/store/tb_store_fb_takes.sv
$(eval $(call lcc_test,formal_store_issue,tb_store,$(FORMAL_STORE_ISSUE_RTL) dv/unit/store/tb_store.sv,+cycles=20000 +seed=1,LCC_STORE_ISSUE_FORMAL_CHECKER))
$(eval $(call lcc_test,formal_store_issue_timers,tb_store,$(FORMAL_STORE_ISSUE_RTL) dv/unit/store/tb_store.sv,+cycles=200000 +seed=1 +rto_min=20 +rto_multiple=1 +quiet_conns=16,LCC_STORE_ISSUE_FORMAL_CHECKER))
$(eval $(call lcc_test,formal_store_issue_scrub,tb_store_scrub,$(FORMAL_STORE_SCRUB_FILES),,LCC_STORE_ISSUE_FORMAL_CHECKER))
$(eval $(call lcc_test,formal_store_issue_takes,tb_store_fb_takes,$(FORMAL_STORE_TAKES_FILES),+trials=400 +seed=2 +rto_min=20 +time_step=16,LCC_STORE_ISSUE_FORMAL_CHECKER))
# the maintenance, command and grant work bounds, on the stimulus of the two
# tests above
$(eval $(call lcc_test,formal_store_issue_bounds,tb_store,$(FORMAL_STORE_ISSUE_RTL) dv/unit/store/tb_store.sv,+cycles=20000 +seed=1,LCC_STORE_ISSUE_FORMAL_CHECKER LCC_STORE_ISSUE_BOUNDS))
$(eval $(call lcc_test,formal_store_issue_takes_bounds,tb_store_fb_takes,$(FORMAL_STORE_TAKES_FILES),+trials=400 +seed=2 +rto_min=20 +time_step=16,LCC_STORE_ISSUE_FORMAL_CHECKER LCC_STORE_ISSUE_BOUNDS))
