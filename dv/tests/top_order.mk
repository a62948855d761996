# Ordering, random and store corner-case tests on the top-level harness,
# built with the plant and the system tests so that they can use both.
LCC_ORDER_FILES = $(LCC_TOP_FILES) dv/tb/lcc_tests_directed.sv dv/tb/lcc_plant.sv \
  dv/tb/lcc_tests_system.sv dv/tb/lcc_tests_order.sv dv/tb/tb_top.sv

# $(call lcc_order_test,NAME,TEST_CLASS,PLUSARGS,DEFINES)
define lcc_order_test
$(call lcc_test,$(1),tb_top,$(LCC_ORDER_FILES),+TEST=$(2) $(3),LCC_SYSTEM_TESTS LCC_ORDER_TESTS $(4))
endef

$(eval $(call lcc_order_test,top_pending_same_length,pending_same_length,,))
$(eval $(call lcc_order_test,top_close_arrival_race,close_arrival_race,,))
