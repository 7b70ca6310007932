// Flop models of the ASAP7 cells in the netlist, for Verilator

// The platform's flop models are table primitives, and under Verilator a flop
// behind another one can take the new value of the same clock edge. These
// models update with nonblocking assignments instead. The Icarus runs keep the
// platform's models, which carry X.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);

  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) Q <= D;

endmodule

// SETN wins over RESETN, as in the platform's model
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);

  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
