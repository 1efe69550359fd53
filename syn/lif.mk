# =============================================================================
# lif.mk : line interface synthesis and timing
# =============================================================================

.PHONY: synth-lif

synth-lif:
	nice bash syn/lif.sh
