# =============================================================================
# units.sh : source lists of the synthesis units
# =============================================================================
# Sourced by syn/synth_all.sh and syn/gate_netlist.sh with root set.

declare -A sx_unit_files=(
  [sx_bdc]="rtl/sx_bdc.v rtl/sx_bdc_loc.v rtl/sx_bdc_pos.v"
  [sx_ilv]="rtl/sx_ilv.v rtl/sx_ilv_wr.v rtl/sx_ilv_rd.v rtl/sx_ilv_store.v rtl/sx_ram_2p.v"
  [sx_syn]="rtl/sx_syn.v rtl/sx_syn_lane.v rtl/sx_ram_2p.v"
  [sx_itr]="$(ls "$root"/rtl/sx_itr*.v | sed "s|$root/||" | tr '\n' ' ') rtl/sx_bdc.v rtl/sx_bdc_loc.v rtl/sx_bdc_pos.v"
  [sx_dat]="$(ls "$root"/rtl/sx_dat*.v | sed "s|$root/||" | tr '\n' ' ') rtl/sx_ram_sp.v rtl/sx_ram_2p.v"
  [sx_enc]="$(ls "$root"/rtl/sx_enc*.v "$root"/rtl/sx_ilv*.v "$root"/rtl/sx_syn*.v | sed "s|$root/||" | tr '\n' ' ') rtl/sx_dat_dly.v rtl/sx_ram_sp.v rtl/sx_ram_2p.v"
  [sx_aln_rx]="rtl/sx_aln_rx.v rtl/sx_ram_2p.v"
  [sx_aln_tx]="rtl/sx_aln_tx.v"
  [sx_csr]="rtl/sx_csr.v rtl/sx_csr_cnt.v"
)

# Units instantiated by sx_top and its glue
sx_top_units="sx_csr sx_aln_rx sx_aln_tx sx_enc sx_ilv sx_syn sx_itr sx_dat"
