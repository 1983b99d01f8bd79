// ============================================================================
// cfx_reclaim_map_formal.sv : login map proof wrapper
// ============================================================================
`include "cfx_defs.vh"

module cfx_reclaim_map_formal #(
    parameter EXCH_LOG2  = 5,
    parameter LOGIN_LOG2 = 1
) (
    input wire                                     clk,
    input wire                                     rst,
    input wire                                     s_map_valid,
    input wire [                   `CFX_ESB_W-1:0] s_map_esb,
    input wire [                  `CFX_SLOT_W-1:0] s_map_slot,
    input wire                                     s_map_set,
    input wire                                     walk_request,
    input wire [EXCH_LOG2-`CFX_MAP_ENTRY_LOG2-1:0] walk_row
);

  localparam ENTRY_LOG2 = `CFX_MAP_ENTRY_LOG2;
  localparam ENTRIES = `CFX_MAP_ENTRIES;
  localparam ROW_LOG2 = EXCH_LOG2 - ENTRY_LOG2;
  localparam ENTRY_W = LOGIN_LOG2 + 1;
  localparam WALK_BOUND = 2;

  wire                       s_map_ready;
  wire                       walk_grant;
  wire [ENTRIES*ENTRY_W-1:0] walk_data;
  wire                       init_done;
  wire                       busy;

  cfx_reclaim_map #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .s_map_valid (s_map_valid),
      .s_map_ready (s_map_ready),
      .s_map_esb   (s_map_esb),
      .s_map_slot  (s_map_slot),
      .s_map_set   (s_map_set),
      .walk_request(walk_request),
      .walk_row    (walk_row),
      .walk_grant  (walk_grant),
      .walk_data   (walk_data),
      .init_done   (init_done),
      .busy        (busy)
  );

  wire update = s_map_valid && s_map_ready;

  // ---- Reset -----------------------------------------------------------------
  reg  stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  // An offered update and a walk request are held until taken, and index and
  // slot bits above the build's counts are zero.
  always @(*) begin
    if (!stepped_reg) assume (rst);
    if (s_map_valid) assume (s_map_esb < (1 << EXCH_LOG2) && s_map_slot < (1 << LOGIN_LOG2));
  end

  always @(posedge clk) begin
    if (stepped_reg && !$past(rst)) begin
      if ($past(s_map_valid && !s_map_ready)) begin
        assume (s_map_valid && s_map_esb == $past(s_map_esb) && s_map_slot == $past(s_map_slot) &&
                s_map_set == $past(s_map_set));
      end
      if ($past(walk_request && !walk_grant)) assume (walk_request && walk_row == $past(walk_row));
    end
  end

  // ---- Watched exchange ----------------------------------------------------------
  // One ESB index chosen by the solver, with the value its last update wrote
  reg [EXCH_LOG2-1:0] watched_reg;
  reg [ENTRY_W-1:0] expected_reg;
  reg read_watched_reg;
  reg [ENTRY_W-1:0] read_expected_reg;
  reg [3:0] walk_wait_reg;

  wire [ROW_LOG2-1:0] watched_row = watched_reg[EXCH_LOG2-1:ENTRY_LOG2];
  wire [ENTRY_LOG2-1:0] watched_entry = watched_reg[ENTRY_LOG2-1:0];
  wire [   ENTRY_W-1:0] update_value = s_map_set ? {1'b1, s_map_slot[LOGIN_LOG2-1:0]} : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] read_value = walk_data[watched_entry*ENTRY_W+:ENTRY_W];

  always @(posedge clk) begin
    watched_reg <= watched_reg;
    if (rst) begin
      expected_reg     <= {ENTRY_W{1'b0}};
      read_watched_reg <= 1'b0;
      walk_wait_reg    <= 4'd0;
    end else begin
      if (update && s_map_esb[EXCH_LOG2-1:0] == watched_reg) expected_reg <= update_value;
      read_watched_reg <= walk_grant && walk_row == watched_row;
      read_expected_reg <= (s_map_valid && s_map_esb[EXCH_LOG2-1:0] == watched_reg) ?
          update_value : expected_reg;
      if (!walk_request || walk_grant || !init_done) walk_wait_reg <= 4'd0;
      else walk_wait_reg <= walk_wait_reg + 1'b1;
    end
  end

  // ---- Properties ------------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      // a walk read sees every update offered up to its cycle
      if (read_watched_reg) a_walk_sees_updates : assert (read_value == read_expected_reg);

      // a waiting walk read is held only by the read or the write of an
      // update, so each update delays the walk by at most two cycles
      if (walk_request && !walk_grant && init_done)
        a_walk_wait_charged : assert (dut.queue_pop || dut.write_pending_reg);
      a_walk_bound : assert (walk_wait_reg <= WALK_BOUND);
      if (!init_done) a_no_walk_in_init : assert (!walk_grant);
    end
  end

  // ---- Induction support -----------------------------------------------------
  // The value the watched index reads as: its newest queued update, else a
  // pending write of it, else its RAM entry.
  localparam QUEUE_DEPTH = 8;
  localparam UPDATE_W = EXCH_LOG2 + LOGIN_LOG2 + 1;

  wire [2:0] queue_span = dut.queue_tail_reg - dut.queue_head_reg;
  wire                 queue_full = dut.queue_tail_reg == dut.queue_head_reg &&
      dut.queue_used_reg[dut.queue_head_reg];
  reg [3:0] queue_count;
  reg queued_found;
  reg [ENTRY_W-1:0] queued_value;
  reg [2:0] place;
  reg [UPDATE_W-1:0] queued_update;
  integer step;

  always @(*) begin
    queue_count  = queue_full ? 4'd8 : {1'b0, queue_span};
    queued_found = 1'b0;
    queued_value = {ENTRY_W{1'b0}};
    for (step = 0; step < QUEUE_DEPTH; step = step + 1) begin
      place = dut.queue_head_reg + step[2:0];
      queued_update = dut.queue_data_reg[place];
      if (step < queue_count && queued_update[EXCH_LOG2-1:0] == watched_reg) begin
        queued_found = 1'b1;
        queued_value = queued_update[UPDATE_W-1] ? {1'b1, queued_update[EXCH_LOG2+:LOGIN_LOG2]} :
            {ENTRY_W{1'b0}};
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_queue
      wire [2:0] offset = slot - dut.queue_head_reg;

      always @(*) begin
        if (stepped_reg && !rst)
          h_queue_used : assert (dut.queue_used_reg[slot] == (offset < queue_count));
      end
    end
  endgenerate

  wire [ENTRIES*ENTRY_W-1:0] stored_row = dut.map_ram.g_array.mem[watched_row];
  wire [ENTRIES*ENTRY_W-1:0] read_row = dut.map_ram.g_array.rdata_reg;
  wire pending_watched = dut.write_pending_reg && dut.write_row_reg == watched_row &&
      dut.write_entry_reg == watched_entry;

  always @(*) begin
    if (stepped_reg && !rst) begin
      if (dut.init_active_reg) h_no_write_in_init : assert (!dut.write_pending_reg);
      if (dut.write_pending_reg)
        h_write_row : assert (read_row == dut.map_ram.g_array.mem[dut.write_row_reg]);
      if (queued_found)
        h_queued :
        assert (queued_value == expected_reg);
        else if (pending_watched)
          h_pending :
          assert (dut.write_value_reg == expected_reg);
          else if (!dut.init_active_reg || watched_row < dut.init_row_reg)
            h_stored :
            assert (stored_row[watched_entry*ENTRY_W+:ENTRY_W] == expected_reg);
            else h_initial : assert (expected_reg == {ENTRY_W{1'b0}});
      if (read_watched_reg) begin
        if (dut.merge_mask_reg[watched_entry])
          h_read_merged :
          assert (dut.merge_data_reg[watched_entry*ENTRY_W+:ENTRY_W] == read_expected_reg);
          else h_read_row : assert (read_row[watched_entry*ENTRY_W+:ENTRY_W] == read_expected_reg);
      end
    end
  end

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_walk_sees_set : cover (read_watched_reg && read_expected_reg[LOGIN_LOG2]);
      c_walk_wait : cover (walk_wait_reg == WALK_BOUND);
      c_walk_merged : cover (read_watched_reg && dut.merge_mask_reg[watched_entry]);
    end
  end

endmodule
