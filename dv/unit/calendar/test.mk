CALENDAR_FILES := rtl/lcc_calendar.v rtl/lcc_cal_find.v rtl/lcc_cal_heads.v rtl/lcc_cal_ready.v \
  rtl/lcc_cal_drain.v rtl/lcc_cal_engine.v rtl/lcc_slot_occupancy.v rtl/lcc_ram_1r1w.v rtl/lcc_ram_tile.v \
  dv/checkers/lcc_calendar_checker.sv dv/checkers/lcc_calendar_formal_checker.sv \
  dv/unit/calendar/tb_calendar.sv

$(eval $(call lcc_test,calendar_crowded,tb_calendar,$(CALENDAR_FILES),+calendar_test=crowded))
$(eval $(call lcc_test,calendar_crowded_coarse,tb_calendar,$(CALENDAR_FILES),+calendar_test=crowded_coarse))
$(eval $(call lcc_test,calendar_overflow,tb_calendar,$(CALENDAR_FILES),+calendar_test=overflow))
$(eval $(call lcc_test,calendar_jump,tb_calendar,$(CALENDAR_FILES),+calendar_test=jump))
$(eval $(call lcc_test,calendar_jump_far,tb_calendar,$(CALENDAR_FILES),+calendar_test=jump_far))
$(eval $(call lcc_test,calendar_past,tb_calendar,$(CALENDAR_FILES),+calendar_test=past))
$(eval $(call lcc_test,calendar_pops,tb_calendar,$(CALENDAR_FILES),+calendar_test=pops))
$(eval $(call lcc_test,calendar_random,tb_calendar,$(CALENDAR_FILES),+calendar_test=random))
# LEAD lowered to 0 and to 256 ns under paced nodes drained with a higher LEAD
$(eval $(call lcc_test,calendar_lead_lowered,tb_calendar,$(CALENDAR_FILES),+calendar_test=lead_lowered +lead_low=0))
$(eval $(call lcc_test,calendar_lead_lowered_256,tb_calendar,$(CALENDAR_FILES),+calendar_test=lead_lowered +lead_low=256 +verilator+seed+7))
$(eval $(call lcc_test,calendar_all_pnr,tb_calendar,$(CALENDAR_FILES),+calendar_test=all,TB_NUM_CONN=1024))
$(eval $(call lcc_test,calendar_pop_empty,tb_calendar,$(CALENDAR_FILES),+calendar_test=random +fault_pop_empty,,popped empty class))
$(eval $(call lcc_test,calendar_find,tb_cal_find,rtl/lcc_cal_find.v dv/unit/calendar/tb_cal_find.sv))
$(eval $(call lcc_test,calendar_find_64,tb_cal_find,rtl/lcc_cal_find.v dv/unit/calendar/tb_cal_find.sv,,TB_FIND_SLOTS=64))
$(eval $(call lcc_test,calendar_find_32,tb_cal_find,rtl/lcc_cal_find.v dv/unit/calendar/tb_cal_find.sv,,TB_FIND_SLOTS=32))
# The calendar on the tiled arrays and the platform macro models, whose read
# data is unknown in any cycle without a read.
CALENDAR_MACRO_FILES := $(CALENDAR_FILES) dv/models/fakeregfile_32x46.v dv/models/fakeregfile_64x64.v \
  dv/models/fakeregfile_128x64.v
$(eval $(call lcc_test,calendar_all_pnr_macro,tb_calendar,$(CALENDAR_MACRO_FILES),+calendar_test=all,TB_NUM_CONN=1024 LCC_RAM_MACRO))
