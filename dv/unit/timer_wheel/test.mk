TIMER_WHEEL_FILES := $(sort $(wildcard rtl/*.v)) dv/unit/timer_wheel/tb_timer_wheel.sv

$(eval $(call lcc_test,timer_wheel_random,tb_timer_wheel,$(TIMER_WHEEL_FILES),+wheel_test=random))
$(eval $(call lcc_test,timer_wheel_bound,tb_timer_wheel,$(TIMER_WHEEL_FILES),+wheel_test=bound))
$(eval $(call lcc_test,timer_wheel_overflow,tb_timer_wheel,$(TIMER_WHEEL_FILES),+wheel_test=overflow))
$(eval $(call lcc_test,timer_wheel_reopen,tb_timer_wheel,$(TIMER_WHEEL_FILES),+wheel_test=reopen))
$(eval $(call lcc_test,timer_wheel_small,tb_timer_wheel,$(TIMER_WHEEL_FILES),+wheel_test=random,TB_NUM_CONN=64))
$(eval $(call lcc_test,timer_wheel_full_size,tb_timer_wheel,$(TIMER_WHEEL_FILES),+wheel_test=random,TB_NUM_CONN=8192))
# The wheel on the tiled arrays and the platform macro models, whose read
# data is unknown in any cycle without a read.
TIMER_WHEEL_MACRO_FILES := $(TIMER_WHEEL_FILES) dv/models/fakeregfile_32x46.v dv/models/fakeregfile_64x64.v \
  dv/models/fakeregfile_128x64.v
$(eval $(call lcc_test,timer_wheel_small_macro,tb_timer_wheel,$(TIMER_WHEEL_MACRO_FILES),+wheel_test=random,TB_NUM_CONN=64 LCC_RAM_MACRO))
