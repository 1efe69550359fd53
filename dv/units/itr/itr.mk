# =============================================================================
# itr.mk : sx_itr unit tests, lint, elaboration sweep and sizing
# =============================================================================

ITR_BUILD := build/itr
ITR_JOBS  ?= 8
ITR_PAIRS ?= 4,4;6,8
ITR_RTL   := rtl/sx_itr.v rtl/sx_itr_sched.v rtl/sx_itr_map.v rtl/sx_itr_adm.v rtl/sx_itr_xq.v \
             rtl/sx_itr_scan.v
ITR_BDC   := rtl/sx_bdc.v rtl/sx_bdc_loc.v rtl/sx_bdc_pos.v

.PHONY: test-itr test-itr-all build-itr lint-itr elab-itr sizing-itr sizing-itr-tail

# Pairs 4x4 and 6x8, about two minutes on 8 cores
test-itr:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --pairs "$(ITR_PAIRS)"

build-itr:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --build-only

# Adds the 3x3 pair and the reduced layouts of 64 and 32 rows
test-itr-all:
	python3 dv/units/itr/run_itr.py --build $(ITR_BUILD) --jobs $(ITR_JOBS) --pairs "4,4;6,8;3,3;4,4,64;2,8,32"

lint-itr:
	verilator --lint-only -Wall -Irtl/include -Irtl/tables --top-module sx_itr \
	  dv/units/itr/itr_lint.vlt \
	  $(ITR_RTL) $(ITR_BDC)
	slang -Irtl/include -Irtl/tables --top sx_itr $(ITR_RTL) $(ITR_BDC)

# Every ITERATIONS x DEC_ENGINES pair in Verilator and Yosys
elab-itr:
	python3 dv/units/itr/elab_itr.py

# Admission refusals and queue positions at BER 1e-3 for DEC_ENGINES 2 to 8,
# beside the rule with fixed reserves. Outside CI, about 4.5 minutes on 3
# cores, 3.5 once the correction streams are cached in $(ITR_BUILD)/sizing.
# Write slots per engine count are the analytic choice unless ITR_SIZING_PUSH
# lists them.
ITR_SIZING_SF   ?= 20000
ITR_SIZING_PUSH ?=

sizing-itr:
	python3 dv/units/itr/itr_sizing.py --superframes $(ITR_SIZING_SF) --xq 16 --fq 15 --fixed --hist \
	  --xq-push "$(ITR_SIZING_PUSH)" --cache $(ITR_BUILD)/sizing --jobs 3

# Queue position tails at DEC_ENGINES 8 from first half-iterations drawn row
# by row from the cached superframes, about 35 minutes on 3 cores
ITR_SIZING_DRAWS ?= 8000000

sizing-itr-tail:
	python3 dv/units/itr/itr_sizing.py --superframes $(ITR_SIZING_SF) --engines 8 --xq 16 --fq 15 \
	  --xq-push "$(ITR_SIZING_PUSH)" --draws $(ITR_SIZING_DRAWS) --cache $(ITR_BUILD)/sizing --jobs 3
