# =============================================================================
# itr.mk : sx_itr unit tests, lint, elaboration sweep and sizing
# =============================================================================

ITR_BUILD   := build/itr
ITR_JOBS    ?= 8
ITR_WORKERS ?= 0
ITR_PAIRS   ?= 4,4;6,8
ITR_RTL     := rtl/sx_itr.v rtl/sx_itr_sched.v rtl/sx_itr_map.v rtl/sx_itr_adm.v rtl/sx_itr_xq.v \
               rtl/sx_itr_scan.v
ITR_BDC     := rtl/sx_bdc.v rtl/sx_bdc_loc.v rtl/sx_bdc_pos.v

.PHONY: test-itr test-itr-all build-itr lint-itr elab-itr sizing-itr sizing-itr-tail \
        sizing-itr-tail-old sizing-itr-bound sizing-itr-check

# Pairs 4x4 and 6x8, about two minutes on 8 cores
test-itr:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --workers $(ITR_WORKERS) \
	  --pairs "$(ITR_PAIRS)"

build-itr:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --workers $(ITR_WORKERS) \
	  --build-only

# Adds the 3x3 pair and the reduced layouts of 64 and 32 rows
test-itr-all:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --workers $(ITR_WORKERS) \
	  --pairs "4,4;6,8;3,3;4,4,64;2,8,32"

lint-itr:
	verilator --lint-only -Wall -Irtl/include -Irtl/tables --top-module sx_itr \
	  dv/units/itr/itr_lint.vlt \
	  $(ITR_RTL) $(ITR_BDC)
	slang -Irtl/include -Irtl/tables --top sx_itr $(ITR_RTL) $(ITR_BDC)

# Every ITERATIONS x DEC_ENGINES pair in Verilator and Yosys
elab-itr:
	python3 dv/units/itr/elab_itr.py --build $(ITR_BUILD) \
	  $(if $(filter-out 0,$(ITR_WORKERS)),--workers $(ITR_WORKERS))

# Admission refusals and queue positions at BER 1e-3 for DEC_ENGINES 2 to 8,
# beside the rule with fixed reserves, at the sizes of sx_params.vh unless
# ITR_SIZING_SIZES overrides them (for example --xq 16 --fq 15 --xq-push 9
# --drain 64). Outside CI, about 3 minutes on 3 cores once the correction
# streams are cached in $(ITR_SIZING_DIR), and 3 more to decode them.
ITR_SIZING_DIR     ?= build/itr_sizing
ITR_SIZING_SF      ?= 20000
ITR_SIZING_SIZES   ?=
ITR_SIZING_ENGINES ?= 2,3,4,5,6,7,8

sizing-itr:
	python3 dv/units/itr/itr_sizing.py --superframes $(ITR_SIZING_SF) --fixed --hist \
	  --engines $(ITR_SIZING_ENGINES) $(ITR_SIZING_SIZES) --cache $(ITR_SIZING_DIR) --jobs 3

# First half-iterations drawn row by row from the cached superframes, saved
# in $(ITR_SIZING_DIR) for sizing-itr-check, about 80 minutes on 3 cores.
# Draws of another ITR_SIZING_DRAW_SEED are added to those of the same sizes.
ITR_SIZING_DRAWS     ?= 2000000
ITR_SIZING_DRAW_SEED ?= 2026

sizing-itr-tail:
	python3 dv/units/itr/itr_sizing.py --superframes $(ITR_SIZING_SF) --draws-only \
	  --engines $(ITR_SIZING_ENGINES) $(ITR_SIZING_SIZES) --draws $(ITR_SIZING_DRAWS) \
	  --draw-seed $(ITR_SIZING_DRAW_SEED) --cache $(ITR_SIZING_DIR) --jobs 3

# The same draws at DEC_ENGINES 8 with the earlier sizes (depths 16 and 15,
# 9 write slots), where the room checks refuse often enough to be counted,
# about 9 minutes on 3 cores
ITR_SIZING_OLD_DRAWS ?= 2000000

sizing-itr-tail-old:
	python3 dv/units/itr/itr_sizing.py --superframes $(ITR_SIZING_SF) --draws-only \
	  --engines 8 --xq 16 --fq 15 --xq-push 9 --drain 64 --draws $(ITR_SIZING_OLD_DRAWS) \
	  --draw-seed $(ITR_SIZING_DRAW_SEED) --cache $(ITR_SIZING_DIR) --jobs 3

# Expected refusals of the first half-iteration from the exact row
# distributions, at BER 1e-3, 5e-4 and 1e-4, about 4 minutes on 3 cores
sizing-itr-bound:
	python3 dv/units/itr/itr_bound.py --engines $(ITR_SIZING_ENGINES) $(ITR_SIZING_SIZES) \
	  --cache $(ITR_SIZING_DIR) --jobs 3

# The bound beside every set of draws saved by the two targets above, and at
# the earlier sizes, about 5 minutes on 3 cores
sizing-itr-check:
	python3 dv/units/itr/itr_bound.py --engines $(ITR_SIZING_ENGINES) $(ITR_SIZING_SIZES) \
	  --validate --superframes $(ITR_SIZING_SF) --cache $(ITR_SIZING_DIR) --jobs 3
