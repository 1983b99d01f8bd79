// ============================================================================
// cfx_axi_arbiter_checker.sv : round-robin grant and progress assertions
// ============================================================================

module cfx_axi_arbiter_checker #(
    parameter int COUNT = 3
) (
    input logic             clk,
    input logic             rst,
    input logic [COUNT-1:0] request,
    input logic             enable,
    input logic [COUNT-1:0] grant
);

  // ---- Grant -------------------------------------------------------------------
  a_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (grant & ~request) == '0);

  a_no_grant_disabled :
  assert property (@(posedge clk) disable iff (rst) !enable |-> grant == '0);

  a_grant_when_enabled :
  assert property (@(posedge clk) disable iff (rst) enable && request != '0 |-> grant != '0);

  // ---- Progress ----------------------------------------------------------------
  // Grants to others while a request waits, at most one per other requester
  for (genvar requester = 0; requester < COUNT; requester++) begin : g_wait
    int passed_reg;

    always @(posedge clk) begin
      if (rst || !request[requester] || grant[requester]) passed_reg <= 0;
      else if (grant != '0) passed_reg <= passed_reg + 1;
    end

    a_passed_bound :
    assert property (@(posedge clk) disable iff (rst) passed_reg <= COUNT - 1);
  end

endmodule
