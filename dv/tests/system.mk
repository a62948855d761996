# System tests on the top-level harness, with the plant and the
# measurements.
# $(call lcc_system_test,NAME,TEST_CLASS,PLUSARGS,DEFINES)
define lcc_system_test
$(call lcc_harness_test,$(1),$(2),$(3),$(4))
endef

# The network tests and the bank-skew throughput tests take SEED from the
# make command line in place of their own, as in make test T=system_noisy
# SEED=5.
lcc_network_seed = $(if $(filter command line,$(origin SEED)),$(SEED),$(1))
lcc_comma := ,

$(eval $(call lcc_system_test,system_throughput,system_throughput,+SEED=1,))
$(eval $(call lcc_system_test,system_throughput_timers,system_throughput_timers,+SEED=1,))
$(eval $(call lcc_system_test,system_throughput_banks,system_throughput_banks,+SEED=1,))
$(eval $(call lcc_system_test,system_throughput_skew,system_throughput_skew,+SEED=$(call lcc_network_seed,1),LCC_NUM_CONN=8192 LCC_NUM_PATHS=16 LCC_NUM_REQ=4096))
# 84 of the 256 connections on bank 1, as uneven as one random set in a
# hundred by its largest bank
$(eval $(call lcc_system_test,system_throughput_one_bank,system_throughput_skew,+SEED=$(call lcc_network_seed,1) +open_by_bank=57$(lcc_comma)84$(lcc_comma)58$(lcc_comma)57,LCC_NUM_CONN=8192 LCC_NUM_PATHS=16 LCC_NUM_REQ=4096))
$(eval $(call lcc_system_test,system_throughput_full_size,system_throughput,+SEED=1,LCC_NUM_CONN=8192 LCC_NUM_PATHS=16 LCC_NUM_REQ=4096))
$(eval $(call lcc_system_test,system_pacing,system_pacing,+SEED=2,))
$(eval $(call lcc_system_test,system_noisy,system_noisy,+SEED=$(call lcc_network_seed,3),))
$(eval $(call lcc_system_test,system_dead_path,system_dead_path,+SEED=$(call lcc_network_seed,4),))
$(eval $(call lcc_system_test,system_random_seed1,system_random,+SEED=11,))
$(eval $(call lcc_system_test,system_random_seed2,system_random,+SEED=12,))
$(eval $(call lcc_system_test,system_random_trim_off,system_random,+SEED=13,LCC_TRIM_EN=0))
