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
# Job scaling
# -----------------------------------------------------------------------------
# One job per core, and at most one per 2 GB of memory. A Verilator build
# started from a recipe joins the jobserver of make -j, so the compile jobs
# of every build share those slots. The per-build counts apply when a build
# runs alone, and they set the number of C++ groups of a bench.
SX_CORES    := $(shell nproc)
SX_MEM_GB   := $(shell awk '/^MemTotal:/ { print int($$2 / 1048576) }' /proc/meminfo)
ifndef SX_JOBS
SX_JOBS     := $(shell jobs=$$(( $(SX_CORES) < $(SX_MEM_GB) / 2 ? $(SX_CORES) : $(SX_MEM_GB) / 2 )); \
                 echo $$(( jobs > 0 ? jobs : 1 )))
endif

TB_JOBS        ?= $(SX_JOBS)
ITR_JOBS       ?= $(SX_JOBS)
DAT_JOBS       ?= $(SX_JOBS)
XCHK_JOBS      ?= $(SX_JOBS)
ALN_JOBS       ?= $(SX_JOBS)
ILVSYN_JOBS    ?= $(SX_JOBS)
ENC_BUILD_JOBS ?= $(SX_JOBS)
ENC_SIM_JOBS   ?= $(SX_JOBS)
export SX_JOBS TB_JOBS ITR_JOBS DAT_JOBS XCHK_JOBS ALN_JOBS ILVSYN_JOBS ENC_BUILD_JOBS ENC_SIM_JOBS

# -----------------------------------------------------------------------------
# Compiler cache
# -----------------------------------------------------------------------------
# Verilator's makefiles put OBJCACHE in front of every C++ compile. The tree
# copies of coverage and of the mutant rows inherit the cache of this tree
# from the environment. Paths below CCACHE_BASEDIR are hashed relative to the
# compile directory, so a copy hits on every file its change left alone.
SX_CCACHE ?= $(shell command -v ccache)
ifneq ($(SX_CCACHE),)
export OBJCACHE       ?= ccache
export CCACHE_DIR     ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

# -----------------------------------------------------------------------------
# CI target lists
# -----------------------------------------------------------------------------
# A further top joins CI from its own fragment, one line per list, for
# example CI_TESTS += test-lif. Its builds share the jobserver and SX_JOBS.
CI_LINT  := lint-sx_top
CI_ELAB  := elab-sx_top
CI_TESTS := test-tables test-code test-model test-bdc test-bdc-smoke test-ilvsyn test-itr \
            test-dat test-enc test-enc-late test-aln test-csr test-xprop test-xchk tb-test

# Unit tests whose builds the mutant runner reuses for its reference runs.
# test-enc-late shares the build of test-enc, so it joins their group.
MUTANT_BASE_TESTS := test-bdc test-ilvsyn test-itr test-dat test-enc test-aln test-csr
MUTANT_BASE_GROUP := $(MUTANT_BASE_TESTS) test-enc-late

# -----------------------------------------------------------------------------
# Unit and top-level test fragments
# -----------------------------------------------------------------------------
include dv/model/model.mk
include dv/units/bdc/bdc.mk
include dv/units/bdc_smoke/bdc_smoke.mk
include dv/units/itr/itr.mk
# Relative source paths keep the generated C++ of a tree copy equal to that
# of this tree, so the compiler cache serves the copies of the mutant rows
DAT_ROOT := .
include dv/units/dat/dat.mk
include dv/units/xchk/xchk.mk
include dv/tb/tb.mk
include dv/gate/gate.mk
include dv/lif/lif.mk
include syn/lif.mk

CI_LINT  += lint-lif
CI_ELAB  += elab-lif
CI_TESTS += test-lif

.PHONY: ci test test-long lint elab synth synth-e8 pnr params mutants coverage tables test-tables test-ilvsyn \
        test-enc test-enc-late test-dat test-aln test-csr test-xprop formal formal-long \
        lint-sx_top elab-sx_top

# Every step starts at once and shares the jobserver. Make starts the recipe
# of a target whose prerequisites have finished only on its next pass over
# the goals, after it has started every other step, and with few cores that
# pass ends late. The mutant runner, the longest chain, must wait for the
# unit tests whose builds it reruns, so it gets them from a sub-make of its
# own and is listed first. Every test of make test runs once.
ci: lint elab ci-mutants coverage formal ci-tests
	@echo "ci: lint, elab, test, formal, coverage and mutants passed"

