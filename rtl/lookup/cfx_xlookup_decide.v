// ============================================================================
// cfx_xlookup_decide.v : lookup result and the place of an open
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_decide #(
    parameter EXCH_LOG2   = 12,
    parameter WAYS        = 4,
    parameter CAM_ENTRIES = 16
) (
    // ---- Header pass and its compare results ------------------------------
    input wire                   pass,
    input wire                   key,
    input wire                   alloc,
    input wire [`CFX_DROP_W-1:0] login_drop,
    input wire [           15:0] rx_id,
    input wire [  EXCH_LOG2-2:0] set,
    input wire                   hit,
    input wire                   hit_in_cam,
    input wire [            3:0] hit_place,
    input wire [ `CFX_ESB_W-1:0] hit_esb,
    input wire                   stale,
    input wire [       WAYS-1:0] way_free,
    input wire [CAM_ENTRIES-1:0] cam_free,
    input wire                   esb_available,
    input wire [ `CFX_ESB_W-1:0] esb_ready,

    // ---- Result -------------------------------------------------------------
    output reg [`CFX_XLU_W-1:0] lookup,
    output reg                  allocate,
    output reg                  allocate_in_cam,
    output reg [           3:0] allocate_place
);

  localparam SET_W = EXCH_LOG2 - 1;

  // Spare bit of a REFUSED result, set when no ESB index was free
  localparam XLU_SPARE_NO_ESB = 0;

  // The zero extension of the set is used in part.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`CFX_TAG_SET_W+SET_W-1:0] set_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                                free_way_found;
  reg     [                     3:0] free_way;
  reg                                free_entry_found;
  reg     [                     3:0] free_entry;
  reg     [                     1:0] lookup_spare;
  integer                            free_way_index;
  integer                            free_entry_index;

  assign set_wide = {{`CFX_TAG_SET_W{1'b0}}, set};

  // lowest free way and CAM entry
  always @(*) begin
    free_way_found   = 1'b0;
    free_way         = 4'd0;
    free_entry_found = 1'b0;
    free_entry       = 4'd0;
    for (free_way_index = WAYS - 1; free_way_index >= 0; free_way_index = free_way_index - 1) begin
      if (way_free[free_way_index]) begin
        free_way_found = 1'b1;
        free_way       = free_way_index[3:0];
      end
    end
    for (
        free_entry_index = CAM_ENTRIES - 1;
        free_entry_index >= 0;
        free_entry_index = free_entry_index - 1
    ) begin
      if (cam_free[free_entry_index]) begin
        free_entry_found = 1'b1;
        free_entry       = free_entry_index[3:0];
      end
    end
  end

  always @(*) begin
    lookup          = {`CFX_XLU_W{1'b0}};
    lookup_spare    = 2'b00;
    allocate        = 1'b0;
    allocate_in_cam = 1'b0;
    allocate_place  = 4'd0;

    if (pass) begin
      lookup[`CFX_XLU_DROP] = login_drop;
    end else if (!key) begin
      lookup[`CFX_XLU_RESULT] = `CFX_XLU_BY_RX_ID;
      lookup[`CFX_XLU_ESB]    = rx_id[`CFX_ESB_W-1:0];
      if (|(rx_id >> EXCH_LOG2)) begin
        lookup[`CFX_XLU_DROP] = `CFX_DROP_RX_ID;
      end
    end else if (hit && !stale) begin
      lookup[`CFX_XLU_RESULT] = `CFX_XLU_HIT;
      lookup[`CFX_XLU_ESB]    = hit_esb;
      lookup[`CFX_XLU_IN_CAM] = hit_in_cam;
      lookup[`CFX_XLU_WAY]    = hit_place;
      lookup[`CFX_XLU_SET]    = set_wide[`CFX_TAG_SET_W-1:0];
    end else if (hit && !alloc) begin
      lookup[`CFX_XLU_DROP] = `CFX_DROP_NO_LOGIN;
    end else if (!alloc) begin
      lookup[`CFX_XLU_DROP] = `CFX_DROP_NO_EXCHANGE;
    end else if (!hit && !free_way_found && !free_entry_found) begin
      lookup[`CFX_XLU_DROP] = `CFX_DROP_REFUSED;
    end else if (!esb_available) begin
      lookup[`CFX_XLU_DROP]          = `CFX_DROP_REFUSED;
      lookup_spare[XLU_SPARE_NO_ESB] = 1'b1;
    end else begin
      allocate = 1'b1;
      allocate_in_cam = hit ? hit_in_cam : !free_way_found;
      allocate_place = hit ? hit_place : free_way_found ? free_way : free_entry;
      lookup[`CFX_XLU_RESULT] = hit ? `CFX_XLU_REPLACE : `CFX_XLU_OPEN;
      lookup[`CFX_XLU_ESB] = esb_ready;
      lookup[`CFX_XLU_OLD_ESB] = hit ? hit_esb : {`CFX_ESB_W{1'b0}};
      lookup[`CFX_XLU_IN_CAM] = allocate_in_cam;
      lookup[`CFX_XLU_WAY] = allocate_place;
      lookup[`CFX_XLU_SET] = set_wide[`CFX_TAG_SET_W-1:0];
    end
    lookup[`CFX_XLU_SPARE] = lookup_spare;
  end

endmodule
