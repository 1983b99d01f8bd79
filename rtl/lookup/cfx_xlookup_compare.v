// ============================================================================
// cfx_xlookup_compare.v : key compare against a tag row and the CAM
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_compare #(
    parameter WAYS          = 4,
    parameter CAM_ENTRIES   = 16,
    parameter WAY_W         = 42,
    parameter WAY_VALID     = 41,
    parameter WAY_SLOT_LSB  = 32,
    parameter WAY_GEN_LSB   = 28,
    parameter WAY_OX_ID_LSB = 12
) (
    input  wire [ WAYS*WAY_W-1:0] row,
    input  wire [`CFX_SLOT_W-1:0] key_slot,
    input  wire [           15:0] key_ox_id,
    input  wire [CAM_ENTRIES-1:0] cam_hit,
    input  wire [ `CFX_GEN_W-1:0] cam_hit_gen,
    input  wire [ `CFX_ESB_W-1:0] cam_hit_esb,
    output reg  [       WAYS-1:0] way_hit,
    output reg  [       WAYS-1:0] way_free,
    output reg  [ `CFX_GEN_W-1:0] hit_gen,
    output reg  [ `CFX_ESB_W-1:0] hit_esb,
    output reg  [            3:0] hit_place
);

  reg     [WAY_W-1:0] way_tag;
  integer             compare_way;
  integer             compare_entry;

  always @(*) begin
    hit_gen   = cam_hit_gen;
    hit_esb   = cam_hit_esb;
    hit_place = 4'd0;
    for (compare_way = 0; compare_way < WAYS; compare_way = compare_way + 1) begin
      way_tag = row[compare_way*WAY_W+:WAY_W];
      way_hit[compare_way] = way_tag[WAY_VALID] &&
          way_tag[WAY_SLOT_LSB+:`CFX_SLOT_W] == key_slot &&
          way_tag[WAY_OX_ID_LSB+:16] == key_ox_id;
      way_free[compare_way] = !way_tag[WAY_VALID];
      hit_gen = hit_gen | ({`CFX_GEN_W{way_hit[compare_way]}} & way_tag[WAY_GEN_LSB+:`CFX_GEN_W]);
      hit_esb = hit_esb | ({`CFX_ESB_W{way_hit[compare_way]}} & way_tag[`CFX_ESB_W-1:0]);
      if (way_hit[compare_way]) begin
        hit_place = compare_way[3:0];
      end
    end
    for (compare_entry = 0; compare_entry < CAM_ENTRIES; compare_entry = compare_entry + 1) begin
      if (cam_hit[compare_entry]) begin
        hit_place = compare_entry[3:0];
      end
    end
  end

endmodule
