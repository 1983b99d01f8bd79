// ============================================================================
// cfx_tb_axi.svh : AXI subordinate over the host memory
// ============================================================================

class AxiBurst;
  int     id;
  longint addr;
  int     len;
  int     serial;
  int     beats;
  bit     error;
  longint due;
endclass

class AxiMemory;
  virtual cfx_tb_axi_if vif;

  // ---- Knobs ----------------------------------------------------------------
  int                   aw_ready_percent;
  int                   w_ready_percent;
  int                   ar_ready_percent;
  int                   b_valid_percent;
  int                   r_valid_percent;
  int                   b_latency_min;
  int                   b_latency_max;
  int                   r_latency_min;
  int                   r_latency_max;
  int                   r_latency_of_id[int];
  bit                   r_hold_id            [int];
  longint               error_lo             [$];
  longint               error_hi             [$];
  bit                   error_on_write       [$];

  // ---- State ----------------------------------------------------------------
  AxiBurst              aw_queue             [$];
  AxiBurst              b_queue              [$];
  AxiBurst              ar_queue             [$];
  AxiBurst              b_current;
  AxiBurst              r_current;
  bit                   r_presented;
  int                   serial;
  int                   data_in_flight;
  int                   data_in_flight_max;
  int                   writes;
  int                   reads;
  int                   write_errors_sent;
  int                   transmit_reads;
  int                   transmit_errors_sent;
  longint               first_read_cycle;
  // Cycle of the coming rising edge, taken at the falling edge before it,
  // because the cycle count and this model both move at the rising edge.
  longint               edge_cycle;
  longint               latency_of_addr      [longint];

  function new(virtual cfx_tb_axi_if vif);
    this.vif = vif;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    ar_ready_percent = 100;
    b_valid_percent = 100;
    r_valid_percent = 100;
    b_latency_min = 2;
    b_latency_max = 8;
    r_latency_min = 4;
    r_latency_max = 16;
  endfunction

  function void backpressure(int percent);
    aw_ready_percent = 100 - percent;
    w_ready_percent  = 100 - percent;
    ar_ready_percent = 100 - percent;
    b_valid_percent  = 100 - percent;
    r_valid_percent  = 100 - percent;
  endfunction

  function void add_error(longint lo, longint hi, bit on_write);
    error_lo.push_back(lo);
    error_hi.push_back(hi);
    error_on_write.push_back(on_write);
  endfunction

  function void clear_errors();
    error_lo.delete();
    error_hi.delete();
    error_on_write.delete();
  endfunction

  function bit hits_error(longint addr, int len, bit on_write);
    longint last = (addr & ~64'd31) + 32 * (len + 1) - 1;
    foreach (error_lo[i])
    if (error_on_write[i] == on_write && addr <= error_hi[i] && last >= error_lo[i]) return 1;
    return 0;
  endfunction

  function void fail(string message);
    tb_sb_fail(message);
  endfunction

  function void reset_state();
    aw_queue.delete();
    b_queue.delete();
    ar_queue.delete();
    b_current = null;
    r_current = null;
    r_presented = 1'b0;
    data_in_flight = 0;
    TbStats::latency_watch.delete();
  endfunction

  // ---- Address channel rules ------------------------------------------------
  function void check_address(string channel, int id, longint addr, int len, int size, int burst,
                              int cache, int prot);
    longint first = addr & ~64'd31;
    longint last = first + 32 * (len + 1) - 1;
    if (size != `CFX_AXI_SIZE_32B) fail($sformatf("%s size %0d, expected 5", channel, size));
    if (burst != `CFX_AXI_BURST_INCR)
      fail($sformatf("%s burst %0d, expected INCR", channel, burst));
    if (cache != 4'b0011) fail($sformatf("%s cache %b, expected 0011", channel, cache));
    if (prot != 0) fail($sformatf("%s prot %b, expected 000", channel, prot));
    if (len > 15) fail($sformatf("%s burst of %0d beats at %016h", channel, len + 1, addr));
    if ((first >> 12) != (last >> 12))
      fail($sformatf("%s burst at %016h of %0d beats crosses 4 KB", channel, addr, len + 1));
  endfunction

  // ---- Handshakes at the clock edge -----------------------------------------
  function void sample ();
    if (vif.awvalid && vif.awready) begin
      AxiBurst b = new();
      b.id = vif.awid;
      b.addr = vif.awaddr;
      b.len = vif.awlen;
      b.serial = serial;
      serial++;
      b.error = hits_error(b.addr, b.len, 1'b1);
      check_address("AW", b.id, b.addr, b.len, vif.awsize, vif.awburst, vif.awcache, vif.awprot);
      if (b.id > 2) fail($sformatf("AW with ID %0d, only 0 to 2 are used", b.id));
      aw_queue.push_back(b);
      if (b.id == `CFX_AXI_ID_DATA) begin
        data_in_flight++;
        if (data_in_flight > data_in_flight_max) data_in_flight_max = data_in_flight;
      end
    end

    if (vif.wvalid && vif.wready) begin
      AxiBurst b = aw_queue[0];
      longint beat_addr = (b.addr & ~64'd31) + 32 * b.beats;
      bit [31:0] strb = vif.wstrb;
      if (b.beats == 0 && (strb & ((32'd1 << b.addr[4:0]) - 1)) != 0)
        fail($sformatf("W strobes %08h below the start address %016h", strb, b.addr));
      tb_axi_write_beat(b.id, b.serial, beat_addr, vif.wdata, strb);
      writes++;
      if (b.id == `CFX_AXI_ID_DATA && TbStats::latency_watch.num() != 0) begin
        for (int i = 0; i < 32; i++) begin
          if (strb[i] && TbStats::latency_watch.exists(beat_addr + i)) begin
            Frame   f = TbStats::latency_watch[beat_addr+i];
            longint latency = edge_cycle - f.last_cycle;
            if (f.cut_through != 0) begin
              TbStats::latency_count++;
              TbStats::latency_sum += latency;
              if (latency > TbStats::latency_max) TbStats::latency_max = latency;
            end else begin
              TbStats::latency_held_count++;
              if (latency > TbStats::latency_held_max) TbStats::latency_held_max = latency;
            end
            latency_of_addr[beat_addr+i] = latency;
            TbStats::latency_watch.delete(beat_addr + i);
          end
        end
      end
      if (vif.wlast != (b.beats == b.len))
        fail($sformatf(
             "WLAST %0b on beat %0d of a %0d-beat burst at %016h",
             vif.wlast,
             b.beats,
             b.len + 1,
             b.addr
             ));
      b.beats++;
      if (b.beats > b.len) begin
        void'(aw_queue.pop_front());
        b.due = TbStats::cycle + $urandom_range(b_latency_max, b_latency_min);
        b_queue.push_back(b);
      end
    end

    if (vif.bvalid && vif.bready) begin
      tb_axi_write_resp(b_current.serial, b_current.error ? 2 : 0);
      if (b_current.id == `CFX_AXI_ID_DATA) data_in_flight--;
      if (b_current.error) write_errors_sent++;
      b_current = null;
    end

    if (vif.arvalid && vif.arready) begin
      AxiBurst b = new();
      b.id = vif.arid;
      b.addr = vif.araddr;
      b.len = vif.arlen;
      b.error = hits_error(b.addr, b.len, 1'b0);
      b.due = TbStats::cycle + (r_latency_of_id.exists(b.id) ? r_latency_of_id[b.id] :
                                $urandom_range(r_latency_max, r_latency_min));
      check_address("AR", b.id, b.addr, b.len, vif.arsize, vif.arburst, vif.arcache, vif.arprot);
      if (b.id > 2) fail($sformatf("AR with ID %0d, only 0 to 2 are used", b.id));
      if (b.id == `CFX_AXI_ID_TRANSMIT) transmit_reads++;
      ar_queue.push_back(b);
      if (reads == 0) first_read_cycle = TbStats::cycle;
      reads++;
    end

    if (vif.rvalid && vif.rready) begin
      r_presented = 1'b0;
      r_current.beats++;
      if (r_current.beats > r_current.len) r_current = null;
    end
  endfunction

  // First queued burst that is due and has no older burst of its ID. Reads
  // of an ID in r_hold_id wait until it is cleared.
  function int next_due(ref AxiBurst bursts[$], input bit reads = 1'b0);
    bit seen[int];
    foreach (bursts[i]) begin
      if (reads && r_hold_id.exists(bursts[i].id)) continue;
      if (!seen.exists(bursts[i].id) && bursts[i].due <= TbStats::cycle) return i;
      seen[bursts[i].id] = 1;
    end
    return -1;
  endfunction

  // ---- Outputs after the clock edge -----------------------------------------
  // A write to an interface member wakes every process that reads it, even
  // with an unchanged value, so the ports are written only when they change.
  function void drive();
    bit aw_ready = ($urandom_range(99) < aw_ready_percent);
    bit w_ready = (aw_queue.size() != 0) && ($urandom_range(99) < w_ready_percent);
    bit ar_ready = ($urandom_range(99) < ar_ready_percent);
    if (vif.awready !== aw_ready) vif.awready <= aw_ready;
    if (vif.wready !== w_ready) vif.wready <= w_ready;
    if (vif.arready !== ar_ready) vif.arready <= ar_ready;

    if (b_current == null) begin
      int i = next_due(b_queue);
      if (i >= 0 && $urandom_range(99) < b_valid_percent) begin
        b_current = b_queue[i];
        b_queue.delete(i);
      end
    end
    if (vif.bvalid !== (b_current != null)) vif.bvalid <= (b_current != null);
    if (b_current != null) begin
      vif.bid   <= 4'(b_current.id);
      vif.bresp <= b_current.error ? 2'b10 : 2'b00;
    end

    if (r_current == null) begin
      int i = next_due(ar_queue, 1'b1);
      if (i >= 0) begin
        r_current = ar_queue[i];
        ar_queue.delete(i);
      end
    end
    if (r_current != null && (r_presented || $urandom_range(99) < r_valid_percent)) begin
      bit [255:0] data;
      tb_axi_read_beat(r_current.id, (r_current.addr & ~64'd31) + 32 * r_current.beats, data);
      vif.rvalid <= 1'b1;
      vif.rid    <= 4'(r_current.id);
      vif.rdata  <= data;
      // transmit reads fail beat by beat, so the failing frame is known
      if (r_current.id == `CFX_AXI_ID_TRANSMIT) begin
        longint beat_addr = (r_current.addr & ~64'd31) + 32 * r_current.beats;
        bit beat_error = hits_error(beat_addr, 0, 1'b0);
        vif.rresp <= beat_error ? 2'b10 : 2'b00;
        if (beat_error && !r_presented) transmit_errors_sent++;
      end else begin
        vif.rresp <= r_current.error ? 2'b10 : 2'b00;
      end
      vif.rlast <= (r_current.beats == r_current.len);
      r_presented = 1'b1;
    end else if (vif.rvalid !== 1'b0) begin
      vif.rvalid <= 1'b0;
    end
  endfunction

  task run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst) reset_state();
      else sample ();
      @(negedge vif.clk);
      edge_cycle = TbStats::cycle + 1;
      if (vif.rst) begin
        vif.bvalid  <= 1'b0;
        vif.rvalid  <= 1'b0;
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.arready <= 1'b0;
      end else begin
        drive();
      end
    end
  endtask

  function bit idle_now();
    return aw_queue.size() == 0 && b_queue.size() == 0 && ar_queue.size() == 0 &&
        b_current == null && r_current == null;
  endfunction
endclass
