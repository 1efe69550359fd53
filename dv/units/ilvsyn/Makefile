# =============================================================================
# Makefile : interleaver and syndrome store unit tests
# =============================================================================

ROOT      ?= $(abspath ../../..)
BUILD     ?= $(ROOT)/build/ilvsyn
VERILATOR ?= verilator
PYTHON    ?= python3
JOBS      ?= $(or $(ILVSYN_JOBS),4)

RTL_FILES := $(ROOT)/rtl/sx_ilv.v $(ROOT)/rtl/sx_ilv_wr.v $(ROOT)/rtl/sx_ilv_rd.v \
             $(ROOT)/rtl/sx_ilv_store.v $(ROOT)/rtl/sx_syn.v $(ROOT)/rtl/sx_syn_lane.v \
             $(ROOT)/rtl/sx_ram_2p.v $(sort $(wildcard $(ROOT)/dv/ram_models/fakeregfile_*.v))
CHK_FILES := $(ROOT)/dv/checkers/sx_ilv_chk.sv $(ROOT)/dv/checkers/sx_syn_chk.sv \
             $(ROOT)/dv/checkers/sx_syn_rmw_chk.sv
TB_FILE   := $(ROOT)/dv/units/ilvsyn/sx_ilvsyn_tb.sv
INCLUDES  := -I$(ROOT)/rtl/include -I$(ROOT)/rtl/tables
VFLAGS    := --binary --timing --assert -O2 --x-assign unique --x-initial unique --unroll-count 4 \
             -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 -j $(JOBS) --top-module sx_ilvsyn_tb

# test:pattern
SYN_RUNS  := full:full gear:gear gaps:gaps random:random fill:full reset:gear ports:full
REM_RUNS  := rem_full:full rem_gear:gear

.PHONY: all build test lint clean vectors

all: test

$(BUILD)/vec/stamp: $(ROOT)/dv/units/ilvsyn/ilvsyn_ref.py
	$(PYTHON) $< --out $(BUILD)/vec
	touch $@

vectors: $(BUILD)/vec/stamp

$(BUILD)/syn/Vsx_ilvsyn_tb: $(RTL_FILES) $(CHK_FILES) $(TB_FILE)
	mkdir -p $(BUILD)/syn
	$(VERILATOR) $(VFLAGS) $(INCLUDES) -GTX=0 -GMODE=0 --Mdir $(BUILD)/syn \
	  $(RTL_FILES) $(CHK_FILES) $(TB_FILE)

$(BUILD)/rem/Vsx_ilvsyn_tb: $(RTL_FILES) $(CHK_FILES) $(TB_FILE)
	mkdir -p $(BUILD)/rem
	$(VERILATOR) $(VFLAGS) $(INCLUDES) -GTX=1 -GMODE=1 --Mdir $(BUILD)/rem \
	  $(RTL_FILES) $(CHK_FILES) $(TB_FILE)

build: $(BUILD)/vec/stamp $(BUILD)/syn/Vsx_ilvsyn_tb $(BUILD)/rem/Vsx_ilvsyn_tb

test: build
	@status=0; runs_passed=0; runs_failed=0; \
	for run in $(addprefix syn/,$(SYN_RUNS)) $(addprefix rem/,$(REM_RUNS)); do \
	  build=$${run%%/*}; rest=$${run#*/}; t=$${rest%%:*}; p=$${rest##*:}; \
	  if $(BUILD)/$$build/Vsx_ilvsyn_tb +verilator+quiet +test=$$t +vec=$(BUILD)/vec/$$t +pattern=$$p \
	    > $(BUILD)/$$t.log 2>&1; then runs_passed=$$((runs_passed + 1)); \
	  else status=1; runs_failed=$$((runs_failed + 1)); fi; \
	  echo "$$t: `grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/$$t.log || echo 'no result line'`"; \
	done; \
	echo "$$runs_passed passed, $$runs_failed failed"; \
	exit $$status

lint:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(INCLUDES) -GTX=0 --top-module sx_ilv $(RTL_FILES)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(INCLUDES) -GTX=1 --top-module sx_ilv $(RTL_FILES)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(INCLUDES) -GMODE=0 --top-module sx_syn $(RTL_FILES)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $(INCLUDES) -GMODE=1 --top-module sx_syn $(RTL_FILES)

clean:
	rm -rf $(BUILD)
