// Sardonyx-FEC shipped RTL, top sx_top
rtl/sx_top.v
rtl/sx_rst_sync.v
rtl/sx_csr.v
rtl/sx_csr_cnt.v
rtl/sx_aln_rx.v
rtl/sx_aln_tx.v
rtl/sx_rxc.v
rtl/sx_ilv.v
rtl/sx_ilv_wr.v
rtl/sx_ilv_rd.v
rtl/sx_ilv_store.v
rtl/sx_syn.v
rtl/sx_syn_lane.v
rtl/sx_itr.v
rtl/sx_itr_sched.v
rtl/sx_itr_map.v
rtl/sx_itr_adm.v
rtl/sx_itr_xq.v
rtl/sx_itr_scan.v
rtl/sx_bdc.v
rtl/sx_bdc_loc.v
rtl/sx_bdc_pos.v
rtl/sx_dat.v
rtl/sx_dat_ptr.v
rtl/sx_dat_dly.v
rtl/sx_dat_fq.v
rtl/sx_dat_bank.v
rtl/sx_enc.v
rtl/sx_enc_solve.v
rtl/sx_enc_par.v
rtl/sx_enc_buf.v
rtl/sx_enc_mux.v
rtl/sx_ram_sp.v
rtl/sx_ram_2p.v
