// ============================================================================
// cfx_place.v : placement engine
// ============================================================================
`include "cfx_defs.vh"

module cfx_place #(
    parameter MAX_PAYLOAD = 2112,
    parameter EXCH_LOG2   = 12
) (
    input wire clk,
    input wire rst,

    // ---- Records from the sequence tracker ---------------------------------
    input  wire                   s_plop_valid,
    output wire                   s_plop_ready,
    input  wire [`CFX_PLOP_W-1:0] s_plop_data,

    // ---- Payload buffer ----------------------------------------------------
    output wire                           m_pbuf_rd_valid,
    input  wire                           m_pbuf_rd_ready,
    output wire [   `CFX_PBUF_SLOT_W-1:0] m_pbuf_rd_row,
    input  wire                           s_pbuf_rd_valid,
    input  wire [      2*`CFX_BEAT_W-1:0] s_pbuf_rd_data,
    input  wire [      `CFX_HANDLE_W-1:0] pbuf_write_row,
    input  wire [`CFX_FRAME_NUMBER_W-1:0] pbuf_write_frame,
    output wire [      `CFX_HANDLE_W-1:0] m_pbuf_release_row,
    output wire                           m_free_valid,
    input  wire                           free_room,
    output wire [      `CFX_HANDLE_W-1:0] m_free_start,
    output wire [      `CFX_HANDLE_W-1:0] m_free_end,
    output wire                           free_go,
    input  wire [      `CFX_PBUF_ROW_W:0] rows_in_use,

    // ---- Scatter loads -----------------------------------------------------
    input  wire                      s_load_valid,
    output wire                      s_load_ready,
    input  wire [   `CFX_ADDR_W-1:0] s_load_list_addr,
    input  wire [              15:0] s_load_count,
    input  wire [`CFX_SCATTER_W-1:0] s_load_base,
    output wire                      m_load_done,
    output wire                      m_load_error,

    // ---- Data write requester ----------------------------------------------
    output wire                       m_dw_aw_valid,
    input  wire                       m_dw_aw_ready,
    output wire [    `CFX_ADDR_W-1:0] m_dw_aw_addr,
    output wire [                7:0] m_dw_aw_len,
    output wire                       m_dw_w_valid,
    input  wire                       m_dw_w_ready,
    output wire [    `CFX_BEAT_W-1:0] m_dw_w_data,
    output wire [`CFX_AXI_STRB_W-1:0] m_dw_w_strb,
    output wire                       m_dw_w_last,
    input  wire                       m_dw_b_valid,
    output wire                       m_dw_b_ready,
    input  wire [                1:0] m_dw_b_resp,

    // ---- Ring write requester ----------------------------------------------
    output wire                       m_rw_aw_valid,
    input  wire                       m_rw_aw_ready,
    output wire [    `CFX_ADDR_W-1:0] m_rw_aw_addr,
    output wire [                7:0] m_rw_aw_len,
    output wire                       m_rw_w_valid,
    input  wire                       m_rw_w_ready,
    output wire [    `CFX_BEAT_W-1:0] m_rw_w_data,
    output wire [`CFX_AXI_STRB_W-1:0] m_rw_w_strb,
    output wire                       m_rw_w_last,
    input  wire                       m_rw_b_valid,
    output wire                       m_rw_b_ready,
    input  wire [                1:0] m_rw_b_resp,

    // ---- Page list read requester ------------------------------------------
    output wire                   m_sr_ar_valid,
    input  wire                   m_sr_ar_ready,
    output wire [`CFX_ADDR_W-1:0] m_sr_ar_addr,
    output wire [            7:0] m_sr_ar_len,
    input  wire                   m_sr_r_valid,
    output wire                   m_sr_r_ready,
    input  wire [`CFX_BEAT_W-1:0] m_sr_r_data,
    input  wire [            1:0] m_sr_r_resp,
    input  wire                   m_sr_r_last,

    // ---- Completion entries and ring slots ---------------------------------
    output wire                  m_event_valid,
    input  wire                  m_event_ready,
    output wire [`CFX_CPL_W-1:0] m_event_data,
    output wire                  m_uns_filled_valid,
    output wire                  m_uns_filled_error,

    input wire [`CFX_ADDR_W-1:0] cfg_uns_base,

    // ---- Room for the entries of a timer check -----------------------------
    output wire check_room,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  localparam SLOT_W = `CFX_UNS_SLOT_W;
  localparam INDEX_W = 10;
  localparam BYTE_W = `CFX_LEN_W + 1;
  localparam SEQ_ID_W = 8;
  localparam SEQUENCE_W = SEQ_ID_W + EXCH_LOG2;
  localparam TALLY_W = 4;

  // ---- Record intake ---------------------------------------------------------
  wire                           run;
  wire [        `CFX_PLOP_W-1:0] record;
  wire                           frame_valid;
  wire                           frame_ready;
  wire                           event_valid;
  wire                           event_ready;
  wire [            INDEX_W-1:0] event_tag;
  wire                           verdict_hold;
  wire                           verdict_valid;
  wire                           verdict_ready;
  wire                           verdict_write;
  wire [         `CFX_LEN_W-1:0] verdict_length;
  wire [             SLOT_W-1:0] verdict_slot;
  wire [         `CFX_HDR_W-1:0] verdict_header;
  wire [       `CFX_FLAGS_W-1:0] verdict_flags;
  wire [                   15:0] verdict_rx_id;
  wire [       `CFX_CLASS_W-1:0] verdict_class;
  wire [      `CFX_HANDLE_W-1:0] write_row;
  wire [`CFX_FRAME_NUMBER_W-1:0] write_frame;
  wire                           stop_valid;
  wire                           stop_ready;
  wire [            INDEX_W-1:0] stop_frame;
  wire                           intake_busy;

  cfx_place_intake #(
      .EXCH_LOG2(EXCH_LOG2),
      .INDEX_W  (INDEX_W)
  ) intake (
      .clk(clk),
      .rst(rst),
      .s_plop_valid(s_plop_valid),
      .s_plop_ready(s_plop_ready),
      .s_plop_data(s_plop_data),
      .record(record),
      .m_frame_valid(frame_valid),
      .m_frame_ready(frame_ready),
      .m_event_valid(event_valid),
      .m_event_ready(event_ready),
      .m_event_tag(event_tag),
      .m_verdict_valid(verdict_valid),
      .m_verdict_ready(verdict_ready),
      .m_verdict_write(verdict_write),
      .m_verdict_length(verdict_length),
      .m_verdict_slot(verdict_slot),
      .m_verdict_header(verdict_header),
      .m_verdict_flags(verdict_flags),
      .m_verdict_rx_id(verdict_rx_id),
      .m_verdict_class(verdict_class),
      .pbuf_write_row(pbuf_write_row),
      .pbuf_write_frame(pbuf_write_frame),
      .write_row(write_row),
      .write_frame(write_frame),
      .m_stop_valid(stop_valid),
      .m_stop_ready(stop_ready),
      .m_stop_frame(stop_frame),
      .verdict_hold(verdict_hold),
      .run(run),
      .busy(intake_busy)
  );

  // ---- Address pipeline ------------------------------------------------------
  wire                           context_valid;
  wire                           context_ready;
  wire [        `CFX_DEST_W-1:0] context_dest;
  wire                           context_mode;
  wire [         SEQUENCE_W-1:0] context_sequence;
  wire [             BYTE_W-1:0] context_limit;
  wire [                    1:0] context_fill;
  wire [`CFX_FRAME_NUMBER_W-1:0] context_number;
  wire [      `CFX_HANDLE_W-1:0] context_handle;
  wire [        `CFX_ADDR_W-1:0] context_addr;
  wire [ `CFX_PAGE_NUMBER_W-1:0] context_page1;
  wire                           context_cross;
  wire [             BYTE_W-1:0] context_first_bytes;
  wire [        `CFX_OFFSET_W:0] context_start;
  wire [        `CFX_OFFSET_W:0] context_end;

  wire                           scatter_write_valid;
  wire                           scatter_write_ready;
  wire                           scatter_even_enable;
  wire [     `CFX_SCATTER_W-2:0] scatter_even_addr;
  wire [ `CFX_PAGE_NUMBER_W-1:0] scatter_even_data;
  wire                           scatter_odd_enable;
  wire [     `CFX_SCATTER_W-2:0] scatter_odd_addr;
  wire [ `CFX_PAGE_NUMBER_W-1:0] scatter_odd_data;
  wire                           address_busy;
  wire                           address_cut;

  wire [           `CFX_ESB_W:0] record_esb;
  wire [         SEQUENCE_W-1:0] record_sequence;

  assign record_esb      = {1'b0, record[`CFX_PLOP_ESB]};
  assign record_sequence = {record[`CFX_PLOP_SEQ_ID], record_esb[EXCH_LOG2-1:0]};

  cfx_place_addr #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .SEQUENCE_W (SEQUENCE_W)
  ) address (
      .clk                  (clk),
      .rst                  (rst),
      .s_frame_valid        (frame_valid),
      .s_frame_ready        (frame_ready),
      .s_frame_dest         (record[`CFX_PLOP_DEST]),
      .s_frame_mode         (record[`CFX_PLOP_MODE]),
      .s_frame_sequence     (record_sequence),
      .s_frame_offset       (record[`CFX_PLOP_OFFSET]),
      .s_frame_descriptor   (record[`CFX_PLOP_BUFD]),
      .s_frame_limit        (record[`CFX_PLOP_WRITE_LIMIT]),
      .s_frame_fill         (record[`CFX_PLOP_FILL]),
      .s_frame_number       (record[`CFX_PLOP_FRAME]),
      .s_frame_handle       (record[`CFX_PLOP_HANDLE]),
      .m_context_valid      (context_valid),
      .m_context_ready      (context_ready),
      .m_context_dest       (context_dest),
      .m_context_mode       (context_mode),
      .m_context_sequence   (context_sequence),
      .m_context_limit      (context_limit),
      .m_context_fill       (context_fill),
      .m_context_number     (context_number),
      .m_context_handle     (context_handle),
      .m_context_addr       (context_addr),
      .m_context_page1      (context_page1),
      .m_context_cross      (context_cross),
      .m_context_first_bytes(context_first_bytes),
      .m_context_start      (context_start),
      .m_context_end        (context_end),
      .load_valid           (scatter_write_valid),
      .load_ready           (scatter_write_ready),
      .load_even_enable     (scatter_even_enable),
      .load_even_addr       (scatter_even_addr),
      .load_even_data       (scatter_even_data),
      .load_odd_enable      (scatter_odd_enable),
      .load_odd_addr        (scatter_odd_addr),
      .load_odd_data        (scatter_odd_data),
      .cut_coming           (address_cut),
      .busy                 (address_busy)
  );

  // ---- Page list loads -------------------------------------------------------
  wire load_busy;

  cfx_place_load load (
      .clk                (clk),
      .rst                (rst),
      .run                (run),
      .s_load_valid       (s_load_valid),
      .s_load_ready       (s_load_ready),
      .s_load_list_addr   (s_load_list_addr),
      .s_load_count       (s_load_count),
      .s_load_base        (s_load_base),
      .m_load_done        (m_load_done),
      .m_load_error       (m_load_error),
      .m_sr_ar_valid      (m_sr_ar_valid),
      .m_sr_ar_ready      (m_sr_ar_ready),
      .m_sr_ar_addr       (m_sr_ar_addr),
      .m_sr_ar_len        (m_sr_ar_len),
      .m_sr_r_valid       (m_sr_r_valid),
      .m_sr_r_ready       (m_sr_r_ready),
      .m_sr_r_data        (m_sr_r_data),
      .m_sr_r_resp        (m_sr_r_resp),
      .m_sr_r_last        (m_sr_r_last),
      .m_write_valid      (scatter_write_valid),
      .m_write_ready      (scatter_write_ready),
      .m_write_even_enable(scatter_even_enable),
      .m_write_even_addr  (scatter_even_addr),
      .m_write_even_data  (scatter_even_data),
      .m_write_odd_enable (scatter_odd_enable),
      .m_write_odd_addr   (scatter_odd_addr),
      .m_write_odd_data   (scatter_odd_data),
      .busy               (load_busy)
  );

  // ---- Burst planning --------------------------------------------------------
  wire                           plan_burst_valid;
  wire                           plan_burst_ready;
  wire                           burst_valid;
  wire                           burst_ready;
  wire                           burst_write;
  wire                           burst_ring;
  wire [             BYTE_W-1:0] burst_start;
  wire [             BYTE_W-1:0] burst_bytes;
  wire [`CFX_UNS_SLOT_SHIFT-1:0] burst_addr_low;
  wire [ `CFX_PAGE_NUMBER_W-1:0] burst_addr_high;
  wire [`CFX_FRAME_NUMBER_W-1:0] burst_number;
  wire                           burst_frame_start;
  wire                           burst_lane;
  wire                           burst_complete;
  wire [            TALLY_W-1:0] burst_count;
  wire [      `CFX_HANDLE_W-1:0] burst_release_row;
  wire [         SEQUENCE_W-1:0] burst_sequence;
  wire [            INDEX_W-1:0] burst_index;
  wire [      `CFX_HANDLE_W-1:0] burst_handle;
  wire                           plan_aw_valid;
  wire                           plan_aw_ready;
  wire                           plan_aw_ring;
  wire                           plan_aw_last;
  wire [        `CFX_ADDR_W-1:0] plan_aw_addr;
  wire [                    3:0] plan_aw_len;
  wire                           fetch_valid;
  wire                           fetch_ready;
  wire [      `CFX_HANDLE_W-1:0] fetch_row;
  wire [    `CFX_PBUF_ROW_W-1:0] fetch_count;
  wire                           fetch_release;
  wire [      `CFX_HANDLE_W-1:0] fetch_release_row;
  wire                           beat_valid;
  wire                           beat_ready;
  wire                           beat_ring;
  wire [                    3:0] beat_last;
  wire [    `CFX_PBUF_ROW_W-1:0] beat_first_beat;
  wire [  `CFX_BEAT_BYTES_W-2:0] beat_rotate;
  wire [  `CFX_BEAT_BYTES_W-2:0] beat_first_lane;
  wire [  `CFX_BEAT_BYTES_W-2:0] beat_last_lane;
  wire [    `CFX_PBUF_ROW_W-1:0] beat_need_low;
  wire [    `CFX_PBUF_ROW_W-1:0] beat_need_high;
  wire [`CFX_FRAME_NUMBER_W-1:0] beat_frame;
  wire                           beat_restart;
  wire [    `CFX_PBUF_ROW_W-1:0] beat_restart_row;
  wire                           beat_switch;
  wire                           switch_wait;
  wire                           owner_valid;
  wire                           owner_ready;
  wire                           owner_lane;
  wire [         SEQUENCE_W-1:0] owner_sequence;
  wire                           slot_valid;
  wire                           slot_ready;
  wire [             SLOT_W-1:0] slot_reference;
  wire [         `CFX_HDR_W-1:0] slot_header;
  wire [         `CFX_LEN_W-1:0] slot_length;
  wire [                   15:0] slot_rx_id;
  wire [       `CFX_FLAGS_W-1:0] slot_flags;
  wire [       `CFX_CLASS_W-1:0] slot_class;
  wire                           slot_payload;
  wire                           kill_valid;
  wire [`CFX_FRAME_NUMBER_W-1:0] kill_frame;
  wire [            INDEX_W-1:0] frames_completed;
  wire [            INDEX_W-1:0] owner_frame;
  wire [            INDEX_W-1:0] slot_frame_in;
  wire                           plan_busy;
  wire                           burst_done;
  wire                           cut_coming;
  wire                           intake_cut;

  cfx_place_plan #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .SEQUENCE_W (SEQUENCE_W),
      .INDEX_W    (INDEX_W),
      .TALLY_W    (TALLY_W)
  ) plan (
      .clk                  (clk),
      .rst                  (rst),
      .s_context_valid      (context_valid),
      .s_context_ready      (context_ready),
      .s_context_dest       (context_dest),
      .s_context_mode       (context_mode),
      .s_context_sequence   (context_sequence),
      .s_context_limit      (context_limit),
      .s_context_fill       (context_fill),
      .s_context_number     (context_number),
      .s_context_handle     (context_handle),
      .s_context_addr       (context_addr),
      .s_context_page1      (context_page1),
      .s_context_cross      (context_cross),
      .s_context_first_bytes(context_first_bytes),
      .s_context_start      (context_start),
      .s_context_end        (context_end),
      .s_verdict_valid      (verdict_valid),
      .s_verdict_ready      (verdict_ready),
      .s_verdict_write      (verdict_write),
      .s_verdict_length     (verdict_length),
      .s_verdict_slot       (verdict_slot),
      .s_verdict_header     (verdict_header),
      .s_verdict_flags      (verdict_flags),
      .s_verdict_rx_id      (verdict_rx_id),
      .s_verdict_class      (verdict_class),
      .s_stop_valid         (stop_valid),
      .s_stop_ready         (stop_ready),
      .s_stop_frame         (stop_frame),
      .write_row            (write_row),
      .write_frame          (write_frame),
      .rows_in_use          (rows_in_use),
      .cfg_uns_base         (cfg_uns_base),
      .m_burst_valid        (plan_burst_valid),
      .m_burst_ready        (plan_burst_ready),
      .m_burst_write        (burst_write),
      .m_burst_ring         (burst_ring),
      .m_burst_start        (burst_start),
      .m_burst_bytes        (burst_bytes),
      .m_burst_addr_low     (burst_addr_low),
      .m_burst_addr_high    (burst_addr_high),
      .m_burst_number       (burst_number),
      .m_burst_frame_start  (burst_frame_start),
      .m_burst_lane         (burst_lane),
      .m_burst_complete     (burst_complete),
      .m_burst_count        (burst_count),
      .m_burst_release_row  (burst_release_row),
      .m_burst_sequence     (burst_sequence),
      .m_burst_index        (burst_index),
      .m_burst_handle       (burst_handle),
      .burst_done           (burst_done),
      .cut_coming           (cut_coming),
      .m_ring_valid         (slot_valid),
      .m_ring_ready         (slot_ready),
      .m_ring_slot          (slot_reference),
      .m_ring_header        (slot_header),
      .m_ring_length        (slot_length),
      .m_ring_rx_id         (slot_rx_id),
      .m_ring_flags         (slot_flags),
      .m_ring_class         (slot_class),
      .m_ring_payload       (slot_payload),
      .m_ring_frame         (slot_frame_in),
      .kill_valid           (kill_valid),
      .kill_frame           (kill_frame),
      .busy                 (plan_busy)
  );

  // ---- Write channel state for held frames -----------------------------------
  assign intake_cut = frame_valid && (record[`CFX_PLOP_DEST] == `CFX_DEST_DATA) &&
                      (record[`CFX_PLOP_MODE] == `CFX_MODE_CUT);
  assign cut_coming = intake_cut || address_cut;

  // ---- Early row return ------------------------------------------------------
  wire rows_hold;
  wire rows_busy;

  assign burst_valid      = plan_burst_valid && !rows_hold;
  assign plan_burst_ready = burst_ready && !rows_hold;

  cfx_place_rows rows (
      .clk              (clk),
      .rst              (rst),
      .burst_accept     (burst_valid && burst_ready),
      .burst_lane       (burst_lane),
      .burst_write      (burst_write),
      .burst_start      (burst_start),
      .burst_bytes      (burst_bytes),
      .burst_complete   (burst_complete),
      .burst_release_row(burst_release_row),
      .burst_handle     (burst_handle),
      .hold             (rows_hold),
      .fetch_accept     (fetch_valid && fetch_ready),
      .m_free_valid     (m_free_valid),
      .free_room        (free_room),
      .m_free_start     (m_free_start),
      .m_free_end       (m_free_end),
      .free_go          (free_go),
      .busy             (rows_busy)
  );

  // ---- Burst commands --------------------------------------------------------
  wire command_busy;

  cfx_place_command #(
      .SEQUENCE_W(SEQUENCE_W),
      .INDEX_W   (INDEX_W),
      .TALLY_W   (TALLY_W)
  ) command (
      .clk(clk),
      .rst(rst),
      .s_burst_valid(burst_valid),
      .s_burst_ready(burst_ready),
      .s_burst_write(burst_write),
      .s_burst_ring(burst_ring),
      .s_burst_start(burst_start),
      .s_burst_bytes(burst_bytes),
      .s_burst_addr_low(burst_addr_low),
      .s_burst_addr_high(burst_addr_high),
      .s_burst_number(burst_number),
      .s_burst_frame_start(burst_frame_start),
      .s_burst_lane(burst_lane),
      .s_burst_complete(burst_complete),
      .s_burst_count(burst_count),
      .s_burst_release_row(burst_release_row),
      .s_burst_sequence(burst_sequence),
      .s_burst_index(burst_index),
      .s_burst_handle(burst_handle),
      .m_aw_valid(plan_aw_valid),
      .m_aw_ready(plan_aw_ready),
      .m_aw_ring(plan_aw_ring),
      .m_aw_last(plan_aw_last),
      .m_aw_addr(plan_aw_addr),
      .m_aw_len(plan_aw_len),
      .m_fetch_valid(fetch_valid),
      .m_fetch_ready(fetch_ready),
      .m_fetch_row(fetch_row),
      .m_fetch_count(fetch_count),
      .m_fetch_release(fetch_release),
      .m_fetch_release_row(fetch_release_row),
      .m_beat_valid(beat_valid),
      .m_beat_ready(beat_ready),
      .m_beat_ring(beat_ring),
      .m_beat_last(beat_last),
      .m_beat_first_beat(beat_first_beat),
      .m_beat_rotate(beat_rotate),
      .m_beat_first_lane(beat_first_lane),
      .m_beat_last_lane(beat_last_lane),
      .m_beat_need_low(beat_need_low),
      .m_beat_need_high(beat_need_high),
      .m_beat_frame(beat_frame),
      .m_beat_restart(beat_restart),
      .m_beat_restart_row(beat_restart_row),
      .m_beat_switch(beat_switch),
      .m_owner_valid(owner_valid),
      .m_owner_ready(owner_ready),
      .m_owner_lane(owner_lane),
      .m_owner_sequence(owner_sequence),
      .m_owner_frame(owner_frame),
      .frames_completed(frames_completed),
      .busy(command_busy)
  );

  // ---- Address issue ---------------------------------------------------------
  wire                   ring_aw_valid;
  wire                   ring_aw_ready;
  wire [`CFX_ADDR_W-1:0] ring_aw_addr;
  wire [            3:0] ring_aw_len;
  wire                   ring_aw_last;
  wire                   ring_aw_accepted;
  wire                   data_w_done;
  wire                   ring_w_done;
  wire                   aw_accepted;
  wire                   issue_busy;
  wire                   data_response;
  wire                   data_beat;
  wire                   data_beat_strobed;

  assign data_response     = m_dw_b_valid && m_dw_b_ready;
  assign data_beat         = m_dw_w_valid && m_dw_w_ready;
  assign data_beat_strobed = |m_dw_w_strb;

  cfx_place_aw #(
      .MAX_OUTSTANDING(32)
  ) issue (
      .clk             (clk),
      .rst             (rst),
      .s_aw_valid      (plan_aw_valid),
      .s_aw_ready      (plan_aw_ready),
      .s_aw_ring       (plan_aw_ring),
      .s_aw_last       (plan_aw_last),
      .s_aw_addr       (plan_aw_addr),
      .s_aw_len        (plan_aw_len),
      .m_dw_aw_valid   (m_dw_aw_valid),
      .m_dw_aw_ready   (m_dw_aw_ready),
      .m_dw_aw_addr    (m_dw_aw_addr),
      .m_dw_aw_len     (m_dw_aw_len),
      .data_response   (data_response),
      .m_ring_aw_valid (ring_aw_valid),
      .m_ring_aw_ready (ring_aw_ready),
      .m_ring_aw_addr  (ring_aw_addr),
      .m_ring_aw_len   (ring_aw_len),
      .m_ring_aw_last  (ring_aw_last),
      .ring_aw_accepted(ring_aw_accepted),
      .data_w_done     (data_w_done),
      .ring_w_done     (ring_w_done),
      .aw_accepted     (aw_accepted),
      .busy            (issue_busy)
  );

  assign m_dw_b_ready = run;

  // ---- Write beats -----------------------------------------------------------
  wire                       ring_w_valid;
  wire                       ring_w_ready;
  wire [    `CFX_BEAT_W-1:0] ring_w_data;
  wire [`CFX_AXI_STRB_W-1:0] ring_w_strb;
  wire                       ring_w_last;
  wire                       writer_busy;

  cfx_place_wgen writer (
      .clk                (clk),
      .rst                (rst),
      .s_fetch_valid      (fetch_valid),
      .s_fetch_ready      (fetch_ready),
      .s_fetch_row        (fetch_row),
      .s_fetch_count      (fetch_count),
      .s_fetch_release    (fetch_release),
      .s_fetch_release_row(fetch_release_row),
      .s_beat_valid       (beat_valid),
      .s_beat_ready       (beat_ready),
      .s_beat_ring        (beat_ring),
      .s_beat_last        (beat_last),
      .s_beat_first_beat  (beat_first_beat),
      .s_beat_rotate      (beat_rotate),
      .s_beat_first_lane  (beat_first_lane),
      .s_beat_last_lane   (beat_last_lane),
      .s_beat_need_low    (beat_need_low),
      .s_beat_need_high   (beat_need_high),
      .s_beat_frame       (beat_frame),
      .s_beat_restart     (beat_restart),
      .s_beat_restart_row (beat_restart_row),
      .s_beat_switch      (beat_switch),
      .aw_accepted        (aw_accepted),
      .kill_valid         (kill_valid),
      .kill_frame         (kill_frame),
      .m_pbuf_rd_valid    (m_pbuf_rd_valid),
      .m_pbuf_rd_ready    (m_pbuf_rd_ready),
      .m_pbuf_rd_row      (m_pbuf_rd_row),
      .s_pbuf_rd_valid    (s_pbuf_rd_valid),
      .s_pbuf_rd_data     (s_pbuf_rd_data),
      .write_row          (write_row),
      .release_row        (m_pbuf_release_row),
      .m_dw_w_valid       (m_dw_w_valid),
      .m_dw_w_ready       (m_dw_w_ready),
      .m_dw_w_data        (m_dw_w_data),
      .m_dw_w_strb        (m_dw_w_strb),
      .m_dw_w_last        (m_dw_w_last),
      .m_ring_w_valid     (ring_w_valid),
      .m_ring_w_ready     (ring_w_ready),
      .m_ring_w_data      (ring_w_data),
      .m_ring_w_strb      (ring_w_strb),
      .m_ring_w_last      (ring_w_last),
      .data_w_done        (data_w_done),
      .ring_w_done        (ring_w_done),
      .switch_wait        (switch_wait),
      .busy               (writer_busy)
  );

  // The last beat of every planned burst leaves here, so the planner can tell
  // an empty write path from its own count.
  assign burst_done = data_w_done || ring_w_done;

  // ---- Unsolicited slots -----------------------------------------------------
  wire               slot_pending;
  wire [INDEX_W-1:0] slot_frame;
  wire               ring_busy;

  cfx_place_ring #(
      .INDEX_W(INDEX_W)
  ) ring (
      .clk                (clk),
      .rst                (rst),
      .run                (run),
      .s_slot_valid       (slot_valid),
      .s_slot_ready       (slot_ready),
      .s_slot_reference   (slot_reference),
      .s_slot_header      (slot_header),
      .s_slot_length      (slot_length),
      .s_slot_rx_id       (slot_rx_id),
      .s_slot_flags       (slot_flags),
      .s_slot_class       (slot_class),
      .s_slot_payload     (slot_payload),
      .s_slot_frame       (slot_frame_in),
      .s_aw_valid         (ring_aw_valid),
      .s_aw_ready         (ring_aw_ready),
      .s_aw_addr          (ring_aw_addr),
      .s_aw_len           (ring_aw_len),
      .s_aw_last          (ring_aw_last),
      .payload_aw_accepted(ring_aw_accepted),
      .s_w_valid          (ring_w_valid),
      .s_w_ready          (ring_w_ready),
      .s_w_data           (ring_w_data),
      .s_w_strb           (ring_w_strb),
      .s_w_last           (ring_w_last),
      .m_rw_aw_valid      (m_rw_aw_valid),
      .m_rw_aw_ready      (m_rw_aw_ready),
      .m_rw_aw_addr       (m_rw_aw_addr),
      .m_rw_aw_len        (m_rw_aw_len),
      .m_rw_w_valid       (m_rw_w_valid),
      .m_rw_w_ready       (m_rw_w_ready),
      .m_rw_w_data        (m_rw_w_data),
      .m_rw_w_strb        (m_rw_w_strb),
      .m_rw_w_last        (m_rw_w_last),
      .m_rw_b_valid       (m_rw_b_valid),
      .m_rw_b_ready       (m_rw_b_ready),
      .m_rw_b_resp        (m_rw_b_resp),
      .cfg_uns_base       (cfg_uns_base),
      .m_uns_filled_valid (m_uns_filled_valid),
      .m_uns_filled_error (m_uns_filled_error),
      .slot_pending       (slot_pending),
      .slot_frame         (slot_frame),
      .busy               (ring_busy)
  );

  // ---- Events ----------------------------------------------------------------
  wire event_busy;

  cfx_place_event #(
      .EXCH_LOG2(EXCH_LOG2),
      .SEQ_ID_W (SEQ_ID_W),
      .INDEX_W  (INDEX_W)
  ) events (
      .clk               (clk),
      .rst               (rst),
      .run               (run),
      .s_event_valid     (event_valid),
      .s_event_ready     (event_ready),
      .s_event_data      (record[`CFX_PLOP_EVENT]),
      .s_event_tag       (event_tag),
      .s_owner_valid     (owner_valid),
      .s_owner_ready     (owner_ready),
      .s_owner_lane      (owner_lane),
      .s_owner_esb       (owner_sequence[EXCH_LOG2-1:0]),
      .s_owner_seq_id    (owner_sequence[SEQUENCE_W-1:EXCH_LOG2]),
      .s_owner_frame     (owner_frame),
      .data_beat         (data_beat),
      .data_beat_strobed (data_beat_strobed),
      .data_beat_last    (m_dw_w_last),
      .data_response     (data_response),
      .data_response_code(m_dw_b_resp),
      .frames_completed  (frames_completed),
      .slot_pending      (slot_pending),
      .slot_frame        (slot_frame),
      .next_index        (event_tag),
      .verdict_hold      (verdict_hold),
      .m_event_valid     (m_event_valid),
      .m_event_ready     (m_event_ready),
      .m_event_data      (m_event_data),
      .check_room        (check_room),
      .busy              (event_busy)
  );

  assign busy = intake_busy || address_busy || context_valid || load_busy || plan_busy ||
                command_busy || issue_busy || writer_busy || ring_busy || event_busy || rows_busy;

  wire unused_record;

  assign unused_record = &{
    1'b0, record[`CFX_PLOP_KIND], record_esb[`CFX_ESB_W:EXCH_LOG2], switch_wait
  };

endmodule
