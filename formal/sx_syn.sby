[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. sx_ram_2p.v sx_syn_lane.v sx_syn.v sx_syn_fv.sv --top sx_syn_fv
prep -top sx_syn_fv

[files]
../rtl/sx_ram_2p.v
../rtl/sx_syn_lane.v
../rtl/sx_syn.v
../rtl/include/sx_geom.vh
../rtl/tables/sx_syn_tables.vh
sx_syn_fv.sv
