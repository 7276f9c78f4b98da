// Link-layer receiver behind one router tx port.
module okr_tx_bfm #(
  parameter int unsigned Port = 0
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  longint unsigned       cycle_i,
  input  okr_pkg::link_flit_t   tx_flit_i,
  output okr_pkg::link_credit_t tx_credit_o,
  input  logic                  link_up_i
);

  okr_pkg::link_credit_t credit;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_credit_o <= '0;
    end else if (okr_bfm_pkg::tx_agents[Port] != null) begin
      okr_bfm_pkg::tx_agents[Port].tick(cycle_i, tx_flit_i, link_up_i, credit);
      tx_credit_o <= credit;
    end
  end

endmodule
