# Timeout tracker tests on the top-level harness, default build.
# $(call lcc_timeout_test,NAME,TEST_CLASS,PLUSARGS)
define lcc_timeout_test
$(call lcc_harness_test,$(1),$(2),$(3))
endef

LCC_TIMEOUT_DIRECTED = timer_backoff timer_probe_format timer_lost_bytes timer_late_ack \
  timer_recycled_probe timer_close_reopen timer_parked_timeout \
  timer_timed_out_slot timer_nack_recycle timer_stale_ack timer_last_live_slot \
  timer_late_fire time_backward_credit timer_silent_slot timer_late_ack_marks \
  timer_silent_probe timer_silent_late_ack timer_quiet_period timer_far_due \
  timer_held_fires timer_backoff_lowered

$(foreach name,$(LCC_TIMEOUT_DIRECTED),$(eval $(call lcc_timeout_test,top_$(name),$(name),)))

# tests of 16 used slots, on the full size build, which has 16 path slots
$(eval $(call lcc_harness_test,top_timer_path_check,timer_path_check,,LCC_NUM_CONN=8192 LCC_NUM_PATHS=16 LCC_NUM_REQ=4096))
$(eval $(call lcc_harness_test,top_timer_lossless_rates,timer_lossless_rates,+SEED=1,LCC_NUM_CONN=8192 LCC_NUM_PATHS=16 LCC_NUM_REQ=4096))

# the lowered BACKOFF_MAX on the build with MP_EN = 0 as well
$(eval $(call lcc_harness_test,top_mp_disabled_timer_backoff_lowered,timer_backoff_lowered,,LCC_MP_EN=0 LCC_NUM_PATHS=1))
