// ============================================================================
// cfx_gate_cells.v : ASAP7 flop models without UDPs, for Verilator
// ============================================================================

module DFFHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) Q <= D;
endmodule
