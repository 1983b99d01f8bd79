// ============================================================================
// cfx_tracker_fence.v : accepted-byte record and cut-through fence
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Rows, plans and headers are read field by field.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_fence #(
    parameter MAX_PAYLOAD = 2112
) (
    // header pass
    input  wire [  `CFX_FLAGS_W-1:0] op_flags,
    input  wire [    `CFX_HDR_W-1:0] op_hdr,
    input  wire [`CFX_ESB_ROW_W-1:0] esb_row,
    input  wire                      has_ssb,
    input  wire [`CFX_SSB_ROW_W-1:0] ssb_row,
    input  wire [   `CFX_PLAN_W-1:0] plan,
    output reg                       hold,
    // end pass
    input  wire [    `CFX_LEN_W-1:0] op_length,
    input  wire                      accept,
    input  wire [   `CFX_PLAN_W-1:0] held_plan,
    input  wire [  `CFX_FLAGS_W-1:0] held_flags,
    input  wire [`CFX_ESB_ROW_W-1:0] held_esb,
    input  wire [`CFX_SSB_ROW_W-1:0] held_ssb,
    output reg  [              97:0] end_record,
    output reg  [              63:0] end_span,
    output reg                       end_write,
    // timer check
    input  wire                      timeout,
    output reg  [              97:0] timer_record
);

  localparam [12:0] PAYLOAD_LIMIT = MAX_PAYLOAD[12:0];

  // ---- Record ----------------------------------------------------------------------
  // CFX_ESB_RECORD of the row: ABOVE, LOW_END, ISLE_START, ISLE_END from bit 0
  function automatic [97:0] take;
    input [97:0] record;
    input [31:0] start;
    input [31:0] stop;
    reg [ 1:0] above;
    reg [31:0] low_end;
    reg [31:0] isle_start;
    reg [31:0] isle_end;
    begin
      above      = record[1:0];
      low_end    = record[33:2];
      isle_start = record[65:34];
      isle_end   = record[97:66];
      // A span that reaches the low span joins it, and the island with it
      // once they meet; any other span widens the island. A join clears both
      // ABOVE bits, because the sequences they mark no longer lie above an
      // island.
      if (start <= low_end) begin
        if (stop > low_end) low_end = stop;
        if (isle_end != 32'd0 && low_end >= isle_start) begin
          if (isle_end > low_end) low_end = isle_end;
          isle_start = 32'd0;
          isle_end   = 32'd0;
          above      = 2'b00;
        end
      end else if (isle_end == 32'd0) begin
        isle_start = start;
        isle_end   = stop;
      end else begin
        if (start < isle_start) isle_start = start;
        if (stop > isle_end) isle_end = stop;
      end
      take = {isle_end, isle_start, low_end, above};
    end
  endfunction

  // ---- Header pass ---------------------------------------------------------------
  // A matching frame cuts through only when its range from its offset, up to
  // the smaller of RX_SIZE and MAX_PAYLOAD, holds no recorded byte. While the
  // other place is open its middle frames reach only its own SSB, so the
  // frame must then lie below the island and the other sequence above it.
  reg  [`CFX_SQ_W-1:0] slot0;
  reg  [`CFX_SQ_W-1:0] slot1;
  reg  [         12:0] size_limit;
  reg  [         31:0] row_low_end;
  reg  [         31:0] row_isle_start;
  reg  [         31:0] row_isle_end;
  reg  [         31:0] own_end;
  reg                  other_slot;
  reg                  other_open;
  reg                  other_above;
  reg  [          1:0] row_above;
  reg                  clear_parameter;
  reg                  clear_bytes;
  reg                  clear_zero;
  wire [         31:0] parameter_value;

  assign parameter_value = op_hdr[`CFX_HDR_PARAMETER];

  function automatic clear_at;
    input [31:0] offset;
    input [12:0] limit;
    input [31:0] low;
    input [31:0] start;
    input [31:0] stop;
    input [31:0] own;
    input shared;
    input shared_above;
    reg [32:0] range_end;
    reg below;
    begin
      range_end = {1'b0, offset} + {20'd0, limit};
      below = stop != 32'd0 && range_end <= {1'b0, start};
      clear_at = offset >= low && own <= offset &&
                 (shared ? (shared_above && below) : (stop == 32'd0 || offset >= stop || below));
    end
  endfunction

  always @(*) begin
    slot0 = esb_row[`CFX_ESB_SLOT0];
    slot1 = esb_row[`CFX_ESB_SLOT1];
    size_limit = ({1'b0, esb_row[`CFX_ESB_RX_SIZE]} < PAYLOAD_LIMIT) ?
        {1'b0, esb_row[`CFX_ESB_RX_SIZE]} : PAYLOAD_LIMIT;
    row_low_end = esb_row[`CFX_ESB_LOW_END];
    row_isle_start = esb_row[`CFX_ESB_ISLE_START];
    row_isle_end = esb_row[`CFX_ESB_ISLE_END];
    own_end = has_ssb ? ssb_row[`CFX_SSB_SPAN_END] : 32'd0;

    // the place of the frame's own sequence is the one that holds its SEQ_ID
    other_slot = !(slot1[`CFX_SQ_OPEN] && slot1[`CFX_SQ_ID] == op_hdr[`CFX_HDR_SEQ_ID]);
    other_open = other_slot ? slot1[`CFX_SQ_OPEN] : slot0[`CFX_SQ_OPEN];
    row_above = esb_row[`CFX_ESB_ABOVE];
    other_above = row_above[other_slot];

    // compares on operands, ahead of the sequence lookup
    clear_parameter = clear_at(
      parameter_value,
      size_limit,
      row_low_end,
      row_isle_start,
      row_isle_end,
      own_end,
      other_open,
      other_above
    );
    clear_bytes = clear_at(
      ssb_row[`CFX_SSB_BYTES],
      size_limit,
      row_low_end,
      row_isle_start,
      row_isle_end,
      own_end,
      other_open,
      other_above
    );
    clear_zero =
        clear_at(32'd0, size_limit, row_low_end, row_isle_start, row_isle_end, 32'd0, 1'b0, 1'b0);

    if (op_flags[`CFX_FLAG_REL_OFF]) hold = !clear_parameter;
    else if (plan[`CFX_PLAN_NEW_SEQ]) hold = !clear_zero;
    else hold = !clear_bytes;
  end

  // ---- End pass ------------------------------------------------------------------
  // The record takes the span that a sequence ending here kept in its SSB,
  // then the frame's own bytes when the frame opens or ends its sequence. A
  // middle frame adds its bytes to its SSB's span. A middle frame that can
  // place bytes below the island while its place is marked ABOVE clears the
  // mark and writes the ESB, because the other sequence's frames would cut
  // through over those bytes. The compares read held registers only.
  reg  [11:0] data_length;
  reg  [31:0] frame_end;
  reg         counted;
  reg         span_ends;
  reg  [97:0] prior;
  reg  [97:0] with_frame;
  reg         frame_above;
  reg  [31:0] span_start;
  reg  [31:0] span_end;
  reg  [ 1:0] held_above;
  reg         below_island;
  wire [31:0] frame_start;

  assign frame_start = held_plan[`CFX_PLAN_OFFSET];

  always @(*) begin
    data_length = op_length - {10'd0, held_flags[`CFX_FLAG_FILL]};
    frame_end = frame_start + {20'd0, data_length};
    counted = accept && held_plan[`CFX_PLAN_KIND] == `CFX_PK_SEQ && !held_plan[`CFX_PLAN_RING] &&
              data_length != 12'd0;

    // a charged sequence, or the frame's own one when the frame ends it
    span_ends = has_ssb && held_plan[`CFX_PLAN_KIND] == `CFX_PK_SEQ &&
                held_ssb[`CFX_SSB_SPAN_END] != 32'd0 &&
                (held_plan[`CFX_PLAN_CHARGE] || (held_flags[`CFX_FLAG_END_SEQ] &&
                                                 !held_plan[`CFX_PLAN_NEW_SEQ] &&
                                                 !held_plan[`CFX_PLAN_LIMIT]));
    prior = held_esb[`CFX_ESB_RECORD];
    if (span_ends) prior = take(prior, held_ssb[`CFX_SSB_SPAN_START], held_ssb[`CFX_SSB_SPAN_END]);

    // an opening frame marks its place when its bytes start the island
    frame_above = frame_start > prior[33:2];
    with_frame  = take(prior, frame_start, frame_end);
    if (held_plan[`CFX_PLAN_NEW_SEQ] && held_plan[`CFX_PLAN_SLOT]) begin
      with_frame[1] = frame_above;
      prior[1]      = 1'b0;
    end else if (held_plan[`CFX_PLAN_NEW_SEQ]) begin
      with_frame[0] = frame_above;
      prior[0]      = 1'b0;
    end

    end_record = (counted && (held_plan[`CFX_PLAN_NEW_SEQ] || held_flags[`CFX_FLAG_END_SEQ])) ?
        with_frame : prior;

    if (end_write && held_plan[`CFX_PLAN_SLOT]) end_record[1] = 1'b0;
    else if (end_write) end_record[0] = 1'b0;

    // the span of a middle frame's own sequence
    span_start = held_plan[`CFX_PLAN_NEW_SEQ] ? 32'd0 : held_ssb[`CFX_SSB_SPAN_START];
    span_end   = held_plan[`CFX_PLAN_NEW_SEQ] ? 32'd0 : held_ssb[`CFX_SSB_SPAN_END];
    if (counted && !held_plan[`CFX_PLAN_NEW_SEQ]) begin
      if (span_end == 32'd0 || frame_start < span_start) span_start = frame_start;
      if (frame_end > span_end) span_end = frame_end;
    end
    end_span = {span_end, span_start};
  end

  // A middle frame below the island voids its place's mark. The mark is
  // never read in random offset mode, which holds every frame, nor with
  // continuously increasing SEQ_CNT, which opens one sequence at a time, so
  // frames there skip the ESB write.
  always @(*) begin
    held_above = held_esb[`CFX_ESB_ABOVE];
    below_island = held_esb[`CFX_ESB_ISLE_END] == 32'd0 ||
                   frame_start < held_esb[`CFX_ESB_ISLE_START];
    end_write = held_plan[`CFX_PLAN_KIND] == `CFX_PK_SEQ && !held_plan[`CFX_PLAN_RING] &&
                held_plan[`CFX_PLAN_WRITE] && !held_plan[`CFX_PLAN_OFFSET_BAD] &&
                !held_esb[`CFX_ESB_RANDOM_OFFSET] && !held_esb[`CFX_ESB_SEQCNT_CI] &&
                !held_plan[`CFX_PLAN_NEW_SEQ] && !held_flags[`CFX_FLAG_END_SEQ] &&
                held_above[held_plan[`CFX_PLAN_SLOT]] && below_island &&
                op_length != {10'd0, held_flags[`CFX_FLAG_FILL]};
  end

  // ---- Timer check ---------------------------------------------------------------
  // A timeout ends the sequence of the SSB it read.
  always @(*) begin
    timer_record = esb_row[`CFX_ESB_RECORD];
    if (timeout && ssb_row[`CFX_SSB_SPAN_END] != 32'd0)
      timer_record = take(timer_record, ssb_row[`CFX_SSB_SPAN_START], ssb_row[`CFX_SSB_SPAN_END]);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
