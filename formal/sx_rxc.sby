[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 4800
bmc: skip 4790
prove: timeout 1200
bmc: timeout 3600

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc yices

[script]
prove: read_slang -D FORMAL -I. sx_ram_2p.v sx_ram_sp.v sx_ilv.v sx_ilv_wr.v sx_ilv_store.v sx_ilv_rd.v sx_syn.v sx_syn_lane.v sx_itr.v sx_itr_sched.v sx_itr_map.v sx_itr_adm.v sx_itr_xq.v sx_itr_scan.v sx_bdc_cut.sv sx_dat.v sx_dat_ptr.v sx_dat_fq.v sx_dat_bank.v sx_dat_dly_cut.sv sx_dat_dly_contract.sv fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v fakeram7_64x256.v sx_rxc.v sx_rxc_fv.sv --top sx_rxc_fv
bmc: read_slang -D FORMAL -D SX_RXC_FV_TAKE_FIRST -I. sx_ram_2p.v sx_ram_sp.v sx_ilv.v sx_ilv_wr.v sx_ilv_store.v sx_ilv_rd.v sx_syn.v sx_syn_lane.v sx_itr.v sx_itr_sched.v sx_itr_map.v sx_itr_adm.v sx_itr_xq.v sx_itr_scan.v sx_bdc_cut.sv sx_dat.v sx_dat_ptr.v sx_dat_fq.v sx_dat_bank.v sx_dat_dly_cut.sv sx_dat_dly_contract.sv fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v fakeram7_64x256.v sx_rxc.v sx_rxc_fv.sv --top sx_rxc_fv
setundef -undriven -anyseq
hierarchy -top sx_rxc_fv
proc
flatten
setattr -unset keep
setattr -mod -unset keep
opt_clean -purge
prep -top sx_rxc_fv
memory_map
opt -fast

[files]
../rtl/sx_ram_2p.v
../rtl/sx_ram_sp.v
../rtl/sx_ilv.v
../rtl/sx_ilv_wr.v
../rtl/sx_ilv_store.v
../rtl/sx_ilv_rd.v
../rtl/sx_syn.v
../rtl/sx_syn_lane.v
../rtl/sx_itr.v
../rtl/sx_itr_sched.v
../rtl/sx_itr_map.v
../rtl/sx_itr_adm.v
../rtl/sx_itr_xq.v
../rtl/sx_itr_scan.v
../rtl/sx_dat.v
../rtl/sx_dat_ptr.v
../rtl/sx_dat_fq.v
../rtl/sx_dat_bank.v
../rtl/sx_rxc.v
../dv/ram_models/fakeregfile_32x46.v
../dv/ram_models/fakeregfile_64x64.v
../dv/ram_models/fakeregfile_128x64.v
../dv/ram_models/fakeram7_64x256.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
../rtl/include/sx_field.vh
../rtl/tables/sx_syn_tables.vh
sx_bdc_cut.sv
sx_dat_dly_cut.sv
sx_dat_dly_contract.sv
sx_rxc_fv.sv
