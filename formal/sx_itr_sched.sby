[tasks]
rows32 prove_task
shipped prove_task

[options]
mode prove
depth 3
timeout 1200

[engines]
smtbmc bitwuzla

[script]
rows32: read_slang -D FORMAL -I. sx_itr_sched.v sx_itr_sched_contract.sv sx_itr_sched_fv.sv --top sx_itr_sched_fv -G ROWS=32 -G DEC_ENGINES=2 -G ITERATIONS=2
shipped: read_slang -D FORMAL -I. sx_itr_sched.v sx_itr_sched_contract.sv sx_itr_sched_fv.sv --top sx_itr_sched_fv -G ROWS=512 -G DEC_ENGINES=4 -G ITERATIONS=4
prep -top sx_itr_sched_fv

[files]
../rtl/sx_itr_sched.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
sx_itr_sched_contract.sv
sx_itr_sched_fv.sv
