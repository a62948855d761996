# The block's stream readies against STATUS.init_done through the reset sweep.
RESET_FILES := $(sort $(wildcard rtl/*.v)) dv/unit/reset/tb_reset_ready.sv

$(eval $(call lcc_test,reset_ready,tb_reset_ready,$(RESET_FILES)))
