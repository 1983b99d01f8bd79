// ============================================================================
// cfx_timer_wheel.v : timer wheel of SSB bitmaps, one per slot
// ============================================================================
`include "cfx_defs.vh"

module cfx_timer_wheel #(
    parameter SSB_LOG2 = 10
) (
    input wire clk,
    input wire rst,

    // ---- Tick --------------------------------------------------------------
    input  wire                        tick,
    output wire [`CFX_TIMER_NOW_W-1:0] timer_now,

    // ---- Arms and disarms --------------------------------------------------
    input  wire                         s_arm_valid,
    output wire                         s_arm_ready,
    input  wire                         s_arm_set,
    input  wire [       `CFX_SSB_W-1:0] s_arm_ssb,
    input  wire [`CFX_WHEEL_SLOT_W-1:0] s_arm_slot,
    input  wire [ `CFX_TIMER_NOW_W-1:0] s_arm_now,

    // ---- Checks ------------------------------------------------------------
    output wire                         m_check_valid,
    input  wire                         m_check_ready,
    output wire [       `CFX_SSB_W-1:0] m_check_ssb,
    output wire [`CFX_WHEEL_SLOT_W-1:0] m_check_slot,

    output wire busy
);

  localparam SSBS = 1 << SSB_LOG2;
  localparam SLOTS = `CFX_WHEEL_SLOTS;
  localparam SLOT_W = `CFX_WHEEL_SLOT_W;
  localparam SSB_W = `CFX_SSB_W;
  localparam NOW_W = `CFX_TIMER_NOW_W;
  localparam LAG_W = SLOT_W + 2;
  localparam SEGMENT_W = `CFX_WHEEL_SEGMENT_W;
  localparam SEGMENT_LOG2 = $clog2(SEGMENT_W);
  localparam SEGMENTS = SSBS / SEGMENT_W;
  localparam ARM_DEPTH = `CFX_WHEEL_ARM_DEPTH;
  localparam ARM_W = 1 + SSB_W + SLOT_W + NOW_W;
  localparam CHECK_DEPTH = `CFX_WHEEL_CHECK_DEPTH;
  localparam CHECK_W = SSB_W + SLOT_W;
  localparam [LAG_W-1:0] LAG_REVOLUTION = SLOTS;
  localparam [LAG_W-1:0] LAG_FULL = 2 * SLOTS;

  // ---- State -------------------------------------------------------------------
  reg  [            NOW_W-1:0] timer_now_reg;
  reg  [            NOW_W-1:0] timer_now_next;
  reg  [            LAG_W-1:0] lag_reg;
  reg  [            LAG_W-1:0] lag_next;
  reg  [            SLOTS-1:0] nonempty_reg;
  reg  [            SLOTS-1:0] nonempty_next;
  reg  [            SLOTS-1:0] recheck_reg;
  reg  [            SLOTS-1:0] recheck_next;
  reg                          arm_read_reg;
  reg                          arm_read_next;
  reg                          capture_reg;
  reg                          capture_next;
  reg  [           SLOT_W-1:0] capture_slot_reg;
  reg  [           SLOT_W-1:0] capture_slot_next;
  reg  [             SSBS-1:0] drain_row_reg;
  reg  [             SSBS-1:0] drain_row_next;
  reg  [           SLOT_W-1:0] drain_slot_reg;
  reg  [           SLOT_W-1:0] drain_slot_next;

  // ---- Arm FIFO ----------------------------------------------------------------
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  $clog2(ARM_DEPTH):0] arm_count;
  wire [$clog2(CHECK_DEPTH):0] check_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                         arm_push_ready;
  wire                         arm_valid;
  wire [            ARM_W-1:0] arm_data;
  reg                          arm_pop;

  wire                         arm_set;
  // Index bits above SSB_LOG2-1 are unused in smaller builds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            SSB_W-1:0] arm_ssb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           SLOT_W-1:0] arm_slot;
  wire [            NOW_W-1:0] arm_due;
  wire                         arm_slot_nonempty;

  // The count at which the slot comes due after the arm's own TIMER_NOW
  wire [           SLOT_W-1:0] push_distance;
  wire [            NOW_W-1:0] push_due;

  assign push_distance = s_arm_slot - s_arm_now[SLOT_W-1:0];
  assign push_due = s_arm_now + {{(NOW_W - SLOT_W) {1'b0}}, push_distance};

  cfx_fifo #(
      .DEPTH(ARM_DEPTH),
      .WIDTH(ARM_W)
  ) arm_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_arm_valid && !rst),
      .s_ready(arm_push_ready),
      .s_data ({s_arm_set, s_arm_ssb, s_arm_slot, push_due}),
      .m_valid(arm_valid),
      .m_ready(arm_pop),
      .m_data (arm_data),
      .count  (arm_count)
  );

  assign s_arm_ready = arm_push_ready && !rst;
  assign {arm_set, arm_ssb, arm_slot, arm_due} = arm_data;
  assign arm_slot_nonempty = nonempty_reg[arm_slot];

  // ---- Wheel RAM ---------------------------------------------------------------
  reg               ram_en;
  reg               ram_we;
  reg  [SLOT_W-1:0] ram_addr;
  wire [  SSBS-1:0] ram_rdata;
  wire [  SSBS-1:0] arm_mask;
  wire [  SSBS-1:0] arm_base;
  wire [  SSBS-1:0] arm_row;

  // A row whose nonempty flag is clear is taken as zero, whatever the RAM
  // holds, so the RAM needs no clearing after reset or after a drain.
  assign arm_mask = {{(SSBS - 1) {1'b0}}, 1'b1} << arm_ssb[SSB_LOG2-1:0];
  assign arm_base = arm_read_reg ? ram_rdata : {SSBS{1'b0}};
  assign arm_row  = arm_set ? (arm_base | arm_mask) : (arm_base & ~arm_mask);

  cfx_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH(SSBS)
  ) wheel_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(arm_row),
      .rdata(ram_rdata)
  );

  // ---- Due slots ---------------------------------------------------------------
  // The lag counts ticks whose slot has not been taken yet, and slots are taken
  // in tick order, so the take position is TIMER_NOW minus the lag. Two empty
  // slots are skipped per cycle, so the wheel catches up at a tick every cycle.
  // Past one revolution every slot is due and the take position stays where
  // it is. At two revolutions a tick takes one revolution off the lag instead
  // of adding one, which leaves the slot order unchanged.
  reg               due_skip;
  reg               due_read;
  reg               recheck_read;
  reg               row_read;
  reg  [SLOT_W-1:0] read_slot;
  wire              due_pending;
  wire              due_pending_second;
  wire [SLOT_W-1:0] due_slot;
  wire [SLOT_W-1:0] due_slot_second;
  wire              due_nonempty;
  wire              due_skip_second;
  wire [       1:0] due_taken;
  wire              drain_free;
  wire              drain_empty;
  wire              arm_holds_due;
  wire              arm_holds_second;

  assign due_pending = tick || (lag_reg != {LAG_W{1'b0}});
  assign due_pending_second = (lag_reg > {{(LAG_W - 1) {1'b0}}, 1'b1}) ||
      (tick && (lag_reg != {LAG_W{1'b0}}));
  assign due_slot = timer_now_reg[SLOT_W-1:0] + 1'b1 - lag_reg[SLOT_W-1:0];
  assign due_slot_second = due_slot + 1'b1;
  assign due_nonempty = nonempty_reg[due_slot];
  assign due_skip_second = due_skip && due_pending_second && !nonempty_reg[due_slot_second] &&
      !arm_holds_second;
  assign due_taken = {1'b0, due_skip || due_read} + {1'b0, due_skip_second};
  assign drain_empty = ~|drain_row_reg;
  assign drain_free = drain_empty && !capture_reg;

  // ---- Late arms ---------------------------------------------------------------
  // An arm whose due count has already been taken would otherwise wait a whole
  // revolution. It is written to its row as usual, and the row is marked to
  // be read again ahead of the due slots. The decision is made when the arm
  // gets the port, and an empty slot that the arm at the head sets is not
  // skipped in that cycle, so no take can come between the two.
  wire    [ NOW_W-1:0] arm_age;
  wire                 arm_late;
  wire    [ SLOTS-1:0] recheck_live;
  wire                 recheck_any;
  reg     [SLOT_W-1:0] recheck_slot;
  integer              candidate_slot;

  assign arm_age = timer_now_reg - arm_due;
  assign arm_late = !arm_age[NOW_W-1] && (arm_age >= {{(NOW_W - LAG_W) {1'b0}}, lag_reg});
  assign arm_holds_due = arm_valid && arm_set && arm_slot == due_slot;
  assign arm_holds_second = arm_valid && arm_set && arm_slot == due_slot_second;
  assign recheck_live = recheck_reg & nonempty_reg;
  assign recheck_any = |recheck_live;

  always @(*) begin
    recheck_slot = {SLOT_W{1'b0}};
    for (candidate_slot = SLOTS - 1; candidate_slot >= 0; candidate_slot = candidate_slot - 1) begin
      if (recheck_live[candidate_slot]) begin
        recheck_slot = candidate_slot[SLOT_W-1:0];
      end
    end
  end

  // ---- RAM port schedule -------------------------------------------------------
  // An arm on a nonempty row is a read and a write in consecutive cycles, and
  // no drain read falls between them. An arm on an empty row is one write, and
  // a disarm on an empty row needs no access. A drain read goes first, a
  // marked row ahead of the due slot, and the next one waits at least two
  // cycles for the capture and the scan, so arms are never held back for long.
  reg arm_port_request;
  reg drain_port_request;
  reg arm_grant;
  reg arm_write;

  always @(*) begin
    arm_port_request   = arm_valid && !arm_read_reg && (arm_slot_nonempty || arm_set);
    drain_port_request = drain_free && (recheck_any || (due_pending && due_nonempty));
    arm_grant          = 1'b0;
    arm_write          = 1'b0;
    arm_pop            = 1'b0;
    due_skip           = due_pending && !due_nonempty && !arm_holds_due;
    due_read           = 1'b0;
    recheck_read       = 1'b0;
    read_slot          = recheck_any ? recheck_slot : due_slot;

    if (arm_read_reg) begin
      arm_write = 1'b1;
      arm_pop   = 1'b1;
    end else begin
      if (drain_port_request) begin
        recheck_read = recheck_any;
        due_read = !recheck_any;
      end else if (arm_port_request) begin
        arm_grant = 1'b1;
      end

      if (arm_valid && !arm_slot_nonempty) begin
        arm_write = arm_grant;
        arm_pop   = arm_grant || !arm_set;
      end
    end

    row_read = due_read || recheck_read;
    ram_en   = arm_write || row_read || (arm_grant && arm_slot_nonempty);
    ram_we   = arm_write;
    ram_addr = row_read ? read_slot : arm_slot;
  end

  // ---- Drain scan --------------------------------------------------------------
  // One set bit per cycle, lowest index first: the lowest nonempty segment of
  // the captured row, then the lowest bit within it.
  wire                       check_push_ready;
  wire                       check_valid;
  wire    [     CHECK_W-1:0] check_data;
  wire                       scan;
  wire    [    SSB_LOG2-1:0] scan_index;

  // A build of one segment uses no segment flags.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [    SEGMENTS-1:0] segment_any;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [SEGMENT_LOG2-1:0] scan_bit;
  reg     [   SEGMENT_W-1:0] scan_word;
  reg     [   SEGMENT_W-1:0] scan_word_cleared;
  integer                    segment;
  integer                    position;

  assign scan = !drain_empty && check_push_ready;

  always @(*) begin
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
      segment_any[segment] = |drain_row_reg[segment*SEGMENT_W+:SEGMENT_W];
    end
  end

  generate
    if (SEGMENTS > 1) begin : g_segments
      reg     [SSB_LOG2-SEGMENT_LOG2-1:0] scan_segment;
      integer                             candidate;

      always @(*) begin
        scan_segment = {(SSB_LOG2 - SEGMENT_LOG2) {1'b0}};
        for (candidate = SEGMENTS - 1; candidate >= 0; candidate = candidate - 1) begin
          if (segment_any[candidate]) begin
            scan_segment = candidate[SSB_LOG2-SEGMENT_LOG2-1:0];
          end
        end
        scan_word = drain_row_reg[scan_segment*SEGMENT_W+:SEGMENT_W];
      end

      assign scan_index = {scan_segment, scan_bit};

      always @(*) begin
        drain_row_next = drain_row_reg;
        if (capture_reg) begin
          drain_row_next = ram_rdata;
        end else if (scan) begin
          drain_row_next[scan_segment*SEGMENT_W+:SEGMENT_W] = scan_word_cleared;
        end
      end
    end else begin : g_single
      always @(*) begin
        scan_word = drain_row_reg;
      end

      assign scan_index = scan_bit;

      always @(*) begin
        drain_row_next = drain_row_reg;
        if (capture_reg) begin
          drain_row_next = ram_rdata;
        end else if (scan) begin
          drain_row_next = scan_word_cleared;
        end
      end
    end
  endgenerate

  always @(*) begin
    scan_bit = {SEGMENT_LOG2{1'b0}};
    for (position = SEGMENT_W - 1; position >= 0; position = position - 1) begin
      if (scan_word[position]) begin
        scan_bit = position[SEGMENT_LOG2-1:0];
      end
    end
    scan_word_cleared = scan_word;
    scan_word_cleared[scan_bit] = 1'b0;
  end

  cfx_fifo #(
      .DEPTH(CHECK_DEPTH),
      .WIDTH(CHECK_W)
  ) check_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(scan),
      .s_ready(check_push_ready),
      .s_data ({drain_slot_reg, {(SSB_W - SSB_LOG2) {1'b0}}, scan_index}),
      .m_valid(check_valid),
      .m_ready(m_check_ready && !rst),
      .m_data (check_data),
      .count  (check_count)
  );

  assign m_check_valid = check_valid && !rst;
  assign {m_check_slot, m_check_ssb} = check_data;

  // ---- Next state --------------------------------------------------------------
  always @(*) begin
    timer_now_next = timer_now_reg + {{(NOW_W - 1) {1'b0}}, tick};
    lag_next = lag_reg + {{(LAG_W - 1) {1'b0}}, tick} - {{(LAG_W - 2) {1'b0}}, due_taken};
    nonempty_next = nonempty_reg;
    recheck_next = recheck_reg;
    arm_read_next = arm_grant && arm_slot_nonempty;
    capture_next = row_read;
    capture_slot_next = read_slot;
    drain_slot_next = capture_reg ? capture_slot_reg : drain_slot_reg;

    if (lag_next > LAG_FULL) begin
      lag_next = lag_next - LAG_REVOLUTION;
    end

    if (row_read) begin
      nonempty_next[read_slot] = 1'b0;
      recheck_next[read_slot]  = 1'b0;
    end

    if (arm_grant && arm_set && arm_late) begin
      recheck_next[arm_slot] = 1'b1;
    end

    if (arm_write) begin
      nonempty_next[arm_slot] = |arm_row;
      if (~|arm_row) begin
        recheck_next[arm_slot] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      timer_now_reg    <= {NOW_W{1'b0}};
      lag_reg          <= {LAG_W{1'b0}};
      nonempty_reg     <= {SLOTS{1'b0}};
      recheck_reg      <= {SLOTS{1'b0}};
      arm_read_reg     <= 1'b0;
      capture_reg      <= 1'b0;
      capture_slot_reg <= {SLOT_W{1'b0}};
      drain_row_reg    <= {SSBS{1'b0}};
      drain_slot_reg   <= {SLOT_W{1'b0}};
    end else begin
      timer_now_reg    <= timer_now_next;
      lag_reg          <= lag_next;
      nonempty_reg     <= nonempty_next;
      recheck_reg      <= recheck_next;
      arm_read_reg     <= arm_read_next;
      capture_reg      <= capture_next;
      capture_slot_reg <= capture_slot_next;
      drain_row_reg    <= drain_row_next;
      drain_slot_reg   <= drain_slot_next;
    end
  end

  // ---- Outputs -----------------------------------------------------------------
  assign timer_now = timer_now_reg;
  assign busy = arm_valid || arm_read_reg || capture_reg || !drain_empty || check_valid ||
      recheck_any || (lag_reg != {LAG_W{1'b0}});

endmodule
