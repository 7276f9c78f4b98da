// Stimulus and trace for the two flops of the router netlist, run on each set of models.
`timescale 1ns / 10ps
module tb_gls_flops;

  localparam int unsigned Steps = 20000;

  logic clk;
  logic d;
  logic d_sr;
  logic resetn;
  logic setn;
  logic q;
  logic qn;
  int unsigned ones;
  int unsigned zeros;

  DFFHQx4_ASAP7_75t_R u_dff (
      .Q  (q),
      .D  (d),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_dff_sr (
      .QN    (qn),
      .D     (d_sr),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );

  task automatic sample (int unsigned step);
    if (step > 4) begin
      $display("%0d %b %b %b %b", step, resetn, setn, q, qn);
      ones += (q === 1'b1) + (qn === 1'b1);
      zeros += (q === 1'b0) + (qn === 1'b0);
    end
  endtask

  // STIMULUS
  // Each step is 1 ns with the rising clock edge in its middle. The other inputs change at its
  // start, so no input moves with the rising edge. RESETN and SETN are never low together.
  initial begin
    clk = 1'b0;
    d = 1'b0;
    d_sr = 1'b0;
    resetn = 1'b0;
    setn = 1'b1;
    ones = 0;
    zeros = 0;
    for (int step = 0; step < Steps; step++) begin
      clk = 1'b0;
      d = $urandom % 2;
      d_sr = $urandom % 2;
      case ($urandom % 16)
        0: resetn = 1'b0;
        1: setn = 1'b0;
        2, 3: begin
          resetn = 1'b1;
          setn   = 1'b1;
        end
        default: ;
      endcase
      if (!resetn && !setn) setn = 1'b1;
      #0.25 sample (step);
      #0.25 clk = 1'b1;
      #0.25 sample (step);
      #0.25;
    end
    $display("FLOPS ones %0d zeros %0d", ones, zeros);
    $finish;
  end

endmodule
