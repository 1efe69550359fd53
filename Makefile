# =============================================================================
# Makefile : Sardonyx-FEC build, test and sign-off targets
# =============================================================================

SHELL       := /bin/bash
export TMPDIR := /tmp

RTL_F       := rtl/sx_top.f
RTL_FILES   := $(shell grep -v '^\s*//' $(RTL_F) | grep -v '^\s*$$')
INCLUDES    := -Irtl/include -Irtl/tables
RAM_MODELS  := $(wildcard dv/ram_models/*.v)

# -----------------------------------------------------------------------------
# Unit and top-level test fragments
# -----------------------------------------------------------------------------
include dv/model/model.mk
include dv/units/bdc/bdc.mk
include dv/units/bdc_smoke/bdc_smoke.mk
include dv/units/itr/itr.mk
DAT_ROOT := $(CURDIR)
include dv/units/dat/dat.mk
include dv/units/xchk/xchk.mk
include dv/tb/tb.mk
include dv/gate/gate.mk
include dv/lif/lif.mk

UNIT_TESTS := test-tables test-code test-model test-bdc test-bdc-smoke test-ilvsyn test-itr \
              test-dat test-enc test-enc-late test-aln test-csr test-xprop test-xchk

.PHONY: ci test test-long lint elab synth pnr params mutants coverage tables test-tables test-ilvsyn \
        test-enc test-enc-late test-dat test-aln test-csr test-xprop formal formal-long

# The long checks follow the tests one at a time, so that their builds
# never share the machine with the test builds.
ci: lint elab test
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory mutants

test: $(UNIT_TESTS) tb-test
	@echo "test: all unit and top-level tests passed"

test-long: tb-long

tables:
	python3 scripts/gen_tables.py

test-tables:
	python3 scripts/gen_tables.py --check

test-ilvsyn:
	$(MAKE) -C dv/units/ilvsyn -j2 test

test-enc:
	python3 dv/units/enc/run_enc.py

# Late superframes at the unit level. It shares the encoder bench build, so
# it waits for test-enc.
test-enc-late: | test-enc
	python3 dv/units/enc/run_enc.py overdue

test-dat: dat

ALN_JOBS   ?= 4
ALN_VFLAGS := --binary -j $(ALN_JOBS) --timing --assert -O2 --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-WIDTH -Wno-UNUSEDPARAM

test-aln: build-aln
	build/alncsr/aln/obj/Vtb_aln

test-csr: build-csr
	build/alncsr/csr/obj/Vtb_csr

# -----------------------------------------------------------------------------
# Test builds without a run, used by the mutant runner
# -----------------------------------------------------------------------------
.PHONY: build-ilvsyn build-enc build-aln build-csr

build-ilvsyn:
	$(MAKE) -C dv/units/ilvsyn -j2 build

build-enc:
	cd dv/units/enc && python3 -c 'import sys, run_enc; sys.exit(0 if run_enc.build() else 1)'

build-aln:
	mkdir -p build/alncsr/aln
	verilator $(ALN_VFLAGS) --top-module tb_aln -Mdir build/alncsr/aln/obj -f dv/units/aln/tb_aln.f > build/alncsr-aln.log 2>&1 || (tail -40 build/alncsr-aln.log; exit 1)

build-csr:
	mkdir -p build/alncsr/csr
	verilator $(ALN_VFLAGS) --top-module tb_csr -Mdir build/alncsr/csr/obj -f dv/units/csr/tb_csr.f > build/alncsr-csr.log 2>&1 || (tail -40 build/alncsr-csr.log; exit 1)

build-tb-top-%: $(TB_TOP) ;

build-tb-rxc-%: $(TB_RXC) ;

build-tb-top-target4: $(call tb_top_bin,$(ITERATIONS),8) ;

test-xprop:
	mkdir -p build/alncsr/xprop
	iverilog -g2005 -Wall -o build/alncsr/xprop/tb.vvp -c dv/units/aln/tb_aln_xprop.f
	vvp -n build/alncsr/xprop/tb.vvp

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------
# UNUSEDPARAM is waived because every module includes the shared constant
# files and uses only some of their localparams.
lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM $(INCLUDES) $(RTL_FILES) $(RAM_MODELS) --top-module sx_top
	slang --quiet $(INCLUDES) $(RTL_FILES) $(RAM_MODELS) --top sx_top
	@echo "lint: verilator and slang clean on sx_top"

elab:
	bash syn/elab.sh

params:
	bash scripts/params.sh

synth:
	bash syn/synth_all.sh

# Layout of the units through the platform flow, PNR_UNITS picks a subset
pnr:
	bash syn/pnr/run.sh $(PNR_UNITS)

mutants:
	bash scripts/run_mutants.sh

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
formal:
	bash scripts/run_formal.sh

# Shipped lane count and delay GROUP, a few minutes
formal-long:
	bash scripts/run_formal.sh --long

# One harness of either table, or one task of it, for example make formal-sx_itr.own
formal-sx_%:
	bash scripts/run_formal.sh --only sx_$*

coverage:
	bash scripts/run_coverage.sh
