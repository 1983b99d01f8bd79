// ============================================================================
// cfx_axi_manager_checker.sv : arbitration, W order and routing assertions
// ============================================================================
`include "cfx_defs.vh"

// Scoreboard state is updated and read within one clocked process.
/* verilator lint_off BLKSEQ */
module cfx_axi_manager_checker (
    input logic         clk,
    input logic         rst,
    input logic         s_dw_aw_valid,
    input logic         s_dw_aw_ready,
    input logic [ 63:0] s_dw_aw_addr,
    input logic [  7:0] s_dw_aw_len,
    input logic         s_dw_w_valid,
    input logic         s_dw_w_ready,
    input logic [255:0] s_dw_w_data,
    input logic [ 31:0] s_dw_w_strb,
    input logic         s_dw_w_last,
    input logic         s_dw_b_valid,
    input logic         s_dw_b_ready,
    input logic [  1:0] s_dw_b_resp,
    input logic         s_rw_aw_valid,
    input logic         s_rw_aw_ready,
    input logic [ 63:0] s_rw_aw_addr,
    input logic [  7:0] s_rw_aw_len,
    input logic         s_rw_w_valid,
    input logic         s_rw_w_ready,
    input logic [255:0] s_rw_w_data,
    input logic [ 31:0] s_rw_w_strb,
    input logic         s_rw_w_last,
    input logic         s_rw_b_valid,
    input logic         s_rw_b_ready,
    input logic [  1:0] s_rw_b_resp,
    input logic         s_cw_aw_valid,
    input logic         s_cw_aw_ready,
    input logic [ 63:0] s_cw_aw_addr,
    input logic [  7:0] s_cw_aw_len,
    input logic         s_cw_w_valid,
    input logic         s_cw_w_ready,
    input logic [255:0] s_cw_w_data,
    input logic [ 31:0] s_cw_w_strb,
    input logic         s_cw_w_last,
    input logic         s_cw_b_valid,
    input logic         s_cw_b_ready,
    input logic [  1:0] s_cw_b_resp,
    input logic         s_cr_ar_valid,
    input logic         s_cr_ar_ready,
    input logic [ 63:0] s_cr_ar_addr,
    input logic [  7:0] s_cr_ar_len,
    input logic         s_cr_r_valid,
    input logic         s_cr_r_ready,
    input logic [255:0] s_cr_r_data,
    input logic [  1:0] s_cr_r_resp,
    input logic         s_cr_r_last,
    input logic         s_sr_ar_valid,
    input logic         s_sr_ar_ready,
    input logic [ 63:0] s_sr_ar_addr,
    input logic [  7:0] s_sr_ar_len,
    input logic         s_sr_r_valid,
    input logic         s_sr_r_ready,
    input logic [255:0] s_sr_r_data,
    input logic [  1:0] s_sr_r_resp,
    input logic         s_sr_r_last,
    input logic         s_tr_ar_valid,
    input logic         s_tr_ar_ready,
    input logic [ 63:0] s_tr_ar_addr,
    input logic [  7:0] s_tr_ar_len,
    input logic         s_tr_r_valid,
    input logic         s_tr_r_ready,
    input logic [255:0] s_tr_r_data,
    input logic [  1:0] s_tr_r_resp,
    input logic         s_tr_r_last,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         busy
);

  localparam int N = 3;
  localparam logic [3:0] ID_DATA = `CFX_AXI_ID_DATA;
  localparam logic [3:0] ID_RING = `CFX_AXI_ID_RING;
  localparam logic [3:0] ID_COMPLETION = `CFX_AXI_ID_COMPLETION;
  localparam logic [3:0] ID_COMMAND = `CFX_AXI_ID_COMMAND;
  localparam logic [3:0] ID_SCATTER = `CFX_AXI_ID_SCATTER;
  localparam logic [3:0] ID_TRANSMIT = `CFX_AXI_ID_TRANSMIT;
  localparam logic [3:0] WRITE_ID[N] = '{ID_DATA, ID_RING, ID_COMPLETION};
  localparam logic [3:0] READ_ID[N] = '{ID_COMMAND, ID_SCATTER, ID_TRANSMIT};

  // ---- Requester vectors -------------------------------------------------------
  logic [N-1:0] aw_valid, aw_ready, w_valid, w_ready, w_last, b_valid, b_ready;
  logic [N-1:0] ar_valid, ar_ready, r_valid, r_ready, r_last;
  logic [63:0] aw_addr[N], ar_addr[N];
  logic [7:0] aw_len[N], ar_len[N];
  logic [255:0] w_data[N], r_data[N];
  logic [31:0] w_strb[N];
  logic [1:0] b_resp[N], r_resp[N];

  assign aw_valid = {s_cw_aw_valid, s_rw_aw_valid, s_dw_aw_valid};
  assign aw_ready = {s_cw_aw_ready, s_rw_aw_ready, s_dw_aw_ready};
  assign w_valid  = {s_cw_w_valid, s_rw_w_valid, s_dw_w_valid};
  assign w_ready  = {s_cw_w_ready, s_rw_w_ready, s_dw_w_ready};
  assign w_last   = {s_cw_w_last, s_rw_w_last, s_dw_w_last};
  assign b_valid  = {s_cw_b_valid, s_rw_b_valid, s_dw_b_valid};
  assign b_ready  = {s_cw_b_ready, s_rw_b_ready, s_dw_b_ready};
  assign ar_valid = {s_tr_ar_valid, s_sr_ar_valid, s_cr_ar_valid};
  assign ar_ready = {s_tr_ar_ready, s_sr_ar_ready, s_cr_ar_ready};
  assign r_valid  = {s_tr_r_valid, s_sr_r_valid, s_cr_r_valid};
  assign r_ready  = {s_tr_r_ready, s_sr_r_ready, s_cr_r_ready};
  assign r_last   = {s_tr_r_last, s_sr_r_last, s_cr_r_last};
  assign aw_addr  = '{s_dw_aw_addr, s_rw_aw_addr, s_cw_aw_addr};
  assign aw_len   = '{s_dw_aw_len, s_rw_aw_len, s_cw_aw_len};
  assign w_data   = '{s_dw_w_data, s_rw_w_data, s_cw_w_data};
  assign w_strb   = '{s_dw_w_strb, s_rw_w_strb, s_cw_w_strb};
  assign b_resp   = '{s_dw_b_resp, s_rw_b_resp, s_cw_b_resp};
  assign ar_addr  = '{s_cr_ar_addr, s_sr_ar_addr, s_tr_ar_addr};
  assign ar_len   = '{s_cr_ar_len, s_sr_ar_len, s_tr_ar_len};
  assign r_data   = '{s_cr_r_data, s_sr_r_data, s_tr_r_data};
  assign r_resp   = '{s_cr_r_resp, s_sr_r_resp, s_tr_r_resp};

  // ---- Handshake rules -----------------------------------------------------------
  a_aw_grant_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      aw_ready
  ) && ((aw_ready & ~aw_valid) == 0));
  a_ar_grant_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      ar_ready
  ) && ((ar_ready & ~ar_valid) == 0));
  a_w_ready_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(w_ready));
  a_busy :
  assert property (@(posedge clk) disable iff (rst)
      (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid) |-> busy);

  for (genvar i = 0; i < N; i++) begin : g_requester
    logic [ 71:0] aw_request;
    logic [288:0] w_request;
    logic [ 71:0] ar_request;
    logic [  1:0] b_response;
    logic [258:0] r_response;

    assign aw_request = {aw_addr[i], aw_len[i]};
    assign w_request  = {w_data[i], w_strb[i], w_last[i]};
    assign ar_request = {ar_addr[i], ar_len[i]};
    assign b_response = b_resp[i];
    assign r_response = {r_data[i], r_resp[i], r_last[i]};

    // Stability is checked against registered copies, because the sampled
    // value of $stable in a delayed consequent is not reliable here.
    logic         aw_held_reg;
    logic         w_held_reg;
    logic         ar_held_reg;
    logic         b_held_reg;
    logic         r_held_reg;
    logic [ 71:0] aw_request_reg;
    logic [288:0] w_request_reg;
    logic [ 71:0] ar_request_reg;
    logic [  1:0] b_response_reg;
    logic [258:0] r_response_reg;

    always @(posedge clk) begin
      aw_held_reg    <= !rst && aw_valid[i] && !aw_ready[i];
      w_held_reg     <= !rst && w_valid[i] && !w_ready[i];
      ar_held_reg    <= !rst && ar_valid[i] && !ar_ready[i];
      b_held_reg     <= !rst && b_valid[i] && !b_ready[i];
      r_held_reg     <= !rst && r_valid[i] && !r_ready[i];
      aw_request_reg <= aw_request;
      w_request_reg  <= w_request;
      ar_request_reg <= ar_request;
      b_response_reg <= b_response;
      r_response_reg <= r_response;
    end

    a_aw_request_stable :
    assert property (@(posedge clk) disable iff (rst)
        aw_held_reg |-> aw_valid[i] && aw_request == aw_request_reg);
    a_w_request_stable :
    assert property (@(posedge clk) disable iff (rst)
        w_held_reg |-> w_valid[i] && w_request == w_request_reg);
    a_ar_request_stable :
    assert property (@(posedge clk) disable iff (rst)
        ar_held_reg |-> ar_valid[i] && ar_request == ar_request_reg);
    a_b_stable :
    assert property (@(posedge clk) disable iff (rst)
        b_held_reg |-> b_valid[i] && b_response == b_response_reg);
    a_r_stable :
    assert property (@(posedge clk) disable iff (rst)
        r_held_reg |-> r_valid[i] && r_response == r_response_reg);
  end

  // ---- Round-robin reference -------------------------------------------------------
  // The grant must be the first requester after the last granted one.
  function automatic int next_after(logic [N-1:0] request, int last);
    for (int step = 1; step <= N; step++) begin
      if (request[(last+step)%N]) begin
        return (last + step) % N;
      end
    end
    return -1;
  endfunction

  function automatic int index_of(logic [N-1:0] grant);
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ---- Scoreboards -----------------------------------------------------------------
  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
  } address_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } beat_t;

  typedef struct {
    logic [255:0] data;
    logic [1:0]   resp;
    logic         last;
  } read_beat_t;

  int               aw_last;
  int               ar_last;
  int               w_order    [$];
  address_t         aw_expected[$];
  address_t         ar_expected[$];
  beat_t            w_expected [$];
  logic       [1:0] b_routed   [N] [$];
  read_beat_t       r_routed   [N] [$];

  always @(posedge clk) begin
    if (rst) begin
      aw_last = N - 1;
      ar_last = N - 1;
      w_order.delete();
      aw_expected.delete();
      ar_expected.delete();
      w_expected.delete();
      for (int i = 0; i < N; i++) begin
        b_routed[i].delete();
        r_routed[i].delete();
      end
    end else begin
      // write data, in the order of granted addresses
      for (int i = 0; i < N; i++) begin
        if (w_valid[i] && w_ready[i]) begin
          beat_t beat;
          a_w_order :
          assert (w_order.size() != 0 && w_order[0] == i)
          else $error("cfx_axi_manager: W beat from requester %0d out of address order", i);
          beat.data = w_data[i];
          beat.strb = w_strb[i];
          beat.last = w_last[i];
          w_expected.push_back(beat);
          if (w_last[i] && w_order.size() != 0) begin
            void'(w_order.pop_front());
          end
        end
      end

      if (|(aw_valid & aw_ready)) begin
        address_t address;
        int granted;
        granted = index_of(aw_valid & aw_ready);
        a_aw_round_robin :
        assert (granted == next_after(aw_valid, aw_last))
        else
          $error(
              "cfx_axi_manager: AW grant %0d, round-robin after %0d gives %0d",
              granted,
              aw_last,
              next_after(
                  aw_valid, aw_last
              )
          );
        aw_last = granted;
        address.id = WRITE_ID[granted];
        address.addr = aw_addr[granted];
        address.len = aw_len[granted];
        aw_expected.push_back(address);
        w_order.push_back(granted);
      end

      if (|(ar_valid & ar_ready)) begin
        address_t address;
        int granted;
        granted = index_of(ar_valid & ar_ready);
        a_ar_round_robin :
        assert (granted == next_after(ar_valid, ar_last))
        else
          $error(
              "cfx_axi_manager: AR grant %0d, round-robin after %0d gives %0d",
              granted,
              ar_last,
              next_after(
                  ar_valid, ar_last
              )
          );
        ar_last = granted;
        address.id = READ_ID[granted];
        address.addr = ar_addr[granted];
        address.len = ar_len[granted];
        ar_expected.push_back(address);
      end

      // port side, in grant order
      if (m_axi_awvalid && m_axi_awready) begin
        a_aw_port :
        assert (aw_expected.size() != 0 && aw_expected[0].id == m_axi_awid &&
                aw_expected[0].addr == m_axi_awaddr && aw_expected[0].len == m_axi_awlen)
        else
          $error(
              "cfx_axi_manager: AW %0h/%0h/%0d not the next granted address",
              m_axi_awid,
              m_axi_awaddr,
              m_axi_awlen
          );
        if (aw_expected.size() != 0) begin
          void'(aw_expected.pop_front());
        end
      end

      if (m_axi_wvalid && m_axi_wready) begin
        a_w_port :
        assert (w_expected.size() != 0 && w_expected[0].data == m_axi_wdata &&
                w_expected[0].strb == m_axi_wstrb && w_expected[0].last == m_axi_wlast)
        else $error("cfx_axi_manager: W beat not the next taken beat");
        if (w_expected.size() != 0) begin
          void'(w_expected.pop_front());
        end
      end

      if (m_axi_arvalid && m_axi_arready) begin
        a_ar_port :
        assert (ar_expected.size() != 0 && ar_expected[0].id == m_axi_arid &&
                ar_expected[0].addr == m_axi_araddr && ar_expected[0].len == m_axi_arlen)
        else
          $error(
              "cfx_axi_manager: AR %0h/%0h/%0d not the next granted address",
              m_axi_arid,
              m_axi_araddr,
              m_axi_arlen
          );
        if (ar_expected.size() != 0) begin
          void'(ar_expected.pop_front());
        end
      end

      // responses, routed by ID
      for (int i = 0; i < N; i++) begin
        if (b_valid[i] && b_ready[i]) begin
          a_b_route :
          assert (b_routed[i].size() != 0 && b_routed[i][0] == b_resp[i])
          else $error("cfx_axi_manager: B to requester %0d was not sent with its ID", i);
          if (b_routed[i].size() != 0) begin
            void'(b_routed[i].pop_front());
          end
        end
        if (r_valid[i] && r_ready[i]) begin
          a_r_route :
          assert (r_routed[i].size() != 0 && r_routed[i][0].data == r_data[i] &&
                  r_routed[i][0].resp == r_resp[i] && r_routed[i][0].last == r_last[i])
          else $error("cfx_axi_manager: R beat to requester %0d was not sent with its ID", i);
          if (r_routed[i].size() != 0) begin
            void'(r_routed[i].pop_front());
          end
        end
      end

      if (m_axi_bvalid && m_axi_bready) begin
        for (int i = 0; i < N; i++) begin
          if (m_axi_bid == WRITE_ID[i]) begin
            b_routed[i].push_back(m_axi_bresp);
          end
        end
      end

      if (m_axi_rvalid && m_axi_rready) begin
        for (int i = 0; i < N; i++) begin
          if (m_axi_rid == READ_ID[i]) begin
            read_beat_t beat;
            beat.data = m_axi_rdata;
            beat.resp = m_axi_rresp;
            beat.last = m_axi_rlast;
            r_routed[i].push_back(beat);
          end
        end
      end
    end
  end

  // ---- Coverage --------------------------------------------------------------
  c_write_requesters_meet :
  cover property (@(posedge clk) disable iff (rst) s_dw_aw_valid && s_rw_aw_valid && s_cw_aw_valid);

  c_read_requesters_meet :
  cover property (@(posedge clk) disable iff (rst) s_cr_ar_valid && s_sr_ar_valid && s_tr_ar_valid);

endmodule
/* verilator lint_on BLKSEQ */
