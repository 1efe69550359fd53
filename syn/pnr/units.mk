# =============================================================================
# units.mk : layout units, file lists and floorplan settings
# =============================================================================
# Each unit names its top module, its files below rtl/, its top parameters
# and its core utilization in percent. ROM_BITS raises the synthesis limit
# on inferred read-only memories. BUFFER_PERCENT raises the buffer limit
# of timing repair from the default of 20 % of the instance count, and
# HOLD_MARGIN sets a positive hold repair target in ps. SDC names a
# constraint file in syn/pnr other than sx.sdc, and HALO a macro halo other
# than 2 by 2 um. MEM is the peak memory of the layout in GB, which
# syn/pnr/run.sh uses to choose how many layouts run at once.

# -----------------------------------------------------------------------------
# Layout units of sx_top
# -----------------------------------------------------------------------------
# sx_top is above the size of a whole layout. sx_aln_rx, sx_aln_tx and
# sx_csr are laid out whole, and the other units as their leaves, with each
# parameter variant that sx_top instantiates.
SX_TOP_UNITS := sx_aln_rx sx_aln_tx sx_csr \
                sx_ilv_wr sx_ilv_wr_tx sx_ilv_rd sx_ilv_rd_tx sx_ilv_store \
                sx_syn_lane sx_syn_lane_slp sx_syn_lane_enc sx_syn_lane_enc_slp \
                sx_itr_scan sx_itr_map sx_itr_adm sx_itr_xq sx_itr_sched \
                sx_bdc_loc sx_bdc_pos \
                sx_dat_ptr sx_dat_fq sx_dat_bank sx_dat_dly \
                sx_enc_mux sx_enc_par sx_enc_buf sx_enc_solve

# -----------------------------------------------------------------------------
# Whole units
# -----------------------------------------------------------------------------
# Input hold at the data ports fell below zero after extraction
sx_aln_tx_TOP            := sx_aln_tx
sx_aln_tx_FILES          := sx_aln_tx.v
sx_aln_tx_UTIL           := 40
sx_aln_tx_MEM            := 2
sx_aln_tx_HOLD_MARGIN    := 20
sx_aln_tx_BUFFER_PERCENT := 100

# sx_csr and sx_aln_rx took the hold target of sx_aln_tx before their first
# run with the clock uncertainties, because three units missed hold at their
# data input ports without it
sx_csr_TOP            := sx_csr
sx_csr_FILES          := sx_csr.v sx_csr_cnt.v
sx_csr_UTIL           := 40
sx_csr_MEM            := 2
sx_csr_HOLD_MARGIN    := 20
sx_csr_BUFFER_PERCENT := 100

sx_aln_rx_TOP            := sx_aln_rx
sx_aln_rx_FILES          := sx_aln_rx.v sx_ram_2p.v
sx_aln_rx_UTIL           := 35
sx_aln_rx_MEM            := 6
sx_aln_rx_HOLD_MARGIN    := 20
sx_aln_rx_BUFFER_PERCENT := 100

# Receive interleaver, as instantiated in sx_rxc. Hold repair at the data
# pins of its 64 register files needs more buffers than the default limit.
# Global routing left overflow at the read data pins of the register files
# at 30 %, so the core is sized for 20 %.
sx_ilv_TOP            := sx_ilv
sx_ilv_FILES          := sx_ilv.v sx_ilv_wr.v sx_ilv_rd.v sx_ilv_store.v sx_ram_2p.v
sx_ilv_PARAMS         := TX 0
sx_ilv_UTIL           := 20
sx_ilv_MEM            := 8
sx_ilv_BUFFER_PERCENT := 100

# -----------------------------------------------------------------------------
# Leaves of the large units
# -----------------------------------------------------------------------------
sx_itr_scan_TOP   := sx_itr_scan
sx_itr_scan_FILES := sx_itr_scan.v
sx_itr_scan_UTIL  := 15
sx_itr_scan_MEM   := 2

sx_itr_map_TOP    := sx_itr_map
sx_itr_map_FILES  := sx_itr_map.v
sx_itr_map_UTIL   := 40
sx_itr_map_MEM    := 2

# The admission leaves take the hold target of sx_aln_tx before their first
# run with the clock uncertainties, because there is no time for a second.
# Their defaults are the values that sx_itr passes at DEC_ENGINES 4.
sx_itr_adm_TOP            := sx_itr_adm
sx_itr_adm_FILES          := sx_itr_adm.v
sx_itr_adm_UTIL           := 40
sx_itr_adm_MEM            := 6
sx_itr_adm_HOLD_MARGIN    := 20
sx_itr_adm_BUFFER_PERCENT := 100

# At 40 % the FIFO of ten write slots and 18 entries still had 3,244
# routing violations after 78 minutes, so the core is sized for 25 %.
sx_itr_xq_TOP            := sx_itr_xq
sx_itr_xq_FILES          := sx_itr_xq.v
sx_itr_xq_UTIL           := 25
sx_itr_xq_MEM            := 9
sx_itr_xq_HOLD_MARGIN    := 20
sx_itr_xq_BUFFER_PERCENT := 100

