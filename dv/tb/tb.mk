# =============================================================================
# tb.mk : sx_top and sx_rxc testbench targets
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
TB_ROOT       ?= .
TB_BUILD      ?= $(TB_ROOT)/build/tb
ITERATIONS    ?= 4
DEC_ENGINES   ?= 4
TB_VERILATOR  ?= verilator
TB_JOBS       ?= $(shell nproc)
TB_SEED       ?= 7

TB_RTL        ?= $(sort $(wildcard $(TB_ROOT)/rtl/*.v))
TB_RAM_MODELS ?= $(sort $(wildcard $(TB_ROOT)/dv/ram_models/*.v))
TB_CHECKERS   ?= $(sort $(wildcard $(TB_ROOT)/dv/checkers/*.sv))
TB_RXC_CHK    ?= $(filter-out %/sx_top_chk.sv %/sx_aln_chk.sv %/sx_aln_rx_chk.sv %/sx_aln_tx_chk.sv \
                   %/sx_enc_chk.sv %/sx_csr_chk.sv,$(TB_CHECKERS))
TB_MODEL_SRC  ?= $(filter-out %_cli.c,$(sort $(wildcard $(TB_ROOT)/dv/model/*.c)))
TB_MODEL_HDR  ?= $(sort $(wildcard $(TB_ROOT)/dv/model/*.h))

TB_DIR        := $(TB_ROOT)/dv/tb
TB_PKG        := $(TB_DIR)/sx_tb_pkg.sv
TB_C          := $(TB_DIR)/sx_tb_exit.cpp
TB_CASES      := $(TB_ROOT)/dv/tests/cases

# The C++ is compiled at -O1 and its run-once code at -O0 to shorten the
# build. The loop test runs as fast as with the whole bench at -O2.
TB_FLAGS      := --binary --timing --assert -O3 --x-assign unique --x-initial unique \
                 --timescale 1ns/1ps --output-split-cfuncs 5000 \
                 -Wno-fatal -Wno-lint -Wno-style --quiet-exit -j $(TB_JOBS) \
                 -I$(TB_ROOT)/rtl/include -I$(TB_ROOT)/rtl/tables \
                 -CFLAGS "-I$(abspath $(TB_ROOT)/dv/model)" \
                 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
TB_RUN_ARGS   := +CASES=$(TB_CASES) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
                 +verilator+error+limit+10000000

tb_top_bin     = $(TB_BUILD)/top_i$(1)_e$(2)/Vsx_top_tb
tb_rxc_bin     = $(TB_BUILD)/rxc_i$(1)_e$(2)/Vsx_rxc_tb
TB_TOP         = $(call tb_top_bin,$(ITERATIONS),$(DEC_ENGINES))
TB_RXC         = $(call tb_rxc_bin,$(ITERATIONS),$(DEC_ENGINES))

# Run one test: $(1) target name, $(2) binary, $(3) plusargs
define tb_run
	@mkdir -p $(TB_BUILD)/logs
	@$(2) +TARGET_NAME=$(1) $(TB_RUN_ARGS) $(3) > $(TB_BUILD)/logs/$(1).log 2>&1; \
	  rc=$$?; grep -E '^(target|FAIL)' $(TB_BUILD)/logs/$(1).log; \
	  echo "$(1): `tail -n 1 $(TB_BUILD)/logs/$(1).log`"; exit $$rc
endef

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The power-up module goes last, so that its timescale reaches no other file.
# sx_rxc has no reset synchronizer, and the netlist build of gate-sim cannot
# bind it.
TB_POWERUP := $(TB_DIR)/sx_tb_powerup.sv
TB_TOP_SRC := $(TB_PKG) $(TB_CHECKERS) $(TB_DIR)/sx_top_tb.sv $(TB_RTL) $(TB_RAM_MODELS) $(TB_POWERUP)
TB_RXC_SRC := $(TB_PKG) $(TB_RXC_CHK) $(TB_DIR)/sx_rxc_tb.sv $(TB_RTL) $(TB_RAM_MODELS)

$(TB_BUILD)/top_i%/Vsx_top_tb: $(TB_TOP_SRC) $(TB_C) $(TB_MODEL_SRC) $(TB_MODEL_HDR)
	@mkdir -p $(dir $@)
	$(TB_VERILATOR) $(TB_FLAGS) --top-module sx_top_tb -Mdir $(dir $@) -o Vsx_top_tb \
	  -GITERATIONS=$(word 1,$(subst _e, ,$*)) -GDEC_ENGINES=$(word 2,$(subst _e, ,$*)) \
	  $(TB_TOP_SRC) $(abspath $(TB_C) $(TB_MODEL_SRC)) > $(dir $@)build.log 2>&1 \
	  || (tail -n 40 $(dir $@)build.log; exit 1)

$(TB_BUILD)/rxc_i%/Vsx_rxc_tb: $(TB_RXC_SRC) $(TB_C) $(TB_MODEL_SRC) $(TB_MODEL_HDR)
	@mkdir -p $(dir $@)
	$(TB_VERILATOR) $(TB_FLAGS) --top-module sx_rxc_tb -Mdir $(dir $@) -o Vsx_rxc_tb \
	  -GITERATIONS=$(word 1,$(subst _e, ,$*)) -GDEC_ENGINES=$(word 2,$(subst _e, ,$*)) \
	  $(TB_RXC_SRC) $(abspath $(TB_C) $(TB_MODEL_SRC)) > $(dir $@)build.log 2>&1 \
	  || (tail -n 40 $(dir $@)build.log; exit 1)

.PHONY: tb-build
tb-build: $(TB_TOP) $(TB_RXC) $(call tb_top_bin,$(ITERATIONS),8)

# -----------------------------------------------------------------------------
# sx_top tests
# -----------------------------------------------------------------------------
TB_TOP_TESTS := loop fas_emul slip burst bank miscorr toggle reset
TB_GAPS      := full nominal maxgap fourfive sfgap

.PHONY: $(addprefix tb-top-,$(TB_TOP_TESTS)) $(addprefix tb-top-gaps-,$(TB_GAPS))

$(addprefix tb-top-,$(TB_TOP_TESTS)): tb-top-%: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=$*)

$(addprefix tb-top-gaps-,$(TB_GAPS)): tb-top-gaps-%: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=gaps +PATTERN=$* +SF=5)

.PHONY: tb-top-target4
tb-top-target4: $(call tb_top_bin,$(ITERATIONS),8)
	$(call tb_run,$@,$(call tb_top_bin,$(ITERATIONS),8),+TEST=loop)

# Ten errors in rows 440 to 447 of one superframe, with the full schedule and
# with one half-iteration left, at DEC_ENGINES 8 and 4
TB_ROW_ENGINES := 8 4

.PHONY: $(foreach e,$(TB_ROW_ENGINES),tb-top-rowburst$(e) tb-top-rowburst$(e)-half)

define tb_row_rule
tb-top-rowburst$(1): $(call tb_top_bin,$(ITERATIONS),$(1))
	$$(call tb_run,$$@,$(call tb_top_bin,$(ITERATIONS),$(1)),+TEST=rowburst)

tb-top-rowburst$(1)-half: $(call tb_top_bin,$(ITERATIONS),$(1))
	$$(call tb_run,$$@,$(call tb_top_bin,$(ITERATIONS),$(1)),+TEST=rowhalf)
endef
$(foreach e,$(TB_ROW_ENGINES),$(eval $(call tb_row_rule,$(e))))

# Refusal cases, each read from refuse_<case>.txt and run at ITERATIONS 4 and
# its own DEC_ENGINES, with the full schedule and with one half-iteration left.
# No correction may be refused in any of them.
#   a, b (DEC_ENGINES 4)  eight corrections of one read step cross into one
#                         bank, bank 11 for a and bank 15 for b (write slots)
#   c, d (DEC_ENGINES 8)  28 and 34 corrections of the first half-iteration
#                         go to one flip queue within 29 and 41 read steps
#                         (flip queue room)
#   e (DEC_ENGINES 8)     28 corrections of the first half-iteration, read
#                         in 14 steps, cross into bank 13 (bank FIFO room)
TB_REFUSE_E4 := a b
TB_REFUSE_E8 := c d e
TB_REFUSE    := $(addprefix tb-top-refuse-,$(TB_REFUSE_E4) $(TB_REFUSE_E8))

.PHONY: $(TB_REFUSE) $(addsuffix -half,$(TB_REFUSE))

define tb_refuse_rule
tb-top-refuse-$(1): $(call tb_top_bin,4,$(2))
	$$(call tb_run,$$@,$(call tb_top_bin,4,$(2)),+TEST=refuse +CASE=$(1))

tb-top-refuse-$(1)-half: $(call tb_top_bin,4,$(2))
	$$(call tb_run,$$@,$(call tb_top_bin,4,$(2)),+TEST=refusehalf +CASE=$(1))
endef
$(foreach c,$(TB_REFUSE_E4),$(eval $(call tb_refuse_rule,$(c),4)))
$(foreach c,$(TB_REFUSE_E8),$(eval $(call tb_refuse_rule,$(c),8)))

TB_STOPS := 3000 17000 40000

.PHONY: tb-top-txlate tb-top-linestop-limits tb-top-ctrledge $(addprefix tb-top-linestop-,$(TB_STOPS))
tb-top-txlate: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=txlate)

$(addprefix tb-top-linestop-,$(TB_STOPS)): tb-top-linestop-%: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=linestop +STOP=$* +PATTERN=nominal)

tb-top-linestop-limits: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=stoplim)

tb-top-ctrledge: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=ctrledge)

# -----------------------------------------------------------------------------
# Parameter corners
# -----------------------------------------------------------------------------
# Each corner needs its own build. The illegal pair must stop elaboration with
# the check's message, so any other outcome fails the target.
TB_CORNERS       := 2_2 2_8 4_4 6_6 6_8
TB_ILLEGAL       := 6_2
TB_ILLEGAL_MSG   := sx_itr_illegal_parameter_pair

.PHONY: $(addprefix tb-top-params-,$(TB_CORNERS)) tb-top-params-illegal tb-params

tb_corner_bin = $(call tb_top_bin,$(word 1,$(subst _, ,$(1))),$(word 2,$(subst _, ,$(1))))

define tb_corner_rule
tb-top-params-$(1): $(call tb_corner_bin,$(1))
	$$(call tb_run,$$@,$(call tb_corner_bin,$(1)),+TEST=loop)
endef
$(foreach corner,$(TB_CORNERS),$(eval $(call tb_corner_rule,$(corner))))

tb-top-params-illegal:
	@mkdir -p $(TB_BUILD)/logs
	@log=$(TB_BUILD)/logs/$@.log; \
	  if $(TB_VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style --timing \
	       -I$(TB_ROOT)/rtl/include -I$(TB_ROOT)/rtl/tables --top-module sx_top_tb \
	       -GITERATIONS=$(word 1,$(subst _, ,$(TB_ILLEGAL))) \
	       -GDEC_ENGINES=$(word 2,$(subst _, ,$(TB_ILLEGAL))) $(TB_TOP_SRC) > $$log 2>&1; then \
	    echo "$@: FAIL, ($(TB_ILLEGAL)) elaborated"; exit 1; \
	  elif grep -q "$(TB_ILLEGAL_MSG)" $$log; then \
	    echo "$@: ($(TB_ILLEGAL)) rejected by $(TB_ILLEGAL_MSG)"; \
	  else \
	    tail -n 20 $$log; echo "$@: FAIL, elaboration stopped without $(TB_ILLEGAL_MSG)"; exit 1; \
	  fi

tb-params:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory \
	  $(addprefix tb-top-params-,$(TB_CORNERS)) tb-top-params-illegal

# Outside CI
.PHONY: tb-top-target3 tb-top-bercurve
tb-top-target3: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=loop +SF=202 +CLEAN=2 +BER=1e-3 +PATTERN=nominal)

tb-top-bercurve: $(TB_TOP)
	$(call tb_run,$@,$(TB_TOP),+TEST=bercurve +SPAN=20)

# Target 4 at DEC_ENGINES 8 over 1,002 superframes at BER 1e-3, each followed
# by a clean one, in three seeds that can run side by side
TB_LONG_SEEDS := 1 2 3
TB_LONG_SF    ?= 670

TB_TOP8       := $(call tb_top_bin,$(ITERATIONS),8)

.PHONY: tb-top-target4-long $(addprefix tb-top-target4-long-,$(TB_LONG_SEEDS))
$(addprefix tb-top-target4-long-,$(TB_LONG_SEEDS)): tb-top-target4-long-%: $(TB_TOP8)
	$(call tb_run,$@,$(TB_TOP8),+TEST=droprun +SF=$(TB_LONG_SF) +SEED=5358401$*)

tb-top-target4-long: $(addprefix tb-top-target4-long-,$(TB_LONG_SEEDS))

# -----------------------------------------------------------------------------
# sx_rxc tests
# -----------------------------------------------------------------------------
TB_RXC_TESTS := ber burst bank miscorr flush ones reset limit

.PHONY: $(addprefix tb-rxc-,$(TB_RXC_TESTS)) $(addprefix tb-rxc-gaps-,$(TB_GAPS))

$(addprefix tb-rxc-,$(TB_RXC_TESTS)): tb-rxc-%: $(TB_RXC)
	$(call tb_run,$@,$(TB_RXC),+TEST=$*)

$(addprefix tb-rxc-gaps-,$(TB_GAPS)): tb-rxc-gaps-%: $(TB_RXC)
	$(call tb_run,$@,$(TB_RXC),+TEST=gaps +PATTERN=$*)

.PHONY: tb-rxc-linestop-limits $(addprefix tb-rxc-linestop-,$(TB_STOPS))
$(addprefix tb-rxc-linestop-,$(TB_STOPS)): tb-rxc-linestop-%: $(TB_RXC)
	$(call tb_run,$@,$(TB_RXC),+TEST=linestop +STOP=$*)

tb-rxc-linestop-limits: $(TB_RXC)
	$(call tb_run,$@,$(TB_RXC),+TEST=stoplim)

# -----------------------------------------------------------------------------
# Suites
# -----------------------------------------------------------------------------
TB_CI := $(addprefix tb-top-,$(TB_TOP_TESTS)) tb-top-gaps-full tb-top-gaps-maxgap \
         tb-top-gaps-fourfive tb-top-target4 \
         $(foreach e,$(TB_ROW_ENGINES),tb-top-rowburst$(e) tb-top-rowburst$(e)-half) \
         $(TB_REFUSE) $(addsuffix -half,$(TB_REFUSE)) \
         $(addprefix tb-rxc-,$(TB_RXC_TESTS)) $(addprefix tb-rxc-gaps-,full nominal maxgap sfgap) \
         $(addprefix tb-rxc-linestop-,$(TB_STOPS) limits)

# Late-superframe, line-stop and control-edge tests at the top
TB_LATE := tb-top-txlate tb-top-ctrledge $(addprefix tb-top-linestop-,$(TB_STOPS) limits)
TB_CI   += $(TB_LATE)

.PHONY: tb-test tb-long tb-late
tb-test:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory $(TB_CI)

tb-long: tb-top-target3 tb-top-bercurve tb-top-target4-long

tb-late:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k --no-print-directory $(TB_LATE)
