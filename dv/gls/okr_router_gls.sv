// Router shell with the RTL's parameters and port types around the synthesized netlist.
module okr_router
  import okr_pkg::*;
#(
    parameter build_e Build = BuildDragonfly,
    parameter int unsigned NumRows = 2,
    parameter int unsigned NumCols = 2,
    localparam int unsigned NumPorts = NumRows * NumCols
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  link_flit_t   [NumPorts-1:0] rx_flit_i,
    output link_credit_t [NumPorts-1:0] rx_credit_o,
    output link_flit_t   [NumPorts-1:0] tx_flit_o,
    input  link_credit_t [NumPorts-1:0] tx_credit_i,
    input  logic         [NumPorts-1:0] link_up_i,
    output logic         [NumPorts-1:0] ready_o,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic         [        31:0] paddr_i,
    input  logic         [        31:0] pwdata_i,
    input  logic         [         3:0] pstrb_i,
    input  logic         [         2:0] pprot_i,
    output logic         [        31:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    output logic                        irq_o
);

  // The netlist was synthesized for one build and size, which the gls target passes here too.
  okr_router_netlist u_netlist (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rx_flit_i  (rx_flit_i),
      .rx_credit_o(rx_credit_o),
      .tx_flit_o  (tx_flit_o),
      .tx_credit_i(tx_credit_i),
      .link_up_i  (link_up_i),
      .ready_o    (ready_o),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .irq_o      (irq_o)
  );

endmodule
