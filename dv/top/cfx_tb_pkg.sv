// ============================================================================
// cfx_tb_pkg.sv : top-level testbench classes and tests
// ============================================================================

// Stimulus is written with plain integers and classes keep fields that only
// some tests use, so width and usage warnings are off for the testbench.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */
`include "cfx_defs.vh"

package cfx_tb_pkg;

  import cfx_ref_pkg::*;

  // ---- Scoreboard and host memory (C) ---------------------------------------
  import "DPI-C" function void tb_sb_reset(
    int exch_log2,
    int login_log2,
    int max_payload,
    int timer,
    int reclaim
  );
  import "DPI-C" function void tb_sb_block_reset(
    int exch_log2,
    int login_log2,
    int max_payload,
    int timer,
    int reclaim
  );
  import "DPI-C" function void tb_sb_set_cycle(longint cycle);
  import "DPI-C" function void tb_sb_fail(string message);
  import "DPI-C" function int tb_sb_errors();
  import "DPI-C" function void tb_sb_region(
    longint base,
    longint size,
    int kind
  );
  import "DPI-C" function void tb_sb_cpl_ring(
    longint base,
    int size_log2
  );
  import "DPI-C" function void tb_sb_cpl_consume(int consumer);
  import "DPI-C" function void tb_sb_uns_ring(
    longint base,
    int size_log2
  );
  import "DPI-C" function void tb_sb_uns_consume(int consumer);
  import "DPI-C" function void tb_mem_host_write(
    longint addr,
    int value
  );
  import "DPI-C" function int tb_mem_host_read(longint addr);
  import "DPI-C" function void tb_mem_peek_beat(
    longint addr,
    output bit [255:0] data
  );
  import "DPI-C" function void tb_mem_written_beat(
    longint addr,
    output bit [255:0] data
  );
  import "DPI-C" function int tb_mem_writes(longint addr);
  import "DPI-C" function void tb_axi_read_beat(
    int id,
    longint addr,
    output bit [255:0] data
  );
  import "DPI-C" function void tb_axi_write_beat(
    int id,
    int serial,
    longint beat_addr,
    input bit [255:0] data,
    input bit [31:0] strb
  );
  import "DPI-C" function void tb_axi_write_resp(
    int serial,
    int resp
  );
  import "DPI-C" function int tb_sb_pending();
  import "DPI-C" function void tb_sb_report_pending();
  import "DPI-C" function int tb_sb_final_check();
  import "DPI-C" function int tb_sb_command_result(int tag);
  import "DPI-C" function int tb_sb_completions();
  import "DPI-C" function int tb_sb_slots();
  import "DPI-C" function void tb_sb_race_frame(
    int r_ctl,
    int d_id,
    int s_id,
    int type_,
    int f_ctl,
    int seq_id,
    int seq_cnt,
    int ox_id,
    int rx_id,
    int parameter_,
    int flags,
    int sof,
    int length,
    int crc_good
  );
  import "DPI-C" function int tb_sb_race_result(output int timed_out);
  import "DPI-C" function void tb_sb_tx_frame(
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
    int sof,
    int length
  );
  import "DPI-C" function longint tb_sb_returned_at(int exch);
  import "DPI-C" function int tb_sb_returned_writes(
    int exch,
    output longint last
  );
  import "DPI-C" function int tb_sb_timeout_stats(
    output longint first,
    output longint last
  );

  // ---- Memory regions and map -----------------------------------------------
  localparam int REGION_COMMAND = 1;
  localparam int REGION_LIST = 2;
  localparam int REGION_COMPLETION = 3;
  localparam int REGION_UNSOLICITED = 4;
  localparam int REGION_DATA = 5;
  localparam int REGION_TRANSMIT = 6;

  localparam longint CMD_BASE = 64'h0000_0001_0000_0000;
  localparam longint CPL_BASE = 64'h0000_0002_0000_0000;
  localparam longint UNS_BASE = 64'h0000_0003_0000_0000;
  localparam longint LIST_BASE = 64'h0000_0004_0000_0000;
  localparam longint LIST_SIZE = 64'h0000_0000_0100_0000;
  localparam longint DATA_BASE = 64'h0000_0010_0000_0000;
  localparam longint DATA_SIZE = 64'h0000_0010_0000_0000;
  localparam longint TX_BASE = 64'h0000_0005_0000_0000;
  localparam longint TX_SIZE = 64'h0000_0001_0000_0000;

  // ---- Frame fields -----------------------------------------------------------
  localparam bit [7:0] RCTL_DATA = 8'h01;
  localparam bit [7:0] RCTL_COMMAND = 8'h06;
  localparam bit [7:0] RCTL_SOLICITED_CONTROL = 8'h03;
  localparam bit [7:0] RCTL_ELS_REQUEST = 8'h22;
  localparam bit [7:0] RCTL_ELS_REPLY = 8'h23;
  localparam bit [7:0] TYPE_FCP = 8'h08;
  localparam bit [7:0] TYPE_ELS = 8'h01;
  localparam bit [7:0] TYPE_NAME_SERVER = 8'h20;

  localparam int POLICY_DISCARD_EXCH = 0;
  localparam int POLICY_DISCARD_SEQ = 1;
  localparam int POLICY_PROCESS = 2;

  localparam int TIMER_ENABLE_BIT = 8;
  localparam int UNIT_ENABLES = 11;

  typedef class Frame;

  // ---- Shared observation state ---------------------------------------------
  // Written by the monitors in the top module, read by the tests.
  class TbStats;
    static Frame latency_watch[longint];
    static longint watchdog;
    static longint cycle;
    static longint last_activity;
    static bit enables_observed;
    static bit tracker_observed;
    static logic [UNIT_ENABLES-1:0] enables;
    static int context_access[int][3][2];
    static int context_total[int];
    static int context_host[3][2];
    static int frame_class_of[int];
    static int frame_latest = -1;
    static int end_tag = -1;
    static int context_max;
    static int ram_reads[string];
    static int ram_writes[string];
    static int rx_offered;
    static int rx_taken;
    static bit rx_window;
    static longint latency_max;
    static longint latency_sum;
    static int latency_count;
    static longint latency_held_max;
    static int latency_held_count;

    static function void clear_context();
      context_access.delete();
      context_total.delete();
      frame_class_of.delete();
      frame_latest = -1;
      context_max  = 0;
      foreach (context_host[r, w]) context_host[r][w] = 0;
    endfunction

    // Frame of a 16-bit monitor number: the latest frame numbered so far with
    // those low bits, or one a few ahead when a stalled frame is numbered only
    // once it resumes.
    static function int frame_of(int tag);
      int ahead = (tag - frame_latest) & 16'hFFFF;
      if (ahead < 16) return frame_latest + ahead;
      return frame_latest - ((frame_latest - tag) & 16'hFFFF);
    endfunction

    static function void clear_ram();
      ram_reads.delete();
      ram_writes.delete();
    endfunction

    static function void clear_latency();
      latency_watch.delete();
      latency_max = 0;
      latency_sum = 0;
      latency_count = 0;
      latency_held_max = 0;
      latency_held_count = 0;
    endfunction
  endclass

  `include "cfx_tb_frame.svh"
  `include "cfx_tb_mac.svh"
  `include "cfx_tb_axi.svh"
  `include "cfx_tb_apb.svh"
  `include "cfx_tb_host.svh"
  `include "cfx_tb_env.svh"
  `include "cfx_tb_tests.svh"
  `include "cfx_tb_tests_wide.svh"
  `include "cfx_tb_tests_reclaim.svh"
  `include "cfx_tb_tests_park.svh"
  `include "cfx_tb_tests_tx.svh"
  `include "cfx_tb_tests_rx2.svh"
  `include "cfx_tb_tests_tx2.svh"
  `include "cfx_tb_tests_more.svh"
  `include "cfx_tb_tests_seq.svh"
  `include "cfx_tb_tests_place.svh"
  `include "cfx_tb_tests_txstop.svh"
  `include "cfx_tb_tests_txrate.svh"
  `include "cfx_tb_tests_order.svh"
  `include "cfx_tb_tests_discard.svh"
  `include "cfx_tb_tests_txend.svh"
  `include "cfx_tb_tests_txlast.svh"
  `include "cfx_tb_tests_seqcnt.svh"
  `include "cfx_tb_tests_sweep.svh"
  `include "cfx_tb_tests_fence.svh"
  `include "cfx_tb_tests_verify.svh"
  `include "cfx_tb_tests_verify_rate.svh"
  `include "cfx_tb_tests_heldshort.svh"
  `include "cfx_tb_tests_heldrun.svh"
  `include "cfx_tb_tests_randrules.svh"

endpackage
