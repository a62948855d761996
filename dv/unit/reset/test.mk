# The block's stream readies against STATUS.init_done through the reset sweep.
RESET_FILES := $(sort $(wildcard rtl/*.v)) dv/unit/reset/tb_reset_ready.sv

$(eval $(call lcc_test,reset_ready,tb_reset_ready,$(RESET_FILES)))

# AXI4-Lite transfers presented while the block alone is in reset.
RESET_AXIL_FILES := $(sort $(wildcard rtl/*.v)) dv/unit/reset/tb_reset_axil.sv

$(eval $(call lcc_test,reset_axil,tb_reset_axil,$(RESET_AXIL_FILES)))

# AXI4-Lite writes split by a reset, and responses due when rst rises.
RESET_AXIL_SPLIT_FILES := $(sort $(wildcard rtl/*.v)) dv/unit/reset/tb_reset_axil_split.sv

$(eval $(call lcc_test,reset_axil_split,tb_reset_axil_split,$(RESET_AXIL_SPLIT_FILES)))
