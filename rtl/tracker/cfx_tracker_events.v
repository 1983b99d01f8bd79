// ============================================================================
// cfx_tracker_events.v : write stage, records and side effects
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

module cfx_tracker_events #(
    parameter SSB_LOG2 = 10
) (
    input  wire                                   clk,
    input  wire                                   rst,
    // operation leaving D
    input  wire                                   load,
    input  wire                                   load_valid,
    input  wire [             `CFX_REC_COUNT-1:0] rec_valid,
    input  wire [ `CFX_REC_COUNT*`CFX_PLOP_W-1:0] rec_data,
    input  wire                                   esb_we,
    input  wire [                 `CFX_ESB_W-1:0] esb_index,
    input  wire [             `CFX_ESB_ROW_W-1:0] esb_row,
    input  wire                                   ssb_we,
    input  wire [                 `CFX_SSB_W-1:0] ssb_index,
    input  wire [             `CFX_SSB_ROW_W-1:0] ssb_row,
    input  wire                                   commit_valid,
    input  wire                                   commit_keep,
    input  wire                                   delete_valid,
    input  wire                                   free_valid,
    input  wire                                   end_pass,
    input  wire                                   inc_valid,
    input  wire [                            1:0] dec_count,
    input  wire [                `CFX_SLOT_W-1:0] login_slot,
    input  wire [                 `CFX_GEN_W-1:0] login_gen,
    input  wire [                            1:0] push_count,
    input  wire [                 `CFX_SSB_W-1:0] push_index0,
    input  wire [                 `CFX_SSB_W-1:0] push_index1,
    input  wire                                   drop_valid,
    input  wire [                `CFX_DROP_W-1:0] drop_reason,
    input  wire                                   accept_valid,
    input  wire                                   terminate_valid,
    input  wire [                 `CFX_ESB_W-1:0] terminate_esb,
    input  wire [                           15:0] frame,
    input  wire [            `CFX_WREQ_COUNT-1:0] wheel_valid,
    input  wire [`CFX_WREQ_COUNT*`CFX_WREQ_W-1:0] wheel_data,
    input  wire                                   map_valid,
    input  wire                                   map_set,
    // write buffers
    input  wire                                   esb_buffer_full,
    input  wire                                   ssb_buffer_full,
    // stage state
    output reg                                    w_valid,
    output reg                                    w_first,
    output wire                                   w_retire,
    output reg                                    w_esb_we,
    output reg  [                 `CFX_ESB_W-1:0] w_esb_index,
    output reg  [             `CFX_ESB_ROW_W-1:0] w_esb_row,
    output reg                                    w_ssb_we,
    output reg  [                 `CFX_SSB_W-1:0] w_ssb_index,
    output reg  [             `CFX_SSB_ROW_W-1:0] w_ssb_row,
    output reg                                    w_inc_valid,
    output reg  [                `CFX_SLOT_W-1:0] w_login_slot,
    output reg  [                 `CFX_GEN_W-1:0] w_login_gen,
    output wire [                            1:0] w_dec_count,
    output reg  [                           15:0] w_frame,
    // free list and background queue
    output wire                                   free_push_valid,
    input  wire                                   free_push_ready,
    output wire [                   SSB_LOG2-1:0] free_push_index,
    output wire                                   bg_valid,
    input  wire                                   bg_ready,
    output reg  [                 `CFX_ESB_W-1:0] bg_esb,
    // ports
    output wire                                   m_plop_valid,
    input  wire                                   m_plop_ready,
    output reg  [                `CFX_PLOP_W-1:0] m_plop_data,
    output wire                                   m_commit_valid,
    output reg                                    m_commit_keep,
    output wire                                   m_delete_valid,
    output wire [                 `CFX_ESB_W-1:0] m_delete_esb,
    output wire [             `CFX_TAG_SET_W-1:0] m_delete_set,
    output wire [                            3:0] m_delete_way,
    output wire                                   m_delete_in_cam,
    output wire                                   m_free_valid,
    output wire [                 `CFX_ESB_W-1:0] m_free_esb,
    output wire                                   m_end_valid,
    output wire [                           15:0] m_end_frame,
    input  wire                                   m_update_ready,
    output wire                                   m_seq_inc_valid,
    output wire [                `CFX_SLOT_W-1:0] m_seq_inc_slot,
    output wire [                 `CFX_GEN_W-1:0] m_seq_inc_gen,
    output wire                                   m_seq_dec_valid,
    output wire [                `CFX_SLOT_W-1:0] m_seq_dec_slot,
    output wire [                 `CFX_GEN_W-1:0] m_seq_dec_gen,
    output wire                                   m_drop_valid,
    output reg  [                `CFX_DROP_W-1:0] m_drop_reason,
    output wire                                   m_accept_valid,
    output wire                                   m_arm_valid,
    input  wire                                   m_arm_ready,
    output wire                                   m_arm_set,
    output wire [                 `CFX_SSB_W-1:0] m_arm_ssb,
    output wire [          `CFX_WHEEL_SLOT_W-1:0] m_arm_slot,
    output wire [                           15:0] m_arm_now,
    output wire                                   m_map_valid,
    input  wire                                   m_map_ready,
    output wire [                 `CFX_ESB_W-1:0] m_map_esb,
    output wire [                `CFX_SLOT_W-1:0] m_map_slot,
    output reg                                    m_map_set
);

  reg     [             `CFX_REC_COUNT-1:0] rec_valid_reg;
  reg     [ `CFX_REC_COUNT*`CFX_PLOP_W-1:0] rec_data_reg;
  reg                                       commit_valid_reg;
  reg                                       delete_valid_reg;
  reg                                       free_valid_reg;
  reg                                       end_pass_reg;
  reg                                       update_reg;
  reg     [                            1:0] dec_count_reg;
  reg     [                            1:0] push_count_reg;
  reg     [                 `CFX_SSB_W-1:0] push_index0_reg;
  reg     [                 `CFX_SSB_W-1:0] push_index1_reg;
  reg                                       drop_valid_reg;
  reg                                       accept_valid_reg;
  reg                                       terminate_reg;
  reg     [            `CFX_WREQ_COUNT-1:0] wheel_valid_reg;
  reg     [`CFX_WREQ_COUNT*`CFX_WREQ_W-1:0] wheel_data_reg;
  reg                                       map_valid_reg;
  reg     [            `CFX_WREQ_COUNT-1:0] wheel_pick;
  reg     [                `CFX_WREQ_W-1:0] wheel_request;
  wire    [            `CFX_WREQ_COUNT-1:0] wheel_left;
  wire                                      wheel_done;
  wire                                      map_done;

  reg     [             `CFX_REC_COUNT-1:0] rec_pick;
  wire    [             `CFX_REC_COUNT-1:0] rec_left;
  wire                                      rec_done;
  wire                                      dec_done;
  wire                                      push_done;
  wire                                      term_done;
  wire                                      write_stall;
  wire                                      update_done;
  integer                                   index;
  integer                                   item;

  // ---- Record order ----------------------------------------------------------------
  // The result of an older sequence ended by a frame, with its loss, goes
  // ahead of that frame's verdict, so a write error on the frame's own data
  // is never reported with it.
  wire                                      rec_before_main;

  assign rec_before_main = rec_valid_reg[`CFX_REC_CHARGE_RESULT];

  always @(*) begin
    rec_pick    = {`CFX_REC_COUNT{1'b0}};
    m_plop_data = {`CFX_PLOP_W{1'b0}};
    for (index = `CFX_REC_COUNT - 1; index >= 0; index = index - 1) begin
      if (rec_valid_reg[index] && !(index == `CFX_REC_MAIN && rec_before_main)) begin
        rec_pick        = {`CFX_REC_COUNT{1'b0}};
        rec_pick[index] = 1'b1;
        m_plop_data     = rec_data_reg[index*`CFX_PLOP_W+:`CFX_PLOP_W];
      end
    end
  end

  // ---- Wheel requests in order ---------------------------------------------------------
  always @(*) begin
    wheel_pick    = {`CFX_WREQ_COUNT{1'b0}};
    wheel_request = {`CFX_WREQ_W{1'b0}};
    for (item = `CFX_WREQ_COUNT - 1; item >= 0; item = item - 1) begin
      if (wheel_valid_reg[item]) begin
        wheel_pick       = {`CFX_WREQ_COUNT{1'b0}};
        wheel_pick[item] = 1'b1;
        wheel_request    = wheel_data_reg[item*`CFX_WREQ_W+:`CFX_WREQ_W];
      end
    end
  end

  assign m_arm_valid = w_valid && (wheel_valid_reg != {`CFX_WREQ_COUNT{1'b0}});
  assign m_arm_set = wheel_request[`CFX_WREQ_SET];
  assign m_arm_ssb = wheel_request[`CFX_WREQ_SSB];
  assign m_arm_slot = wheel_request[`CFX_WREQ_SLOT];
  assign m_arm_now = wheel_request[`CFX_WREQ_NOW];
  assign wheel_left = wheel_valid_reg & ~(m_arm_ready ? wheel_pick : {`CFX_WREQ_COUNT{1'b0}});

  assign m_map_valid = w_valid && map_valid_reg;
  assign m_map_esb = w_esb_index;
  assign m_map_slot = w_login_slot;

  assign m_plop_valid = w_valid && (rec_valid_reg != {`CFX_REC_COUNT{1'b0}});
  assign rec_left = rec_valid_reg & ~(m_plop_ready ? rec_pick : {`CFX_REC_COUNT{1'b0}});

  // ---- Retire ------------------------------------------------------------------------
  assign rec_done = (rec_left == {`CFX_REC_COUNT{1'b0}});
  assign dec_done = (dec_count_reg <= 2'd1);
  assign push_done = (push_count_reg == 2'd0) || (push_count_reg == 2'd1 && free_push_ready);
  assign term_done = !terminate_reg || bg_ready;
  assign wheel_done = (wheel_left == {`CFX_WREQ_COUNT{1'b0}});
  assign map_done = !map_valid_reg || m_map_ready;
  assign write_stall = (w_esb_we && esb_buffer_full) || (w_ssb_we && ssb_buffer_full);
  assign update_done = !update_reg || m_update_ready;
  assign w_retire = w_valid && rec_done && dec_done && push_done && term_done && wheel_done &&
                    map_done && update_done && !write_stall;

  // ---- Side effects ------------------------------------------------------------------
  // One-shot effects go out in the first cycle; decrements and returns take one
  // cycle each. The lookup updates and the end pass report go out together,
  // held until the lookup is ready.
  assign m_commit_valid = w_valid && update_reg && commit_valid_reg;
  assign m_delete_valid = w_valid && update_reg && delete_valid_reg;
  assign m_delete_esb = w_esb_index;
  assign m_delete_set = w_esb_row[`CFX_ESB_TAG_SET];
  assign m_delete_way = w_esb_row[`CFX_ESB_TAG_WAY];
  assign m_delete_in_cam = w_esb_row[`CFX_ESB_TAG_IN_CAM];
  assign m_free_valid = w_valid && update_reg && free_valid_reg;
  assign m_free_esb = w_esb_index;
  assign m_end_valid = w_valid && update_reg && end_pass_reg;
  assign m_end_frame = w_frame;
  assign m_seq_inc_valid = w_valid && w_first && w_inc_valid;
  assign m_seq_inc_slot = w_login_slot;
  assign m_seq_inc_gen = w_login_gen;
  assign m_seq_dec_valid = w_valid && (dec_count_reg != 2'd0);
  assign w_dec_count = dec_count_reg;
  assign m_seq_dec_slot = w_login_slot;
  assign m_seq_dec_gen = w_login_gen;
  assign m_drop_valid = w_valid && w_first && drop_valid_reg;
  assign m_accept_valid = w_valid && w_first && accept_valid_reg;
  assign bg_valid = w_valid && terminate_reg;
  assign free_push_valid = w_valid && (push_count_reg != 2'd0);
  assign free_push_index = (push_count_reg == 2'd2) ? push_index1_reg[SSB_LOG2-1:0] :
                                                      push_index0_reg[SSB_LOG2-1:0];

  // ---- State -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      w_valid         <= 1'b0;
      w_first         <= 1'b0;
      rec_valid_reg   <= {`CFX_REC_COUNT{1'b0}};
      dec_count_reg   <= 2'd0;
      push_count_reg  <= 2'd0;
      terminate_reg   <= 1'b0;
      w_esb_we        <= 1'b0;
      w_ssb_we        <= 1'b0;
      wheel_valid_reg <= {`CFX_WREQ_COUNT{1'b0}};
      map_valid_reg   <= 1'b0;
      update_reg      <= 1'b0;
    end else begin
      if (w_valid) begin
        w_first       <= 1'b0;
        rec_valid_reg <= m_plop_ready ? rec_left : rec_valid_reg;
        if (dec_count_reg != 2'd0) dec_count_reg <= dec_count_reg - 2'd1;
        if (push_count_reg != 2'd0 && free_push_ready) push_count_reg <= push_count_reg - 2'd1;
        if (terminate_reg && bg_ready) terminate_reg <= 1'b0;
        wheel_valid_reg <= m_arm_ready ? wheel_left : wheel_valid_reg;
        if (map_valid_reg && m_map_ready) map_valid_reg <= 1'b0;
        if (m_update_ready) update_reg <= 1'b0;
      end
      if (w_retire) w_valid <= 1'b0;
      if (load) begin
        w_valid <= load_valid;
        w_first <= load_valid;
        if (load_valid) begin
          rec_valid_reg    <= rec_valid;
          rec_data_reg     <= rec_data;
          w_esb_we         <= esb_we;
          w_esb_index      <= esb_index;
          w_esb_row        <= esb_row;
          w_ssb_we         <= ssb_we;
          w_ssb_index      <= ssb_index;
          w_ssb_row        <= ssb_row;
          commit_valid_reg <= commit_valid;
          m_commit_keep    <= commit_keep;
          delete_valid_reg <= delete_valid;
          free_valid_reg   <= free_valid;
          end_pass_reg     <= end_pass;
          update_reg       <= commit_valid || delete_valid || free_valid || end_pass;
          w_inc_valid      <= inc_valid;
          dec_count_reg    <= dec_count;
          w_login_slot     <= login_slot;
          w_login_gen      <= login_gen;
          push_count_reg   <= push_count;
          push_index0_reg  <= push_index0;
          push_index1_reg  <= push_index1;
          drop_valid_reg   <= drop_valid;
          m_drop_reason    <= drop_reason;
          accept_valid_reg <= accept_valid;
          terminate_reg    <= terminate_valid;
          bg_esb           <= terminate_esb;
          w_frame          <= frame;
          wheel_valid_reg  <= wheel_valid;
          wheel_data_reg   <= wheel_data;
          map_valid_reg    <= map_valid;
          m_map_set        <= map_set;
        end else begin
          rec_valid_reg   <= {`CFX_REC_COUNT{1'b0}};
          dec_count_reg   <= 2'd0;
          push_count_reg  <= 2'd0;
          terminate_reg   <= 1'b0;
          w_esb_we        <= 1'b0;
          w_ssb_we        <= 1'b0;
          wheel_valid_reg <= {`CFX_WREQ_COUNT{1'b0}};
          map_valid_reg   <= 1'b0;
          update_reg      <= 1'b0;
        end
      end
    end
  end

endmodule
