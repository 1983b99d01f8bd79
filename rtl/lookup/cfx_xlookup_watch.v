// ============================================================================
// cfx_xlookup_watch.v : sets with a tag delete still on its way
// ============================================================================

module cfx_xlookup_watch #(
    parameter SET_W = 11
) (
    input wire clk,
    input wire rst,

    // ---- Header pass at issue -----------------------------------------------
    input  wire             push_valid,
    input  wire [SET_W-1:0] pass_set,
    input  wire [     15:0] pass_frame,
    output reg              set_match,
    output wire             full,

    // ---- Output queue to the sequence tracker -------------------------------
    input wire        out_taken,
    input wire        out_refused,
    input wire [15:0] out_frame,
    input wire        out_end,

    output wire busy
);

  // A frame that can end or abort its exchange deletes the tag only when the
  // tracker has its end pass, and a later key header pass of the set could
  // still find the old tag. Such header passes wait until the end pass has
  // been taken by the tracker and has had time to reach its write stage.
  // Cycles in which the tracker refuses a record are not counted, because its
  // pipeline may be stalled.
  localparam WATCH = 4;
  localparam WATCH_W = 2;
  localparam SETTLE_W = 3;

  reg     [         WATCH-1:0] valid_reg;
  reg     [         WATCH-1:0] taken_reg;
  reg     [   WATCH*SET_W-1:0] set_reg;
  reg     [      WATCH*16-1:0] frame_reg;
  reg     [WATCH*SETTLE_W-1:0] count_reg;
  reg                          free_found;
  reg     [       WATCH_W-1:0] free;
  integer                      watch_slot;

  assign full = &valid_reg;
  assign busy = |valid_reg;

  always @(*) begin
    set_match  = 1'b0;
    free_found = 1'b0;
    free       = {WATCH_W{1'b0}};
    for (watch_slot = WATCH - 1; watch_slot >= 0; watch_slot = watch_slot - 1) begin
      if (valid_reg[watch_slot] && set_reg[watch_slot*SET_W+:SET_W] == pass_set) begin
        set_match = 1'b1;
      end
      if (!valid_reg[watch_slot]) begin
        free_found = 1'b1;
        free       = watch_slot[WATCH_W-1:0];
      end
    end
  end

  integer watch_index;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {WATCH{1'b0}};
      taken_reg <= {WATCH{1'b0}};
      count_reg <= {(WATCH * SETTLE_W) {1'b0}};
    end else begin
      for (watch_index = 0; watch_index < WATCH; watch_index = watch_index + 1) begin
        if (valid_reg[watch_index] && taken_reg[watch_index] && !out_refused) begin
          count_reg[watch_index*SETTLE_W+:SETTLE_W] <=
              count_reg[watch_index*SETTLE_W+:SETTLE_W] + 1'b1;
          if (&count_reg[watch_index*SETTLE_W+:SETTLE_W]) begin
            valid_reg[watch_index] <= 1'b0;
          end
        end
        if (valid_reg[watch_index] && out_taken && out_end &&
            frame_reg[watch_index*16+:16] == out_frame) begin
          taken_reg[watch_index] <= 1'b1;
        end
        if (push_valid && free_found && free == watch_index[WATCH_W-1:0]) begin
          valid_reg[watch_index]                    <= 1'b1;
          taken_reg[watch_index]                    <= 1'b0;
          count_reg[watch_index*SETTLE_W+:SETTLE_W] <= {SETTLE_W{1'b0}};
        end
      end
    end
  end

  integer store_index;

  always @(posedge clk) begin
    for (store_index = 0; store_index < WATCH; store_index = store_index + 1) begin
      if (push_valid && free == store_index[WATCH_W-1:0]) begin
        set_reg[store_index*SET_W+:SET_W] <= pass_set;
        frame_reg[store_index*16+:16]     <= pass_frame;
      end
    end
  end

endmodule
