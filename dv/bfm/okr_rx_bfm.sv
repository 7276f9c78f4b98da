// Link-layer transmitter toward one router rx port.
module okr_rx_bfm #(
  parameter int unsigned Port = 0
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  longint unsigned       cycle_i,
  output okr_pkg::link_flit_t   rx_flit_o,
  input  okr_pkg::link_credit_t rx_credit_i,
  output logic                  link_up_o,
  input  logic                  ready_i
);

  okr_pkg::link_flit_t flit;
  logic                link_up;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_flit_o <= '0;
      link_up_o <= 1'b0;
    end else if (okr_bfm_pkg::rx_agents[Port] != null) begin
      okr_bfm_pkg::rx_agents[Port].tick(cycle_i, ready_i, rx_credit_i, flit, link_up);
      rx_flit_o <= flit;
      link_up_o <= link_up;
    end
  end

endmodule
