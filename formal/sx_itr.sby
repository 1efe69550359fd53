[tasks]
cross prove_task
own prove_task
bmc
cover

[options]
prove_task: mode prove
prove_task: depth 3
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 48
timeout 1800

[engines]
smtbmc bitwuzla

[script]
cross: read_slang -D FORMAL -D SX_ITR_FV_CROSS -I. sx_itr.v sx_itr_sched_contract.sv sx_itr_sched_cut.sv sx_itr_map.v sx_itr_adm.v sx_itr_xq_cut.sv sx_itr_xq_contract.sv sx_itr_scan.v sx_bdc_cut.sv sx_itr_fv.sv --top sx_itr_fv
own: read_slang -D FORMAL -D SX_ITR_FV_OWN -I. sx_itr.v sx_itr_sched_contract.sv sx_itr_sched_cut.sv sx_itr_map.v sx_itr_adm.v sx_itr_xq_cut.sv sx_itr_xq_contract.sv sx_itr_scan.v sx_bdc_cut.sv sx_itr_fv.sv --top sx_itr_fv
bmc: read_slang -D FORMAL -D SX_ITR_FV_OWN -D SX_ITR_FV_CROSS -D SX_ITR_FV_RUNNING -I. sx_itr.v sx_itr_sched_contract.sv sx_itr_sched_cut.sv sx_itr_map.v sx_itr_adm.v sx_itr_xq_cut.sv sx_itr_xq_contract.sv sx_itr_scan.v sx_bdc_cut.sv sx_itr_fv.sv --top sx_itr_fv
cover: read_slang -D FORMAL -D SX_ITR_FV_OWN -D SX_ITR_FV_CROSS -I. sx_itr.v sx_itr_sched_contract.sv sx_itr_sched_cut.sv sx_itr_map.v sx_itr_adm.v sx_itr_xq_cut.sv sx_itr_xq_contract.sv sx_itr_scan.v sx_bdc_cut.sv sx_itr_fv.sv --top sx_itr_fv
setundef -undriven -anyseq
prep -top sx_itr_fv
memory_map
opt -fast

[files]
../rtl/sx_itr.v
../rtl/sx_itr_map.v
../rtl/sx_itr_adm.v
../rtl/sx_itr_scan.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
sx_itr_sched_contract.sv
sx_itr_sched_cut.sv
sx_itr_xq_cut.sv
sx_itr_xq_contract.sv
sx_bdc_cut.sv
sx_itr_fv.sv
