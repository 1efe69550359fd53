[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24
timeout 1200

[engines]
bmc: smtbmc --keep-going bitwuzla
~bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . sx_lif_lane_srch_cut.sv sx_lif_lane.v sx_lif_lane_fv.sv --top sx_lif_lane_fv
prep -top sx_lif_lane_fv
flatten
setundef -undriven -anyseq
opt -fast

[files]
../rtl/include/sx_lif_params.vh
sx_lif_lane_srch_cut.sv
../rtl/sx_lif_lane.v
sx_lif_lane_fv.sv
