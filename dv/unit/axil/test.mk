# Each AXI4-Lite input flipped alone within a cycle, with every output held.
AXIL_NO_COMB_PATH_FILES := $(sort $(wildcard rtl/*.v)) dv/checkers/lcc_axis_checker.sv \
  dv/checkers/lcc_axil_checker.sv dv/unit/axil/tb_axil_no_comb_path.sv

$(eval $(call lcc_test,axil_no_comb_path,tb_axil_no_comb_path,$(AXIL_NO_COMB_PATH_FILES)))
