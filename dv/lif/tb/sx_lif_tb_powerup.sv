// =============================================================================
// sx_lif_tb_powerup.sv : power-up edge on the transmit FIFO core reset
// =============================================================================
`timescale 1ps / 1fs

// The reset synchronizers get theirs from dv/tb/sx_tb_powerup.sv. This reset
// also follows the sx_sync level of tx_lane_rst_n, so it can start low while
// the core reset is still high.
module sx_lif_tb_powerup_tx;

  initial begin
    force sx_lif_tx.txq_core_rst_n = 1'b1;
    #1;
    release sx_lif_tx.txq_core_rst_n;
  end

endmodule

bind sx_lif_tx sx_lif_tb_powerup_tx u_sx_lif_tb_powerup_tx ();
