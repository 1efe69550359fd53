[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 6
cover: mode cover
cover: depth 140
timeout 1200

[engines]
bmc: smtbmc --keep-going bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . sx_lif_dsk_track_ram.sv sx_lif_dsk.v sx_lif_dsk_frame_fv.sv --top sx_lif_dsk_frame_fv
prep -top sx_lif_dsk_frame_fv
flatten
setundef -undriven -anyseq
opt -fast

[files]
../rtl/include/sx_lif_params.vh
sx_lif_dsk_track_ram.sv
../rtl/sx_lif_dsk.v
sx_lif_dsk_frame_fv.sv
