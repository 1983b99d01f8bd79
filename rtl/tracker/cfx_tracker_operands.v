// ============================================================================
// cfx_tracker_operands.v : read network and forwarding of the pipeline
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Operation records and rows are read field by field.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_operands #(
    parameter LOGIN_LOG2 = 9
) (
    input  wire                          advance,
    // stage E
    input  wire                          e_valid_reg,
    input  wire                          e_first_reg,
    input  wire [        `CFX_OPR_W-1:0] e_op_reg,
    input  wire [    `CFX_ESB_ROW_W-1:0] e_esb_reg,
    input  wire [`CFX_LOGIN_PARAM_W-1:0] e_param_reg,
    input  wire [    `CFX_ESB_ROW_W-1:0] esb_rdata,
    input  wire [`CFX_LOGIN_PARAM_W-1:0] s_param_rd_data,
    output wire [    `CFX_ESB_ROW_W-1:0] e_esb,
    output wire [`CFX_LOGIN_PARAM_W-1:0] e_param,
    output wire [          `CFX_SSB_W:0] e_select,
    output wire                          e_reads_ssb,
    // stage S
    input  wire                          s_first_reg,
    input  wire [        `CFX_OPR_W-1:0] s_op_reg,
    input  wire [    `CFX_ESB_ROW_W-1:0] s_esb_reg,
    input  wire                          s_has_ssb_reg,
    input  wire [        `CFX_SSB_W-1:0] s_ssb_index_reg,
    input  wire [    `CFX_SSB_ROW_W-1:0] s_ssb_reg,
    input  wire [    `CFX_SSB_ROW_W-1:0] ssb_rdata,
    output wire [    `CFX_ESB_ROW_W-1:0] s_esb,
    output reg                           s_has_ssb,
    output reg  [        `CFX_SSB_W-1:0] s_ssb_index,
    output reg  [    `CFX_SSB_ROW_W-1:0] s_ssb,
    output wire                          s_live,
    // stage D
    input  wire                          d_first_reg,
    input  wire [        `CFX_OPR_W-1:0] d_op_reg,
    input  wire [    `CFX_ESB_ROW_W-1:0] d_esb_reg,
    input  wire                          d_has_ssb_reg,
    input  wire [        `CFX_SSB_W-1:0] d_ssb_index_reg,
    input  wire [    `CFX_SSB_ROW_W-1:0] d_ssb_reg,
    input  wire [                   7:0] d_count_reg,
    output wire [    `CFX_ESB_ROW_W-1:0] d_esb,
    output reg                           d_has_ssb,
    output reg  [        `CFX_SSB_W-1:0] d_ssb_index,
    output reg  [    `CFX_SSB_ROW_W-1:0] d_ssb,
    output wire [                   7:0] d_count,
    output wire                          d_is_end,
    // held frame
    input  wire                          held_live,
    input  wire [        `CFX_ESB_W-1:0] held_esb_index,
    input  wire [    `CFX_ESB_ROW_W-1:0] held_esb_reg,
    input  wire                          held_has_ssb_reg,
    input  wire [        `CFX_SSB_W-1:0] held_ssb_index_reg,
    input  wire [    `CFX_SSB_ROW_W-1:0] held_ssb_reg,
    input  wire [       `CFX_SLOT_W-1:0] held_slot_reg,
    input  wire [        `CFX_GEN_W-1:0] held_gen_reg,
    output wire                          held_live_ok,
    // write leaving W and the write buffers
    input  wire                          w_valid,
    input  wire                          w_first,
    input  wire                          w_esb_we,
    input  wire [        `CFX_ESB_W-1:0] w_esb_index,
    input  wire [    `CFX_ESB_ROW_W-1:0] w_esb_row,
    input  wire                          w_ssb_we,
    input  wire [        `CFX_SSB_W-1:0] w_ssb_index,
    input  wire [    `CFX_SSB_ROW_W-1:0] w_ssb_row,
    input  wire                          w_inc_valid,
    input  wire [       `CFX_SLOT_W-1:0] w_login_slot,
    input  wire [        `CFX_GEN_W-1:0] w_login_gen,
    input  wire [                   1:0] w_dec_count,
    input  wire                          esb_wb_valid_reg,
    input  wire [        `CFX_ESB_W-1:0] esb_wb_index_reg,
    input  wire [    `CFX_ESB_ROW_W-1:0] esb_wb_row_reg,
    input  wire                          ssb_wb_valid_reg,
    input  wire [        `CFX_SSB_W-1:0] ssb_wb_index_reg,
    input  wire [    `CFX_SSB_ROW_W-1:0] ssb_wb_row_reg,
    // login liveness and sequence counters
    input  wire [   (1<<LOGIN_LOG2)-1:0] live_valid,
    input  wire [ 4*(1<<LOGIN_LOG2)-1:0] live_gen,
    output wire [       `CFX_SLOT_W-1:0] m_seq_query_slot,
    input  wire [                   7:0] s_seq_query_count
);

  localparam ESB_ROW_W = `CFX_ESB_ROW_W;
  localparam SSB_ROW_W = `CFX_SSB_ROW_W;
  localparam OPR_W = `CFX_OPR_W;

  // ---- Read network and refresh -----------------------------------------------------------------
  // Newest first: held rows, the write leaving W, the write buffer, the RAM.
  function automatic [ESB_ROW_W-1:0] esb_read;
    input [`CFX_ESB_W-1:0] index;
    input [ESB_ROW_W-1:0] ram;
    begin
      if (held_live && held_esb_index == index) esb_read = held_esb_reg;
      else if (w_valid && w_esb_we && w_esb_index == index) esb_read = w_esb_row;
      else if (esb_wb_valid_reg && esb_wb_index_reg == index) esb_read = esb_wb_row_reg;
      else esb_read = ram;
    end
  endfunction

  function automatic [SSB_ROW_W-1:0] ssb_read;
    input [`CFX_SSB_W-1:0] index;
    input [SSB_ROW_W-1:0] ram;
    begin
      if (held_live && held_has_ssb_reg && held_ssb_index_reg == index) ssb_read = held_ssb_reg;
      else if (w_valid && w_ssb_we && w_ssb_index == index) ssb_read = w_ssb_row;
      else if (ssb_wb_valid_reg && ssb_wb_index_reg == index) ssb_read = ssb_wb_row_reg;
      else ssb_read = ram;
    end
  endfunction

  function automatic [ESB_ROW_W-1:0] esb_refresh;
    input [`CFX_ESB_W-1:0] index;
    input [ESB_ROW_W-1:0] row;
    begin
      if (w_valid && w_esb_we && w_esb_index == index) esb_refresh = w_esb_row;
      else esb_refresh = row;
    end
  endfunction

  // SSB of an operation: the open slot with its SEQ_ID, or the youngest open
  // slot for a start-of-sequence check, an ABTS or an abort. The top bit
  // marks a parked slot, whose SSB row is never read, and the bit below it
  // names the slot. With no slot open, the passes of an abort read the
  // unread records, the first pass slot 0 and the second pass slot 1.
  function automatic [`CFX_SSB_W+2:0] ssb_select;
    input [OPR_W-1:0] op;
    input [ESB_ROW_W-1:0] row;
    reg [`CFX_SQ_W-1:0] slot0;
    reg [`CFX_SQ_W-1:0] slot1;
    reg [`CFX_HDR_W-1:0] hdr;
    reg [7:0] id;
    reg [1:0] unread;
    reg youngest;
    reg oldest;
    reg wants_youngest;
    reg wants_oldest;
    reg aborts;
    begin
      slot0 = row[`CFX_ESB_SLOT0];
      slot1 = row[`CFX_ESB_SLOT1];
      hdr = op[`CFX_OPR_HDR];
      id = hdr[`CFX_HDR_SEQ_ID];
      youngest = (slot0[`CFX_SQ_OPEN] && slot1[`CFX_SQ_OPEN]) ? !row[`CFX_ESB_OLDER] :
                                                                   !slot0[`CFX_SQ_OPEN];
      oldest = (slot0[`CFX_SQ_OPEN] && slot1[`CFX_SQ_OPEN]) ? row[`CFX_ESB_OLDER] :
                                                                 slot1[`CFX_SQ_OPEN];
      aborts = (op[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER && op[`CFX_OPR_CLASS] == `CFX_CLASS_ABTS) ||
               (op[`CFX_OPR_KIND] == `CFX_TOP_HOST &&
                op[`CFX_OPR_OPCODE] == `CFX_CMD_ABORT_EXCHANGE);
      unread = aborts ? row[`CFX_ESB_UNREAD] : 2'b00;
      wants_oldest = op[`CFX_OPR_KIND] == `CFX_TOP_HOST && op[`CFX_OPR_CLOSE_FIRST] &&
                     (op[`CFX_OPR_OPCODE] == `CFX_CMD_CLOSE_EXCHANGE ||
                      op[`CFX_OPR_OPCODE] == `CFX_CMD_ABORT_EXCHANGE);
      wants_youngest = (op[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER &&
                        (op[`CFX_OPR_CLASS] == `CFX_CLASS_ABTS ||
                         (op[`CFX_OPR_CLASS] == `CFX_CLASS_CONTEXT && row[`CFX_ESB_SEQCNT_CI]))) ||
                       (op[`CFX_OPR_KIND] == `CFX_TOP_HOST && !op[`CFX_OPR_CLOSE_FIRST] &&
                        (op[`CFX_OPR_OPCODE] == `CFX_CMD_ABORT_EXCHANGE ||
                         op[`CFX_OPR_OPCODE] == `CFX_CMD_CLOSE_EXCHANGE));
      ssb_select = {(`CFX_SSB_W + 3) {1'b0}};
      if (op[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER && op[`CFX_OPR_CLASS] == `CFX_CLASS_CONTEXT &&
          slot0[`CFX_SQ_OPEN] && slot0[`CFX_SQ_ID] == id)
        ssb_select = {slot0[`CFX_SQ_PARKED], 1'b0, 1'b1, slot0[`CFX_SQ_SSB]};
      else if (op[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER && op[`CFX_OPR_CLASS] == `CFX_CLASS_CONTEXT &&
               slot1[`CFX_SQ_OPEN] && slot1[`CFX_SQ_ID] == id)
        ssb_select = {slot1[`CFX_SQ_PARKED], 1'b1, 1'b1, slot1[`CFX_SQ_SSB]};
      else if (wants_youngest && (slot0[`CFX_SQ_OPEN] || slot1[`CFX_SQ_OPEN] || unread[1]))
        ssb_select = youngest ? {slot1[`CFX_SQ_PARKED], 1'b1, 1'b1, slot1[`CFX_SQ_SSB]} :
                                {slot0[`CFX_SQ_PARKED], 1'b0, 1'b1, slot0[`CFX_SQ_SSB]};
      else if (wants_oldest && (slot0[`CFX_SQ_OPEN] || slot1[`CFX_SQ_OPEN] || unread[0]))
        ssb_select = oldest ? {slot1[`CFX_SQ_PARKED], 1'b1, 1'b1, slot1[`CFX_SQ_SSB]} :
                              {slot0[`CFX_SQ_PARKED], 1'b0, 1'b1, slot0[`CFX_SQ_SSB]};
      if (!row[`CFX_ESB_VALID] || op[`CFX_OPR_READS_LOGIN]) ssb_select = {(`CFX_SSB_W + 3) {1'b0}};
      if (op[`CFX_OPR_KIND] == `CFX_TOP_TIMER) begin
        ssb_select = {2'b00, 1'b1, op[`CFX_OPR_CHECK_SSB]};
        if (!op[`CFX_OPR_READS_ESB]) ssb_select = {2'b00, 1'b1, op[`CFX_OPR_CHECK_SSB]};
        else if (slot0[`CFX_SQ_OPEN] && slot0[`CFX_SQ_SSB] == op[`CFX_OPR_CHECK_SSB])
          ssb_select[`CFX_SSB_W+2] = slot0[`CFX_SQ_PARKED];
        else if (slot1[`CFX_SQ_OPEN] && slot1[`CFX_SQ_SSB] == op[`CFX_OPR_CHECK_SSB])
          ssb_select[`CFX_SSB_W+2:`CFX_SSB_W+1] = {slot1[`CFX_SQ_PARKED], 1'b1};
      end
    end
  endfunction

  // SSB row of a parked sequence, rebuilt from the record in its ESB
  function automatic [SSB_ROW_W-1:0] parked_row;
    input [`CFX_ESB_W-1:0] index;
    input [ESB_ROW_W-1:0] row;
    input which;
    reg [`CFX_SQ_W-1:0] slot;
    begin
      slot = which ? row[`CFX_ESB_SLOT1] : row[`CFX_ESB_SLOT0];
      parked_row = {SSB_ROW_W{1'b0}};
      parked_row[`CFX_SSB_VALID] = 1'b1;
      parked_row[`CFX_SSB_SEQ_ID] = slot[`CFX_SQ_ID];
      parked_row[`CFX_SSB_ESB] = index;
      parked_row[`CFX_SSB_RING] = row[`CFX_ESB_PARK_RING];
      parked_row[`CFX_SSB_EXPECTED] = row[`CFX_ESB_PARK_EXPECTED];
      parked_row[`CFX_SSB_OFFSET] = row[`CFX_ESB_PARK_OFFSET];
      parked_row[`CFX_SSB_FIRST]        = row[`CFX_ESB_PARK_EXPECTED] - 16'd1 -
                                          {15'd0, row[`CFX_ESB_PARK_FIRST_BACK]};
      parked_row[`CFX_SSB_BYTES] = {20'd0, row[`CFX_ESB_PARK_BYTES]};
      parked_row[`CFX_SSB_LOSS] = row[`CFX_ESB_PARK_LOSS];
      parked_row[`CFX_SSB_DISCARDING] = row[`CFX_ESB_PARK_DISCARDING];
      parked_row[`CFX_SSB_UNS_SLOT] = row[`CFX_ESB_PARK_UNS_SLOT];
      parked_row[`CFX_SSB_TIME] = row[`CFX_ESB_PARK_TIME];
      parked_row[`CFX_SSB_OFFSET_UNKNOWN] = row[`CFX_ESB_PARK_OFFSET_UNKNOWN];
      parked_row[`CFX_SSB_LEADS] = row[`CFX_ESB_PARK_LEADS];
      parked_row[`CFX_SSB_ANCHOR] = row[`CFX_ESB_PARK_EXPECTED] - 16'd1;
    end
  endfunction

  // ---- Stage E ------------------------------------------------------------------------------------

  assign e_esb = e_first_reg ? (e_op_reg[`CFX_OPR_READS_ESB] ? esb_read(
      e_op_reg[`CFX_OPR_ESB], esb_rdata
  ) : {ESB_ROW_W{1'b0}}) : esb_refresh(
      e_op_reg[`CFX_OPR_ESB], e_esb_reg
  );
  assign e_param = e_first_reg ? s_param_rd_data : e_param_reg;
  wire [`CFX_SSB_W+2:0] e_choice;

  assign e_choice = (e_op_reg[`CFX_OPR_READS_ESB] || e_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER) ? ssb_select(
      e_op_reg, e_esb
  ) : {(`CFX_SSB_W + 3) {1'b0}};
  assign e_select = e_choice[`CFX_SSB_W:0];
  assign e_reads_ssb = e_valid_reg && advance && e_choice[`CFX_SSB_W] && !e_choice[`CFX_SSB_W+2];

  // ---- Stage S ------------------------------------------------------------------------------------
  wire [ `CFX_SSB_W+2:0] s_reselect;
  wire [`CFX_SLOT_W-1:0] s_slot;
  wire [            3:0] s_gen;

  assign s_esb = esb_refresh(s_op_reg[`CFX_OPR_ESB], s_esb_reg);
  assign s_reselect = (s_op_reg[`CFX_OPR_READS_ESB] || s_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER) ? ssb_select(
      s_op_reg, s_esb
  ) : {(`CFX_SSB_W + 3) {1'b0}};

  always @(*) begin
    s_has_ssb   = s_has_ssb_reg;
    s_ssb_index = s_ssb_index_reg;
    s_ssb       = s_first_reg ? ssb_read(s_ssb_index_reg, ssb_rdata) : s_ssb_reg;
    if (w_valid && w_ssb_we && w_ssb_index == s_ssb_index) s_ssb = w_ssb_row;
    // a changed pointer comes with the row it points to
    if (w_valid && w_esb_we && w_ssb_we && w_esb_index == s_op_reg[`CFX_OPR_ESB] &&
        s_reselect[`CFX_SSB_W] && s_reselect[`CFX_SSB_W-1:0] == w_ssb_index) begin
      s_has_ssb   = 1'b1;
      s_ssb_index = w_ssb_index;
      s_ssb       = w_ssb_row;
    end
    if (s_reselect[`CFX_SSB_W] && s_reselect[`CFX_SSB_W+2]) begin
      s_has_ssb   = 1'b1;
      s_ssb_index = s_reselect[`CFX_SSB_W-1:0];
      s_ssb       = parked_row(s_op_reg[`CFX_OPR_ESB], s_esb, s_reselect[`CFX_SSB_W+1]);
    end
  end

  // login liveness of the exchange (the held one for an end pass)
  wire [`CFX_LKL_W-1:0] s_login;
  assign s_login = s_op_reg[`CFX_OPR_LOGIN];
  assign s_slot = s_op_reg[`CFX_OPR_READS_LOGIN] ? s_login[`CFX_LKL_SLOT] : s_esb[`CFX_ESB_SLOT];
  assign s_gen = s_esb[`CFX_ESB_GEN];
  assign s_live = live_valid[s_slot[LOGIN_LOG2-1:0]] &&
                  (live_gen[4*s_slot[LOGIN_LOG2-1:0]+:4] == s_gen) &&
                  ((s_slot >> LOGIN_LOG2) == 0);
  assign m_seq_query_slot = s_slot;

  // ---- Stage D ------------------------------------------------------------------------------------
  wire [`CFX_SSB_W+2:0] d_reselect;
  wire [`CFX_SSB_W+2:0] d_parked;

  assign d_is_end = d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_END;

  // The end pass checks the login of its exchange again (a removal in the
  // window drops the frame), so the held row is checked at D.
  assign held_live_ok = live_valid[held_slot_reg[LOGIN_LOG2-1:0]] &&
                        (live_gen[4*held_slot_reg[LOGIN_LOG2-1:0]+:4] == held_gen_reg) &&
                        ((held_slot_reg >> LOGIN_LOG2) == 0);
  assign d_esb = esb_refresh(d_op_reg[`CFX_OPR_ESB], d_esb_reg);
  assign d_reselect = (d_op_reg[`CFX_OPR_READS_ESB] || d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER) ? ssb_select(
      d_op_reg, d_esb
  ) : {(`CFX_SSB_W + 3) {1'b0}};
  assign d_parked = (d_op_reg[`CFX_OPR_READS_ESB] || d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER) ? ssb_select(
      d_op_reg, w_esb_row
  ) : {(`CFX_SSB_W + 3) {1'b0}};

  always @(*) begin
    d_has_ssb   = d_has_ssb_reg;
    d_ssb_index = d_ssb_index_reg;
    d_ssb       = d_ssb_reg;
    if (w_valid && w_ssb_we && w_ssb_index == d_ssb_index) d_ssb = w_ssb_row;
    if (w_valid && w_esb_we && w_ssb_we && w_esb_index == d_op_reg[`CFX_OPR_ESB] &&
        d_reselect[`CFX_SSB_W] && d_reselect[`CFX_SSB_W-1:0] == w_ssb_index) begin
      d_has_ssb   = 1'b1;
      d_ssb_index = w_ssb_index;
      d_ssb       = w_ssb_row;
    end
    // A row parked by the write leaving W is rebuilt from that write, so the
    // rebuilt fields come straight from its register. A row parked earlier
    // was rebuilt at S.
    if (w_valid && w_esb_we && w_esb_index == d_op_reg[`CFX_OPR_ESB] && d_parked[`CFX_SSB_W] &&
        d_parked[`CFX_SSB_W+2]) begin
      d_has_ssb   = 1'b1;
      d_ssb_index = d_parked[`CFX_SSB_W-1:0];
      d_ssb       = parked_row(d_op_reg[`CFX_OPR_ESB], w_esb_row, d_parked[`CFX_SSB_W+1]);
    end
    if (d_is_end) begin
      d_has_ssb   = held_has_ssb_reg;
      d_ssb_index = held_ssb_index_reg;
      d_ssb       = held_ssb_reg;
    end
  end

  wire [`CFX_SLOT_W-1:0] d_query_slot;
  wire [ `CFX_GEN_W-1:0] d_query_gen;
  wire [ `CFX_LKL_W-1:0] d_login;

  assign d_login = d_op_reg[`CFX_OPR_LOGIN];
  assign d_query_slot = d_op_reg[`CFX_OPR_READS_LOGIN] ? d_login[`CFX_LKL_SLOT] : d_esb[`CFX_ESB_SLOT];
  assign d_query_gen = d_op_reg[`CFX_OPR_READS_LOGIN] ? d_login[`CFX_LKL_GEN] : d_esb[`CFX_ESB_GEN];

  // The operation now in W presents its counter updates from this cycle on,
  // so the query of the cycle before missed all of them. The login table
  // drops the updates of another generation, and so does the correction.
  wire       w_same_slot;
  wire [7:0] w_count_up;
  wire [7:0] w_count_down;

  assign w_same_slot = w_valid && w_first && w_login_slot == d_query_slot &&
                       w_login_gen == d_query_gen;
  assign w_count_up = {7'd0, w_same_slot && w_inc_valid};
  assign w_count_down = w_same_slot ? {6'd0, w_dec_count} : 8'd0;
  assign d_count = d_first_reg ? s_seq_query_count + w_count_up - w_count_down : d_count_reg;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
