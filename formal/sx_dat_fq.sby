[tasks]
prove prove_task
lanes15 prove_task
engines2 prove_task
cover

[options]
prove_task: mode prove
prove_task: depth 2
cover: mode cover
cover: depth 16
timeout 2400

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -I. sx_dat_fq.v sx_dat_bank.v sx_ram_sp.v sx_dat_fq_fv.sv --top sx_dat_fq_fv -G NF=8 -G DEC_ENGINES=4
engines2: read_slang -D FORMAL -I. sx_dat_fq.v sx_dat_bank.v sx_ram_sp.v sx_dat_fq_fv.sv --top sx_dat_fq_fv -G NF=6 -G DEC_ENGINES=2
lanes15: read_slang -D FORMAL -I. sx_dat_fq.v sx_dat_bank.v sx_ram_sp.v sx_dat_fq_fv.sv --top sx_dat_fq_fv -G NF=15 -G DEC_ENGINES=5
cover: read_slang -D FORMAL -I. sx_dat_fq.v sx_dat_bank.v sx_ram_sp.v sx_dat_fq_fv.sv --top sx_dat_fq_fv -G NF=15 -G DEC_ENGINES=5
prep -top sx_dat_fq_fv
memory_map
opt -fast

[files]
../rtl/sx_dat_fq.v
../rtl/sx_dat_bank.v
../rtl/sx_ram_sp.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
sx_dat_fq_fv.sv
