# =============================================================================
# xchk.mk : framing and transmit path cross-check against the model
# =============================================================================

XCHK_BUILD      := build/xchk
XCHK_JOBS       ?= 8
XCHK_SIM_SEED   ?= 1
XCHK_VLT_ROOT   := $(shell verilator --getenv VERILATOR_ROOT)
XCHK_TB         := dv/model/sx_model_pkg.sv dv/units/xchk/sx_xchk_tb.sv
XCHK_CHECKERS   := dv/checkers/sx_aln_chk.sv dv/checkers/sx_enc_chk.sv \
                   dv/checkers/sx_ilv_chk.sv dv/checkers/sx_syn_chk.sv
XCHK_RTL        := rtl/sx_aln_tx.v rtl/sx_aln_rx.v \
                   $(sort $(wildcard rtl/sx_enc*.v rtl/sx_ilv*.v rtl/sx_syn*.v)) \
                   rtl/sx_dat_dly.v rtl/sx_ram_sp.v rtl/sx_ram_2p.v \
                   $(sort $(wildcard dv/ram_models/*.v))
XCHK_EXIT       := dv/tb/sx_tb_exit.cpp
XCHK_MODEL_SRCS := dv/model/sx_model.c dv/model/sx_model_code.c
XCHK_MODEL_HDRS := dv/model/sx_model.h dv/model/sx_model_int.h
XCHK_MODEL_LIB  := $(XCHK_BUILD)/libsx_model.a
XCHK_BIN        := $(XCHK_BUILD)/obj/sx_xchk_tb

XCHK_VFLAGS := --binary --timing --assert -O3 \
               --x-assign unique --x-initial unique --timescale 1ns/1ps \
               -Wno-fatal -Wno-lint -Wno-style -j $(XCHK_JOBS) \
               -Irtl/include -Irtl/tables \
               --top-module sx_xchk_tb --Mdir $(XCHK_BUILD)/obj -o sx_xchk_tb

# A high error limit lets a failing assertion be counted instead of ending
# the run before the summary line.
XCHK_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(XCHK_SIM_SEED) \
                 +verilator+error+limit+100000

.PHONY: build-xchk test-xchk

build-xchk: $(XCHK_BIN)

test-xchk: $(XCHK_BIN)
	$(XCHK_BIN) $(XCHK_RUN_ARGS)

# Model as C99, linked into the Verilator binary
$(XCHK_MODEL_LIB): $(XCHK_MODEL_SRCS) $(XCHK_MODEL_HDRS)
	mkdir -p $(XCHK_BUILD)
	$(CC) -std=c99 -O2 -Wall -Idv/model -I$(XCHK_VLT_ROOT)/include/vltstd \
	    -c dv/model/sx_model.c -o $(XCHK_BUILD)/sx_model.o
	$(CC) -std=c99 -O2 -Wall -Idv/model \
	    -c dv/model/sx_model_code.c -o $(XCHK_BUILD)/sx_model_code.o
	$(AR) rcs $@ $(XCHK_BUILD)/sx_model.o $(XCHK_BUILD)/sx_model_code.o

$(XCHK_BIN): $(XCHK_TB) $(XCHK_CHECKERS) $(XCHK_RTL) $(XCHK_EXIT) $(XCHK_MODEL_LIB)
	verilator $(XCHK_VFLAGS) $(XCHK_TB) $(XCHK_CHECKERS) $(XCHK_RTL) \
	    $(abspath $(XCHK_EXIT)) $(abspath $(XCHK_MODEL_LIB))
