TXPATH_SCHED_FILES := rtl/lcc_sched.v rtl/lcc_release_time.v rtl/lcc_release_product.v

$(eval $(call lcc_test,txpath_sched,tb_sched,$(TXPATH_SCHED_FILES) dv/unit/txpath/tb_sched.sv))
$(eval $(call lcc_test,txpath_wrr,tb_wrr,rtl/lcc_wrr.v dv/checkers/lcc_wrr_checker.sv dv/unit/txpath/tb_wrr.sv))
