// =============================================================================
// sx_tb_powerup.sv : power-up edge on the reset synchronizers
// =============================================================================
`timescale 1ps / 1fs

// A reset synchronizer flop that starts at a random 0 never falls, so the
// flops it resets asynchronously keep their random values until their first
// clock edge. The output is held high for the first picosecond, in place of
// the unknown value of a four-state start, so that its low level reaches
// them as a falling edge before the first clock edge.
module sx_tb_powerup_sync;

  initial begin
    sx_tb_pkg::powerup_bound = 1'b1;
    force sx_rst_sync.rst_sync_n = 1'b1;
    #1;
    release sx_rst_sync.rst_sync_n;
  end

endmodule

bind sx_rst_sync sx_tb_powerup_sync u_sx_tb_powerup_sync ();
