# =============================================================================
# dat.mk : sx_dat and RAM wrapper unit tests
# =============================================================================

DAT_ROOT     ?= $(CURDIR)
DAT_BUILD    ?= $(DAT_ROOT)/build/dat
DAT_JOBS     ?= 8
DAT_INCLUDES := -I$(DAT_ROOT)/rtl/include -I$(DAT_ROOT)/rtl/tables
DAT_MODELS   := $(sort $(wildcard $(DAT_ROOT)/dv/ram_models/*.v))
DAT_RAMS     := $(DAT_ROOT)/rtl/sx_ram_sp.v $(DAT_ROOT)/rtl/sx_ram_2p.v
DAT_RTL      := $(sort $(wildcard $(DAT_ROOT)/rtl/sx_dat*.v)) $(DAT_RAMS)
DAT_CHECKERS := $(DAT_ROOT)/dv/checkers/sx_dat_chk.sv $(DAT_ROOT)/dv/checkers/sx_dat_dly_chk.sv \
                $(DAT_ROOT)/dv/checkers/sx_dat_fq_order_chk.sv \
                $(DAT_ROOT)/dv/checkers/sx_dat_bank_word_chk.sv
DAT_VFLAGS   := --binary --timing --assert -O2 --x-initial unique \
                --output-split 3000 --output-split-cfuncs 300 -j $(DAT_JOBS) \
                -Wno-fatal -Wno-lint -Wno-style $(DAT_INCLUDES)

# Unknown read data from the macro models becomes zero in the unit test for
# speed. The wrapper test keeps it random.
DAT_UNIT_XFLAGS := --x-assign 0 -MAKEFLAGS OPT_FAST=-O1
DAT_RAM_XFLAGS  := --x-assign unique

.PHONY: dat build-dat dat_lint dat_ram dat_unit dat_unit_nf24 dat_ram_bin dat_unit_bin

# The simulations run ahead of the lint, so a lint warning never hides a
# simulation result
dat: dat_ram dat_unit dat_lint

build-dat: dat_ram_bin dat_unit_bin

dat_lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM $(DAT_INCLUDES) --top-module sx_dat \
	  $(DAT_RTL) $(DAT_MODELS)

dat_ram_bin:
	mkdir -p $(DAT_BUILD)/ram
	verilator $(DAT_VFLAGS) $(DAT_RAM_XFLAGS) --top-module tb_ram --Mdir $(DAT_BUILD)/ram \
	  $(DAT_ROOT)/dv/checkers/sx_dat_chk.sv $(DAT_ROOT)/dv/checkers/sx_dat_dly_chk.sv \
	  $(DAT_ROOT)/dv/units/dat/tb_ram.sv $(DAT_ROOT)/rtl/sx_dat_dly.v $(DAT_RAMS) $(DAT_MODELS)

dat_ram: dat_ram_bin
	$(DAT_BUILD)/ram/Vtb_ram

dat_unit_bin:
	mkdir -p $(DAT_BUILD)/unit
	verilator $(DAT_VFLAGS) $(DAT_UNIT_XFLAGS) --top-module tb_dat --Mdir $(DAT_BUILD)/unit \
	  $(DAT_ROOT)/dv/units/dat/dat.vlt $(DAT_CHECKERS) $(DAT_ROOT)/dv/units/dat/tb_dat.sv \
	  $(DAT_RTL) $(DAT_MODELS)

dat_unit: dat_unit_bin
	$(DAT_BUILD)/unit/Vtb_dat +verilator+error+limit+100000

# Widest lane count, outside the default set to keep CI short
dat_unit_nf24:
	mkdir -p $(DAT_BUILD)/unit_nf24
	verilator $(DAT_VFLAGS) $(DAT_UNIT_XFLAGS) +define+TB_NF=24 --top-module tb_dat \
	  --Mdir $(DAT_BUILD)/unit_nf24 \
	  $(DAT_ROOT)/dv/units/dat/dat.vlt $(DAT_CHECKERS) $(DAT_ROOT)/dv/units/dat/tb_dat.sv \
	  $(DAT_RTL) $(DAT_MODELS)
	$(DAT_BUILD)/unit_nf24/Vtb_dat +verilator+error+limit+100000
