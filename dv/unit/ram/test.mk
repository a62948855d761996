RAM_FILES := rtl/lcc_ram_1r1w.v rtl/lcc_ram_tile.v dv/unit/ram/tb_ram.sv
RAM_MODELS := dv/models/fakeregfile_32x46.v dv/models/fakeregfile_64x64.v dv/models/fakeregfile_128x64.v

$(eval $(call lcc_test,ram,tb_ram,$(RAM_FILES)))
$(eval $(call lcc_test,ram_macro,tb_ram,$(RAM_FILES) $(RAM_MODELS),,LCC_RAM_MACRO))
