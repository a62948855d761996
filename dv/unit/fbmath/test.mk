FBMATH_REF := dv/unit/fbmath/lcc_fbmath_ref_pkg.sv

FBMATH_VALIDATE_FILES := rtl/lcc_fb_validate.v dv/checkers/lcc_fb_validate_checker.sv $(FBMATH_REF) dv/unit/fbmath/tb_fb_validate.sv
FBMATH_DELAY_FILES := rtl/lcc_delay_est.v dv/checkers/lcc_delay_est_checker.sv $(FBMATH_REF) dv/unit/fbmath/tb_delay_est.sv
FBMATH_ECN_FILES := rtl/lcc_ecn_est.v dv/checkers/lcc_ecn_est_checker.sv $(FBMATH_REF) dv/unit/fbmath/tb_ecn_est.sv
FBMATH_LAW_FILES := rtl/lcc_ctrl_law.v dv/checkers/lcc_ctrl_law_checker.sv $(FBMATH_REF) dv/unit/fbmath/tb_ctrl_law.sv
FBMATH_RECIP_FILES := rtl/lcc_recip.v dv/checkers/lcc_recip_checker.sv $(FBMATH_REF) dv/unit/fbmath/tb_recip.sv
FBMATH_PACE_FILES := rtl/lcc_pace.v rtl/lcc_recip.v dv/checkers/lcc_pace_checker.sv dv/checkers/lcc_recip_checker.sv $(FBMATH_REF) dv/unit/fbmath/tb_pace.sv

$(eval $(call lcc_test,fbmath_validate,tb_fb_validate,$(FBMATH_VALIDATE_FILES)))
$(eval $(call lcc_test,fbmath_validate_small,tb_fb_validate,$(FBMATH_VALIDATE_FILES),,TB_NUM_CONN=1024 TB_NUM_PATHS=8 TB_TRIM_EN=0))
$(eval $(call lcc_test,fbmath_validate_single_path,tb_fb_validate,$(FBMATH_VALIDATE_FILES),,TB_NUM_CONN=64 TB_NUM_PATHS=1 TB_MP_EN=0))
$(eval $(call lcc_test,fbmath_delay,tb_delay_est,$(FBMATH_DELAY_FILES)))
$(eval $(call lcc_test,fbmath_ecn,tb_ecn_est,$(FBMATH_ECN_FILES)))
$(eval $(call lcc_test,fbmath_law,tb_ctrl_law,$(FBMATH_LAW_FILES)))
$(eval $(call lcc_test,fbmath_recip,tb_recip,$(FBMATH_RECIP_FILES)))
$(eval $(call lcc_test,fbmath_recip_exhaustive,tb_recip,$(FBMATH_RECIP_FILES),+exhaustive))
$(eval $(call lcc_test,fbmath_pace,tb_pace,$(FBMATH_PACE_FILES)))

$(eval $(call lcc_test,fbmath_validate_checker_fires,tb_fb_validate,$(FBMATH_VALIDATE_FILES),+inject_fault,,fb_validate: event_drop differs from its causes))
$(eval $(call lcc_test,fbmath_delay_checker_fires,tb_delay_est,$(FBMATH_DELAY_FILES),+inject_fault,,delay_est: srtt))
$(eval $(call lcc_test,fbmath_ecn_checker_fires,tb_ecn_est,$(FBMATH_ECN_FILES),+inject_fault,,ecn_est: sample))
$(eval $(call lcc_test,fbmath_law_checker_fires,tb_ctrl_law,$(FBMATH_LAW_FILES),+inject_fault,,ctrl_law: decrease and increase in one event))
$(eval $(call lcc_test,fbmath_recip_checker_fires,tb_recip,$(FBMATH_RECIP_FILES),+inject_fault,,recip: out_valid 0 does not follow in_valid))
$(eval $(call lcc_test,fbmath_pace_checker_fires,tb_pace,$(FBMATH_PACE_FILES),+inject_fault,,pace: out_valid 1 does not follow in_valid))