sx_itr_sched_TOP   := sx_itr_sched
sx_itr_sched_FILES := sx_itr_sched.v
sx_itr_sched_UTIL  := 40
sx_itr_sched_MEM   := 2

# The GF tables of the decoder map to dense logic with many pins per cell.
# At 35 % the first detailed-routing pass of sx_bdc_loc ran past 9,000
# violations, so both leaves are given more room.
sx_bdc_loc_TOP      := sx_bdc_loc
sx_bdc_loc_FILES    := sx_bdc_loc.v
sx_bdc_loc_UTIL     := 25
sx_bdc_loc_MEM      := 10
sx_bdc_loc_ROM_BITS := 32768

sx_bdc_pos_TOP      := sx_bdc_pos
sx_bdc_pos_FILES    := sx_bdc_pos.v
sx_bdc_pos_UTIL     := 30
sx_bdc_pos_MEM      := 9
sx_bdc_pos_ROM_BITS := 32768

sx_dat_ptr_TOP    := sx_dat_ptr
sx_dat_ptr_FILES  := sx_dat_ptr.v
sx_dat_ptr_UTIL   := 40
sx_dat_ptr_MEM    := 2

sx_dat_fq_TOP     := sx_dat_fq
sx_dat_fq_FILES   := sx_dat_fq.v
sx_dat_fq_UTIL    := 40
sx_dat_fq_MEM     := 5

sx_dat_bank_TOP   := sx_dat_bank
sx_dat_bank_FILES := sx_dat_bank.v sx_ram_sp.v
sx_dat_bank_UTIL  := 30
sx_dat_bank_MEM   := 3

sx_dat_dly_TOP    := sx_dat_dly
sx_dat_dly_FILES  := sx_dat_dly.v sx_ram_2p.v
sx_dat_dly_UTIL   := 30
sx_dat_dly_MEM    := 2

sx_syn_lane_TOP   := sx_syn_lane
sx_syn_lane_FILES := sx_syn_lane.v sx_ram_2p.v
sx_syn_lane_UTIL  := 35
sx_syn_lane_MEM   := 2
sx_syn_lane_HOLD_MARGIN := 20
sx_syn_lane_BUFFER_PERCENT := 100

# The other three lane variants that sx_syn instantiates: decoder slope
# lanes, and the horizontal and slope lanes of the encoder's remainders
sx_syn_lane_slp_TOP            := sx_syn_lane
sx_syn_lane_slp_FILES          := sx_syn_lane.v sx_ram_2p.v
sx_syn_lane_slp_PARAMS         := MODE 0 CODE 1 DEPTH 32 ADDR_W 5
sx_syn_lane_slp_UTIL           := 35
sx_syn_lane_slp_MEM            := 3
sx_syn_lane_slp_HOLD_MARGIN    := 20
sx_syn_lane_slp_BUFFER_PERCENT := 100

sx_syn_lane_enc_TOP            := sx_syn_lane
sx_syn_lane_enc_FILES          := sx_syn_lane.v sx_ram_2p.v
sx_syn_lane_enc_PARAMS         := MODE 1 CODE 0 DEPTH 32 ADDR_W 5
sx_syn_lane_enc_UTIL           := 35
sx_syn_lane_enc_MEM            := 2
sx_syn_lane_enc_HOLD_MARGIN    := 20
sx_syn_lane_enc_BUFFER_PERCENT := 100

sx_syn_lane_enc_slp_TOP            := sx_syn_lane
sx_syn_lane_enc_slp_FILES          := sx_syn_lane.v sx_ram_2p.v
sx_syn_lane_enc_slp_PARAMS         := MODE 1 CODE 1 DEPTH 32 ADDR_W 5
sx_syn_lane_enc_slp_UTIL           := 35
sx_syn_lane_enc_slp_MEM            := 2
sx_syn_lane_enc_slp_HOLD_MARGIN    := 20
sx_syn_lane_enc_slp_BUFFER_PERCENT := 100

# Hold repair at the data pins of its 32 register files needs more buffers
# than the default limit (RSZ-0060 after 1,473 buffers). With that limit
# raised, input hold at the write address ports still fell to -10.3 ps
# after extraction.
sx_ilv_store_TOP            := sx_ilv_store
sx_ilv_store_FILES          := sx_ilv_store.v sx_ram_2p.v
sx_ilv_store_UTIL           := 30
sx_ilv_store_MEM            := 8
sx_ilv_store_HOLD_MARGIN    := 20
sx_ilv_store_BUFFER_PERCENT := 100

# Input hold at the data ports fell below zero after extraction
sx_ilv_wr_TOP            := sx_ilv_wr
sx_ilv_wr_FILES          := sx_ilv_wr.v
sx_ilv_wr_UTIL           := 40
sx_ilv_wr_MEM            := 3
sx_ilv_wr_HOLD_MARGIN    := 20
sx_ilv_wr_BUFFER_PERCENT := 100

sx_ilv_rd_TOP     := sx_ilv_rd
sx_ilv_rd_FILES   := sx_ilv_rd.v
sx_ilv_rd_UTIL    := 40
sx_ilv_rd_MEM     := 7

