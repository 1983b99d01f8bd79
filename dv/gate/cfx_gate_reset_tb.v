// ============================================================================
// cfx_gate_reset_tb.v : netlist reset from unknown state
// ============================================================================
`timescale 1ns / 10ps

module cfx_gate_reset_tb;

  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 200;

  reg clk;
  reg rst;

  // ---- Inputs -----------------------------------------------------------------
  // Handshake inputs are idle throughout, and every data input stays unknown.
  reg          s_rx_valid;
  reg          s_rx_header;
  reg  [  7:0] s_rx_r_ctl;
  reg  [ 23:0] s_rx_d_id;
  reg  [  7:0] s_rx_cs_ctl;
  reg  [ 23:0] s_rx_s_id;
  reg  [  7:0] s_rx_type;
  reg  [ 23:0] s_rx_f_ctl;
  reg  [  7:0] s_rx_seq_id;
  reg  [  7:0] s_rx_df_ctl;
  reg  [ 15:0] s_rx_seq_cnt;
  reg  [ 15:0] s_rx_ox_id;
  reg  [ 15:0] s_rx_rx_id;
  reg  [ 31:0] s_rx_parameter;
  reg  [ 10:0] s_rx_flags;
  reg          s_rx_sof_initiate;
  reg  [255:0] s_rx_data;
  reg  [  5:0] s_rx_bytes;
  reg          s_rx_last;
  reg          s_rx_crc_good;
  reg          m_tx_ready;
  reg          m_axi_awready;
  reg          m_axi_wready;
  reg  [  3:0] m_axi_bid;
  reg  [  1:0] m_axi_bresp;
  reg          m_axi_bvalid;
  reg          m_axi_arready;
  reg  [  3:0] m_axi_rid;
  reg  [255:0] m_axi_rdata;
  reg  [  1:0] m_axi_rresp;
  reg          m_axi_rlast;
  reg          m_axi_rvalid;
  reg  [ 11:0] s_apb_paddr;
  reg          s_apb_psel;
  reg          s_apb_penable;
  reg          s_apb_pwrite;
  reg  [ 31:0] s_apb_pwdata;

  // ---- Outputs ----------------------------------------------------------------
  wire         s_rx_ready;
  wire         m_tx_valid;
  wire         m_tx_header;
  wire [  7:0] m_tx_r_ctl;
  wire [ 23:0] m_tx_d_id;
  wire [  7:0] m_tx_cs_ctl;
  wire [ 23:0] m_tx_s_id;
  wire [  7:0] m_tx_type;
  wire [ 23:0] m_tx_f_ctl;
  wire [  7:0] m_tx_seq_id;
  wire [  7:0] m_tx_df_ctl;
  wire [ 15:0] m_tx_seq_cnt;
  wire [ 15:0] m_tx_ox_id;
  wire [ 15:0] m_tx_rx_id;
  wire [ 31:0] m_tx_parameter;
  wire [ 10:0] m_tx_flags;
  wire         m_tx_sof_initiate;
  wire [255:0] m_tx_data;
  wire [  5:0] m_tx_bytes;
  wire         m_tx_last;
  wire [  3:0] m_axi_awid;
  wire [ 63:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire         m_axi_awvalid;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  wire         m_axi_bready;
  wire [  3:0] m_axi_arid;
  wire [ 63:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire         m_axi_arvalid;
  wire         m_axi_rready;
  wire [ 31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  wire         irq;

  // ---- Design -----------------------------------------------------------------
  cfx_top dut (
      .clk              (clk),
      .rst              (rst),
      .s_rx_valid       (s_rx_valid),
      .s_rx_ready       (s_rx_ready),
      .s_rx_header      (s_rx_header),
      .s_rx_r_ctl       (s_rx_r_ctl),
      .s_rx_d_id        (s_rx_d_id),
      .s_rx_cs_ctl      (s_rx_cs_ctl),
      .s_rx_s_id        (s_rx_s_id),
      .s_rx_type        (s_rx_type),
      .s_rx_f_ctl       (s_rx_f_ctl),
      .s_rx_seq_id      (s_rx_seq_id),
      .s_rx_df_ctl      (s_rx_df_ctl),
      .s_rx_seq_cnt     (s_rx_seq_cnt),
      .s_rx_ox_id       (s_rx_ox_id),
      .s_rx_rx_id       (s_rx_rx_id),
      .s_rx_parameter   (s_rx_parameter),
      .s_rx_flags       (s_rx_flags),
      .s_rx_sof_initiate(s_rx_sof_initiate),
      .s_rx_data        (s_rx_data),
      .s_rx_bytes       (s_rx_bytes),
      .s_rx_last        (s_rx_last),
      .s_rx_crc_good    (s_rx_crc_good),
      .m_tx_valid       (m_tx_valid),
      .m_tx_ready       (m_tx_ready),
      .m_tx_header      (m_tx_header),
      .m_tx_r_ctl       (m_tx_r_ctl),
      .m_tx_d_id        (m_tx_d_id),
      .m_tx_cs_ctl      (m_tx_cs_ctl),
      .m_tx_s_id        (m_tx_s_id),
      .m_tx_type        (m_tx_type),
      .m_tx_f_ctl       (m_tx_f_ctl),
      .m_tx_seq_id      (m_tx_seq_id),
      .m_tx_df_ctl      (m_tx_df_ctl),
      .m_tx_seq_cnt     (m_tx_seq_cnt),
      .m_tx_ox_id       (m_tx_ox_id),
      .m_tx_rx_id       (m_tx_rx_id),
      .m_tx_parameter   (m_tx_parameter),
      .m_tx_flags       (m_tx_flags),
      .m_tx_sof_initiate(m_tx_sof_initiate),
      .m_tx_data        (m_tx_data),
      .m_tx_bytes       (m_tx_bytes),
      .m_tx_last        (m_tx_last),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq)
  );

  // ---- Control outputs --------------------------------------------------------
  wire [9:0] control = {
    s_rx_ready,
    m_tx_valid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  function [8*14-1:0] control_name(input integer index);
    case (index)
      9: control_name = "s_rx_ready";
      8: control_name = "m_tx_valid";
      7: control_name = "m_axi_awvalid";
      6: control_name = "m_axi_wvalid";
      5: control_name = "m_axi_bready";
      4: control_name = "m_axi_arvalid";
      3: control_name = "m_axi_rready";
      2: control_name = "s_apb_pready";
      1: control_name = "s_apb_pslverr";
      default: control_name = "irq";
    endcase
  endfunction

  // ---- Clock ------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---- Stimulus and check -----------------------------------------------------
  integer cycle;
  integer index;
  integer errors;

  initial begin
    errors = 0;
    rst = 1'b1;
    s_rx_valid = 1'b0;
    m_tx_ready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst = 1'b0;

    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (index = 0; index < 10; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20)
            $display("ERROR cycle %0d after reset: %0s is %b", cycle, control_name(index),
                     control[index]);
        end
      end
    end

    if (errors == 0)
      $display("PASS gate reset: every control output known for %0d cycles after reset",
               CHECK_CYCLES);
    else $display("FAIL gate reset: %0d errors", errors);
    $finish;
  end

endmodule
