# Top-level tests: the harness dv/tb/tb_top.sv (mk/test.mk) with one test
# class chosen by +TEST=<name>.
# $(call lcc_top_test,NAME,TEST_CLASS,PLUSARGS,DEFINES)
define lcc_top_test
$(call lcc_harness_test,$(1),$(2),$(3),$(4))
endef

# default build: NUM_CONN 1024, NUM_PATHS 8, NUM_REQ 1024
LCC_TOP_DIRECTED = reset_values open_close_read reject_intake reject_pending \
  reject_window reject_closed fb_validation fb_timestamp_wrap rtt_floor rtt_outlier \
  ecn_decrease additive_increase pace_spacing parked_wake back_to_back \
  fb_grant_same_cycle close_reopen_stale profile_swap long_backpressure reset_traffic \
  trim_recycle reciprocal_bound time_forward_step apply_refused scrub_busy pace_ceiling \
  lead_lowered

$(foreach name,$(LCC_TOP_DIRECTED),$(eval $(call lcc_top_test,top_$(name),$(name),,)))

# connection commands against earlier requests still in the intake
$(eval $(call lcc_top_test,top_command_intake,command_intake,,))

# random traffic and the feedback latency probe, default build
$(eval $(call lcc_top_test,top_random_seed1,random,+SEED=1,))
$(eval $(call lcc_top_test,top_random_seed2,random,+SEED=2,))
$(eval $(call lcc_top_test,top_latency_probe,latency_probe,+SEED=3,))

# reset in full traffic, then the random test; the second run gives the
# scoreboard a grant from before the reset, which it must flag
$(eval $(call lcc_top_test,top_reset_mid_traffic,reset_mid_traffic,+SEED=5,))
$(eval $(call lcc_test,top_reset_mid_traffic_stale,tb_top,$(LCC_HARNESS_FILES),+TEST=reset_mid_traffic \
  +SEED=5 +inject_stale,$(LCC_HARNESS_DEFINES),record of a request from before reset))

# other builds
$(eval $(call lcc_top_test,top_trim_disabled,trim_disabled,,LCC_TRIM_EN=0))
$(eval $(call lcc_top_test,top_random_trim_off,random,+SEED=3,LCC_TRIM_EN=0))
$(eval $(call lcc_top_test,top_mp_disabled_fb_validation,fb_validation,,LCC_MP_EN=0 LCC_NUM_PATHS=1))
$(eval $(call lcc_top_test,top_mp_disabled_trim_recycle,trim_recycle,,LCC_MP_EN=0 LCC_NUM_PATHS=1))
$(eval $(call lcc_top_test,top_full_size_open_close_read,open_close_read,,LCC_NUM_CONN=8192 LCC_NUM_PATHS=16 LCC_NUM_REQ=4096))
