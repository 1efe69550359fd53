[tasks]
prove

[options]
prove: mode prove
prove: depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. sx_itr.v sx_itr_sched.v sx_itr_map.v sx_itr_adm.v sx_itr_xq.v sx_itr_scan.v sx_bdc_cut.sv sx_itr_fv.sv --top sx_itr_fv
prep -top sx_itr_fv
memory_map
opt -fast

[files]
../rtl/sx_itr.v
../rtl/sx_itr_sched.v
../rtl/sx_itr_map.v
../rtl/sx_itr_adm.v
../rtl/sx_itr_xq.v
../rtl/sx_itr_scan.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
sx_bdc_cut.sv
sx_itr_fv.sv
