# =============================================================================
# model.mk : reference model, command line tool and code checks
# =============================================================================

MODEL_BUILD  := build/model
MODEL_DIR    := dv/model
MODEL_SRCS   := $(MODEL_DIR)/sx_model.c $(MODEL_DIR)/sx_model_code.c
MODEL_HDRS   := $(MODEL_DIR)/sx_model.h $(MODEL_DIR)/sx_model_int.h
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra
MODEL_CLI    := $(MODEL_BUILD)/sx_model_cli

.PHONY: build-model test-model test-code

build-model: $(MODEL_CLI)

$(MODEL_CLI): $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/sx_model_cli.c
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -DSX_MODEL_NO_SVDPI -I$(MODEL_DIR) \
	    $(MODEL_SRCS) $(MODEL_DIR)/sx_model_cli.c -o $@

test-model: $(MODEL_CLI)
	$(MODEL_CLI) core 4 1e-3
	$(MODEL_CLI) selftest 20 1e-3
	$(MODEL_CLI) framing 10

test-code: $(MODEL_CLI)
	python3 scripts/check_code.py --cli $(MODEL_CLI)
