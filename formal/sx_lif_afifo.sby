[tasks]
prove prove_task
depth8 prove_task
depth16 prove_task
slices prove_task
tx prove_task
tx16 prove_task
bmc
cover
cover_tx

[options]
prove_task: mode prove
prove_task: depth 4
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40
cover_tx: mode cover
cover_tx: depth 40
multiclock on
timeout 1200

[engines]
bmc: smtbmc --keep-going bitwuzla
~bmc: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=2 -G ADDR_W=2
depth8: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=3 -G ADDR_W=3
depth16: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=2 -G ADDR_W=4
slices: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=66 -G ADDR_W=2
tx: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=2 -G ADDR_W=2 -G LANE_SIDE=1
tx16: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=2 -G ADDR_W=4 -G LANE_SIDE=1
cover_tx: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=2 -G ADDR_W=2 -G LANE_SIDE=1
bmc: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=2 -G ADDR_W=2
cover: read_slang -D FORMAL -I . sx_sync.v sx_lif_afifo.v sx_lif_afifo_fv.sv --top sx_lif_afifo_fv -G WIDTH=2 -G ADDR_W=2
prep -top sx_lif_afifo_fv

[files]
../rtl/include/sx_lif_params.vh
../rtl/sx_sync.v
../rtl/sx_lif_afifo.v
sx_lif_afifo_fv.sv
