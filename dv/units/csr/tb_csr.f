-Irtl/include
rtl/sx_rst_sync.v
rtl/sx_csr_cnt.v
rtl/sx_csr.v
dv/checkers/sx_csr_chk.sv
dv/units/csr/tb_csr.sv
