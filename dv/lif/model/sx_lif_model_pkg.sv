// =============================================================================
// sx_lif_model_pkg.sv : DPI-C imports of the line interface model
// =============================================================================

package sx_lif_model_pkg;

  // ---------------------------------------------------------------------------
  // Format, sources and transmit model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void lif_m_init(input longint seed);
  import "DPI-C" function void lif_m_scr_word(
    input int word,
    output bit [255:0] mask
  );
  import "DPI-C" function void lif_m_src_word(
    input int source,
    output bit [255:0] data
  );
  import "DPI-C" function void lif_m_src_fas_error(
    input int source,
    input int frames
  );
  import "DPI-C" function int lif_m_src_mfas(input int source);
  import "DPI-C" function void lif_m_gen_emulate(
    input longint frame,
    input int lane,
    input int position
  );
  import "DPI-C" function void lif_m_gen_emulate_at(
    input longint frame,
    input int lane,
    input longint bit_position
  );
  import "DPI-C" function void lif_m_gen_corrupt(
    input longint frame,
    input int bits
  );
  import "DPI-C" function void lif_m_gen_scramble(input int enable);
  import "DPI-C" function void lif_m_tx_push(
    input bit [255:0] data,
    input int scr_en
  );
  import "DPI-C" function int lif_m_tx_entries();
  import "DPI-C" function int lif_m_tx_entry(
    input int index,
    output longint lane0,
    output longint lane1,
    output longint lane2,
    output longint lane3,
    output longint meta
  );
  import "DPI-C" function void lif_m_tx_drop(input int count);
  import "DPI-C" function void lif_m_tx_reset();
  import "DPI-C" function longint lif_m_tx_total();
  import "DPI-C" function int lif_m_tx_state();
  import "DPI-C" function int lif_m_tx_word();
  import "DPI-C" function int lif_m_tx_lock_losses();

  // ---------------------------------------------------------------------------
  // Receive expectations
  // ---------------------------------------------------------------------------
  import "DPI-C" function int lif_m_frame_word(
    input int stream,
    input longint frame,
    input int word,
    output bit [255:0] data
  );
  import "DPI-C" function int lif_m_rx_expect(
    input int stream,
    input longint frame,
    input int word,
    input int descramble,
    output bit [255:0] data
  );
  import "DPI-C" function longint lif_m_rx_identify(
    input int stream,
    input bit [255:0] data,
    input int descramble,
    output int distance
  );
  import "DPI-C" function int lif_m_frame_mfas(
    input int stream,
    input longint frame
  );
  import "DPI-C" function int lif_m_frame_known(
    input int stream,
    input longint frame
  );
  import "DPI-C" function int lif_m_marker_bad(
    input int stream,
    input longint frame
  );
  import "DPI-C" function longint lif_m_frames(input int stream);

  // ---------------------------------------------------------------------------
  // Channel
  // ---------------------------------------------------------------------------
  import "DPI-C" function void lif_c_config(
    input int stream,
    input int lag
  );
  import "DPI-C" function void lif_c_lane(
    input int lane,
    input int logical,
    input int skew_words,
    input int offset_bits
  );
  import "DPI-C" function void lif_c_map(
    input int lane,
    input int logical
  );
  import "DPI-C" function void lif_c_slip(
    input int lane,
    input int bits
  );
  import "DPI-C" function void lif_c_ber(
    input real ber,
    input int on
  );
  import "DPI-C" function longint lif_c_ber_from();
  import "DPI-C" function longint lif_c_ber_until();
  import "DPI-C" function longint lif_c_bit_errors();
  import "DPI-C" function void lif_c_push(
    input longint lane0,
    input longint lane1,
    input longint lane2,
    input longint lane3,
    input longint meta
  );
  import "DPI-C" function longint lif_c_pop(
    input int lane,
    input longint k,
    input real sample_time
  );
  import "DPI-C" function longint lif_c_position(input int lane);
  import "DPI-C" function longint lif_c_delay(input int lane);
  import "DPI-C" function real lif_c_word_time(
    input int logical,
    input longint word
  );
  import "DPI-C" function longint lif_c_marker_after(
    input int lane,
    input longint word
  );
  import "DPI-C" function longint lif_c_frame_base(input longint frame);
  import "DPI-C" function longint lif_c_frame_of(
    input int logical,
    input longint word
  );
  import "DPI-C" function int lif_c_underrun();

  // ---------------------------------------------------------------------------
  // Lane lock
  // ---------------------------------------------------------------------------
  localparam int LIF_L_CONFIRM    = 0;
  localparam int LIF_L_LOCK       = 1;
  localparam int LIF_L_HUNT       = 2;
  localparam int LIF_L_HELD       = 3;
  localparam int LIF_L_MARKER_HIT = 4;
  localparam int LIF_L_AFTER_HIT  = 5;
  localparam int LIF_L_DISCARD    = 6;
  localparam int LIF_L_SLIP       = 7;
  localparam int LIF_L_BAD        = 8;
  localparam int LIF_L_LOSS       = 9;
  localparam int LIF_L_RESTART    = 10;

  import "DPI-C" function void lif_l_mask(input int descramble);
  import "DPI-C" function void lif_l_restart(input int lane);
  import "DPI-C" function void lif_l_word(
    input int lane,
    input longint k,
    input longint word,
    input real time_ps
  );
  import "DPI-C" function int lif_l_state(input int lane);
  import "DPI-C" function int lif_l_offset(input int lane);
  import "DPI-C" function int lif_l_count(input int lane);
  import "DPI-C" function longint lif_l_total(
    input int lane,
    input int kind
  );
  import "DPI-C" function longint lif_l_events(input int lane);
  import "DPI-C" function int lif_l_event(
    input int lane,
    input longint index,
    output int kind,
    output longint k,
    output int offset,
    output int mfas,
    output real time_ps
  );

endpackage
