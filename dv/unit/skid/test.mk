SKID_FILES := rtl/lcc_skid.v dv/checkers/lcc_axis_checker.sv dv/checkers/lcc_skid_checker.sv

$(eval $(call lcc_test,skid,tb_skid,$(SKID_FILES) dv/unit/skid/tb_skid.sv))
