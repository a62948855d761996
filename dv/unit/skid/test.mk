SKID_FILES := rtl/lcc_skid.v dv/checkers/lcc_axis_checker.sv dv/checkers/lcc_skid_checker.sv

$(eval $(call lcc_test,skid,tb_skid,$(SKID_FILES) dv/unit/skid/tb_skid.sv))

# The stream checkers must stop a simulation that breaks the protocol.
STREAM_VIOLATION_FILES := dv/checkers/lcc_axis_checker.sv dv/checkers/lcc_axil_checker.sv \
  dv/unit/skid/tb_stream_violation.sv
$(eval $(call lcc_test,stream_valid_drop,tb_stream_violation,$(STREAM_VIOLATION_FILES),+VIOLATION=valid_drop,,stream valid dropped before ready))
$(eval $(call lcc_test,stream_data_change,tb_stream_violation,$(STREAM_VIOLATION_FILES),+VIOLATION=data_change,,stream data changed while stalled))
$(eval $(call lcc_test,axil_early_response,tb_stream_violation,$(STREAM_VIOLATION_FILES),+VIOLATION=early_response,,write response without an accepted write address))
$(eval $(call lcc_test,stream_legal,tb_stream_violation,$(STREAM_VIOLATION_FILES),+VIOLATION=none))
