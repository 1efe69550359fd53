[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 6
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. sx_ram_2p.v fakeregfile_128x64.v sx_aln_rx.v sx_aln_rx_fv.sv --top sx_aln_rx_fv
setundef -undriven -anyseq
hierarchy -top sx_aln_rx_fv
proc
flatten
setattr -unset keep
setattr -mod -unset keep
opt_clean -purge
prep -top sx_aln_rx_fv

[files]
../rtl/sx_ram_2p.v
../rtl/sx_aln_rx.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
../dv/ram_models/fakeregfile_128x64.v
sx_aln_rx_fv.sv
