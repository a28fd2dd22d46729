// Flop cells of the ASAP7 netlist for Verilator
//
// We replace the platform's flop models, which are built on table primitives,
// because Verilator 5.052 gets DFFASRHQNx1 wrong. A flop fed by another one
// through a gate can take the new value on the same edge, so a two-flop reset
// synchronizer releases on the first edge. These models behave as the
// platform's do in Icarus. Any other flop cell in the netlist stays unresolved,
// so the build fails instead of taking a model nobody checked.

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

// SETN wins over RESETN, as in the platform's table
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
