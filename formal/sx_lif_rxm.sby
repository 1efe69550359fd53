[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 12
timeout 1200

[engines]
bmc: smtbmc --keep-going bitwuzla
~bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . sx_lif_rxm.v sx_lif_rxm_fv.sv --top sx_lif_rxm_fv
prep -top sx_lif_rxm_fv
flatten
opt -fast

[files]
../rtl/include/sx_lif_params.vh
../rtl/tables/sx_lif_scr.vh
../rtl/sx_lif_rxm.v
sx_lif_rxm_fv.sv