.PHONY: ci-mutants ci-tests

ci-mutants:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory mutants test-enc-late

ci-tests: $(filter-out $(MUTANT_BASE_GROUP),$(CI_TESTS))

lint: $(CI_LINT)

elab: $(CI_ELAB)

test: $(CI_TESTS)
	@echo "test: all unit and top-level tests passed"

test-long: tb-long

tables:
	python3 scripts/gen_tables.py

test-tables:
	python3 scripts/gen_tables.py --check

test-ilvsyn:
	$(MAKE) -C dv/units/ilvsyn test

test-enc:
	python3 dv/units/enc/run_enc.py

# Late superframes at the unit level. It shares the encoder bench build, so
# it waits for test-enc.
test-enc-late: | test-enc
	python3 dv/units/enc/run_enc.py overdue

test-dat: dat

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
	$(MAKE) -C dv/units/ilvsyn build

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
# Parts of unit tests that catch mutants
# -----------------------------------------------------------------------------
# Each runs a part of a unit test on the build of that test, so that a
# mutant row builds and runs no more than the part that kills it.
ILVSYN_BUILD := $(CURDIR)/build/ilvsyn

.PHONY: build-itr-pair44 test-itr-pair44 build-dat-unit test-dat-unit build-ilvsyn-syn \
        test-ilvsyn-syn

build-itr-pair44:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --pairs "4,4" --build-only

test-itr-pair44:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --pairs "4,4"

build-dat-unit: dat_unit_bin

test-dat-unit: dat_unit

build-ilvsyn-syn:
	$(MAKE) -C dv/units/ilvsyn $(ILVSYN_BUILD)/vec/stamp $(ILVSYN_BUILD)/syn/Vsx_ilvsyn_tb

# The receive-mode runs only. -o keeps the sub-make from building the
# remainder-mode bench.
test-ilvsyn-syn: build-ilvsyn-syn
	$(MAKE) -C dv/units/ilvsyn -o build test REM_RUNS=

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------
# UNUSEDPARAM is waived because every module includes the shared constant
# files and uses only some of their localparams.
lint-sx_top:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM $(INCLUDES) $(RTL_FILES) $(RAM_MODELS) --top-module sx_top
	slang --quiet $(INCLUDES) $(RTL_FILES) $(RAM_MODELS) --top sx_top
	@echo "lint: verilator and slang clean on sx_top"

elab-sx_top:
	bash syn/elab.sh

params:
	bash scripts/params.sh

synth:
	bash syn/synth_all.sh

# The admission, bank FIFO and flip queue leaves at the sizes of
# DEC_ENGINES 8, as mapped, because make synth builds DEC_ENGINES 4 only
synth-e8:
	bash syn/synth.sh sx_itr_adm LANES=24 XQ_PUSH_MAX=12 XQ_DEPTH=27 FQ_DEPTH=26
	bash syn/synth.sh sx_itr_xq LANES=24 DEPTH=27 PUSH_MAX=12
	bash syn/synth.sh sx_dat_fq NF=24 DEPTH=26

# Layout of the units through the platform flow, PNR_UNITS picks a subset
pnr:
	bash syn/pnr/run.sh $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Formal proofs, coverage and mutants
# -----------------------------------------------------------------------------
# The scripts run their parallel builds under the jobserver of this make.
formal:
	bash scripts/run_formal.sh
	bash scripts/run_formal.sh --lif

formal-lif:
	bash scripts/run_formal.sh --lif

# Shipped lane count and delay GROUP, a few minutes
formal-long:
	bash scripts/run_formal.sh --long

# One harness of either table, or one task of it, for example make formal-sx_itr.own
formal-sx_%:
	bash scripts/run_formal.sh --only sx_$*

# Coverage benches at -O0. At -O1 the run-once code of the instrumented
# benches compiles for too long (one file of the sx_bdc bench ran past 44
# minutes), which outweighs the faster runs.
SX_COV_OPT ?= -O0

coverage:
	SX_COV_OPT=$(SX_COV_OPT) bash scripts/run_coverage.sh

mutants: | $(MUTANT_BASE_TESTS)
	bash scripts/run_mutants.sh
