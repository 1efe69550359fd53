+incdir+rtl/include
rtl/sx_rst_sync.v
rtl/sx_ram_2p.v
dv/ram_models/fakeregfile_32x46.v
dv/ram_models/fakeregfile_64x64.v
dv/ram_models/fakeregfile_128x64.v
rtl/sx_aln_rx.v
rtl/sx_aln_tx.v
rtl/sx_csr_cnt.v
rtl/sx_csr.v
dv/units/aln/tb_aln_xprop.v
