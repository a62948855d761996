# Timeout tracker tests on the top-level harness, default build.
TIMEOUT_FILES = $(LCC_TOP_FILES) dv/tb/lcc_tests_directed.sv dv/tb/lcc_tests_timeout.sv \
  dv/tb/tb_top.sv

# $(call lcc_timeout_test,NAME,TEST_CLASS,PLUSARGS)
define lcc_timeout_test
$(call lcc_test,$(1),tb_top,$(TIMEOUT_FILES),+TEST=$(2) $(3),LCC_TIMEOUT_TESTS)
endef

LCC_TIMEOUT_DIRECTED = timer_backoff timer_probe_format timer_lost_bytes timer_late_ack \
  timer_recycled_probe timer_close_reopen timer_parked_timeout timer_path_check \
  timer_timed_out_slot timer_nack_recycle timer_stale_ack timer_last_live_slot \
  timer_late_fire time_backward_credit timer_silent_slot timer_late_ack_marks \
  timer_silent_probe timer_silent_late_ack timer_quiet_period

$(foreach name,$(LCC_TIMEOUT_DIRECTED),$(eval $(call lcc_timeout_test,top_$(name),$(name),)))
