// ============================================================================
// cfx_xlookup_wbuf.v : tag row write buffer with lookup forwarding
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_wbuf #(
    parameter SET_W      = 11,
    parameter ENTRIES    = 8,
    parameter HIGH_WATER = 4,
    parameter AGE_LIMIT  = 8
) (
    input wire clk,
    input wire rst,

    // ---- Updates ---------------------------------------------------------------
    input wire                  insert_valid,
    input wire [     SET_W-1:0] insert_set,
    input wire [           1:0] insert_way,
    input wire [        42-1:0] insert_tag,
    input wire                  delete_valid,
    input wire [     SET_W-1:0] delete_set,
    input wire [           1:0] delete_way,
    input wire [`CFX_ESB_W-1:0] delete_esb,

    // ---- Lookup forwarding -----------------------------------------------------
    // The match is taken in the cycle of the lookup's row read and the merge
    // in the cycle after, with the read data.
    input  wire [  SET_W-1:0] query_set,
    output reg  [ENTRIES-1:0] query_match,
    input  wire [ENTRIES-1:0] overlay_select,
    input  wire [   4*42-1:0] row_rdata,
    output reg  [   4*42-1:0] overlay_row,

    // ---- Drain through the tag RAM port ----------------------------------------
    output wire             drain_valid,
    output wire             drain_write,
    output wire [SET_W-1:0] drain_set,
    output wire [ 4*42-1:0] drain_row,
    input  wire             drain_grant,
    output wire             drain_priority,

    output wire room,
    output wire alloc_overflow,
    output wire cond_overflow,
    output wire busy
);

  // ---- Way fields ------------------------------------------------------------
  // A way the buffer knows holds its tag. A way it does not know yet holds up
  // to two conditional deletes, ESBs in bits 11:0 and 23:12, which are
  // resolved against the RAM row when it is read.
  localparam WAYS = `CFX_TAG_WAYS;
  localparam WAY_W = 42;
  localparam ROW_W = WAYS * WAY_W;
  localparam VALID_BIT = 41;
  localparam ESB_W = `CFX_ESB_W;
  localparam COND1_LSB = 12;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam COUNT_W = INDEX_W + 1;
  localparam AGE_W = $clog2(AGE_LIMIT + 1);

  reg     [      ENTRIES-1:0] valid_reg;
  reg     [      ENTRIES-1:0] valid_next;
  reg     [ENTRIES*SET_W-1:0] set_reg;
  reg     [ENTRIES*SET_W-1:0] set_next;
  reg     [ ENTRIES*WAYS-1:0] known_reg;
  reg     [ ENTRIES*WAYS-1:0] known_next;
  reg     [ ENTRIES*WAYS-1:0] cond0_reg;
  reg     [ ENTRIES*WAYS-1:0] cond0_next;
  reg     [ ENTRIES*WAYS-1:0] cond1_reg;
  reg     [ ENTRIES*WAYS-1:0] cond1_next;
  reg     [ENTRIES*ROW_W-1:0] data_reg;
  reg     [ENTRIES*ROW_W-1:0] data_next;
  reg     [      ENTRIES-1:0] changed_reg;
  reg     [      ENTRIES-1:0] changed_next;
  reg     [      ENTRIES-1:0] reading_reg;
  reg     [      ENTRIES-1:0] reading_next;
  reg     [ENTRIES*AGE_W-1:0] age_reg;
  reg     [ENTRIES*AGE_W-1:0] age_next;
  reg     [      INDEX_W-1:0] pointer_reg;
  reg     [      INDEX_W-1:0] pointer_next;
  reg                         room_reg;

  integer                     status_entry;
  integer                     choose_entry;
  integer                     choose_step;
  integer                     alloc_entry;
  integer                     match_entry;
  integer                     merge_entry;
  integer                     merge_way;
  integer                     overlay_entry;
  integer                     overlay_way;
  integer                     select_entry;


  reg     [      ENTRIES-1:0] full;
  reg     [      ENTRIES-1:0] urgent;
  reg     [      ENTRIES-1:0] request;
  reg     [      ENTRIES-1:0] aged;
  reg     [      COUNT_W-1:0] count;


  // ---- Entry status ----------------------------------------------------------
  always @(*) begin
    count = {COUNT_W{1'b0}};
    for (status_entry = 0; status_entry < ENTRIES; status_entry = status_entry + 1) begin
      full[status_entry] = &known_reg[status_entry*WAYS+:WAYS];
      urgent[status_entry]  = valid_reg[status_entry] && !full[status_entry] && !reading_reg[status_entry] &&
          |(cond0_reg[status_entry*WAYS+:WAYS] | cond1_reg[status_entry*WAYS+:WAYS]);
      request[status_entry] = valid_reg[status_entry] && !reading_reg[status_entry];
      aged[status_entry]    = valid_reg[status_entry] && age_reg[status_entry*AGE_W+:AGE_W] >= AGE_LIMIT;
      count = count + {{(COUNT_W - 1) {1'b0}}, valid_reg[status_entry]};
    end
  end

  // ---- Drain choice ----------------------------------------------------------
  // An entry with conditional deletes is read first, so that no way collects
  // more than the deletes of two cycles. Others take turns from the pointer.
  reg [INDEX_W-1:0] chosen;
  reg               chosen_found;
  reg [INDEX_W-1:0] candidate;

  always @(*) begin
    chosen       = {INDEX_W{1'b0}};
    chosen_found = 1'b0;
    candidate    = {INDEX_W{1'b0}};
    for (choose_entry = ENTRIES - 1; choose_entry >= 0; choose_entry = choose_entry - 1) begin
      if (urgent[choose_entry]) begin
        chosen       = choose_entry[INDEX_W-1:0];
        chosen_found = 1'b1;
      end
    end
    if (!chosen_found) begin
      for (choose_step = ENTRIES - 1; choose_step >= 0; choose_step = choose_step - 1) begin
        candidate = pointer_reg + choose_step[INDEX_W-1:0];
        if (request[candidate]) begin
          chosen       = candidate;
          chosen_found = 1'b1;
        end
      end
    end
  end

  reg [SET_W-1:0] chosen_set;
  reg [ROW_W-1:0] chosen_row;

  always @(*) begin
    chosen_set = {SET_W{1'b0}};
    chosen_row = {ROW_W{1'b0}};
    for (select_entry = 0; select_entry < ENTRIES; select_entry = select_entry + 1) begin
      if (chosen == select_entry[INDEX_W-1:0]) begin
        chosen_set = chosen_set | set_reg[select_entry*SET_W+:SET_W];
        chosen_row = chosen_row | data_reg[select_entry*ROW_W+:ROW_W];
      end
    end
  end

  assign drain_valid    = chosen_found;
  assign drain_write    = full[chosen];
  assign drain_set      = chosen_set;
  assign drain_row      = chosen_row;
  assign drain_priority = (|urgent) || (|aged) || (count >= HIGH_WATER);

  // ---- Allocation ------------------------------------------------------------
  reg [ENTRIES-1:0] insert_hit;
  reg [ENTRIES-1:0] delete_hit;
  reg [ENTRIES-1:0] first_free;
  reg [ENTRIES-1:0] second_free;
  reg [ENTRIES-1:0] insert_new;
  reg [ENTRIES-1:0] delete_new;
  reg [ENTRIES-1:0] insert_target;
  reg [ENTRIES-1:0] delete_target;
  reg               found_first;
  reg               found_second;
  reg               insert_alloc;
  reg               delete_alloc;
  reg               alloc_overflow_next;

  always @(*) begin
    first_free   = {ENTRIES{1'b0}};
    second_free  = {ENTRIES{1'b0}};
    found_first  = 1'b0;
    found_second = 1'b0;
    for (alloc_entry = 0; alloc_entry < ENTRIES; alloc_entry = alloc_entry + 1) begin
      insert_hit[alloc_entry] = valid_reg[alloc_entry] && set_reg[alloc_entry*SET_W+:SET_W] == insert_set;
      delete_hit[alloc_entry] = valid_reg[alloc_entry] && set_reg[alloc_entry*SET_W+:SET_W] == delete_set;
      if (!valid_reg[alloc_entry]) begin
        if (!found_first) begin
          first_free[alloc_entry] = 1'b1;
          found_first             = 1'b1;
        end else if (!found_second) begin
          second_free[alloc_entry] = 1'b1;
          found_second             = 1'b1;
        end
      end
    end

    insert_alloc = insert_valid && !(|insert_hit);
    delete_alloc = delete_valid && !(|delete_hit) && !(insert_alloc && delete_set == insert_set);

    insert_new = insert_alloc ? first_free : {ENTRIES{1'b0}};
    delete_new = !delete_alloc ? {ENTRIES{1'b0}} : insert_alloc ? second_free : first_free;

    insert_target = insert_valid ? (insert_hit | insert_new) : {ENTRIES{1'b0}};
    delete_target = !delete_valid ? {ENTRIES{1'b0}} :
        (delete_hit | delete_new | ((insert_alloc && delete_set == insert_set) ? insert_new : {ENTRIES{1'b0}}));

    alloc_overflow_next = (insert_alloc && !found_first) ||
        (delete_alloc && (insert_alloc ? !found_second : !found_first));
  end

  always @(*) begin
    for (match_entry = 0; match_entry < ENTRIES; match_entry = match_entry + 1) begin
      query_match[match_entry] = (valid_reg[match_entry] && set_reg[match_entry*SET_W+:SET_W] == query_set) ||
          (insert_new[match_entry] && insert_set == query_set) ||
          (delete_new[match_entry] && delete_set == query_set);
    end
  end

  // ---- Merge -----------------------------------------------------------------
  // Per entry in this order: the write of this cycle, the row read of the
  // previous cycle, the insert, the delete. An entry retires once it knows its
  // whole row and holds no change that the RAM lacks, so a delete that finds
  // nothing to remove costs only the read.
  reg [WAY_W-1:0] way_data;
  reg [WAY_W-1:0] ram_way;
  reg             cond_overflow_next;
  reg             condition_hit;
  reg             written;

  always @(*) begin
    valid_next         = valid_reg;
    set_next           = set_reg;
    known_next         = known_reg;
    cond0_next         = cond0_reg;
    cond1_next         = cond1_reg;
    data_next          = data_reg;
    changed_next       = changed_reg;
    reading_next       = {ENTRIES{1'b0}};
    age_next           = age_reg;
    pointer_next       = pointer_reg;
    cond_overflow_next = 1'b0;
    way_data           = {WAY_W{1'b0}};
    ram_way            = {WAY_W{1'b0}};
    condition_hit      = 1'b0;
    written            = 1'b0;

    for (merge_entry = 0; merge_entry < ENTRIES; merge_entry = merge_entry + 1) begin
      written = drain_grant && full[chosen] && chosen == merge_entry[INDEX_W-1:0];

      // new entry, or the age of an old one
      if (insert_new[merge_entry] || delete_new[merge_entry]) begin
        valid_next[merge_entry]            = 1'b1;
        set_next[merge_entry*SET_W+:SET_W] = insert_new[merge_entry] ? insert_set : delete_set;
        known_next[merge_entry*WAYS+:WAYS] = {WAYS{1'b0}};
        cond0_next[merge_entry*WAYS+:WAYS] = {WAYS{1'b0}};
        cond1_next[merge_entry*WAYS+:WAYS] = {WAYS{1'b0}};
        changed_next[merge_entry]          = 1'b0;
        age_next[merge_entry*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      end else if (written) begin
        changed_next[merge_entry]          = 1'b0;
        age_next[merge_entry*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      end else if (valid_reg[merge_entry] && !aged[merge_entry]) begin
        age_next[merge_entry*AGE_W+:AGE_W] = age_reg[merge_entry*AGE_W+:AGE_W] + 1'b1;
      end

      // per way: row read of the previous cycle, insert, delete
      for (merge_way = 0; merge_way < WAYS; merge_way = merge_way + 1) begin
        if (reading_reg[merge_entry] && !known_reg[merge_entry*WAYS+merge_way]) begin
          way_data = data_reg[merge_entry*ROW_W+merge_way*WAY_W+:WAY_W];
          ram_way = row_rdata[merge_way*WAY_W+:WAY_W];
          condition_hit = ram_way[VALID_BIT] &&
              ((cond0_reg[merge_entry*WAYS+merge_way] && ram_way[ESB_W-1:0] == way_data[ESB_W-1:0]) ||
               (cond1_reg[merge_entry*WAYS+merge_way] &&
                ram_way[ESB_W-1:0] == way_data[COND1_LSB+:ESB_W]));
          data_next[merge_entry*ROW_W+merge_way*WAY_W+:WAY_W] = condition_hit ? {WAY_W{1'b0}} : ram_way;
          known_next[merge_entry*WAYS+merge_way] = 1'b1;
          cond0_next[merge_entry*WAYS+merge_way] = 1'b0;
          cond1_next[merge_entry*WAYS+merge_way] = 1'b0;
          if (condition_hit) begin
            changed_next[merge_entry] = 1'b1;
          end
        end

        if (insert_target[merge_entry] && insert_way == merge_way[1:0]) begin
          data_next[merge_entry*ROW_W+merge_way*WAY_W+:WAY_W] = insert_tag;
          known_next[merge_entry*WAYS+merge_way] = 1'b1;
          cond0_next[merge_entry*WAYS+merge_way] = 1'b0;
          cond1_next[merge_entry*WAYS+merge_way] = 1'b0;
          changed_next[merge_entry] = 1'b1;
        end

        if (delete_target[merge_entry] && delete_way == merge_way[1:0]) begin
          way_data = data_next[merge_entry*ROW_W+merge_way*WAY_W+:WAY_W];
          if (known_next[merge_entry*WAYS+merge_way]) begin
            if (way_data[VALID_BIT] && way_data[ESB_W-1:0] == delete_esb) begin
              data_next[merge_entry*ROW_W+merge_way*WAY_W+:WAY_W] = {WAY_W{1'b0}};
              changed_next[merge_entry] = 1'b1;
            end
          end else if ((cond0_next[merge_entry*WAYS+merge_way] &&
                        way_data[ESB_W-1:0] == delete_esb) ||
                       (cond1_next[merge_entry*WAYS+merge_way] &&
                        way_data[COND1_LSB+:ESB_W] == delete_esb)) begin
            // already pending
          end else if (!cond0_next[merge_entry*WAYS+merge_way]) begin
            cond0_next[merge_entry*WAYS+merge_way] = 1'b1;
            data_next[merge_entry*ROW_W+merge_way*WAY_W+:ESB_W] = delete_esb;
          end else if (!cond1_next[merge_entry*WAYS+merge_way]) begin
            cond1_next[merge_entry*WAYS+merge_way] = 1'b1;
            data_next[merge_entry*ROW_W+merge_way*WAY_W+COND1_LSB+:ESB_W] = delete_esb;
          end else begin
            cond_overflow_next = 1'b1;
          end
        end
      end

      // retire
      if (&known_next[merge_entry*WAYS+:WAYS] && !changed_next[merge_entry]) begin
        valid_next[merge_entry] = 1'b0;
      end
    end

    // drain grant
    if (drain_grant) begin
      if (!full[chosen]) begin
        reading_next[chosen] = 1'b1;
      end
      if (!urgent[chosen]) begin
        pointer_next = chosen + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {ENTRIES{1'b0}};
      reading_reg <= {ENTRIES{1'b0}};
      pointer_reg <= {INDEX_W{1'b0}};
      room_reg    <= 1'b0;
    end else begin
      valid_reg   <= valid_next;
      reading_reg <= reading_next;
      pointer_reg <= pointer_next;
      room_reg    <= count <= ENTRIES - 4;
    end
  end

  always @(posedge clk) begin
    changed_reg <= changed_next;
    set_reg <= set_next;
    known_reg <= known_next;
    cond0_reg <= cond0_next;
    cond1_reg <= cond1_next;
    data_reg <= data_next;
    age_reg <= age_next;
  end

  // ---- Lookup overlay --------------------------------------------------------
  reg             select_known;
  reg             select_cond0;
  reg             select_cond1;
  reg [WAY_W-1:0] select_data;
  reg [WAY_W-1:0] read_way;

  always @(*) begin
    for (overlay_way = 0; overlay_way < WAYS; overlay_way = overlay_way + 1) begin
      select_known = 1'b0;
      select_cond0 = 1'b0;
      select_cond1 = 1'b0;
      select_data  = {WAY_W{1'b0}};
      for (overlay_entry = 0; overlay_entry < ENTRIES; overlay_entry = overlay_entry + 1) begin
        select_known = select_known | (overlay_select[overlay_entry] & known_reg[overlay_entry*WAYS+overlay_way]);
        select_cond0 = select_cond0 | (overlay_select[overlay_entry] & cond0_reg[overlay_entry*WAYS+overlay_way]);
        select_cond1 = select_cond1 | (overlay_select[overlay_entry] & cond1_reg[overlay_entry*WAYS+overlay_way]);
        select_data  = select_data |
            ({WAY_W{overlay_select[overlay_entry]}} & data_reg[overlay_entry*ROW_W+overlay_way*WAY_W+:WAY_W]);
      end
      read_way = row_rdata[overlay_way*WAY_W+:WAY_W];
      if (select_known) begin
        overlay_row[overlay_way*WAY_W+:WAY_W] = select_data;
      end else if (read_way[VALID_BIT] &&
                   ((select_cond0 && read_way[ESB_W-1:0] == select_data[ESB_W-1:0]) ||
                    (select_cond1 && read_way[ESB_W-1:0] == select_data[COND1_LSB+:ESB_W]))) begin
        overlay_row[overlay_way*WAY_W+:WAY_W] = {WAY_W{1'b0}};
      end else begin
        overlay_row[overlay_way*WAY_W+:WAY_W] = read_way;
      end
    end
  end

  // An update adds at most two rows. Room is set while half the rows or fewer
  // were in use a cycle earlier, so an update taken with it always finds two
  // rows free.
  assign room           = room_reg;
  assign alloc_overflow = alloc_overflow_next;
  assign cond_overflow  = cond_overflow_next;
  assign busy           = |valid_reg;

endmodule
