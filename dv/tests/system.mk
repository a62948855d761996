# System tests on the top-level harness, with the plant and the
# measurements. This file is read before the top-level test list, so it
# names its files itself.
SYSTEM_FILES = $(sort $(wildcard rtl/*.v)) $(sort $(wildcard dv/checkers/*.sv)) \
  dv/tb/lcc_tb_pkg.sv dv/tb/lcc_tests_directed.sv dv/tb/lcc_plant.sv \
  dv/tb/lcc_tests_system.sv dv/tb/tb_top.sv

# $(call lcc_system_test,NAME,TEST_CLASS,PLUSARGS,DEFINES)
define lcc_system_test
$(call lcc_test,$(1),tb_top,$(SYSTEM_FILES),+TEST=$(2) $(3),LCC_SYSTEM_TESTS $(4))
endef

$(eval $(call lcc_system_test,system_throughput,system_throughput,+SEED=1,))
$(eval $(call lcc_system_test,system_throughput_full_size,system_throughput,+SEED=1,LCC_NUM_CONN=8192 LCC_NUM_PATHS=16 LCC_NUM_REQ=4096))
$(eval $(call lcc_system_test,system_pacing,system_pacing,+SEED=2,))
$(eval $(call lcc_system_test,system_noisy,system_noisy,+SEED=3,))
$(eval $(call lcc_system_test,system_dead_path,system_dead_path,+SEED=4,))
$(eval $(call lcc_system_test,system_random_seed1,system_random,+SEED=11,))
$(eval $(call lcc_system_test,system_random_seed2,system_random,+SEED=12,))
$(eval $(call lcc_system_test,system_random_trim_off,system_random,+SEED=13,LCC_TRIM_EN=0))
