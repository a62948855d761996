FIFO_FILES := rtl/lcc_fifo.v dv/checkers/lcc_axis_checker.sv dv/checkers/lcc_fifo_checker.sv

$(eval $(call lcc_test,fifo,tb_fifo,$(FIFO_FILES) dv/unit/fifo/tb_fifo.sv))
