// Flop cells of the ASAP7 netlist for Verilator

// These replace the platform's table-primitive models, which Verilator 5.052
// gets wrong for DFFASRHQNx1 (a flop fed through a gate by another one takes
// its new value on the same edge). They behave as the platform's models do in
// Icarus. Other flop cells are left out on purpose, so that an unchecked cell
// fails the build.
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
