# =============================================================================
# bdc.mk : sx_bdc unit testbench
# =============================================================================

BDC_BUILD      := build/bdc
BDC_TB         := dv/model/sx_model_pkg.sv dv/units/bdc/sx_bdc_tb.sv
BDC_RTL        ?= rtl/sx_bdc.v rtl/sx_bdc_loc.v rtl/sx_bdc_pos.v
BDC_INC        := rtl/include/sx_bdc.vh
BDC_TAG_W      ?= 12
BDC_SIM_SEED   ?= 1
BDC_VLT_ROOT   := $(shell verilator --getenv VERILATOR_ROOT)
BDC_MODEL_SRCS := dv/model/sx_model.c dv/model/sx_model_code.c
BDC_MODEL_HDRS := dv/model/sx_model.h dv/model/sx_model_int.h
BDC_MODEL_LIB  := $(BDC_BUILD)/libsx_model.a
BDC_BIN        := $(BDC_BUILD)/obj/sx_bdc_tb

BDC_VFLAGS := --binary --timing --assert -O2 \
              --x-assign unique --x-initial unique \
              -Irtl/include -Irtl/tables -y rtl \
              --top-module sx_bdc_tb -GTAG_W=$(BDC_TAG_W) \
              --Mdir $(BDC_BUILD)/obj -o sx_bdc_tb

.PHONY: test-bdc build-bdc

build-bdc: $(BDC_BIN)

test-bdc: $(BDC_BIN)
	$(BDC_BIN) +verilator+quiet +verilator+rand+reset+2 +verilator+seed+$(BDC_SIM_SEED)

# Model as C99, linked into the Verilator binary
$(BDC_MODEL_LIB): $(BDC_MODEL_SRCS) $(BDC_MODEL_HDRS)
	mkdir -p $(BDC_BUILD)
	$(CC) -std=c99 -O2 -Wall -Idv/model -I$(BDC_VLT_ROOT)/include/vltstd \
	    -c dv/model/sx_model.c -o $(BDC_BUILD)/sx_model.o
	$(CC) -std=c99 -O2 -Wall -Idv/model \
	    -c dv/model/sx_model_code.c -o $(BDC_BUILD)/sx_model_code.o
	$(AR) rcs $@ $(BDC_BUILD)/sx_model.o $(BDC_BUILD)/sx_model_code.o

$(BDC_BIN): $(BDC_TB) $(BDC_RTL) $(BDC_INC) $(BDC_MODEL_LIB)
	verilator $(BDC_VFLAGS) $(BDC_TB) $(BDC_RTL) $(abspath $(BDC_MODEL_LIB))
