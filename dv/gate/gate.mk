# =============================================================================
# gate.mk : gate-level simulation of the linked sx_top netlist
# =============================================================================

GATE_ROOT      ?= .
GATE_ALL_UNITS := sx_csr sx_aln_rx sx_aln_tx sx_enc sx_ilv sx_syn sx_itr sx_dat

# Units taken from their netlists. The others stay RTL, which is meant for
# bringing the flow up on a small unit and for runs that must fit in memory.
GATE_UNITS     ?= $(GATE_ALL_UNITS)

# Icarus groups that each fit in GATE_MEM, with the glue in every group
GATE_GROUPS    ?= sx_csr+sx_aln_rx+sx_aln_tx sx_itr+sx_syn sx_enc sx_ilv+sx_dat

.PHONY: gate gate-netlist gate-sim gate-xprop gate-xprop-groups gate-xprop-rtl
.PHONY: gate-lif-sim gate-lif-xprop gate-lif-xprop-rtl

gate-netlist:
	bash $(GATE_ROOT)/syn/gate_netlist.sh

gate-sim: gate-netlist
	bash $(GATE_ROOT)/scripts/gate_sim.sh $(GATE_UNITS)

gate-xprop: gate-netlist
	bash $(GATE_ROOT)/scripts/gate_xprop.sh $(GATE_UNITS)

gate-xprop-groups: gate-netlist
	@fail=0; for group in $(GATE_GROUPS); do \
	  bash $(GATE_ROOT)/scripts/gate_xprop.sh $$(echo $$group | tr '+' ' ') || fail=1; \
	done; exit $$fail

# The same bench on the RTL, as a reference for the netlist runs
gate-xprop-rtl:
	@mkdir -p $(GATE_ROOT)/build/gate/xprop_rtl
	iverilog -g2005 -I$(GATE_ROOT)/rtl/include -I$(GATE_ROOT)/rtl/tables \
	  -o $(GATE_ROOT)/build/gate/xprop_rtl/tb.vvp $(RTL_FILES) $(RAM_MODELS) \
	  $(GATE_ROOT)/dv/gate/sx_gate_xprop_tb.v
	vvp -n $(GATE_ROOT)/build/gate/xprop_rtl/tb.vvp | tee $(GATE_ROOT)/build/gate/xprop_rtl/run.log
	@grep -q '^1 passed, 0 failed' $(GATE_ROOT)/build/gate/xprop_rtl/run.log

# One step at a time, so that no two heavy steps share the machine
gate:
	$(MAKE) --no-print-directory gate-netlist
	$(MAKE) --no-print-directory gate-xprop
	$(MAKE) --no-print-directory gate-sim

# -----------------------------------------------------------------------------
# Line interface
# -----------------------------------------------------------------------------
# Both run on the flat netlist of make synth-lif and fail when it is older
# than the RTL. GATE_LIF_TEST names the test-lif case (loop by default).
gate-lif-sim:
	bash $(GATE_ROOT)/dv/gate/gate_lif.sh sim

gate-lif-xprop:
	bash $(GATE_ROOT)/dv/gate/gate_lif.sh xprop

gate-lif-xprop-rtl:
	@mkdir -p $(GATE_ROOT)/build/gate/lif_xprop_rtl
	iverilog -g2005 -I$(GATE_ROOT)/rtl/include -I$(GATE_ROOT)/rtl/tables \
	  -o $(GATE_ROOT)/build/gate/lif_xprop_rtl/tb.vvp $(LIF_RTL) $(RAM_MODELS) \
	  $(GATE_ROOT)/dv/gate/sx_lif_gate_xprop_tb.v
	vvp -n $(GATE_ROOT)/build/gate/lif_xprop_rtl/tb.vvp | tee $(GATE_ROOT)/build/gate/lif_xprop_rtl/run.log
	@grep -q '^1 passed, 0 failed' $(GATE_ROOT)/build/gate/lif_xprop_rtl/run.log
