// =============================================================================
// sx_model_pkg.sv : DPI-C imports of the reference model
// =============================================================================

package sx_model_pkg;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sx_m_init(input int iterations);
  import "DPI-C" function void sx_m_init_params(
    input int iterations,
    input int dec_engines
  );
  import "DPI-C" function void sx_m_reset();
  import "DPI-C" function int sx_m_limit(input string name);
  import "DPI-C" function void sx_m_edge(
    input longint at_edge,
    input int ctrl
  );

  // ---------------------------------------------------------------------------
  // Seeded sources and channel
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sx_m_src_seed(input longint seed);
  import "DPI-C" function void sx_m_src_word(
    output bit [255:0] data,
    output int sof
  );
  import "DPI-C" function void sx_m_bsc_seed(input longint seed);
  import "DPI-C" function int sx_m_bsc_word(
    inout bit [255:0] data,
    input real ber
  );

  // ---------------------------------------------------------------------------
  // Transmit and receive paths
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sx_m_tx_push(
    input bit [255:0] data,
    input int sof,
    input int ctrl
  );
  import "DPI-C" function int sx_m_tx_pop(output bit [255:0] data);
  import "DPI-C" function void sx_m_rx_push(
    input bit [255:0] data,
    input int ctrl,
    input int lof_frames
  );
  import "DPI-C" function int sx_m_rx_pop(
    output bit [255:0] data,
    output int sof
  );
  import "DPI-C" function void sx_m_tx_push_at(
    input bit [255:0] data,
    input int sof
  );
  import "DPI-C" function void sx_m_rx_push_at(
    input bit [255:0] data,
    input int lof_frames
  );
  import "DPI-C" function int sx_m_rx_status();
  import "DPI-C" function int sx_m_tx_status();
  import "DPI-C" function int sx_m_alarm();
  import "DPI-C" function void sx_m_alarm_clear(input int mask);

  // ---------------------------------------------------------------------------
  // Core path and counters
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sx_m_core_push(input bit [255:0] data);
  import "DPI-C" function void sx_m_core_decode(input int decode);
  import "DPI-C" function int sx_m_core_pop(output bit [255:0] data);
  import "DPI-C" function void sx_m_core_push_at(input bit [255:0] data);
  import "DPI-C" function void sx_m_core_decide(input int decode);
  import "DPI-C" function longint sx_m_counter(input int index);
  import "DPI-C" function void sx_m_counter_clear(input int index);

  // ---------------------------------------------------------------------------
  // Code primitives
  // ---------------------------------------------------------------------------
  import "DPI-C" function int sx_m_syndrome(
    input int code,
    input bit [1023:0] row_bits,
    output bit [31:0] syn
  );
  import "DPI-C" function int sx_m_decode_word(
    input int code,
    input int syn,
    output int fail,
    output int pos0,
    output int pos1,
    output int pos2
  );
  import "DPI-C" function int sx_m_contrib(
    input int code,
    input int column
  );
  import "DPI-C" function int sx_m_generator(
    input int code,
    output bit [63:0] poly
  );
  import "DPI-C" function int sx_m_slope_row(
    input int row,
    input int column
  );

endpackage
