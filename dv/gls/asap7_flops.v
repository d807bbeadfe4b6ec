// ----------------------------------------------------------------------------
// asap7_flops.v : ASAP7 flop models for Verilator
// ----------------------------------------------------------------------------
// The UDP flops of the PDK's sequential model file get no nonblocking update
// in Verilator 5.052, so in a chain of them one edge can move data through
// two flops. The netlist build in Verilator takes these models of the same
// cells instead, written from the Liberty functions. Icarus keeps the PDK
// models.

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) Q <= D;
endmodule
