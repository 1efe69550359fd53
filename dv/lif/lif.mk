# =============================================================================
# lif.mk : line interface lint, elaboration and tests
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
LIF_ROOT       ?= .
LIF_BUILD      := $(LIF_ROOT)/build/lif
LIF_DIR        := $(LIF_ROOT)/dv/lif
LIF_JOBS       ?= $(shell nproc)
LIF_BUILD_JOBS ?= $(LIF_JOBS)

lif_list        = $(addprefix $(LIF_ROOT)/,$(shell grep -v '^\s*//' $(1) | grep -v '^\s*$$'))
LIF_RTL         = $(call lif_list,$(LIF_ROOT)/rtl/sx_lif_top.f)
LIF_TOP_RTL     = $(sort $(call lif_list,$(LIF_ROOT)/rtl/sx_top.f) $(LIF_RTL))
LIF_RAMS       := $(sort $(wildcard $(LIF_ROOT)/dv/ram_models/*.v))
LIF_CHK         = $(sort $(wildcard $(LIF_ROOT)/dv/checkers/lif/*.sv))
LIF_TOP_CHK     = $(sort $(wildcard $(LIF_ROOT)/dv/checkers/*.sv))
LIF_INC        := -I$(LIF_ROOT)/rtl/include -I$(LIF_ROOT)/rtl/tables

LIF_C          := $(abspath $(LIF_DIR)/model/sx_lif_model.c $(LIF_DIR)/model/sx_lif_chan.c \
                  $(LIF_DIR)/model/sx_lif_lock.c \
                  $(LIF_ROOT)/dv/model/sx_model.c $(LIF_ROOT)/dv/model/sx_model_code.c \
                  $(LIF_ROOT)/dv/tb/sx_tb_exit.cpp)
LIF_PKGS       := $(LIF_ROOT)/dv/tb/sx_tb_pkg.sv $(LIF_DIR)/model/sx_lif_model_pkg.sv \
                  $(LIF_DIR)/tb/sx_lif_tb_pkg.sv
LIF_POWERUP    := $(LIF_ROOT)/dv/tb/sx_tb_powerup.sv $(LIF_DIR)/tb/sx_lif_tb_powerup.sv
LIF_TB_DEPS    := $(LIF_PKGS) $(LIF_POWERUP) $(wildcard $(LIF_DIR)/tb/*.sv*) $(wildcard $(LIF_DIR)/model/*.[ch])

# C++ levels of the top-level benches: run-once code at -O0, the rest at -O1
LIF_VFLAGS     := --binary --timing --assert -O3 --x-assign unique --x-initial unique \
                  --timescale 1ps/1fs --output-split-cfuncs 5000 \
                  -Wno-fatal -Wno-lint -Wno-style --quiet-exit -j $(LIF_BUILD_JOBS) \
                  $(LIF_INC) -I$(LIF_DIR)/tb \
                  -CFLAGS "-I$(abspath $(LIF_DIR)/model) -I$(abspath $(LIF_ROOT)/dv/model)" \
                  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
# Extra build flags, for example a lower C++ optimization for mutant copies
LIF_VFLAGS     += $(LIF_EXTRA_VFLAGS)
LIF_RUN_ARGS   := +verilator+rand+reset+2 +verilator+seed+11 +verilator+error+limit+10000000

LIF_TB         := $(LIF_BUILD)/tb/Vsx_lif_tb
LIF_LOOP       := $(LIF_BUILD)/loop/Vsx_lif_loop_tb
LIF_CLI        := $(LIF_BUILD)/sx_lif_model_cli

.PHONY: lint-lif elab-lif test-lif lif-build lif-tests

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------
# UNUSEDPARAM is waived because every unit includes the shared constant file
# and uses only some of its localparams.
lint-lif:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM $(LIF_INC) $(LIF_RTL) $(LIF_RAMS) --top-module sx_lif_top
	slang --quiet $(LIF_INC) $(LIF_RTL) $(LIF_RAMS) --top sx_lif_top
	@echo "lint-lif: verilator and slang clean on sx_lif_top"

elab-lif:
	bash $(LIF_DIR)/lif_elab.sh

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
$(LIF_CLI): $(wildcard $(LIF_DIR)/model/*.[ch])
	@mkdir -p $(dir $@)
	$(CC) -std=c99 -O2 -Wall -Wextra -Werror -DSX_LIF_NO_SVDPI -I$(LIF_DIR)/model \
	  $(LIF_DIR)/model/sx_lif_model.c $(LIF_DIR)/model/sx_lif_chan.c $(LIF_DIR)/model/sx_lif_lock.c \
	  $(LIF_DIR)/model/sx_lif_model_cli.c -lm -o $@

$(LIF_TB): $(LIF_TB_DEPS) $(LIF_RTL) $(LIF_CHK) $(LIF_ROOT)/rtl/sx_lif_top.f
	@mkdir -p $(dir $@)
	verilator $(LIF_VFLAGS) --top-module sx_lif_tb -Mdir $(dir $@) -o Vsx_lif_tb \
	  $(LIF_PKGS) $(LIF_CHK) $(LIF_POWERUP) $(LIF_DIR)/tb/sx_lif_tb.sv $(LIF_RTL) $(LIF_RAMS) $(LIF_C) \
	  > $(dir $@)build.log 2>&1 || (tail -n 40 $(dir $@)build.log; exit 1)

$(LIF_LOOP): $(LIF_TB_DEPS) $(LIF_TOP_RTL) $(LIF_CHK) $(LIF_TOP_CHK) $(LIF_ROOT)/rtl/sx_lif_top.f
	@mkdir -p $(dir $@)
	verilator $(LIF_VFLAGS) --top-module sx_lif_loop_tb -Mdir $(dir $@) -o Vsx_lif_loop_tb \
	  $(LIF_PKGS) $(LIF_TOP_CHK) $(LIF_CHK) $(LIF_POWERUP) $(LIF_DIR)/tb/sx_lif_loop_tb.sv $(LIF_TOP_RTL) \
	  $(LIF_RAMS) $(LIF_C) > $(dir $@)build.log 2>&1 || (tail -n 40 $(dir $@)build.log; exit 1)

# The two benches build one after the other, so that their compilers never
# use more than LIF_BUILD_JOBS cores together.
lif-build: $(LIF_CLI)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(LIF_TB)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(LIF_LOOP)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Each test is one run of a shared build, named by its plusargs.
LIF_LANES      := 0 1 2 3
LIF_PERMS      := $(shell seq 0 23)

LIF_T_PERM     := $(addprefix lif-perm-,$(LIF_PERMS))
LIF_T_SKEW     := $(addprefix lif-skew-late-,$(LIF_LANES)) $(addprefix lif-skew-early-,$(LIF_LANES)) \
                  lif-skew-zero
LIF_T_SLIP     := $(addprefix lif-li2-slip-,$(LIF_LANES))
LIF_T_RSTLANE  := $(addprefix lif-rst-lane-,$(LIF_LANES))
LIF_T_NEAR     := $(addprefix lif-fas-near-,$(LIF_LANES))
LIF_T_FSLIP    := $(addprefix lif-fas-slip-,$(LIF_LANES))
LIF_T_SLIPBITS := $(addprefix lif-slip-bits-,$(LIF_LANES))
LIF_T_RSTPHASE := $(addprefix lif-rst-lane-phase-,$(LIF_LANES))
LIF_T_ONE      := lif-ber lif-ber-high lif-li5-stop lif-dup lif-skew-over lif-li4-scroff lif-li4-scrchange \
                  lif-li1-underflow lif-overflow lif-rst-core lif-rst-tx lif-tx-lock lif-fas-emul lif-self-loop
LIF_T_ONE      += lif-dsk-ovf lif-dsk-hold lif-cnt-clear
LIF_T_LOOP     := lif-loop lif-li1 lif-li3
LIF_TESTS      := lif-model $(LIF_T_LOOP) $(LIF_T_RSTPHASE) lif-rst-tx-phase $(LIF_T_FSLIP) $(LIF_T_NEAR) \
                  $(LIF_T_SLIPBITS) $(LIF_T_SLIP) $(LIF_T_ONE) $(LIF_T_RSTLANE) $(LIF_T_SKEW) $(LIF_T_PERM)

.PHONY: $(LIF_TESTS)

# A run at another seed adds +verilator+seed after LIF_RUN_ARGS, which
# overrides seed 11, and keeps its log under seeds/<seed>
LIF_SEED       ?=
LIF_SEED_DIR   := $(LIF_BUILD)/seeds
LIF_LOG_DIR     = $(if $(LIF_SEED),$(LIF_SEED_DIR)/$(LIF_SEED),$(LIF_BUILD)/logs)
LIF_SEED_ARG    = $(if $(LIF_SEED),+verilator+seed+$(LIF_SEED))
LIF_SEED_TAG    = $(if $(LIF_SEED), seed $(LIF_SEED))

# Run one test: $(1) name, $(2) binary, $(3) plusargs
define lif_run
	@mkdir -p $(LIF_LOG_DIR)
	@start=$$(date +%s); $(2) $(LIF_RUN_ARGS) $(3) $(LIF_SEED_ARG) > $(LIF_LOG_DIR)/$(1).log 2>&1; rc=$$?; \
	  end=$$(date +%s); \
	  if [ $$rc -eq 0 ]; then echo "$(1)$(LIF_SEED_TAG): passed ($$((end - start)) s) `tail -n 1 $(LIF_LOG_DIR)/$(1).log`"; \
	  else echo "$(1)$(LIF_SEED_TAG): FAILED ($$((end - start)) s, exit $$rc) `tail -n 1 $(LIF_LOG_DIR)/$(1).log`"; \
	       grep -m 5 '^FAIL' $(LIF_LOG_DIR)/$(1).log; fi; exit $$rc
endef

lif-model: $(LIF_CLI)
	@$(LIF_CLI) > $(LIF_BUILD)/lif-model.log 2>&1 || (cat $(LIF_BUILD)/lif-model.log; exit 1)
	@echo "lif-model: `tail -n 1 $(LIF_BUILD)/lif-model.log`"

$(LIF_T_PERM): lif-perm-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=perm +PERM=$*)

$(addprefix lif-skew-late-,$(LIF_LANES)): lif-skew-late-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=skew +LANE=$*)

$(addprefix lif-skew-early-,$(LIF_LANES)): lif-skew-early-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=skewearly +LANE=$*)

lif-skew-zero:
	$(call lif_run,$@,$(LIF_TB),+TEST=skewzero)

$(LIF_T_SLIP): lif-li2-slip-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=slip +LANE=$*)

$(LIF_T_RSTLANE): lif-rst-lane-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=rstlane +LANE=$*)

$(LIF_T_NEAR): lif-fas-near-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=fasnear +LANE=$*)

$(LIF_T_FSLIP): lif-fas-slip-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=fasslip +LANE=$*)

$(LIF_T_SLIPBITS): lif-slip-bits-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=slipbits +LANE=$*)

$(LIF_T_RSTPHASE): lif-rst-lane-phase-%:
	$(call lif_run,$@,$(LIF_TB),+TEST=rstphase +LANE=$*)

lif-rst-tx-phase:
	$(call lif_run,$@,$(LIF_TB),+TEST=txphase)

lif-ber:
	$(call lif_run,$@,$(LIF_TB),+TEST=ber)

lif-ber-high:
	$(call lif_run,$@,$(LIF_TB),+TEST=ber +BER=5e-3)

lif-li5-stop:
	$(call lif_run,$@,$(LIF_TB),+TEST=stop +LANE=1)

lif-dup:
	$(call lif_run,$@,$(LIF_TB),+TEST=dup)

lif-skew-over:
	$(call lif_run,$@,$(LIF_TB),+TEST=skewover +LANE=2)

lif-li4-scroff:
	$(call lif_run,$@,$(LIF_TB),+TEST=scroff)

lif-li4-scrchange:
	$(call lif_run,$@,$(LIF_TB),+TEST=scrchange)

lif-li1-underflow:
	$(call lif_run,$@,$(LIF_TB),+TEST=txunder)

lif-overflow:
	$(call lif_run,$@,$(LIF_TB),+TEST=txover)

lif-rst-core:
	$(call lif_run,$@,$(LIF_TB),+TEST=rstcore)

lif-rst-tx:
	$(call lif_run,$@,$(LIF_TB),+TEST=rsttx)

lif-tx-lock:
	$(call lif_run,$@,$(LIF_TB),+TEST=txlock)

lif-fas-emul:
	$(call lif_run,$@,$(LIF_TB),+TEST=fasemul)

lif-dsk-ovf:
	$(call lif_run,$@,$(LIF_TB),+TEST=dskovf +LANE=1)

lif-dsk-hold:
	$(call lif_run,$@,$(LIF_TB),+TEST=dskhold +LANE=1)

lif-cnt-clear:
	$(call lif_run,$@,$(LIF_TB),+TEST=cntclear)

lif-self-loop:
	$(call lif_run,$@,$(LIF_TB),+TEST=loop)

lif-loop:
	$(call lif_run,$@,$(LIF_LOOP),+TEST=loop)

lif-li1:
	$(call lif_run,$@,$(LIF_LOOP),+TEST=li1)

lif-li3:
	$(call lif_run,$@,$(LIF_LOOP),+TEST=li3)

# The longest runs are listed first, so that they start first.
lif-tests:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k -j $(LIF_JOBS) --no-print-directory $(LIF_TESTS) \
	  > $(LIF_BUILD)/test-lif.log 2>&1; rc=$$?; cat $(LIF_BUILD)/test-lif.log; \
	  echo "test-lif: `grep -c ': passed' $(LIF_BUILD)/test-lif.log` passed, `grep -c ': FAILED' $(LIF_BUILD)/test-lif.log` failed"; \
	  exit $$rc

test-lif: lif-build
	@mkdir -p $(LIF_BUILD)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory lif-tests

# -----------------------------------------------------------------------------
# Tests at more seeds, outside CI
# -----------------------------------------------------------------------------
# Every test but lif-model runs once per seed of LIF_SEEDS on the benches
# already built, LIF_JOBS runs at a time, with its log in seeds/<seed>.
LIF_SEEDS      ?= 1 2 3 4 5
LIF_SEED_TESTS := $(filter-out lif-model,$(LIF_TESTS))

.PHONY: lif-seeds

lif-seeds:
	@for bench in $(LIF_TB) $(LIF_LOOP); do \
	  if [ ! -x $$bench ]; then echo "lif-seeds: $$bench is not built (make lif-build)"; exit 1; fi; \
	done
	@mkdir -p $(LIF_SEED_DIR)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k -j $(LIF_JOBS) --no-print-directory \
	  $(addprefix lif-seed-,$(LIF_SEEDS)) > $(LIF_SEED_DIR)/lif-seeds.log 2>&1; rc=$$?; \
	  cat $(LIF_SEED_DIR)/lif-seeds.log; \
	  echo "lif-seeds: `grep -c ': passed' $(LIF_SEED_DIR)/lif-seeds.log` runs passed, `grep -c ': FAILED' $(LIF_SEED_DIR)/lif-seeds.log` failed, seeds $(LIF_SEEDS)"; \
	  exit $$rc

lif-seed-%:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory LIF_SEED=$* $(LIF_SEED_TESTS)

# -----------------------------------------------------------------------------
# Bench build alone, for the coverage and mutant runs
# -----------------------------------------------------------------------------
# build-lif-<test> brings up the bench that lif-<test> runs on.
lif-tb-build: $(LIF_TB)

build-lif-%: $(LIF_TB)
	@true
