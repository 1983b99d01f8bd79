// ============================================================================
// cfx_tb_if.sv : top-level testbench port interfaces
// ============================================================================

// Interfaces carry the full port groups; each user drives and reads a subset.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off DECLFILENAME */

interface cfx_tb_mac_rx_if (
    input logic clk,
    input logic rst
);
  logic         valid;
  logic         ready;
  logic         header;
  logic [  7:0] r_ctl;
  logic [ 23:0] d_id;
  logic [  7:0] cs_ctl;
  logic [ 23:0] s_id;
  logic [  7:0] type_;
  logic [ 23:0] f_ctl;
  logic [  7:0] seq_id;
  logic [  7:0] df_ctl;
  logic [ 15:0] seq_cnt;
  logic [ 15:0] ox_id;
  logic [ 15:0] rx_id;
  logic [ 31:0] parameter_;
  logic [ 10:0] flags;
  logic         sof_initiate;
  logic [255:0] data;
  logic [  5:0] bytes;
  logic         last;
  logic         crc_good;
endinterface

interface cfx_tb_mac_tx_if (
    input logic clk,
    input logic rst
);
  logic         valid;
  logic         ready;
  logic         header;
  logic [  7:0] r_ctl;
  logic [ 23:0] d_id;
  logic [  7:0] cs_ctl;
  logic [ 23:0] s_id;
  logic [  7:0] type_;
  logic [ 23:0] f_ctl;
  logic [  7:0] seq_id;
  logic [  7:0] df_ctl;
  logic [ 15:0] seq_cnt;
  logic [ 15:0] ox_id;
  logic [ 15:0] rx_id;
  logic [ 31:0] parameter_;
  logic [ 10:0] flags;
  logic         sof_initiate;
  logic [255:0] data;
  logic [  5:0] bytes;
  logic         last;
endinterface

interface cfx_tb_axi_if (
    input logic clk,
    input logic rst
);
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

interface cfx_tb_apb_if (
    input logic clk,
    input logic rst
);
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

interface cfx_tb_ctrl_if (
    input logic clk
);
  logic rst;
endinterface
