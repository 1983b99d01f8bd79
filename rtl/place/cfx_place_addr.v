// ============================================================================
// cfx_place_addr.v : scatter lookup and frame start address
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_addr #(
    parameter MAX_PAYLOAD = 2112,
    parameter SEQUENCE_W  = 20
) (
    input wire clk,
    input wire rst,

    // ---- Frame commands ----------------------------------------------------
    input  wire                           s_frame_valid,
    output wire                           s_frame_ready,
    input  wire [        `CFX_DEST_W-1:0] s_frame_dest,
    input  wire                           s_frame_mode,
    input  wire [         SEQUENCE_W-1:0] s_frame_sequence,
    input  wire [      `CFX_OFFSET_W-1:0] s_frame_offset,
    input  wire [        `CFX_BUFD_W-1:0] s_frame_descriptor,
    input  wire [           `CFX_LEN_W:0] s_frame_limit,
    input  wire [                    1:0] s_frame_fill,
    input  wire [`CFX_FRAME_NUMBER_W-1:0] s_frame_number,
    input  wire [      `CFX_HANDLE_W-1:0] s_frame_handle,

    // ---- Frame contexts ----------------------------------------------------
    output wire                           m_context_valid,
    input  wire                           m_context_ready,
    output wire [        `CFX_DEST_W-1:0] m_context_dest,
    output wire                           m_context_mode,
    output wire [         SEQUENCE_W-1:0] m_context_sequence,
    output wire [           `CFX_LEN_W:0] m_context_limit,
    output wire [                    1:0] m_context_fill,
    output wire [`CFX_FRAME_NUMBER_W-1:0] m_context_number,
    output wire [      `CFX_HANDLE_W-1:0] m_context_handle,
    output wire [        `CFX_ADDR_W-1:0] m_context_addr,
    output wire [ `CFX_PAGE_NUMBER_W-1:0] m_context_page1,
    output wire                           m_context_cross,
    output wire [           `CFX_LEN_W:0] m_context_first_bytes,
    output wire [        `CFX_OFFSET_W:0] m_context_start,
    output wire [        `CFX_OFFSET_W:0] m_context_end,

    // ---- Scatter writes from the page list loader --------------------------
    input  wire                          load_valid,
    output wire                          load_ready,
    input  wire                          load_even_enable,
    input  wire [    `CFX_SCATTER_W-2:0] load_even_addr,
    input  wire [`CFX_PAGE_NUMBER_W-1:0] load_even_data,
    input  wire                          load_odd_enable,
    input  wire [    `CFX_SCATTER_W-2:0] load_odd_addr,
    input  wire [`CFX_PAGE_NUMBER_W-1:0] load_odd_data,

    // ---- A cut-through data frame in the pipeline --------------------------
    output wire cut_coming,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  localparam BANK_DEPTH = `CFX_SCATTER_ENTRIES / 2;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam PAGE_W = `CFX_PAGE_NUMBER_W;
  localparam BYTE_W = `CFX_LEN_W + 1;
  localparam POS_W = `CFX_OFFSET_W + 1;
  localparam IN_PAGE_W = 17;
  localparam SHIFT_MIN = 12;
  localparam SHIFT_MAX = 16;
  localparam CONTEXT_DEPTH = 2;
  localparam OCCUPANCY_W = $clog2(CONTEXT_DEPTH) + 1;
  localparam [BYTE_W-1:0] PAYLOAD_MAX = MAX_PAYLOAD[BYTE_W-1:0];

  // context FIFO fields
  localparam CONTEXT_DEST_LO = 0;
  localparam CONTEXT_MODE = CONTEXT_DEST_LO + `CFX_DEST_W;
  localparam CONTEXT_SEQUENCE_LO = CONTEXT_MODE + 1;
  localparam CONTEXT_LIMIT_LO = CONTEXT_SEQUENCE_LO + SEQUENCE_W;
  localparam CONTEXT_FILL_LO = CONTEXT_LIMIT_LO + BYTE_W;
  localparam CONTEXT_NUMBER_LO = CONTEXT_FILL_LO + 2;
  localparam CONTEXT_HANDLE_LO = CONTEXT_NUMBER_LO + `CFX_FRAME_NUMBER_W;
  localparam CONTEXT_ADDR_LO = CONTEXT_HANDLE_LO + `CFX_HANDLE_W;
  localparam CONTEXT_PAGE1_LO = CONTEXT_ADDR_LO + `CFX_ADDR_W;
  localparam CONTEXT_CROSS = CONTEXT_PAGE1_LO + PAGE_W;
  localparam CONTEXT_FIRST_LO = CONTEXT_CROSS + 1;
  localparam CONTEXT_START_LO = CONTEXT_FIRST_LO + BYTE_W;
  localparam CONTEXT_END_LO = CONTEXT_START_LO + POS_W;
  localparam CONTEXT_W = CONTEXT_END_LO + POS_W;

  // ---- Admission -------------------------------------------------------------
  // Stages after the scatter read never stall, so a frame enters only when
  // the context FIFO has room for everything already in flight.
  reg  [OCCUPANCY_W-1:0] occupancy_reg;
  reg  [OCCUPANCY_W-1:0] occupancy_next;
  reg  [OCCUPANCY_W-1:0] cut_count_reg;
  reg  [OCCUPANCY_W-1:0] cut_count_next;
  wire                   admit;
  wire                   context_pop;
  wire                   admit_cut;
  wire                   pop_cut;

  assign s_frame_ready = (occupancy_reg < CONTEXT_DEPTH);
  assign admit         = s_frame_valid && s_frame_ready;

  always @(*) begin
    occupancy_next = occupancy_reg;
    if (admit && !context_pop) begin
      occupancy_next = occupancy_reg + 1'b1;
    end else if (context_pop && !admit) begin
      occupancy_next = occupancy_reg - 1'b1;
    end
  end

  // cut-through data frames among them
  assign admit_cut = admit && (s_frame_dest == `CFX_DEST_DATA) && (s_frame_mode == `CFX_MODE_CUT);
  assign pop_cut = context_pop && (m_context_dest == `CFX_DEST_DATA) &&
                   (m_context_mode == `CFX_MODE_CUT);
  assign cut_coming = (cut_count_reg != {OCCUPANCY_W{1'b0}});

  always @(*) begin
    cut_count_next = cut_count_reg;
    if (admit_cut && !pop_cut) begin
      cut_count_next = cut_count_reg + 1'b1;
    end else if (pop_cut && !admit_cut) begin
      cut_count_next = cut_count_reg - 1'b1;
    end
  end

  // ---- Pipeline registers ----------------------------------------------------
  // command, buffer position, scatter entry, RAM data, selected pages
  reg                            s1_valid_reg;
  reg                            s2_valid_reg;
  reg                            s3_valid_reg;
  reg                            s4_valid_reg;
  reg                            s5_valid_reg;

  reg  [        `CFX_DEST_W-1:0] s1_dest_reg;
  reg                            s1_mode_reg;
  reg  [         SEQUENCE_W-1:0] s1_sequence_reg;
  reg  [      `CFX_OFFSET_W-1:0] s1_offset_reg;
  reg  [                    4:0] s1_shift_reg;
  reg  [                   15:0] s1_first_offset_reg;
  reg  [     `CFX_SCATTER_W-1:0] s1_base_reg;
  reg  [             BYTE_W-1:0] s1_limit_reg;
  reg  [                    1:0] s1_fill_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] s1_number_reg;
  reg  [      `CFX_HANDLE_W-1:0] s1_handle_reg;

  reg  [        `CFX_DEST_W-1:0] s2_dest_reg;
  reg                            s2_mode_reg;
  reg  [         SEQUENCE_W-1:0] s2_sequence_reg;
  reg  [              POS_W-1:0] s2_position_reg;
  reg  [                    4:0] s2_shift_reg;
  reg  [     `CFX_SCATTER_W-1:0] s2_base_reg;
  reg  [             BYTE_W-1:0] s2_limit_reg;
  reg  [                    1:0] s2_fill_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] s2_number_reg;
  reg  [      `CFX_HANDLE_W-1:0] s2_handle_reg;

  reg  [        `CFX_DEST_W-1:0] s3_dest_reg;
  reg                            s3_mode_reg;
  reg  [         SEQUENCE_W-1:0] s3_sequence_reg;
  reg  [     `CFX_SCATTER_W-1:0] s3_entry_reg;
  reg  [          IN_PAGE_W-1:0] s3_in_page_reg;
  reg  [          IN_PAGE_W-1:0] s3_page_size_reg;
  reg  [             BYTE_W-1:0] s3_limit_reg;
  reg  [                    1:0] s3_fill_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] s3_number_reg;
  reg  [      `CFX_HANDLE_W-1:0] s3_handle_reg;
  reg  [              POS_W-1:0] s3_start_reg;
  reg  [              POS_W-1:0] s3_end_reg;

  reg  [        `CFX_DEST_W-1:0] s4_dest_reg;
  reg                            s4_mode_reg;
  reg  [         SEQUENCE_W-1:0] s4_sequence_reg;
  reg                            s4_odd_reg;
  reg  [          IN_PAGE_W-1:0] s4_in_page_reg;
  reg  [          IN_PAGE_W-1:0] s4_to_page_end_reg;
  reg  [             BYTE_W-1:0] s4_limit_reg;
  reg  [                    1:0] s4_fill_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] s4_number_reg;
  reg  [      `CFX_HANDLE_W-1:0] s4_handle_reg;
  reg  [              POS_W-1:0] s4_start_reg;
  reg  [              POS_W-1:0] s4_end_reg;

  reg  [        `CFX_DEST_W-1:0] s5_dest_reg;
  reg                            s5_mode_reg;
  reg  [         SEQUENCE_W-1:0] s5_sequence_reg;
  reg  [             PAGE_W-1:0] s5_page0_reg;
  reg  [             PAGE_W-1:0] s5_page1_reg;
  reg  [          IN_PAGE_W-1:0] s5_in_page_reg;
  reg                            s5_cross_reg;
  reg  [             BYTE_W-1:0] s5_first_bytes_reg;
  reg  [             BYTE_W-1:0] s5_limit_reg;
  reg  [                    1:0] s5_fill_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] s5_number_reg;
  reg  [      `CFX_HANDLE_W-1:0] s5_handle_reg;
  reg  [              POS_W-1:0] s5_start_reg;
  reg  [              POS_W-1:0] s5_end_reg;

  // ---- Stage 2: position ---------------------------------------------------
  // The limit was capped at MAX_PAYLOAD on entry, so a frame spans at most
  // two pages.
  wire [                    4:0] shift_clamped;
  wire [              POS_W-1:0] position;

  assign shift_clamped = (s1_shift_reg < SHIFT_MIN[4:0]) ? SHIFT_MIN[4:0] :
    (s1_shift_reg > SHIFT_MAX[4:0]) ? SHIFT_MAX[4:0] : s1_shift_reg;
  assign position = {1'b0, s1_offset_reg} + {{(POS_W - 16) {1'b0}}, s1_first_offset_reg};

  // ---- Stage 3: entry and offset in the page -------------------------------
  wire [         POS_W-1:0] page_index;
  wire [     IN_PAGE_W-1:0] page_size;
  wire [     IN_PAGE_W-1:0] in_page;
  wire [`CFX_SCATTER_W-1:0] entry;

  assign page_index = s2_position_reg >> s2_shift_reg;
  assign page_size  = {{(IN_PAGE_W - 1) {1'b0}}, 1'b1} << s2_shift_reg;
  assign in_page    = s2_position_reg[IN_PAGE_W-1:0] & (page_size - 1'b1);
  assign entry      = s2_base_reg + page_index[`CFX_SCATTER_W-1:0];

  // ---- Stage 4: scatter read -------------------------------------------------
  // The even bank holds entries 2i and the odd bank 2i+1, so entry e and e+1
  // are read together.
  wire                   scatter_read;
  wire [BANK_ADDR_W-1:0] read_odd_addr;
  wire [BANK_ADDR_W-1:0] entry_odd;
  wire [BANK_ADDR_W-1:0] read_even_addr;
  wire [     PAGE_W-1:0] even_rdata;
  wire [     PAGE_W-1:0] odd_rdata;

  assign scatter_read   = s3_valid_reg && (s3_dest_reg == `CFX_DEST_DATA);
  assign read_odd_addr  = s3_entry_reg[`CFX_SCATTER_W-1:1];
  assign entry_odd      = {{(BANK_ADDR_W - 1) {1'b0}}, s3_entry_reg[0]};
  assign read_even_addr = read_odd_addr + entry_odd;

  assign load_ready     = !scatter_read;

  wire even_enable;
  wire odd_enable;

  assign even_enable = scatter_read || (load_valid && load_even_enable);
  assign odd_enable  = scatter_read || (load_valid && load_odd_enable);

  cfx_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(PAGE_W)
  ) even_bank (
      .clk  (clk),
      .en   (even_enable),
      .we   (!scatter_read),
      .addr (scatter_read ? read_even_addr : load_even_addr),
      .wdata(load_even_data),
      .rdata(even_rdata)
  );

  cfx_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(PAGE_W)
  ) odd_bank (
      .clk  (clk),
      .en   (odd_enable),
      .we   (!scatter_read),
      .addr (scatter_read ? read_odd_addr : load_odd_addr),
      .wdata(load_odd_data),
      .rdata(odd_rdata)
  );

  wire [IN_PAGE_W-1:0] to_page_end;

  assign to_page_end = s3_page_size_reg - s3_in_page_reg;

  // ---- Stage 5: pages and first segment --------------------------------------
  wire crosses_page;

  assign crosses_page = ({{(IN_PAGE_W - BYTE_W) {1'b0}}, s4_limit_reg} > s4_to_page_end_reg);

  // ---- Stage 6: start address ------------------------------------------------
  wire [PAGE_W-1:0] start_pages;
  wire [PAGE_W-1:0] start_page;

  assign start_pages = {{(PAGE_W - 5) {1'b0}}, s5_in_page_reg[16:12]};
  assign start_page  = s5_page0_reg + start_pages;

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      occupancy_reg <= {OCCUPANCY_W{1'b0}};
      cut_count_reg <= {OCCUPANCY_W{1'b0}};
      s1_valid_reg  <= 1'b0;
      s2_valid_reg  <= 1'b0;
      s3_valid_reg  <= 1'b0;
      s4_valid_reg  <= 1'b0;
      s5_valid_reg  <= 1'b0;
    end else begin
      occupancy_reg <= occupancy_next;
      cut_count_reg <= cut_count_next;
      s1_valid_reg  <= admit;
      s2_valid_reg  <= s1_valid_reg;
      s3_valid_reg  <= s2_valid_reg;
      s4_valid_reg  <= s3_valid_reg;
      s5_valid_reg  <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_dest_reg         <= s_frame_dest;
    s1_mode_reg         <= s_frame_mode;
    s1_sequence_reg     <= s_frame_sequence;
    s1_offset_reg       <= s_frame_offset;
    s1_shift_reg        <= s_frame_descriptor[`CFX_BUFD_PAGE_SHIFT];
    s1_first_offset_reg <= s_frame_descriptor[`CFX_BUFD_FIRST_OFFSET];
    s1_base_reg         <= s_frame_descriptor[`CFX_BUFD_SCATTER_BASE];
    s1_limit_reg        <= (s_frame_limit > PAYLOAD_MAX) ? PAYLOAD_MAX : s_frame_limit;
    s1_fill_reg         <= s_frame_fill;
    s1_number_reg       <= s_frame_number;
    s1_handle_reg       <= s_frame_handle;

    s2_dest_reg         <= s1_dest_reg;
    s2_mode_reg         <= s1_mode_reg;
    s2_sequence_reg     <= s1_sequence_reg;
    s2_position_reg     <= position;
    s2_shift_reg        <= shift_clamped;
    s2_base_reg         <= s1_base_reg;
    s2_limit_reg        <= s1_limit_reg;
    s2_fill_reg         <= s1_fill_reg;
    s2_number_reg       <= s1_number_reg;
    s2_handle_reg       <= s1_handle_reg;

    s3_dest_reg         <= s2_dest_reg;
    s3_mode_reg         <= s2_mode_reg;
    s3_sequence_reg     <= s2_sequence_reg;
    s3_entry_reg        <= entry;
    s3_in_page_reg      <= in_page;
    s3_page_size_reg    <= page_size;
    s3_limit_reg        <= s2_limit_reg;
    s3_fill_reg         <= s2_fill_reg;
    s3_number_reg       <= s2_number_reg;
    s3_handle_reg       <= s2_handle_reg;
    s3_start_reg        <= s2_position_reg;
    s3_end_reg          <= s2_position_reg + {{(POS_W - BYTE_W) {1'b0}}, s2_limit_reg};

    s4_dest_reg         <= s3_dest_reg;
    s4_mode_reg         <= s3_mode_reg;
    s4_sequence_reg     <= s3_sequence_reg;
    s4_odd_reg          <= s3_entry_reg[0];
    s4_in_page_reg      <= s3_in_page_reg;
    s4_to_page_end_reg  <= to_page_end;
    s4_limit_reg        <= s3_limit_reg;
    s4_fill_reg         <= s3_fill_reg;
    s4_number_reg       <= s3_number_reg;
    s4_handle_reg       <= s3_handle_reg;
    s4_start_reg        <= s3_start_reg;
    s4_end_reg          <= s3_end_reg;

    s5_dest_reg         <= s4_dest_reg;
    s5_mode_reg         <= s4_mode_reg;
    s5_sequence_reg     <= s4_sequence_reg;
    s5_page0_reg        <= s4_odd_reg ? odd_rdata : even_rdata;
    s5_page1_reg        <= s4_odd_reg ? even_rdata : odd_rdata;
    s5_in_page_reg      <= s4_in_page_reg;
    s5_cross_reg        <= crosses_page;
    s5_first_bytes_reg  <= crosses_page ? s4_to_page_end_reg[BYTE_W-1:0] : s4_limit_reg;
    s5_limit_reg        <= s4_limit_reg;
    s5_fill_reg         <= s4_fill_reg;
    s5_number_reg       <= s4_number_reg;
    s5_handle_reg       <= s4_handle_reg;
    s5_start_reg        <= s4_start_reg;
    s5_end_reg          <= s4_end_reg;
  end

  // ---- Context FIFO ----------------------------------------------------------
  wire [          CONTEXT_W-1:0] context_in;
  wire [          CONTEXT_W-1:0] context_out;
  wire                           context_in_ready;
  wire [$clog2(CONTEXT_DEPTH):0] context_count;

  assign context_in[CONTEXT_DEST_LO+:`CFX_DEST_W]           = s5_dest_reg;
  assign context_in[CONTEXT_MODE]                           = s5_mode_reg;
  assign context_in[CONTEXT_SEQUENCE_LO+:SEQUENCE_W]        = s5_sequence_reg;
  assign context_in[CONTEXT_LIMIT_LO+:BYTE_W]               = s5_limit_reg;
  assign context_in[CONTEXT_FILL_LO+:2]                     = s5_fill_reg;
  assign context_in[CONTEXT_NUMBER_LO+:`CFX_FRAME_NUMBER_W] = s5_number_reg;
  assign context_in[CONTEXT_HANDLE_LO+:`CFX_HANDLE_W]       = s5_handle_reg;
  assign context_in[CONTEXT_ADDR_LO+:`CFX_ADDR_W]           = {start_page, s5_in_page_reg[11:0]};
  assign context_in[CONTEXT_PAGE1_LO+:PAGE_W]               = s5_page1_reg;
  assign context_in[CONTEXT_CROSS]                          = s5_cross_reg;
  assign context_in[CONTEXT_FIRST_LO+:BYTE_W]               = s5_first_bytes_reg;
  assign context_in[CONTEXT_START_LO+:POS_W]                = s5_start_reg;
  assign context_in[CONTEXT_END_LO+:POS_W]                  = s5_end_reg;

  cfx_fifo #(
      .DEPTH(CONTEXT_DEPTH),
      .WIDTH(CONTEXT_W)
  ) context_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s5_valid_reg),
      .s_ready(context_in_ready),
      .s_data (context_in),
      .m_valid(m_context_valid),
      .m_ready(m_context_ready),
      .m_data (context_out),
      .count  (context_count)
  );

  assign context_pop           = m_context_valid && m_context_ready;

  assign m_context_dest        = context_out[CONTEXT_DEST_LO+:`CFX_DEST_W];
  assign m_context_mode        = context_out[CONTEXT_MODE];
  assign m_context_sequence    = context_out[CONTEXT_SEQUENCE_LO+:SEQUENCE_W];
  assign m_context_limit       = context_out[CONTEXT_LIMIT_LO+:BYTE_W];
  assign m_context_fill        = context_out[CONTEXT_FILL_LO+:2];
  assign m_context_number      = context_out[CONTEXT_NUMBER_LO+:`CFX_FRAME_NUMBER_W];
  assign m_context_handle      = context_out[CONTEXT_HANDLE_LO+:`CFX_HANDLE_W];
  assign m_context_addr        = context_out[CONTEXT_ADDR_LO+:`CFX_ADDR_W];
  assign m_context_page1       = context_out[CONTEXT_PAGE1_LO+:PAGE_W];
  assign m_context_cross       = context_out[CONTEXT_CROSS];
  assign m_context_first_bytes = context_out[CONTEXT_FIRST_LO+:BYTE_W];
  assign m_context_start       = context_out[CONTEXT_START_LO+:POS_W];
  assign m_context_end         = context_out[CONTEXT_END_LO+:POS_W];

  assign busy                  = (occupancy_reg != {OCCUPANCY_W{1'b0}});

  wire unused_fifo;

  assign unused_fifo = &{
    1'b0,
    context_in_ready,
    context_count,
    s_frame_descriptor[`CFX_BUFD_VALID],
    s_frame_descriptor[`CFX_BUFD_LENGTH],
    page_index[POS_W-1:`CFX_SCATTER_W]};

endmodule
