// ============================================================================
// tb_cfx_axi_manager.sv : AXI manager arbitration, order and routing test
// ============================================================================
`include "cfx_defs.vh"

// Models update their state and check it within one clocked process, every
// model counts into one error total, and hash inputs are partly unused.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_cfx_axi_manager;

  localparam int N = 3;
  localparam int CYCLES = 60000;
  localparam int WATCHDOG = CYCLES + 20000;
  localparam int PLAN_AHEAD = 4;
  localparam int OUTSTANDING = 8;

  logic         clk;
  logic         rst;
  int           cycle;
  int           errors;

  // ---- Traffic knobs -----------------------------------------------------------
  int           request_percent;
  int           response_ready_percent;
  int           port_ready_percent;
  int           port_valid_percent;
  int           latency_max;
  int           early_w_percent;
  bit           generate_traffic;
  bit           saturate;

  // ---- Requester side --------------------------------------------------------------
  logic         aw_valid               [N];
  logic         aw_ready               [N];
  logic [ 63:0] aw_addr                [N];
  logic [  7:0] aw_len                 [N];
  logic         w_valid                [N];
  logic         w_ready                [N];
  logic [255:0] w_data                 [N];
  logic [ 31:0] w_strb                 [N];
  logic         w_last                 [N];
  logic         b_valid                [N];
  logic         b_ready                [N];
  logic [  1:0] b_resp                 [N];
  logic         ar_valid               [N];
  logic         ar_ready               [N];
  logic [ 63:0] ar_addr                [N];
  logic [  7:0] ar_len                 [N];
  logic         r_valid                [N];
  logic         r_ready                [N];
  logic [255:0] r_data                 [N];
  logic [  1:0] r_resp                 [N];
  logic         r_last                 [N];

  // ---- AXI port --------------------------------------------------------------------
  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic         busy;

  cfx_axi_manager dut (
      .clk          (clk),
      .rst          (rst),
      .s_dw_aw_valid(aw_valid[0]),
      .s_dw_aw_ready(aw_ready[0]),
      .s_dw_aw_addr (aw_addr[0]),
      .s_dw_aw_len  (aw_len[0]),
      .s_dw_w_valid (w_valid[0]),
      .s_dw_w_ready (w_ready[0]),
      .s_dw_w_data  (w_data[0]),
      .s_dw_w_strb  (w_strb[0]),
      .s_dw_w_last  (w_last[0]),
      .s_dw_b_valid (b_valid[0]),
      .s_dw_b_ready (b_ready[0]),
      .s_dw_b_resp  (b_resp[0]),
      .s_rw_aw_valid(aw_valid[1]),
      .s_rw_aw_ready(aw_ready[1]),
      .s_rw_aw_addr (aw_addr[1]),
      .s_rw_aw_len  (aw_len[1]),
      .s_rw_w_valid (w_valid[1]),
      .s_rw_w_ready (w_ready[1]),
      .s_rw_w_data  (w_data[1]),
      .s_rw_w_strb  (w_strb[1]),
      .s_rw_w_last  (w_last[1]),
      .s_rw_b_valid (b_valid[1]),
      .s_rw_b_ready (b_ready[1]),
      .s_rw_b_resp  (b_resp[1]),
      .s_cw_aw_valid(aw_valid[2]),
      .s_cw_aw_ready(aw_ready[2]),
      .s_cw_aw_addr (aw_addr[2]),
      .s_cw_aw_len  (aw_len[2]),
      .s_cw_w_valid (w_valid[2]),
      .s_cw_w_ready (w_ready[2]),
      .s_cw_w_data  (w_data[2]),
      .s_cw_w_strb  (w_strb[2]),
      .s_cw_w_last  (w_last[2]),
      .s_cw_b_valid (b_valid[2]),
      .s_cw_b_ready (b_ready[2]),
      .s_cw_b_resp  (b_resp[2]),
      .s_cr_ar_valid(ar_valid[0]),
      .s_cr_ar_ready(ar_ready[0]),
      .s_cr_ar_addr (ar_addr[0]),
      .s_cr_ar_len  (ar_len[0]),
      .s_cr_r_valid (r_valid[0]),
      .s_cr_r_ready (r_ready[0]),
      .s_cr_r_data  (r_data[0]),
      .s_cr_r_resp  (r_resp[0]),
      .s_cr_r_last  (r_last[0]),
      .s_sr_ar_valid(ar_valid[1]),
      .s_sr_ar_ready(ar_ready[1]),
      .s_sr_ar_addr (ar_addr[1]),
      .s_sr_ar_len  (ar_len[1]),
      .s_sr_r_valid (r_valid[1]),
      .s_sr_r_ready (r_ready[1]),
      .s_sr_r_data  (r_data[1]),
      .s_sr_r_resp  (r_resp[1]),
      .s_sr_r_last  (r_last[1]),
      .s_tr_ar_valid(ar_valid[2]),
      .s_tr_ar_ready(ar_ready[2]),
      .s_tr_ar_addr (ar_addr[2]),
      .s_tr_ar_len  (ar_len[2]),
      .s_tr_r_valid (r_valid[2]),
      .s_tr_r_ready (r_ready[2]),
      .s_tr_r_data  (r_data[2]),
      .s_tr_r_resp  (r_resp[2]),
      .s_tr_r_last  (r_last[2]),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .busy         (busy)
  );

  // ---- Patterns ------------------------------------------------------------------
  // Data, strobes and responses are functions of the burst identity, so every
  // side checks what it receives without a shared queue.
  function automatic logic [31:0] mix(logic [31:0] a, logic [31:0] b);
    logic [31:0] x;
    x = a * 32'h9E3779B1 ^ b * 32'h85EBCA6B;
    return x ^ (x >> 15);
  endfunction

  function automatic logic [255:0] write_data(int requester, int seq, int beat);
    logic [255:0] data;
    for (int w = 0; w < 8; w++) begin
      data[w*32+:32] = mix(32'(requester * 65536 + seq), 32'(beat * 8 + w));
    end
    return data;
  endfunction

  function automatic logic [31:0] write_strb(int requester, int seq, int beat);
    return mix(32'(seq), 32'(requester * 100 + beat + 7));
  endfunction

  function automatic logic [1:0] write_resp(int requester, int seq);
    logic [31:0] h;
    h = mix(32'(requester + 11), 32'(seq));
    return (h[3:0] == 4'd0) ? 2'b10 : ((h[7:4] == 4'd0) ? 2'b11 : 2'b00);
  endfunction

  function automatic logic [255:0] read_data(logic [63:0] addr, int requester);
    logic [255:0] data;
    for (int w = 0; w < 8; w++) begin
      data[w*32+:32] = mix(addr[31:0] ^ addr[63:32], 32'(requester * 8 + w));
    end
    return data;
  endfunction

  function automatic logic [1:0] read_resp(logic [63:0] addr);
    logic [31:0] h;
    h = mix(addr[31:0], 32'd3);
    return (h[4:0] == 5'd0) ? 2'b10 : 2'b00;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---- Plans -----------------------------------------------------------------------
  logic [63:0] write_plan_addr[N] [$];
  int          write_plan_len [N] [$];
  logic [63:0] read_plan_addr [N] [$];
  int          read_plan_len  [N] [$];
  int          write_base     [N];
  int          read_base      [N];
  int          writes_done    [N];
  int          reads_done     [N];
  int          aw_grants      [N];
  int          ar_grants      [N];
  int          wait_max;
  int          write_open     [N];
  int          read_open      [N];

  function automatic logic [63:0] burst_addr(int len);
    logic [63:0] page;
    int          offset;
    page   = {20'd0, $urandom(), 12'd0};
    offset = $urandom_range(127 - len);
    return page + 64'(offset * 32);
  endfunction

  // ---- Write requesters ------------------------------------------------------------
  for (genvar i = 0; i < N; i++) begin : g_writer
    int planned;
    int aw_seq;
    int w_seq;
    int w_beat;
    int b_seq;
    int waiting;

    always @(posedge clk) begin
      if (rst) begin
        aw_valid[i] <= 1'b0;
        w_valid[i]  <= 1'b0;
        b_ready[i]  <= 1'b0;
        aw_seq = planned;
        w_seq = planned;
        w_beat = 0;
        b_seq = planned;
        write_base[i] = planned;
        waiting = 0;
      end else begin
        // responses
        if (b_valid[i] && b_ready[i]) begin
          if (b_seq >= w_seq) begin
            $display("FAIL tb_cfx_axi_manager: writer %0d got B before its data", i);
            errors++;
          end else if (b_resp[i] !== write_resp(i, b_seq)) begin
            $display("FAIL tb_cfx_axi_manager: writer %0d B of burst %0d resp %0d, expected %0d",
                     i, b_seq, b_resp[i], write_resp(i, b_seq));
            errors++;
          end
          b_seq++;
          writes_done[i]++;
        end
        b_ready[i] <= chance(response_ready_percent);
        write_open[i] = planned - b_seq;

        // plan
        while (generate_traffic && planned - aw_seq < PLAN_AHEAD) begin
          int len;
          len = $urandom_range(15);
          write_plan_len[i].push_back(len);
          write_plan_addr[i].push_back(burst_addr(len));
          planned++;
        end

        // address
        if (aw_valid[i] && aw_ready[i]) begin
          aw_seq++;
          aw_grants[i]++;
          waiting = 0;
        end else if (aw_valid[i]) begin
          waiting++;
          if (waiting > wait_max) begin
            wait_max = waiting;
          end
        end
        if (!aw_valid[i] || aw_ready[i]) begin
          if (aw_seq < planned && aw_seq - b_seq < OUTSTANDING && (saturate || chance(
                  request_percent
              ))) begin
            aw_valid[i] <= 1'b1;
            aw_addr[i]  <= write_plan_addr[i][aw_seq];
            aw_len[i]   <= 8'(write_plan_len[i][aw_seq]);
          end else begin
            aw_valid[i] <= 1'b0;
          end
        end

        // data, sometimes ahead of its address
        if (w_valid[i] && w_ready[i]) begin
          if (w_beat == write_plan_len[i][w_seq]) begin
            w_beat = 0;
            w_seq++;
          end else begin
            w_beat++;
          end
        end
        if (!w_valid[i] || w_ready[i]) begin
          if (w_seq < planned && (w_seq < aw_seq || chance(
                  early_w_percent
              )) && (saturate || chance(
                  request_percent
              ))) begin
            w_valid[i] <= 1'b1;
            w_data[i]  <= write_data(i, w_seq, w_beat);
            w_strb[i]  <= write_strb(i, w_seq, w_beat);
            w_last[i]  <= w_beat == write_plan_len[i][w_seq];
          end else begin
            w_valid[i] <= 1'b0;
          end
        end
      end
    end
  end

  // ---- Read requesters -------------------------------------------------------------
  for (genvar i = 0; i < N; i++) begin : g_reader
    int planned;
    int ar_seq;
    int r_seq;
    int r_beat;

    always @(posedge clk) begin
      if (rst) begin
        ar_valid[i] <= 1'b0;
        r_ready[i]  <= 1'b0;
        ar_seq = planned;
        r_seq = planned;
        r_beat = 0;
        read_base[i] = planned;
      end else begin
        if (r_valid[i] && r_ready[i]) begin
          logic [63:0] addr;
          if (r_seq >= ar_seq) begin
            $display("FAIL tb_cfx_axi_manager: reader %0d got R with no read open", i);
            errors++;
          end else begin
            addr = read_plan_addr[i][r_seq] + 64'(r_beat * 32);
            if (r_data[i] !== read_data(
                    addr, i
                ) || r_resp[i] !== read_resp(
                    addr
                ) || r_last[i] !== (r_beat == read_plan_len[i][r_seq])) begin
              $display("FAIL tb_cfx_axi_manager: reader %0d burst %0d beat %0d data or last wrong",
                       i, r_seq, r_beat);
              errors++;
            end
            if (r_beat == read_plan_len[i][r_seq]) begin
              r_beat = 0;
              r_seq++;
              reads_done[i]++;
            end else begin
              r_beat++;
            end
          end
        end
        r_ready[i] <= chance(response_ready_percent);
        read_open[i] = planned - r_seq;

        while (generate_traffic && planned - ar_seq < PLAN_AHEAD) begin
          int len;
          len = $urandom_range(15);
          read_plan_len[i].push_back(len);
          read_plan_addr[i].push_back(burst_addr(len));
          planned++;
        end

        if (ar_valid[i] && ar_ready[i]) begin
          ar_seq++;
          ar_grants[i]++;
        end
        if (!ar_valid[i] || ar_ready[i]) begin
          if (ar_seq < planned && ar_seq - r_seq < OUTSTANDING && (saturate || chance(
                  request_percent
              ))) begin
            ar_valid[i] <= 1'b1;
            ar_addr[i]  <= read_plan_addr[i][ar_seq];
            ar_len[i]   <= 8'(read_plan_len[i][ar_seq]);
          end else begin
            ar_valid[i] <= 1'b0;
          end
        end
      end
    end
  end

  // ---- AXI subordinate -------------------------------------------------------------
  // Responses of one ID come back in order, with random latency, and those of
  // different IDs in random order, read beats interleaved.
  typedef struct {
    int          id;
    int          seq;
    int          len;
    logic [63:0] addr;
    int          due;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } beat_t;

  burst_t address_queue[$];
  beat_t  data_queue   [$];
  burst_t write_pending[N] [$];
  burst_t read_pending [N] [$];
  int     port_aw_seq  [N];
  int     port_ar_seq  [N];
  int     port_w_beat;
  int     port_r_beat  [N];
  int     b_current;
  int     r_current;
  bit     resync;

  function automatic int pick_ready(bit is_write);
    int candidates[$];
    for (int k = 0; k < N; k++) begin
      if (is_write && write_pending[k].size() != 0 && write_pending[k][0].due <= cycle) begin
        candidates.push_back(k);
      end
      if (!is_write && read_pending[k].size() != 0 && read_pending[k][0].due <= cycle) begin
        candidates.push_back(k);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      address_queue.delete();
      data_queue.delete();
      for (int k = 0; k < N; k++) begin
        write_pending[k].delete();
        read_pending[k].delete();
        port_r_beat[k] = 0;
      end
      port_w_beat = 0;
      resync = 1'b1;
    end else begin
      if (resync) begin
        for (int k = 0; k < N; k++) begin
          port_aw_seq[k] = write_base[k];
          port_ar_seq[k] = read_base[k];
        end
        resync = 1'b0;
      end

      // addresses
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        int k;
        k = int'(m_axi_awid);
        if (k >= N || port_aw_seq[k] >= write_plan_addr[k].size() ||
            m_axi_awaddr !== write_plan_addr[k][port_aw_seq[k]] ||
            int'(m_axi_awlen) != write_plan_len[k][port_aw_seq[k]]) begin
          $display("FAIL tb_cfx_axi_manager: AW id %0d addr %h len %0d is not writer %0d burst %0d",
                   m_axi_awid, m_axi_awaddr, m_axi_awlen, k, port_aw_seq[k]);
          errors++;
        end else begin
          burst.id   = k;
          burst.seq  = port_aw_seq[k];
          burst.len  = int'(m_axi_awlen);
          burst.addr = m_axi_awaddr;
          address_queue.push_back(burst);
          port_aw_seq[k]++;
        end
      end

      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        int k;
        k = int'(m_axi_arid);
        if (k >= N || port_ar_seq[k] >= read_plan_addr[k].size() ||
            m_axi_araddr !== read_plan_addr[k][port_ar_seq[k]] ||
            int'(m_axi_arlen) != read_plan_len[k][port_ar_seq[k]]) begin
          $display("FAIL tb_cfx_axi_manager: AR id %0d addr %h len %0d is not reader %0d burst %0d",
                   m_axi_arid, m_axi_araddr, m_axi_arlen, k, port_ar_seq[k]);
          errors++;
        end else begin
          burst.id   = k;
          burst.seq  = port_ar_seq[k];
          burst.len  = int'(m_axi_arlen);
          burst.addr = m_axi_araddr;
          burst.due  = cycle + $urandom_range(latency_max);
          read_pending[k].push_back(burst);
          port_ar_seq[k]++;
        end
      end

      // write data, matched to addresses in order
      if (m_axi_wvalid && m_axi_wready) begin
        beat_t beat;
        beat.data = m_axi_wdata;
        beat.strb = m_axi_wstrb;
        beat.last = m_axi_wlast;
        data_queue.push_back(beat);
      end

      while (address_queue.size() != 0 && data_queue.size() != 0) begin
        burst_t burst;
        beat_t  beat;
        burst = address_queue[0];
        beat  = data_queue.pop_front();
        if (beat.data !== write_data(
                burst.id, burst.seq, port_w_beat
            ) || beat.strb !== write_strb(
                burst.id, burst.seq, port_w_beat
            ) || beat.last !== (port_w_beat == burst.len)) begin
          $display("FAIL tb_cfx_axi_manager: W beat %0d of writer %0d burst %0d is wrong",
                   port_w_beat, burst.id, burst.seq);
          errors++;
        end
        if (port_w_beat == burst.len) begin
          burst.due = cycle + $urandom_range(latency_max);
          write_pending[burst.id].push_back(burst);
          void'(address_queue.pop_front());
          port_w_beat = 0;
        end else begin
          port_w_beat++;
        end
      end

      // write responses
      if (m_axi_bvalid && m_axi_bready) begin
        void'(write_pending[b_current].pop_front());
        m_axi_bvalid <= 1'b0;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        b_current = pick_ready(1'b1);
        if (b_current >= 0 && chance(port_valid_percent)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= 4'(b_current);
          m_axi_bresp  <= write_resp(b_current, write_pending[b_current][0].seq);
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      // read data
      if (m_axi_rvalid && m_axi_rready) begin
        if (port_r_beat[r_current] == read_pending[r_current][0].len) begin
          void'(read_pending[r_current].pop_front());
          port_r_beat[r_current] = 0;
        end else begin
          port_r_beat[r_current]++;
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        r_current = pick_ready(1'b0);
        if (r_current >= 0 && chance(port_valid_percent)) begin
          logic [63:0] addr;
          addr = read_pending[r_current][0].addr + 64'(port_r_beat[r_current] * 32);
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= 4'(r_current);
          m_axi_rdata  <= read_data(addr, r_current);
          m_axi_rresp  <= read_resp(addr);
          m_axi_rlast  <= port_r_beat[r_current] == read_pending[r_current][0].len;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end

      m_axi_awready <= saturate || chance(port_ready_percent);
      m_axi_wready  <= saturate || chance(port_ready_percent);
      m_axi_arready <= saturate || chance(port_ready_percent);
    end
  end

  // ---- Clock, reset and watchdog ---------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_axi_manager: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic set_phase(int request, int response_ready, int port_ready, int port_valid,
                           int latency, int early_w);
    request_percent        = request;
    response_ready_percent = response_ready;
    port_ready_percent     = port_ready;
    port_valid_percent     = port_valid;
    latency_max            = latency;
    early_w_percent        = early_w;
  endtask

  task automatic pulse_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  function automatic int total(int counts[N]);
    int sum;
    sum = 0;
    for (int k = 0; k < N; k++) begin
      sum += counts[k];
    end
    return sum;
  endfunction

  // ---- Sequence --------------------------------------------------------------------
  initial begin
    int grants_before[N];
    int spread;
    cycle = 0;
    errors = 0;
    wait_max = 0;
    generate_traffic = 1'b1;
    saturate = 1'b0;
    rst = 1'b1;
    set_phase(60, 70, 60, 70, 20, 30);
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // random traffic with resets in mid-traffic
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: set_phase(60, 70, 60, 70, 20, 30);
        1: set_phase(90, 20, 90, 90, 5, 50);
        2: set_phase(80, 90, 15, 40, 60, 10);
        default: set_phase(30, 50, 50, 50, 120, 0);
      endcase
      repeat ($urandom_range(3000, 6000)) @(negedge clk);
      if (phase % 2 == 1) begin
        pulse_reset($urandom_range(1, 5));
      end
    end

    // saturation: every requester always valid, port always ready
    set_phase(100, 100, 100, 100, 0, 100);
    saturate = 1'b1;
    repeat (50) @(negedge clk);
    grants_before = aw_grants;
    repeat (3000) @(negedge clk);
    spread = 0;
    for (int k = 0; k < N; k++) begin
      for (int m = 0; m < N; m++) begin
        if (aw_grants[k] - grants_before[k] - (aw_grants[m] - grants_before[m]) > spread) begin
          spread = aw_grants[k] - grants_before[k] - (aw_grants[m] - grants_before[m]);
        end
      end
    end
    if (spread > 1) begin
      $display("FAIL tb_cfx_axi_manager: saturated AW grants differ by %0d", spread);
      errors++;
    end
    saturate = 1'b0;

    // drain
    set_phase(70, 80, 80, 80, 20, 20);
    generate_traffic = 1'b0;
    while (cycle < CYCLES) begin
      @(negedge clk);
    end
    for (int k = 0; k < N; k++) begin
      if (write_open[k] != 0 || read_open[k] != 0) begin
        $display("FAIL tb_cfx_axi_manager: requester %0d has %0d writes and %0d reads open", k,
                 write_open[k], read_open[k]);
        errors++;
      end
    end
    for (int k = 0; k < N; k++) begin
      if (writes_done[k] < 500 || reads_done[k] < 500) begin
        $display("FAIL tb_cfx_axi_manager: requester %0d finished %0d writes and %0d reads", k,
                 writes_done[k], reads_done[k]);
        errors++;
      end
    end
    if (busy) begin
      $display("FAIL tb_cfx_axi_manager: busy after drain");
      errors++;
    end

    if (errors == 0) begin
      $display("PASS tb_cfx_axi_manager: %0d writes, %0d reads, longest AW wait %0d cycles", total(
               writes_done), total(reads_done), wait_max);
    end else begin
      $display("FAIL tb_cfx_axi_manager: %0d errors", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */

bind cfx_axi_manager cfx_axi_manager_checker manager_checker (.*);

bind cfx_axi_manager cfx_axi_checker port_checker (.*);

bind cfx_axi_arbiter cfx_axi_arbiter_checker #(.COUNT(COUNT)) arbiter_checker (.*);
