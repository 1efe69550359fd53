[tasks]
prove prove_task
lanes12 prove_task
engines2 prove_task
width41 prove_task
cover

[options]
prove_task: mode prove
prove_task: depth 4
cover: mode cover
cover: depth 12
timeout 1200

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -I. sx_itr_xq.v sx_itr_xq_contract.sv sx_itr_xq_fv.sv --top sx_itr_xq_fv -G LANES=10
cover: read_slang -D FORMAL -I. sx_itr_xq.v sx_itr_xq_contract.sv sx_itr_xq_fv.sv --top sx_itr_xq_fv -G LANES=10
engines2: read_slang -D FORMAL -I. sx_itr_xq.v sx_itr_xq_contract.sv sx_itr_xq_fv.sv --top sx_itr_xq_fv -G DEC_ENGINES=2 -G LANES=6
lanes12: read_slang -D FORMAL -I. sx_itr_xq.v sx_itr_xq_contract.sv sx_itr_xq_fv.sv --top sx_itr_xq_fv -G LANES=12
width41: read_slang -D FORMAL -I. sx_itr_xq.v sx_itr_xq_contract.sv sx_itr_xq_fv.sv --top sx_itr_xq_fv -G LANES=10 -G WIDTH=41
prep -top sx_itr_xq_fv
memory_map
opt -fast

[files]
../rtl/sx_itr_xq.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
sx_itr_xq_contract.sv
sx_itr_xq_fv.sv
