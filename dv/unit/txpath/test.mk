TXPATH_SCHED_FILES := rtl/lcc_sched.v rtl/lcc_release_time.v rtl/lcc_release_product.v dv/unit/txpath/tb_sched.sv
TXPATH_WRR_FILES := rtl/lcc_wrr.v dv/checkers/lcc_wrr_checker.sv dv/unit/txpath/tb_wrr.sv
TXPATH_PATH_SEL_FILES := rtl/lcc_path_sel.v dv/checkers/lcc_path_sel_checker.sv dv/unit/txpath/tb_path_sel.sv
TXPATH_OUT_FILES := rtl/lcc_out.v dv/checkers/lcc_axis_checker.sv dv/checkers/lcc_out_checker.sv \
  dv/unit/txpath/tb_out.sv
TXPATH_ADMIT_FILES := rtl/lcc_admit.v rtl/lcc_fifo.v rtl/lcc_skid.v dv/checkers/lcc_skid_checker.sv dv/checkers/lcc_axis_checker.sv dv/checkers/lcc_fifo_checker.sv \
  dv/checkers/lcc_admit_checker.sv dv/unit/txpath/tb_admit.sv

$(eval $(call lcc_test,txpath_sched,tb_sched,$(TXPATH_SCHED_FILES)))
$(eval $(call lcc_test,txpath_wrr,tb_wrr,$(TXPATH_WRR_FILES)))
$(eval $(call lcc_test,txpath_path_sel,tb_path_sel,$(TXPATH_PATH_SEL_FILES)))
$(eval $(call lcc_test,txpath_out,tb_out,$(TXPATH_OUT_FILES)))
$(eval $(call lcc_test,txpath_out_unreserved_push,tb_out,$(TXPATH_OUT_FILES),+fault_unreserved_push,,pushed or cancelled without a reservation))
$(eval $(call lcc_test,txpath_admit,tb_admit,$(TXPATH_ADMIT_FILES)))
$(eval $(call lcc_test,txpath_admit_double_free,tb_admit,$(TXPATH_ADMIT_FILES),+fault_double_free,,freed while not allocated))
