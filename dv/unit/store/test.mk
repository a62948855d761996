STORE_FILES := rtl/lcc_conn_store.v rtl/lcc_store_datapath.v rtl/lcc_store_feedback.v \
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
  dv/checkers/lcc_timeout_op_checker.sv \
  dv/unit/store/lcc_store_tb_profile_pkg.sv dv/unit/store/tb_store.sv

$(eval $(call lcc_test,store,tb_store,$(STORE_FILES),+cycles=20000 +seed=1,))
$(eval $(call lcc_test,store_seed2,tb_store,$(STORE_FILES),+cycles=20000 +seed=2,))
$(eval $(call lcc_test,store_full_size,tb_store,$(STORE_FILES),+cycles=4000 +seed=3,STORE_FULL_SIZE))
# a release of bank 2 among releases of bank 0 that follow each other in
# every cycle, each issued within 192 ns
$(eval $(call lcc_test,store_release_turns,tb_store,$(STORE_FILES),+cycles=1000 +seed=5 +release_turns,STORE_MID_SIZE))
$(eval $(call lcc_test,store_command_wait,tb_store,$(STORE_FILES),+cycles=20000 +seed=1 +check_command_wait,))
# commands behind arrivals that an intake in front of the store took before them
$(eval $(call lcc_test,store_command_intake,tb_store,$(STORE_FILES),+cycles=20000 +seed=7 +check_command_wait +intake_earlier,))
# the same, with the arrivals taken before a command of its own connection
$(eval $(call lcc_test,store_command_intake_own,tb_store,$(STORE_FILES),+cycles=20000 +seed=7 +check_command_wait +intake_earlier +intake_own,))
# a close and open refused while the node it would use is held, after feedback
$(eval $(call lcc_test,store_reopen_held,tb_store,$(STORE_FILES),+cycles=2000 +seed=4 +reopen_held,))
# NACKs that would recycle the last used slot not probing
$(eval $(call lcc_test,store_last_live,tb_store,$(STORE_FILES),+cycles=2000 +seed=6 +last_live,))
# The same store on the tiled arrays and the platform macro models, whose
# read data is unknown in any cycle without a read.
STORE_MACRO_FILES := $(STORE_FILES) dv/models/fakeregfile_32x46.v dv/models/fakeregfile_64x64.v \
  dv/models/fakeregfile_128x64.v
$(eval $(call lcc_test,store_macro,tb_store,$(STORE_MACRO_FILES),+cycles=20000 +seed=1,LCC_RAM_MACRO))
$(eval $(call lcc_test,store_long,tb_store,$(STORE_FILES),+cycles=1000000 +seed=1,))
$(eval $(call lcc_test,store_timers,tb_store,$(STORE_FILES),+cycles=200000 +seed=1 +rto_min=20 +rto_multiple=1 +quiet_conns=16,))
# BACKOFF_MAX lowered to 1 under connections that time out with a higher
# stored backoff
$(eval $(call lcc_test,store_backoff_lowered,tb_store,$(STORE_FILES),+cycles=120000 +seed=1 +rto_min=4 +rto_max=16 +rto_multiple=1 +quiet_conns=16 +lower_cycle=60000 +backoff_low=1,))

STORE_SCRUB_FILES := $(filter-out dv/unit/store/tb_store.sv,$(STORE_FILES)) rtl/lcc_scrub_walk.v \
  dv/checkers/lcc_scrub_walk_checker.sv dv/unit/store/tb_store_scrub.sv
$(eval $(call lcc_test,store_scrub,tb_store_scrub,$(STORE_SCRUB_FILES)))
# a SCRUB taken 3 cycles after the walker's last offer of it, at the end of
# its window
$(eval $(call lcc_test,store_scrub_offer,tb_store_scrub,$(STORE_SCRUB_FILES),+offer_edge,))
# a second NACK soon after a cut, with scrub visits between them
$(eval $(call lcc_test,store_scrub_decrease,tb_store_scrub,$(STORE_SCRUB_FILES),+decrease_scrub,))
# srtt under a profile whose RTT_FLOOR lies above it
$(eval $(call lcc_test,store_scrub_floor,tb_store_scrub,$(STORE_SCRUB_FILES),+floor_raise,))

STORE_TAKES_FILES := $(filter-out dv/unit/store/tb_store.sv,$(STORE_FILES)) rtl/lcc_skid.v \
  dv/unit/store/tb_store_fb_takes.sv
$(eval $(call lcc_test,store_fb_takes,tb_store_fb_takes,$(STORE_TAKES_FILES),+trials=400 +seed=1,))
$(eval $(call lcc_test,store_fb_takes_timers,tb_store_fb_takes,$(STORE_TAKES_FILES),+trials=400 +seed=2 +rto_min=20 +time_step=16,))
# a command and a timeout operation that could issue in 4 cycles in a row,
# and a maintenance op kept from its bank in 2 picks in a row
$(eval $(call lcc_test,store_maint_takes,tb_store_fb_takes,$(STORE_TAKES_FILES),+trials=400 +seed=3 +rto_min=20 +time_step=16 +require_runs,))
# grant work that loses a bank it needs to feedback in 2 cycles in a row
$(eval $(call lcc_test,store_grant_share,tb_store_fb_takes,$(STORE_TAKES_FILES),+trials=400 +seed=4 +rto_min=20 +time_step=16 +require_grant_run,))
# feedback spread over banks 1 to 3 while grant work needs bank 1, so that a
# record of another bank stands in for a candidate that gives bank 1 up
$(eval $(call lcc_test,store_stand_in,tb_store_fb_takes,$(STORE_TAKES_FILES),+trials=400 +seed=5 +spread +require_stand_in,))
# feedback that keeps bank 1 from grant work or a maintenance op stops the
# s_axis_fb handshake for a cycle
$(eval $(call lcc_test,store_port_stop,tb_store_fb_takes,$(STORE_TAKES_FILES),+trials=400 +seed=6 +require_port_stop,))
