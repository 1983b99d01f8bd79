// ============================================================================
// cfx_cmd_fetch_checker.sv : command read bursts and entry buffer assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_cmd_fetch_checker #(
    parameter int INDEX_W = 12
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       init_done,
    input logic                       cfg_cmd_enable,
    input logic [`CFX_AXI_ADDR_W-1:0] cfg_cmd_base,
    input logic [                3:0] cfg_cmd_size,
    input logic [        INDEX_W-1:0] cfg_cmd_producer,
    input logic [        INDEX_W-1:0] cmd_consumer,
    input logic                       m_cr_ar_valid,
    input logic                       m_cr_ar_ready,
    input logic [`CFX_AXI_ADDR_W-1:0] m_cr_ar_addr,
    input logic [                7:0] m_cr_ar_len,
    input logic                       m_cr_r_valid,
    input logic                       m_cr_r_ready,
    input logic                       m_cr_r_last,
    input logic                       m_entry_valid,
    input logic                       m_entry_ready,
    input logic [       `CFX_CMD_W:0] m_entry_data,
    input logic [                6:0] credits_reg,
    input logic [                6:0] stored_reg,
    input logic [                6:0] limit_reg,
    input logic                       busy
);

  localparam int DEPTH = 64;
  localparam int BURST_ENTRIES = 8;

  logic [INDEX_W-1:0] mask;
  logic [INDEX_W-1:0] ar_index;
  int                 ar_entries;
  logic [INDEX_W-1:0] posted_entries;
  int                 posted;
  logic [       11:0] page_offset;

  always_comb begin
    for (int i = 0; i < INDEX_W; i++) mask[i] = (i == 0) || (i < int'(cfg_cmd_size));
    ar_index    = INDEX_W'((m_cr_ar_addr - cfg_cmd_base) >> 6);
    ar_entries  = (int'(m_cr_ar_len) + 1) / 2;
    posted_entries = (cfg_cmd_producer - ar_index) & mask;
    posted = int'(posted_entries);
    page_offset = m_cr_ar_addr[11:0];
  end

  // ---- Read bursts ---------------------------------------------------------------
  // A burst holds whole entries of the ring that software has posted, up to
  // the ring end, within one 4 KB page.
  a_burst_whole_entries :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid |-> m_cr_ar_len[0] && ar_entries <= BURST_ENTRIES &&
      m_cr_ar_addr[5:0] == 6'd0);
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid |-> int'(page_offset) + 32 * (int'(m_cr_ar_len) + 1) <= 4096);
  a_burst_in_ring :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid |-> int'(ar_index) + ar_entries <= int'(mask) + 1 &&
      (ar_index & ~mask) == '0);

  // Checked when the request is made, because software may move the producer
  // on while it waits
  logic ar_held_reg;

  always @(posedge clk) begin
    ar_held_reg <= !rst && m_cr_ar_valid && !m_cr_ar_ready;
  end

  a_burst_posted :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid && !ar_held_reg |-> ar_entries <= posted);
  a_burst_enabled :
  assert property (@(posedge clk) disable iff (rst) m_cr_ar_valid && !ar_held_reg |-> $past(
      init_done && cfg_cmd_enable
  ));

  // ---- Read data order -----------------------------------------------------------
  // Beats arrive in request order, and the last beat of each burst carries
  // r_last.
  int burst_beats[$];
  int beat_count;

  always @(posedge clk) begin
    if (rst) begin
      burst_beats.delete();
      beat_count <= 0;
    end else begin
      if (m_cr_ar_valid && m_cr_ar_ready) begin
        burst_beats.push_back(int'(m_cr_ar_len) + 1);
      end
      if (m_cr_r_valid) begin
        assert (burst_beats.size() != 0)
        else $error("cfx_cmd_fetch: read data with no burst outstanding");
        if (burst_beats.size() != 0) begin
          assert (m_cr_r_last == (beat_count + 1 == burst_beats[0]))
          else
            $error(
                "cfx_cmd_fetch: r_last %0b on beat %0d of %0d",
                m_cr_r_last,
                beat_count + 1,
                burst_beats[0]
            );
          if (beat_count + 1 == burst_beats[0]) begin
            void'(burst_beats.pop_front());
            beat_count <= 0;
          end else begin
            beat_count <= beat_count + 1;
          end
        end
      end
    end
  end

  a_read_data_taken :
  assert property (@(posedge clk) disable iff (rst) m_cr_r_ready);

  // ---- Entry buffer --------------------------------------------------------------
  a_credit_bound :
  assert property (@(posedge clk) disable iff (rst)
      int'(credits_reg) <= DEPTH && stored_reg <= credits_reg);

  // A burst stays within the read-ahead limit of the cycle it was planned in,
  // which the commands held by the transmit sequencer narrow to 16 at least.
  a_limit_range :
  assert property (@(posedge clk) disable iff (rst)
      int'(limit_reg) >= 16 && int'(limit_reg) <= DEPTH);
  a_burst_within_limit :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid && !ar_held_reg |-> credits_reg <= $past(
      limit_reg
  ));

  logic                entry_held_reg;
  logic [`CFX_CMD_W:0] entry_reg;

  always @(posedge clk) begin
    entry_held_reg <= !rst && m_entry_valid && !m_entry_ready;
    entry_reg      <= m_entry_data;
  end

  a_entry_held :
  assert property (@(posedge clk) disable iff (rst)
      entry_held_reg |-> m_entry_valid && m_entry_data == entry_reg);
  a_entry_idle_in_reset :
  assert property (@(posedge clk) rst |=> !m_entry_valid && !m_cr_ar_valid);
  a_busy :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid || m_entry_valid || credits_reg != 0 |-> busy);

  // ---- Consumer ------------------------------------------------------------------
  // CMD_CONSUMER moves by one entry at a time, and only with read data.
  logic running_reg;

  always @(posedge clk) begin
    running_reg <= !rst;
  end

  a_consumer_step :
  assert property (@(posedge clk) disable iff (rst) running_reg && cmd_consumer != $past(
      cmd_consumer
  ) |-> $past(
      m_cr_r_valid
  ) && cmd_consumer == (($past(
      cmd_consumer
  ) + 1'b1) & mask));

  c_full_burst :
  cover property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid && m_cr_ar_ready && ar_entries == BURST_ENTRIES);
  c_bursts_overlap :
  cover property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid && m_cr_ar_ready && burst_beats.size() >= 3);
  c_buffer_full :
  cover property (@(posedge clk) disable iff (rst) int'(credits_reg) == DEPTH);
  c_limit_floor_full :
  cover property (@(posedge clk) disable iff (rst) int'(limit_reg) == 16 && int'(credits_reg) == 16);

endmodule
