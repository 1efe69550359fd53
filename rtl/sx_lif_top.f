// Sardonyx-FEC line interface RTL, top sx_lif_top
rtl/sx_lif_top.v
rtl/sx_rst_sync.v
rtl/sx_sync.v
rtl/sx_lif_afifo.v
rtl/sx_lif_rxq.v
rtl/sx_lif_lane.v
rtl/sx_lif_lane_srch.v
rtl/sx_lif_dsk.v
rtl/sx_lif_rxm.v
rtl/sx_lif_tx.v
rtl/sx_lif_tx_req.v
rtl/sx_lif_tx_frm.v
rtl/sx_lif_tx_lane.v
rtl/sx_lif_csr.v
rtl/sx_csr_cnt.v
rtl/sx_ram_2p.v
