# =============================================================================
# bdc_smoke.mk : sx_bdc smoke test against galois vectors
# =============================================================================

.PHONY: test-bdc-smoke

test-bdc-smoke: rtl/tables/sx_gf_tables.vh
	bash dv/units/bdc_smoke/run.sh