# Encoder instances of the interleaver leaves (TX 1), without the FEC words
sx_ilv_wr_tx_TOP            := sx_ilv_wr
sx_ilv_wr_tx_FILES          := sx_ilv_wr.v
sx_ilv_wr_tx_PARAMS         := TX 1
sx_ilv_wr_tx_UTIL           := 40
sx_ilv_wr_tx_MEM            := 3
sx_ilv_wr_tx_HOLD_MARGIN    := 20
sx_ilv_wr_tx_BUFFER_PERCENT := 100

sx_ilv_rd_tx_TOP     := sx_ilv_rd
sx_ilv_rd_tx_FILES   := sx_ilv_rd.v
sx_ilv_rd_tx_PARAMS  := TX 1
sx_ilv_rd_tx_UTIL    := 40
sx_ilv_rd_tx_MEM     := 7

sx_enc_mux_TOP    := sx_enc_mux
sx_enc_mux_FILES  := sx_enc_mux.v
sx_enc_mux_UTIL   := 40
sx_enc_mux_MEM    := 3

# The 48 register files bring about 150 pins each out on M4 along one
# edge. With a 2 um halo, detailed routing still had 2,434 violations in
# its second pass, so the macros are set 5 um apart horizontally for the
# wires to turn. Hold repair at their data pins then stopped at the default
# buffer limit (RSZ-0060 after 3,691 buffers).
sx_enc_par_TOP            := sx_enc_par
sx_enc_par_FILES          := sx_enc_par.v sx_ram_2p.v
sx_enc_par_UTIL           := 25
sx_enc_par_MEM            := 12
sx_enc_par_HALO           := 5 2
sx_enc_par_HOLD_MARGIN    := 20
sx_enc_par_BUFFER_PERCENT := 100

sx_enc_buf_TOP    := sx_enc_buf
sx_enc_buf_FILES  := sx_enc_buf.v sx_dat_dly.v sx_ram_sp.v sx_ram_2p.v
sx_enc_buf_UTIL   := 20
sx_enc_buf_MEM    := 8

# WC hold at 533 MHz ended at -0.2 ps after extraction without the target
sx_enc_solve_TOP            := sx_enc_solve
sx_enc_solve_FILES          := sx_enc_solve.v
sx_enc_solve_UTIL           := 40
sx_enc_solve_MEM            := 9
sx_enc_solve_HOLD_MARGIN    := 20
sx_enc_solve_BUFFER_PERCENT := 100

# -----------------------------------------------------------------------------
# Line interface units
# -----------------------------------------------------------------------------
# sx_lif_top is above the size of a whole layout, so its units are laid out
# alone with sx_lif.sdc, which creates the clocks of the ports each unit has.
# The name lif stands for all six in PNR_UNITS and in check.py.
SX_LIF_UNITS := sx_lif_rxq sx_lif_lane sx_lif_dsk sx_lif_rxm sx_lif_tx sx_lif_csr

sx_lif_rxq_TOP    := sx_lif_rxq
sx_lif_rxq_FILES  := sx_lif_rxq.v sx_lif_afifo.v sx_sync.v
sx_lif_rxq_SDC    := sx_lif.sdc
sx_lif_rxq_UTIL   := 40
sx_lif_rxq_MEM    := 4

sx_lif_lane_TOP   := sx_lif_lane
sx_lif_lane_FILES := sx_lif_lane.v sx_lif_lane_srch.v
sx_lif_lane_SDC   := sx_lif.sdc
sx_lif_lane_UTIL  := 40
sx_lif_lane_MEM   := 3

sx_lif_dsk_TOP    := sx_lif_dsk
sx_lif_dsk_FILES  := sx_lif_dsk.v sx_ram_2p.v
sx_lif_dsk_SDC    := sx_lif.sdc
sx_lif_dsk_UTIL   := 20
sx_lif_dsk_MEM    := 4
sx_lif_dsk_HOLD_MARGIN := 20
sx_lif_dsk_BUFFER_PERCENT := 100

# Input hold at the data ports fell below zero after extraction
sx_lif_rxm_TOP            := sx_lif_rxm
sx_lif_rxm_FILES          := sx_lif_rxm.v
sx_lif_rxm_SDC            := sx_lif.sdc
sx_lif_rxm_UTIL           := 40
sx_lif_rxm_MEM            := 4
sx_lif_rxm_HOLD_MARGIN    := 20
sx_lif_rxm_BUFFER_PERCENT := 100

sx_lif_tx_TOP     := sx_lif_tx
sx_lif_tx_FILES   := sx_lif_tx.v sx_lif_afifo.v sx_lif_tx_frm.v sx_lif_tx_lane.v sx_lif_tx_req.v \
                     sx_sync.v
sx_lif_tx_SDC     := sx_lif.sdc
sx_lif_tx_UTIL    := 40
sx_lif_tx_MEM     := 11

sx_lif_csr_TOP    := sx_lif_csr
sx_lif_csr_FILES  := sx_lif_csr.v sx_csr_cnt.v
sx_lif_csr_SDC    := sx_lif.sdc
sx_lif_csr_UTIL   := 40
sx_lif_csr_MEM    := 4
