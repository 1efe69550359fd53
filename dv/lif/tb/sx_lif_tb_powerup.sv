// =============================================================================
// sx_lif_tb_powerup.sv : power-up edge on the synchronized resets
// =============================================================================
`timescale 1ps / 1fs

// A reset synchronizer flop that starts at a random 0 never falls, so the
// flops it resets asynchronously keep their random values until their first
// clock edge. Each net is held high for the first picosecond, in place of
// the unknown value of a four-state start, so that its low level reaches
// them as a falling edge before the bench resets fall at 100 ps.

// -----------------------------------------------------------------------------
// Reset synchronizer outputs
// -----------------------------------------------------------------------------
module sx_lif_tb_powerup_sync;

  initial begin
    force sx_rst_sync.rst_sync_n = 1'b1;
    #1;
    release sx_rst_sync.rst_sync_n;
  end

endmodule

// -----------------------------------------------------------------------------
// Transmit FIFO core side and request counter
// -----------------------------------------------------------------------------
// This reset also follows the sx_sync level of tx_lane_rst_n, so it can start
// low while the core reset is still high.
module sx_lif_tb_powerup_tx;

  initial begin
    sx_lif_tb_pkg::powerup_bound = 1'b1;
    force sx_lif_tx.txq_core_rst_n = 1'b1;
    #1;
    release sx_lif_tx.txq_core_rst_n;
  end

endmodule

bind sx_rst_sync sx_lif_tb_powerup_sync u_sx_lif_tb_powerup_sync ();

bind sx_lif_tx sx_lif_tb_powerup_tx u_sx_lif_tb_powerup_tx ();
