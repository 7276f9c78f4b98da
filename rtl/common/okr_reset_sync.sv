// Reset synchronizer: asynchronous assertion, synchronous release.
module okr_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  if (Stages < 2) begin : g_bad_stages
    $error("okr_reset_sync needs at least two stages");
  end

  // SYNCHRONIZER CHAIN
  // Flops of this chain are the only ones allowed to see rst_ni asynchronously on release.
  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

endmodule
