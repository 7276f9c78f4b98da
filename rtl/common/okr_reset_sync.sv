// Reset synchronizer and release stage: asynchronous assertion, release one flop per cycle.
module okr_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  if (Stages < 1) begin : g_bad_stages
    $error("okr_reset_sync needs at least one stage");
  end

  // RELEASE CHAIN
  // An asynchronous rst_ni needs two stages against metastability. A single stage only
  // takes a reset that an earlier stage has already released in step with clk_i. The flops
  // are kept, because synthesis would otherwise merge stages that share an input, and each
  // reset tree must start at its own stage.
  logic [Stages-1:0] sync_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= Stages'({sync_q, 1'b1});
    end
  end

  // OUTPUT
  // The clear is level-sensitive in silicon. In simulation a stage whose rst_ni starts low sees
  // no falling edge and would keep its initial value until a clock edge, so the output is
  // also gated by rst_ni there. Synthesis leaves the gate out, which keeps rst_ni off the
  // timing path to the stages behind.
`ifdef SYNTHESIS
  assign rst_no = sync_q[Stages-1];
`else
  assign rst_no = sync_q[Stages-1] && rst_ni;
`endif

endmodule
