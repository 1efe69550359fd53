[tasks]
cross
own

[options]
mode prove
depth 3
timeout 1800

[engines]
smtbmc yices

[script]
cross: read_slang -D FORMAL -I. sx_itr.v sx_itr_sched.v sx_itr_map.v sx_itr_adm.v sx_itr_xq.v sx_itr_scan.v sx_bdc_cut.sv sx_itr_fv.sv --top sx_itr_fv
own: read_slang -D FORMAL -D SX_ITR_FV_OWN -I. sx_itr.v sx_itr_sched.v sx_itr_map.v sx_itr_adm.v sx_itr_xq.v sx_itr_scan.v sx_bdc_cut.sv sx_itr_fv.sv --top sx_itr_fv
setundef -undriven -anyseq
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
