-Irtl/include
rtl/sx_ram_2p.v
dv/ram_models/fakeregfile_32x46.v
dv/ram_models/fakeregfile_64x64.v
dv/ram_models/fakeregfile_128x64.v
rtl/sx_aln_rx.v
rtl/sx_aln_tx.v
dv/checkers/sx_aln_chk.sv
dv/units/aln/tb_aln.sv
