// ============================================================================
// cfx_axi_arbiter_formal.sv : round-robin arbiter proof wrapper
// ============================================================================

module cfx_axi_arbiter_formal #(
    parameter COUNT = 3
) (
    input wire             clk,
    input wire             rst,
    input wire [COUNT-1:0] request,
    input wire             enable
);

  wire [COUNT-1:0] grant;

  cfx_axi_arbiter #(
      .COUNT(COUNT)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .request(request),
      .enable (enable),
      .grant  (grant)
  );

  // ---- Reset -----------------------------------------------------------------
  reg stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  always @(*) begin
    if (!stepped_reg) assume (rst);
  end

  // ---- Grant ------------------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      a_one_grant : assert ((grant & (grant - 1'b1)) == {COUNT{1'b0}});
      a_grant_requested : assert ((grant & ~request) == {COUNT{1'b0}});
      if (!enable) a_no_grant_disabled : assert (grant == {COUNT{1'b0}});
      if (enable && request != {COUNT{1'b0}})
        a_grant_when_enabled : assert (grant != {COUNT{1'b0}});
    end
  end

  // ---- Progress ------------------------------------------------------------------
  // Grants to others while a request waits. Every enabled cycle grants one
  // requester, so a bound on these is a bound in enabled cycles.
  genvar requester;
  generate
    for (requester = 0; requester < COUNT; requester = requester + 1) begin : g_wait
      reg [3:0] passed_reg;

      always @(posedge clk) begin
        if (rst || !request[requester] || grant[requester]) passed_reg <= 4'd0;
        else if (grant != {COUNT{1'b0}}) passed_reg <= passed_reg + 1'b1;
      end

      always @(*) begin
        if (stepped_reg && !rst) begin
          a_passed_bound : assert (passed_reg <= COUNT - 1);
        end
      end
    end
  endgenerate

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_longest_wait : cover (g_wait[COUNT-1].passed_reg == COUNT - 1 && grant[COUNT-1]);
    end
  end

endmodule
