[tasks]
g4_trim0 prove_task
g4_trim1 prove_task
g4_trim2 prove_task
g4_trim3_words3 prove_task
g16_trim8 prove_task
cover

[options]
prove_task: mode prove
cover: mode cover
cover: depth 24
timeout 1200

[engines]
prove_task: abc pdr
cover: smtbmc bitwuzla

[script]
g4_trim0: read_slang -D FORMAL sx_ram_2p.v sx_dat_dly.v sx_dat_dly_contract.sv sx_dat_dly_fv.sv --top sx_dat_dly_fv -G WIDTH=3 -G GROUP=4 -G DELAY=13
g4_trim1: read_slang -D FORMAL sx_ram_2p.v sx_dat_dly.v sx_dat_dly_contract.sv sx_dat_dly_fv.sv --top sx_dat_dly_fv -G WIDTH=3 -G GROUP=4 -G DELAY=14
g4_trim2: read_slang -D FORMAL sx_ram_2p.v sx_dat_dly.v sx_dat_dly_contract.sv sx_dat_dly_fv.sv --top sx_dat_dly_fv -G WIDTH=3 -G GROUP=4 -G DELAY=15
g4_trim3_words3: read_slang -D FORMAL sx_ram_2p.v sx_dat_dly.v sx_dat_dly_contract.sv sx_dat_dly_fv.sv --top sx_dat_dly_fv -G WIDTH=3 -G GROUP=4 -G DELAY=20
g16_trim8: read_slang -D FORMAL -D SX_DAT_DLY_FV_DELAY_ONLY sx_ram_2p.v sx_dat_dly.v sx_dat_dly_contract.sv sx_dat_dly_fv.sv --top sx_dat_dly_fv -G WIDTH=1 -G GROUP=16 -G DELAY=57
cover: read_slang -D FORMAL sx_ram_2p.v sx_dat_dly.v sx_dat_dly_contract.sv sx_dat_dly_fv.sv --top sx_dat_dly_fv -G WIDTH=3 -G GROUP=4 -G DELAY=20
prep -top sx_dat_dly_fv
flatten
memory_map -formal
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
../rtl/sx_ram_2p.v
../rtl/sx_dat_dly.v
sx_dat_dly_contract.sv
sx_dat_dly_fv.sv
