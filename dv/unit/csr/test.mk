CSR_FILES := rtl/lcc_csr.v rtl/lcc_csr_port.v rtl/lcc_csr_commands.v rtl/lcc_csr_profiles.v \
  rtl/lcc_csr_counters.v dv/checkers/lcc_axis_checker.sv dv/checkers/lcc_axil_checker.sv \
  dv/checkers/lcc_csr_checker.sv dv/unit/csr/lcc_csr_tb_if.sv dv/unit/csr/lcc_csr_tb_pkg.sv \
  dv/unit/csr/tb_csr.sv
CSR_PNR := CSR_NUM_CONN=1024 CSR_NUM_PATHS=8 CSR_NUM_REQ=1024
CSR_MP0 := CSR_NUM_CONN=64 CSR_NUM_PATHS=4 CSR_NUM_REQ=64 CSR_MP_EN=0 CSR_TRIM_EN=0

$(eval $(call lcc_test,csr_registers,tb_csr,$(CSR_FILES),+csr_test=registers))
$(eval $(call lcc_test,csr_counters,tb_csr,$(CSR_FILES),+csr_test=counters))
$(eval $(call lcc_test,csr_commands,tb_csr,$(CSR_FILES),+csr_test=commands))
$(eval $(call lcc_test,csr_apply,tb_csr,$(CSR_FILES),+csr_test=apply))
$(eval $(call lcc_test,csr_all_pnr,tb_csr,$(CSR_FILES),+csr_test=all,$(CSR_PNR)))
$(eval $(call lcc_test,csr_all_mp0,tb_csr,$(CSR_FILES),+csr_test=all,$(CSR_MP0)))

$(eval $(call lcc_test,csr_fault_command_drop,tb_csr,$(CSR_FILES),+csr_test=fault_command_drop,,cmd_valid dropped before cmd_ready))
$(eval $(call lcc_test,csr_fault_active_write,tb_csr,$(CSR_FILES),+csr_test=fault_active_write,,buffer 0 changed while active))
$(eval $(call lcc_test,csr_fault_spurious_done,tb_csr,$(CSR_FILES),+csr_test=fault_spurious_done,,cmd_done without an accepted command))
$(eval $(call lcc_test,csr_fault_counter_jump,tb_csr,$(CSR_FILES),+csr_test=fault_counter_jump,,counter 9 changed without an event))
