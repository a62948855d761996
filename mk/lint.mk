LCC_BUILDS := lcc lcc_mp0 lcc_trim0 lcc_pnr
LCC_TOP_MODULE := lcc_top

# Slang runs with its default and extra warnings, each one fatal. Waive a
# warning with -Wno-<name> here, with its reason on the line above.
SLANG_FLAGS := -Wextra -Werror --error-limit 0

# The tiled RAM is not reached by the shipped builds in simulation, so it is
# linted on its own at the planned array sizes. A size with a third field
# of 1 has the input stage, one with a fourth field of 1 the write stage, one
# with a fifth field of 1 the read stage as well, and one with a sixth field
# of 1 the wide lanes of the calendar's and the timer wheel's arrays.
RAM_LINT_SIZES := 8192x176 8192x50 8192x256 8192x64 4096x38 16384x64 1024x176 1024x128 300x20 \
  16x300 64x128 16384x50x1 4096x62x1 2048x349x1 300x20x1 2048x349x0x1 2048x64x0x1 2048x256x0x1 \
  300x20x0x1 2048x349x0x1x1 2048x308x0x1x1 2048x50x0x1x1 2048x64x0x1x1 2048x256x0x1x1 256x50x0x1x1 16x32x0x1x1 \
  16384x18x1 16384x14x1 2048x15x1 2048x11x1 1500x14 1000x18x0x1 9000x14x0x1 9000x14x0x1x1 \
  400x11x0x1x1 16384x18x1x0x0x1 16384x50x1x0x0x1 16384x14x1x0x0x1 16384x47x1x0x0x1 \
  16384x15x1x0x0x1 4096x62x0x1x1x1 2048x15x1x0x0x1 2048x47x1x0x0x1 2048x11x1x0x0x1 \
  2048x44x1x0x0x1 2048x12x1x0x0x1 4096x50x0x1x1x1 4096x62x0x1x0x1 1000x18x0x1x0x1
RAM_LINT_FILES := rtl/lcc_ram_1r1w.v rtl/lcc_ram_tile.v dv/models/fakeregfile_32x46.v \
  dv/models/fakeregfile_64x64.v dv/models/fakeregfile_128x64.v

MACRO_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeregfile_32x46.lib \
  fakeregfile_64x64.lib fakeregfile_128x64.lib)

.PHONY: lint elab
lint:
	@mkdir -p build/lint
	@status=0; \
	for build in $(LCC_BUILDS); do \
	  log=build/lint/$$build.verilator.log; \
	  if $(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/$$build.f \
	      --top-module $(LCC_TOP_MODULE) >$$log 2>&1; then \
	    echo "lint $$build verilator: clean"; \
	  else \
	    echo "lint $$build verilator: FAILED"; grep -E '^%' $$log | head -n 40; status=1; \
	  fi; \
	  log=build/lint/$$build.slang.log; \
	  if $(SLANG) $(SLANG_FLAGS) -f rtl/$$build.f --top $(LCC_TOP_MODULE) >$$log 2>&1; then \
	    echo "lint $$build slang: clean"; \
	  else \
	    echo "lint $$build slang: FAILED"; grep -E 'error|warning' $$log | head -n 40; status=1; \
	  fi; \
	done; \
	for size in $(RAM_LINT_SIZES); do \
	  IFS=x read -r depth width stage write read wide <<<"$$size"; \
	  stage=$${stage:-0}; write=$${write:-0}; read=$${read:-0}; wide=$${wide:-0}; \
	  log=build/lint/ram_$$size.log; \
	  if $(VERILATOR) --lint-only -Wall +define+LCC_RAM_MACRO -GDEPTH=$$depth -GWIDTH=$$width \
	      -GINPUT_STAGE=$$stage -GWRITE_STAGE=$$write -GREAD_STAGE=$$read -GWIDE_LANES=$$wide \
	      rtl/lint_waivers.vlt \
	      $(RAM_LINT_FILES) \
	      --top-module lcc_ram_1r1w >$$log 2>&1 && \
	    $(SLANG) $(SLANG_FLAGS) -D LCC_RAM_MACRO -G DEPTH=$$depth -G WIDTH=$$width \
	      -G INPUT_STAGE=$$stage -G WRITE_STAGE=$$write -G READ_STAGE=$$read -G WIDE_LANES=$$wide \
	      --top lcc_ram_1r1w \
	      $(RAM_LINT_FILES) \
	      >>$$log 2>&1; then \
	    echo "lint tiled ram $$size: clean"; \
	  else \
	    echo "lint tiled ram $$size: FAILED"; grep -E '^%|error|warning' $$log | head -n 20; status=1; \
	  fi; \
	done; \
	exit $$status

elab:
	@mkdir -p build/elab
	@status=0; \
	for build in $(LCC_BUILDS); do \
	  log=build/elab/$$build.log; \
	  if $(YOSYS) -q -l $$log -p "read_liberty -lib $(MACRO_LIBS); \
	      read_slang -D SYNTHESIS --compat=vcs --ignore-assertions -f rtl/$$build.f \
	        --top $(LCC_TOP_MODULE); \
	      hierarchy -check -top $(LCC_TOP_MODULE); proc; flatten; \
	      select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	      check -assert" >/dev/null 2>&1; then \
	    echo "elab $$build: clean"; \
	  else \
	    echo "elab $$build: FAILED"; grep -E '^(ERROR|Warning|error)|: (error|warning):' $$log | head -n 40; status=1; \
	  fi; \
	done; \
	exit $$status
