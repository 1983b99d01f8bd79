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

    // ---- End pass reported by the sequence tracker --------------------------
    input wire        end_valid,
    input wire [15:0] end_frame,

    output wire busy
);

  // A frame that can end or abort its exchange deletes the tag only at its
  // end pass in the tracker, and a later key header pass of the set could
  // still find the old tag. Such header passes wait until the tracker reports
  // that end pass, which comes with its delete if there is one.
  localparam WATCH = 4;
  localparam WATCH_W = 2;

  reg     [      WATCH-1:0] valid_reg;
  reg     [WATCH*SET_W-1:0] set_reg;
  reg     [   WATCH*16-1:0] frame_reg;
  reg                       free_found;
  reg     [    WATCH_W-1:0] free;
  integer                   watch_slot;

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

  // ---- Entries -------------------------------------------------------------
  // The end pass of a frame is reported after its header pass was pushed, so
  // a report and a push never name the same entry.
  integer watch_index;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {WATCH{1'b0}};
    end else begin
      for (watch_index = 0; watch_index < WATCH; watch_index = watch_index + 1) begin
        if (valid_reg[watch_index] && end_valid && frame_reg[watch_index*16+:16] == end_frame) begin
          valid_reg[watch_index] <= 1'b0;
        end
        if (push_valid && free_found && free == watch_index[WATCH_W-1:0]) begin
          valid_reg[watch_index] <= 1'b1;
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
