// Simulation models of the two ASAP7 flops of the router netlist.

// The PDK's own models of these cells are UDP tables, which Verilator builds slowly and
// with several times the code. These follow the tables for 0 and 1 and are checked against
// them in Icarus by tb_gls_flops.

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) Q <= D;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D, RESETN, SETN, CLK;

  // The model leaves the table when RESETN and SETN are low together, so a netlist that
  // drives them so stops the simulation.
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

  always @(posedge CLK) begin
    if (RESETN === 1'b0 && SETN === 1'b0) begin
      $display("%m: RESETN and SETN both low, which this model does not cover");
      $fatal(1);
    end
  end
endmodule
