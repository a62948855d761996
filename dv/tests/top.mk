# Top-level tests: the harness dv/tb/tb_top.sv with one test class chosen by
# +TEST=<name>. System tests register through lcc_top_test as well, from a
# file sorted after this one (for example dv/tests/top_system.mk), and
# compile dv/tb/lcc_plant.sv and dv/tb/lcc_tests_system.sv with the define
# LCC_SYSTEM_TESTS.
LCC_TOP_RTL = $(sort $(wildcard rtl/*.v))
LCC_TOP_CHECKERS = $(sort $(wildcard dv/checkers/*.sv))
LCC_TOP_TB = dv/tb/lcc_tb_pkg.sv dv/tb/lcc_tests_directed.sv
LCC_TOP_FILES = $(LCC_TOP_RTL) $(LCC_TOP_CHECKERS) $(LCC_TOP_TB)

# $(call lcc_top_test,NAME,TEST_CLASS,PLUSARGS,DEFINES,EXTRA_FILES)
define lcc_top_test
$(call lcc_test,$(1),tb_top,$(LCC_TOP_FILES) $(5) dv/tb/tb_top.sv,+TEST=$(2) $(3),$(4))
endef

LCC_TOP_DIRECTED = reset_values

$(foreach name,$(LCC_TOP_DIRECTED),$(eval $(call lcc_top_test,top_$(name),$(name),,)))
