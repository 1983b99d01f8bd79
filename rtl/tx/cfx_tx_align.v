// ============================================================================
// cfx_tx_align.v : read data realignment into payload rows
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_align #(
    parameter FRAME_DEPTH = 32
) (
    input wire clk,
    input wire rst,

    // ---- Realignment jobs -------------------------------------------------------------
    input  wire                  s_job_valid,
    output wire                  s_job_ready,
    input  wire [`CFX_TXJ_W-1:0] s_job_data,

    // ---- Transmit read data -----------------------------------------------------------
    input  wire                       m_tr_r_valid,
    output wire                       m_tr_r_ready,
    input  wire [`CFX_AXI_DATA_W-1:0] m_tr_r_data,
    input  wire [                1:0] m_tr_r_resp,
    input  wire                       m_tr_r_last,

    // ---- Rows to the buffer -------------------------------------------------------------
    output wire                     row_write,
    output wire [2*`CFX_BEAT_W-1:0] row_data,

    // ---- Frames complete in the buffer, read error flag ---------------------------------
    output wire m_done_valid,
    input  wire m_done_ready,
    output wire m_done_error,

    output wire busy
);

  localparam BEAT_W = `CFX_BEAT_W;
  localparam RAW_W = `CFX_TX_RAW_BEATS_W;
  localparam COUNT_W = $clog2(FRAME_DEPTH) + 1;
  localparam SLOTS = `CFX_TX_SLOTS;
  localparam SLOT_W = `CFX_TX_SLOT_W;

  reg     [   RAW_W-1:0] raw_index_reg;
  reg     [   RAW_W-1:0] raw_index_next;
  reg                    job_error_reg;
  reg                    job_error_next;
  reg     [  BEAT_W-1:0] previous_reg;
  reg     [  BEAT_W-1:0] slot_last_reg   [0:SLOTS-1];
  reg                    flush_reg;
  reg                    flush_next;
  reg     [         4:0] flush_shift_reg;
  reg     [         4:0] flush_tail_reg;
  reg                    flush_odd_reg;
  reg                    flush_error_reg;
  reg                    emit_valid_reg;
  reg                    emit_odd_reg;
  reg                    emit_last_reg;
  reg                    emit_error_reg;
  reg     [  BEAT_W-1:0] emit_data_reg;
  reg     [  BEAT_W-1:0] low_half_reg;
  reg     [2*BEAT_W-1:0] combined;
  reg     [  BEAT_W-1:0] shifted;
  reg     [  BEAT_W-1:0] tail_mask;
  reg                    emit;
  reg                    emit_odd;
  reg                    emit_last;
  reg                    emit_error;
  reg     [         4:0] emit_shift;
  reg     [         4:0] emit_tail;
  integer                b;

  wire                   beat;
  wire    [         4:0] job_shift;
  wire    [         4:0] job_tail;
  wire    [   RAW_W-1:0] job_raw_beats;
  wire    [   RAW_W-1:0] job_beats;
  wire                   job_shared;
  wire    [  SLOT_W-1:0] job_slot;
  wire                   shared_first;
  wire    [   RAW_W-1:0] raw_index;
  wire                   beat_error;
  wire                   raw_last;
  wire    [   RAW_W-1:0] aligned_index;
  wire                   done_ready;
  wire    [ COUNT_W-1:0] done_count;

  assign job_shift     = s_job_data[`CFX_TXJ_SHIFT];
  assign job_tail      = s_job_data[`CFX_TXJ_TAIL];
  assign job_raw_beats = s_job_data[`CFX_TXJ_RAW_BEATS];
  assign job_beats     = s_job_data[`CFX_TXJ_BEATS];
  assign job_shared    = s_job_data[`CFX_TXJ_SHARED];
  assign job_slot      = s_job_data[`CFX_TXJ_SLOT];

  // ---- Raw beats ----------------------------------------------------------------------
  // Space for every beat was reserved before its read was issued, so read data
  // is taken in every cycle.
  assign m_tr_r_ready  = !rst;
  assign beat          = m_tr_r_valid && m_tr_r_ready;
  assign beat_error    = (m_tr_r_resp != `CFX_AXI_RESP_OKAY);
  assign raw_last      = (raw_index == job_raw_beats - 1'b1);
  assign aligned_index = raw_index - 1'b1;
  assign s_job_ready   = beat && raw_last && s_job_valid;

  // A job whose first raw beat was read for the frame before it in its slot
  // starts at raw beat 1, with that beat taken from the slot's copy.
  assign shared_first  = job_shared && (raw_index_reg == {RAW_W{1'b0}});
  assign raw_index     = shared_first ? {{(RAW_W - 1) {1'b0}}, 1'b1} : raw_index_reg;

  // Aligned beat j is bytes shift + 32 j onwards, so it is complete once raw
  // beat j + 1 has arrived. A last aligned beat that ends within the last raw
  // beat is flushed in the next cycle, when the next job's first raw beat
  // emits nothing.
  always @(*) begin
    raw_index_next = raw_index_reg;
    job_error_next = job_error_reg;
    flush_next     = 1'b0;
    emit           = 1'b0;
    emit_odd       = aligned_index[0];
    emit_last      = 1'b0;
    emit_error     = job_error_reg || beat_error;
    emit_shift     = job_shift;
    emit_tail      = job_tail;
    combined       = {m_tr_r_data, shared_first ? slot_last_reg[job_slot] : previous_reg};

    if (flush_reg) begin
      emit       = 1'b1;
      emit_odd   = flush_odd_reg;
      emit_last  = 1'b1;
      emit_error = flush_error_reg;
      emit_shift = flush_shift_reg;
      emit_tail  = flush_tail_reg;
      combined   = {{BEAT_W{1'b0}}, previous_reg};
    end

    if (beat) begin
      raw_index_next = raw_index + 1'b1;
      job_error_next = job_error_reg || beat_error;
      if (raw_index != {RAW_W{1'b0}}) begin
        emit      = 1'b1;
        emit_last = (aligned_index == job_beats - 1'b1);
      end
      if (raw_last) begin
        raw_index_next = {RAW_W{1'b0}};
        job_error_next = 1'b0;
        flush_next     = (job_beats == job_raw_beats);
      end
    end
  end

  // ---- Shift and tail --------------------------------------------------------------
  always @(*) begin
    shifted = combined[8*emit_shift+:BEAT_W];
    for (b = 0; b < `CFX_BEAT_BYTES; b = b + 1) begin
      tail_mask[8*b+:8] = {8{!emit_last || (emit_tail == 5'd0) || (b[4:0] < emit_tail)}};
    end
  end

  // ---- Registers -------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      raw_index_reg  <= {RAW_W{1'b0}};
      job_error_reg  <= 1'b0;
      flush_reg      <= 1'b0;
      emit_valid_reg <= 1'b0;
    end else begin
      raw_index_reg  <= raw_index_next;
      job_error_reg  <= job_error_next;
      flush_reg      <= flush_next;
      emit_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      previous_reg <= m_tr_r_data;
    end
    if (beat && raw_last) begin
      flush_shift_reg <= job_shift;
      flush_tail_reg  <= job_tail;
      flush_odd_reg   <= !job_beats[0];
      flush_error_reg <= job_error_reg || beat_error;
    end
    if (beat && raw_last) begin
      slot_last_reg[job_slot] <= m_tr_r_data;
    end
    if (emit) begin
      emit_odd_reg   <= emit_odd;
      emit_last_reg  <= emit_last;
      emit_error_reg <= emit_error;
      emit_data_reg  <= shifted & tail_mask;
    end
    if (emit_valid_reg && !emit_odd_reg) begin
      low_half_reg <= emit_data_reg;
    end
  end

  // ---- Rows ------------------------------------------------------------------------
  // Every frame starts on a new row, and a row that ends on an even beat is
  // written with a zero upper half.
  assign row_write = emit_valid_reg && (emit_odd_reg || emit_last_reg);
  assign row_data  = emit_odd_reg ? {emit_data_reg, low_half_reg} : {{BEAT_W{1'b0}}, emit_data_reg};

  // The done queue never holds more frames than the record queue ahead of it.
  cfx_fifo #(
      .DEPTH(FRAME_DEPTH),
      .WIDTH(1)
  ) done_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(emit_valid_reg && emit_last_reg),
      .s_ready(done_ready),
      .s_data (emit_error_reg),
      .m_valid(m_done_valid),
      .m_ready(m_done_ready),
      .m_data (m_done_error),
      .count  (done_count)
  );

  assign busy = (raw_index_reg != {RAW_W{1'b0}}) || flush_reg || emit_valid_reg ||
      (done_count != {COUNT_W{1'b0}});

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, m_tr_r_last, done_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
