// ============================================================================
// cfx_ref_pkg.sv : DPI imports of the reference model
// ============================================================================

// Encodings are exported for every user of the model, not all use each one.
/* verilator lint_off UNUSEDPARAM */

package cfx_ref_pkg;

  // ---- Drop reasons and frame classes ---------------------------------------
  localparam int REF_ACCEPT = 0;
  localparam int REF_FC_NONE = 0;
  localparam int REF_FC_MIDDLE = 1;
  localparam int REF_FC_OPEN_SEQ = 2;
  localparam int REF_FC_CLOSE_SEQ = 3;
  localparam int REF_FC_SINGLE = 4;
  localparam int REF_FC_OPEN_EXCH_SINGLE = 5;
  localparam int REF_FC_OPEN_EXCH_CONT = 6;
  localparam int REF_FC_START_ENDS = 7;
  localparam int REF_FC_START_ENDS_PARKED = 8;
  localparam int REF_FC_PARKED_MIDDLE = 9;
  localparam int REF_FC_PARKED_CLOSE = 10;
  localparam int REF_DEST_NONE = 0;
  localparam int REF_DEST_DATA = 1;
  localparam int REF_DEST_RING = 2;

  // ---- Configuration --------------------------------------------------------
  import "DPI-C" function void ref_dpi_reset(
    int exch_log2,
    int login_log2,
    int max_payload,
    int timer_built,
    int reclaim_built
  );
  import "DPI-C" function void ref_dpi_set_port_id(int value);
  import "DPI-C" function void ref_dpi_set_fcp_type(int value);
  import "DPI-C" function void ref_dpi_set_tick_period(int value);
  import "DPI-C" function void ref_dpi_set_uns_ring(
    longint base,
    int size_log2
  );
  import "DPI-C" function void ref_dpi_uns_consume(int consumer);

  // ---- Logins and host commands ---------------------------------------------
  import "DPI-C" function int ref_dpi_login_command(
    int op,
    int slot,
    int s_id,
    longint param
  );
  import "DPI-C" function int ref_dpi_login_slot(int s_id);
  import "DPI-C" function int ref_dpi_command(
    int opcode,
    int rx_id,
    int tag,
    int length,
    int page_shift,
    int first_offset,
    int scatter_base,
    int page_count,
    longint list_addr,
    int entry_read_error,
    int list_read_error
  );

  // ---- Staging --------------------------------------------------------------
  // Payload beats (byte 0 in bits 7:0) and page addresses are staged before
  // ref_dpi_rx_end and ref_dpi_command.
  import "DPI-C" function void ref_dpi_stage_beat(
    int beat,
    input bit [255:0] data
  );
  import "DPI-C" function void ref_dpi_stage_page(
    int index,
    longint addr
  );

  // ---- Frames ---------------------------------------------------------------
  import "DPI-C" function void ref_dpi_rx_begin(
    int r_ctl,
    int d_id,
    int cs_ctl,
    int s_id,
    int type_,
    int f_ctl,
    int seq_id,
    int df_ctl,
    int seq_cnt,
    int ox_id,
    int rx_id,
    int parameter_,
    int flags,
    int sof_initiate
  );
  import "DPI-C" function int ref_dpi_rx_end(
    int length,
    int crc_good,
    output int frame_class,
    output int dest,
    output int cut_through,
    output int exch,
    output int opened,
    output int forwarded,
    output int ring_slot,
    output longint last_byte_addr
  );
  import "DPI-C" function void ref_dpi_advance_time(longint cycle);
  import "DPI-C" function void ref_dpi_set_timing(
    int slack,
    int reported
  );
  import "DPI-C" function void ref_dpi_frame_taken(longint cycle);
  import "DPI-C" function int ref_dpi_timeout_window(
    int exch,
    output longint first,
    output longint last
  );

  // ---- Exchanges and expectations -------------------------------------------
  import "DPI-C" function int ref_dpi_exchange_find(
    int s_id,
    int ox_id
  );
  import "DPI-C" function int ref_dpi_exchange_rx_id(int exch);
  import "DPI-C" function int ref_dpi_exchange_live(int exch);
  import "DPI-C" function int ref_dpi_exchange_next_cnt(int exch);
  import "DPI-C" function int ref_dpi_last_cut();
  import "DPI-C" function int ref_dpi_exchange_count();
  import "DPI-C" function int ref_dpi_bind_rx_id(
    int exch,
    int rx_id
  );
  import "DPI-C" function int ref_dpi_drop_count(int index);
  import "DPI-C" function int ref_dpi_rx_frames();
  import "DPI-C" function void ref_dpi_clear_drop_count(int index);
  import "DPI-C" function void ref_dpi_clear_rx_frames();
  import "DPI-C" function int ref_dpi_exchange_policy(int exch);
  import "DPI-C" function int ref_dpi_open_sequences();
  import "DPI-C" function int ref_dpi_live_exchanges();
  import "DPI-C" function int ref_dpi_tag_set(
    int s_id,
    int ox_id,
    int exch_log2
  );
  import "DPI-C" function int ref_dpi_login_set(
    int s_id,
    int login_log2
  );
  import "DPI-C" function string ref_dpi_last_error();
  import "DPI-C" function int ref_dpi_next_completion(
    output bit [255:0] bytes,
    output bit [255:0] care,
    output int stream,
    output int exch,
    output int seq_serial
  );
  import "DPI-C" function int ref_dpi_expected_byte(
    longint addr,
    output int expected,
    output int tolerated,
    output int value,
    output int exch
  );

  // ---- Transmit -------------------------------------------------------------
  import "DPI-C" function int ref_dpi_tx_command(
    int opcode,
    int rx_id,
    int tag,
    int length,
    longint addr,
    int r_ctl,
    int type_,
    int df_ctl,
    int flags,
    int parameter_,
    int word0,
    int word1,
    int word2,
    int word3,
    int word4,
    int word5,
    int entry_read_error
  );
  import "DPI-C" function void ref_dpi_tx_read_error(
    longint lo,
    longint hi
  );
  import "DPI-C" function void ref_dpi_tx_clear_read_errors();
  import "DPI-C" function int ref_dpi_tx_pending();
  import "DPI-C" function int ref_dpi_tx_active();
  import "DPI-C" function int ref_dpi_tx_waiting();
  import "DPI-C" function int ref_dpi_tx_sent(int tag);

endpackage
