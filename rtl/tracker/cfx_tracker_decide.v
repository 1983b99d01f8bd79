// ============================================================================
// cfx_tracker_decide.v : decision stage of the context pipeline
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Operation records and rows go whole to every decision module, and each
// module reads the fields it needs.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_decide #(
    parameter MAX_PAYLOAD = 2112
) (
    // operation
    input  wire [                 `CFX_TOP_W-1:0] op_kind,
    input  wire [               `CFX_CLASS_W-1:0] op_class,
    input  wire [               `CFX_FLAGS_W-1:0] op_flags,
    input  wire [                 `CFX_HDR_W-1:0] op_hdr,
    input  wire [                 `CFX_LKL_W-1:0] op_login,
    input  wire [                 `CFX_XLU_W-1:0] op_lookup,
    input  wire [                 `CFX_LEN_W-1:0] op_length,
    input  wire                                   op_crc_good,
    input  wire                                   op_oversize,
    input  wire [          `CFX_CMD_OPCODE_W-1:0] op_opcode,
    input  wire [                           31:0] op_tag,
    input  wire [                `CFX_BUFD_W-1:0] op_bufd,
    input  wire                                   op_index_ok,
    input  wire [                 `CFX_ESB_W-1:0] op_esb_index,
    input  wire                                   op_close_first,
    input  wire                                   op_second_pass,
    input  wire [          `CFX_WHEEL_SLOT_W-1:0] op_check_slot,
    input  wire                                   op_stale_only,
    input  wire [              `CFX_HANDLE_W-1:0] op_handle,
    input  wire [        `CFX_FRAME_NUMBER_W-1:0] op_frame,
    // operands
    input  wire [             `CFX_ESB_ROW_W-1:0] esb_row,
    input  wire [         `CFX_LOGIN_PARAM_W-1:0] param,
    input  wire                                   has_ssb,
    input  wire [                 `CFX_SSB_W-1:0] ssb_index,
    input  wire [             `CFX_SSB_ROW_W-1:0] ssb_row,
    input  wire                                   live_ok,
    input  wire [                            7:0] login_count,
    input  wire                                   ssb_available,
    input  wire [                 `CFX_SSB_W-1:0] ssb_pop_index,
    input  wire                                   uns_ok,
    input  wire [            `CFX_UNS_SLOT_W-1:0] uns_slot,
    input  wire [                           15:0] timer_now,
    input  wire                                   held_activity,
    // held frame
    input  wire [                `CFX_PLAN_W-1:0] held_plan,
    input  wire [                 `CFX_HDR_W-1:0] held_hdr,
    input  wire [               `CFX_FLAGS_W-1:0] held_flags,
    input  wire [             `CFX_ESB_ROW_W-1:0] held_esb,
    input  wire [             `CFX_SSB_ROW_W-1:0] held_ssb,
    // header pass result
    output reg  [                `CFX_PLAN_W-1:0] plan,
    output reg                                    ssb_pop,
    output reg                                    uns_probe,
    // writes
    output reg                                    esb_we,
    output reg  [                 `CFX_ESB_W-1:0] esb_write_index,
    output reg  [             `CFX_ESB_ROW_W-1:0] esb_write_row,
    output reg                                    ssb_we,
    output reg  [                 `CFX_SSB_W-1:0] ssb_write_index,
    output reg  [             `CFX_SSB_ROW_W-1:0] ssb_write_row,
    // records
    output reg  [             `CFX_REC_COUNT-1:0] rec_valid,
    output reg  [ `CFX_REC_COUNT*`CFX_PLOP_W-1:0] rec_data,
    // side effects
    output reg                                    commit_valid,
    output reg                                    commit_keep,
    output reg                                    delete_valid,
    output reg                                    free_valid,
    output reg                                    inc_valid,
    output reg  [                            1:0] dec_count,
    output reg  [                `CFX_SLOT_W-1:0] login_slot,
    output wire [                 `CFX_GEN_W-1:0] login_gen,
    output reg  [                            1:0] push_count,
    output reg  [                 `CFX_SSB_W-1:0] push_index0,
    output reg  [                 `CFX_SSB_W-1:0] push_index1,
    output reg                                    drop_valid,
    output reg  [                `CFX_DROP_W-1:0] drop_reason,
    output reg                                    accept_valid,
    output reg                                    terminate_valid,
    output reg  [                 `CFX_ESB_W-1:0] terminate_esb,
    // timer checks, wheel and login map
    output wire                                   check_second_valid,
    output wire [                 `CFX_ESB_W-1:0] check_second_esb,
    output reg  [            `CFX_WREQ_COUNT-1:0] wheel_valid,
    output reg  [`CFX_WREQ_COUNT*`CFX_WREQ_W-1:0] wheel_data,
    output reg                                    map_valid,
    output reg                                    map_set
);


  // ---- Header pass -----------------------------------------------------------------------
  wire [   `CFX_PLAN_W-1:0] header_plan;
  wire                      header_ssb_pop;
  wire [`CFX_ESB_ROW_W-1:0] header_esb_row;
  wire [   `CFX_PLOP_W-1:0] header_record;

  cfx_tracker_header #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) header (
      .op_class     (op_class),
      .op_flags     (op_flags),
      .op_hdr       (op_hdr),
      .op_login     (op_login),
      .op_lookup    (op_lookup),
      .op_index_ok  (op_index_ok),
      .op_esb_index (op_esb_index),
      .op_handle    (op_handle),
      .op_frame     (op_frame),
      .esb_row      (esb_row),
      .param        (param),
      .has_ssb      (has_ssb),
      .ssb_index    (ssb_index),
      .ssb_row      (ssb_row),
      .live_ok      (live_ok),
      .login_count  (login_count),
      .ssb_available(ssb_available),
      .ssb_pop_index(ssb_pop_index),
      .plan         (header_plan),
      .ssb_pop      (header_ssb_pop),
      .esb_write_row(header_esb_row),
      .record       (header_record)
  );

  // ---- End pass --------------------------------------------------------------------------
  wire                                  end_uns_probe;
  wire                                  end_esb_we;
  wire [                `CFX_ESB_W-1:0] end_esb_write_index;
  wire [            `CFX_ESB_ROW_W-1:0] end_esb_write_row;
  wire                                  end_ssb_we;
  wire [                `CFX_SSB_W-1:0] end_ssb_write_index;
  wire [            `CFX_SSB_ROW_W-1:0] end_ssb_write_row;
  wire [            `CFX_REC_COUNT-1:0] end_rec_valid;
  wire [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] end_rec_data;
  wire                                  end_commit_valid;
  wire                                  end_commit_keep;
  wire                                  end_delete_valid;
  wire                                  end_inc_valid;
  wire [                           1:0] end_dec_count;
  wire [               `CFX_SLOT_W-1:0] end_login_slot;
  wire [                           1:0] end_push_count;
  wire [                `CFX_SSB_W-1:0] end_push_index0;
  wire [                `CFX_SSB_W-1:0] end_push_index1;
  wire [                           1:0] end_push_keep;
  wire                                  end_drop_valid;
  wire [               `CFX_DROP_W-1:0] end_drop_reason;
  wire                                  end_accept_valid;
  wire                                  end_terminate_valid;
  wire                                  end_arm_valid;
  wire [         `CFX_WHEEL_SLOT_W-1:0] end_arm_slot;
  wire                                  end_disarm_valid;
  wire                                  fence_end_write;

  cfx_tracker_end end_pass (
      .op_length      (op_length),
      .op_crc_good    (op_crc_good),
      .op_oversize    (op_oversize),
      .op_handle      (op_handle),
      .has_ssb        (has_ssb),
      .ssb_row        (ssb_row),
      .live_ok        (live_ok),
      .uns_ok         (uns_ok),
      .uns_slot       (uns_slot),
      .timer_now      (timer_now),
      .held_plan      (held_plan),
      .held_hdr       (held_hdr),
      .held_flags     (held_flags),
      .held_esb       (held_esb),
      .held_ssb       (held_ssb),
      .record_write   (fence_end_write),
      .uns_probe      (end_uns_probe),
      .esb_we         (end_esb_we),
      .esb_write_index(end_esb_write_index),
      .esb_write_row  (end_esb_write_row),
      .ssb_we         (end_ssb_we),
      .ssb_write_index(end_ssb_write_index),
      .ssb_write_row  (end_ssb_write_row),
      .rec_valid      (end_rec_valid),
      .rec_data       (end_rec_data),
      .commit_valid   (end_commit_valid),
      .commit_keep    (end_commit_keep),
      .delete_valid   (end_delete_valid),
      .inc_valid      (end_inc_valid),
      .dec_count      (end_dec_count),
      .login_slot     (end_login_slot),
      .push_count     (end_push_count),
      .push_index0    (end_push_index0),
      .push_index1    (end_push_index1),
      .push_keep      (end_push_keep),
      .drop_valid     (end_drop_valid),
      .drop_reason    (end_drop_reason),
      .accept_valid   (end_accept_valid),
      .terminate_valid(end_terminate_valid),
      .arm_valid      (end_arm_valid),
      .arm_slot       (end_arm_slot),
      .disarm_valid   (end_disarm_valid)
  );

  // ---- Host commands ---------------------------------------------------------------------
  wire                                  host_esb_we;
  wire [            `CFX_ESB_ROW_W-1:0] host_esb_write_row;
  wire [            `CFX_REC_COUNT-1:0] host_rec_valid;
  wire [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] host_rec_data;
  wire                                  host_delete_valid;
  wire                                  host_free_valid;
  wire [                           1:0] host_dec_count;
  wire [                           1:0] host_push_count;
  wire [                `CFX_SSB_W-1:0] host_push_index0;
  wire [                `CFX_SSB_W-1:0] host_push_index1;
  wire [                           1:0] host_push_keep;

  cfx_tracker_host host (
      .op_opcode     (op_opcode),
      .op_tag        (op_tag),
      .op_bufd       (op_bufd),
      .op_index_ok   (op_index_ok),
      .op_esb_index  (op_esb_index),
      .op_close_first(op_close_first),
      .esb_row       (esb_row),
      .has_ssb       (has_ssb),
      .ssb_index     (ssb_index),
      .ssb_row       (ssb_row),
      .esb_we        (host_esb_we),
      .esb_write_row (host_esb_write_row),
      .rec_valid     (host_rec_valid),
      .rec_data      (host_rec_data),
      .delete_valid  (host_delete_valid),
      .free_valid    (host_free_valid),
      .dec_count     (host_dec_count),
      .push_count    (host_push_count),
      .push_index0   (host_push_index0),
      .push_index1   (host_push_index1),
      .push_keep     (host_push_keep)
  );

  // ---- Termination -----------------------------------------------------------------------
  wire                                  term_esb_we;
  wire [            `CFX_ESB_ROW_W-1:0] term_esb_write_row;
  wire [            `CFX_REC_COUNT-1:0] term_rec_valid;
  wire [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] term_rec_data;
  wire                                  term_delete_valid;
  wire [                           1:0] term_dec_count;
  wire [                           1:0] term_push_count;
  wire [                `CFX_SSB_W-1:0] term_push_index0;
  wire [                `CFX_SSB_W-1:0] term_push_index1;
  wire [                           1:0] term_push_keep;

  cfx_tracker_terminate terminate (
      .op_esb_index (op_esb_index),
      .op_stale_only(op_stale_only),
      .live_ok      (live_ok),
      .esb_row      (esb_row),
      .has_ssb      (has_ssb),
      .ssb_index    (ssb_index),
      .ssb_row      (ssb_row),
      .esb_we       (term_esb_we),
      .esb_write_row(term_esb_write_row),
      .rec_valid    (term_rec_valid),
      .rec_data     (term_rec_data),
      .delete_valid (term_delete_valid),
      .dec_count    (term_dec_count),
      .push_count   (term_push_count),
      .push_index0  (term_push_index0),
      .push_index1  (term_push_index1),
      .push_keep    (term_push_keep)
  );

  // ---- Timer checks ----------------------------------------------------------------------
  wire                                  timer_second_valid;
  wire                                  timer_esb_we;
  wire [            `CFX_ESB_ROW_W-1:0] timer_esb_write_row;
  wire [            `CFX_REC_COUNT-1:0] timer_rec_valid;
  wire [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] timer_rec_data;
  wire [                           1:0] timer_dec_count;
  wire [                           1:0] timer_push_count;
  wire [                `CFX_SSB_W-1:0] timer_push_index0;
  wire [                `CFX_SSB_W-1:0] timer_push_index1;
  wire [                           1:0] timer_push_keep;
  wire                                  timer_arm_valid;
  wire [         `CFX_WHEEL_SLOT_W-1:0] timer_arm_slot;

  cfx_tracker_timer timer (
      .op_second_pass(op_second_pass),
      .op_check_slot (op_check_slot),
      .op_index_ok   (op_index_ok),
      .op_esb_index  (op_esb_index),
      .esb_row       (esb_row),
      .ssb_index     (ssb_index),
      .ssb_row       (ssb_row),
      .held_activity (held_activity),
      .timer_now     (timer_now),
      .second_valid  (timer_second_valid),
      .second_esb    (check_second_esb),
      .esb_we        (timer_esb_we),
      .esb_write_row (timer_esb_write_row),
      .rec_valid     (timer_rec_valid),
      .rec_data      (timer_rec_data),
      .dec_count     (timer_dec_count),
      .push_count    (timer_push_count),
      .push_index0   (timer_push_index0),
      .push_index1   (timer_push_index1),
      .push_keep     (timer_push_keep),
      .arm_valid     (timer_arm_valid),
      .arm_slot      (timer_arm_slot)
  );

  assign check_second_valid = op_kind == `CFX_TOP_TIMER && !op_second_pass && timer_second_valid;

  // ---- Cut-through fence -------------------------------------------------------------
  wire        fence_hold;
  wire [97:0] fence_end_record;
  wire [63:0] fence_end_span;
  wire [97:0] fence_timer_record;

  cfx_tracker_fence #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) fence (
      .op_flags    (op_flags),
      .op_hdr      (op_hdr),
      .esb_row     (esb_row),
      .has_ssb     (has_ssb),
      .ssb_row     (ssb_row),
      .plan        (header_plan),
      .hold        (fence_hold),
      .op_length   (op_length),
      .accept      (end_accept_valid),
      .held_plan   (held_plan),
      .held_flags  (held_flags),
      .held_esb    (held_esb),
      .held_ssb    (held_ssb),
      .end_record  (fence_end_record),
      .end_span    (fence_end_span),
      .end_write   (fence_end_write),
      .timeout     (|timer_rec_valid),
      .timer_record(fence_timer_record)
  );

  // ---- Result of the operation -----------------------------------------------------------
  // SSBs released by the operation, which the wheel disarms; a kept one stays
  // out of the free list until its exchange is aborted, closed or terminated.
  reg [           1:0] released_count;
  reg [`CFX_SSB_W-1:0] released_index0;
  reg [`CFX_SSB_W-1:0] released_index1;
  reg [           1:0] released_keep;

  // Counter updates carry the generation of the exchange's login, so the
  // login table drops those of a login that is gone.
  assign login_gen = (op_kind == `CFX_TOP_RX_END) ? held_esb[`CFX_ESB_GEN] : esb_row[`CFX_ESB_GEN];

  always @(*) begin
    plan            = {`CFX_PLAN_W{1'b0}};
    ssb_pop         = 1'b0;
    uns_probe       = 1'b0;
    esb_we          = 1'b0;
    esb_write_index = op_esb_index;
    esb_write_row   = esb_row;
    ssb_we          = 1'b0;
    ssb_write_index = ssb_index;
    ssb_write_row   = ssb_row;
    rec_valid       = {`CFX_REC_COUNT{1'b0}};
    rec_data        = {(`CFX_REC_COUNT * `CFX_PLOP_W) {1'b0}};
    commit_valid    = 1'b0;
    commit_keep     = 1'b0;
    delete_valid    = 1'b0;
    free_valid      = 1'b0;
    inc_valid       = 1'b0;
    dec_count       = 2'd0;
    login_slot      = esb_row[`CFX_ESB_SLOT];
    released_count  = 2'd0;
    released_index0 = ssb_index;
    released_index1 = ssb_index;
    released_keep   = 2'd0;
    drop_valid      = 1'b0;
    drop_reason     = `CFX_DROP_NONE;
    accept_valid    = 1'b0;
    terminate_valid = 1'b0;
    terminate_esb   = held_plan[`CFX_PLAN_OLD_ESB];

    case (op_kind)
      `CFX_TOP_RX_HEADER: begin
        plan                                             = header_plan;
        ssb_pop                                          = header_ssb_pop;
        esb_write_row                                    = header_esb_row;
        rec_valid[`CFX_REC_MAIN]                         = 1'b1;
        rec_data[`CFX_REC_MAIN*`CFX_PLOP_W+:`CFX_PLOP_W] = header_record;
        if (fence_hold) rec_data[`CFX_REC_MAIN*`CFX_PLOP_W+`CFX_PLOP_MODE] = `CFX_MODE_HOLD;
      end

      `CFX_TOP_RX_END: begin
        uns_probe       = end_uns_probe;
        esb_we          = end_esb_we;
        esb_write_index = end_esb_write_index;
        esb_write_row   = end_esb_write_row;
        ssb_we          = end_ssb_we;
        ssb_write_index = end_ssb_write_index;
        ssb_write_row   = end_ssb_write_row;
        esb_write_row[`CFX_ESB_RECORD] = fence_end_record;
        ssb_write_row[`CFX_SSB_SPAN] = fence_end_span;
        rec_valid       = end_rec_valid;
        rec_data        = end_rec_data;
        commit_valid    = end_commit_valid;
        commit_keep     = end_commit_keep;
        delete_valid    = end_delete_valid;
        inc_valid       = end_inc_valid;
        dec_count       = end_dec_count;
        login_slot      = end_login_slot;
        released_count  = end_push_count;
        released_index0 = end_push_index0;
        released_index1 = end_push_index1;
        released_keep   = end_push_keep;
        drop_valid      = end_drop_valid;
        drop_reason     = end_drop_reason;
        accept_valid    = end_accept_valid;
        terminate_valid = end_terminate_valid;
      end

      `CFX_TOP_HOST: begin
        esb_we          = host_esb_we;
        esb_write_row   = host_esb_write_row;
        rec_valid       = host_rec_valid;
        rec_data        = host_rec_data;
        delete_valid    = host_delete_valid;
        free_valid      = host_free_valid;
        dec_count       = host_dec_count;
        released_count  = host_push_count;
        released_index0 = host_push_index0;
        released_index1 = host_push_index1;
        released_keep   = host_push_keep;
      end

      `CFX_TOP_TERMINATE: begin
        esb_we          = term_esb_we;
        esb_write_row   = term_esb_write_row;
        rec_valid       = term_rec_valid;
        rec_data        = term_rec_data;
        delete_valid    = term_delete_valid;
        dec_count       = term_dec_count;
        released_count  = term_push_count;
        released_index0 = term_push_index0;
        released_index1 = term_push_index1;
        released_keep   = term_push_keep;
      end

      `CFX_TOP_TIMER: begin
        esb_we          = timer_esb_we;
        esb_write_row   = timer_esb_write_row;
        esb_write_row[`CFX_ESB_RECORD] = fence_timer_record;
        rec_valid       = timer_rec_valid;
        rec_data        = timer_rec_data;
        dec_count       = timer_dec_count;
        released_count  = timer_push_count;
        released_index0 = timer_push_index0;
        released_index1 = timer_push_index1;
        released_keep   = timer_push_keep;
      end

      default: begin
      end
    endcase

    // login map: an exchange that commits, an index that is freed
    map_valid = (commit_valid && commit_keep) || free_valid;
    map_set = !free_valid;

    // free-list returns, without the kept releases
    push_count = released_count - {1'b0, released_keep[0]} - {1'b0, released_keep[1]};
    push_index0 = released_keep[0] ? released_index1 : released_index0;
    push_index1 = released_index1;
  end

  // ---- Wheel requests --------------------------------------------------------------------
  // Every released SSB that was open in the row before the operation is
  // disarmed at its slot; an SSB reserved by a header pass was never armed.
  // A sequence parked on the SSB of the one it ends disarms that one's slot
  // without a return.
  reg     [`CFX_ESB_ROW_W-1:0] row_before;
  reg     [     `CFX_SQ_W-1:0] before0;
  reg     [     `CFX_SQ_W-1:0] before1;
  reg     [    `CFX_SSB_W-1:0] returned;
  reg     [   `CFX_WREQ_W-1:0] request;
  integer                      item;
  wire                         disarm_only;

  assign disarm_only = op_kind == `CFX_TOP_RX_END && end_disarm_valid;

  always @(*) begin
    wheel_valid = {`CFX_WREQ_COUNT{1'b0}};
    wheel_data  = {(`CFX_WREQ_COUNT * `CFX_WREQ_W) {1'b0}};
    row_before  = (op_kind == `CFX_TOP_RX_END) ? held_esb : esb_row;
    before0     = row_before[`CFX_ESB_SLOT0];
    before1     = row_before[`CFX_ESB_SLOT1];
    for (item = 0; item < 2; item = item + 1) begin
      returned = (item == 0) ? released_index0 : released_index1;
      request = {`CFX_WREQ_W{1'b0}};
      request[`CFX_WREQ_SSB] = returned;
      if (before0[`CFX_SQ_OPEN] && before0[`CFX_SQ_SSB] == returned) begin
        wheel_valid[item] = released_count > item[1:0] || (item == 0 && disarm_only);
        request[`CFX_WREQ_SLOT] = before0[`CFX_SQ_WHEEL];
      end else if (before1[`CFX_SQ_OPEN] && before1[`CFX_SQ_SSB] == returned) begin
        wheel_valid[item] = released_count > item[1:0] || (item == 0 && disarm_only);
        request[`CFX_WREQ_SLOT] = before1[`CFX_SQ_WHEEL];
      end
      wheel_data[item*`CFX_WREQ_W+:`CFX_WREQ_W] = request;
    end

    request = {`CFX_WREQ_W{1'b0}};
    request[`CFX_WREQ_SET] = 1'b1;
    request[`CFX_WREQ_NOW] = timer_now;
    if (op_kind == `CFX_TOP_RX_END) begin
      wheel_valid[2] = end_arm_valid;
      request[`CFX_WREQ_SSB] = end_ssb_write_index;
      request[`CFX_WREQ_SLOT] = end_arm_slot;
    end else begin
      wheel_valid[2] = op_kind == `CFX_TOP_TIMER && timer_arm_valid;
      request[`CFX_WREQ_SSB] = ssb_index;
      request[`CFX_WREQ_SLOT] = timer_arm_slot;
    end
    wheel_data[2*`CFX_WREQ_W+:`CFX_WREQ_W] = request;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
