// Reset from unknown state on the radix-4 router netlist: every control output must be known.
`timescale 1ns / 10ps

module tb_gls_reset;

  // Icarus does not read okr_pkg, so the link types are flat here. Their widths follow
  // link_flit_t and link_credit_t, whose valid bit is the first field and so the top bit.
  localparam int unsigned NumPorts = 4;
  localparam int unsigned FlitBits = 1 + 1 + 1 + 3 + 1 + 256;
  localparam int unsigned CreditBits = 1 + 3 + 4;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 200;

  logic clk;
  logic rst_n;

  logic [NumPorts-1:0][  FlitBits-1:0] rx_flit;
  logic [NumPorts-1:0][CreditBits-1:0] rx_credit;
  logic [NumPorts-1:0][  FlitBits-1:0] tx_flit;
  logic [NumPorts-1:0][CreditBits-1:0] tx_credit;
  logic [NumPorts-1:0]                 link_up;
  logic [NumPorts-1:0]                 ready;
  logic [        31:0]                 prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;

  // Every input is driven from time zero, and every flop and RAM word starts unknown.
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  assign rx_flit   = '0;
  assign tx_credit = '0;
  assign link_up   = '0;

  okr_router_netlist u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rx_flit_i  (rx_flit),
      .rx_credit_o(rx_credit),
      .tx_flit_o  (tx_flit),
      .tx_credit_i(tx_credit),
      .link_up_i  (link_up),
      .ready_o    (ready),
      .psel_i     (1'b0),
      .penable_i  (1'b0),
      .pwrite_i   (1'b0),
      .paddr_i    (32'h0),
      .pwdata_i   (32'h0),
      .pstrb_i    (4'h0),
      .pprot_i    (3'h0),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .irq_o      (irq)
  );

  // CONTROL OUTPUTS
  logic [NumPorts-1:0] tx_valid;
  logic [NumPorts-1:0] rx_credit_valid;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assign tx_valid[port]        = tx_flit[port][FlitBits-1];
    assign rx_credit_valid[port] = rx_credit[port][CreditBits-1];
  end

  int unsigned errors = 0;

  task automatic check_known(string name, logic [NumPorts-1:0] value, int unsigned cycle);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("UNKNOWN %s = %b at cycle %0d after reset", name, value, cycle);
    end
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_known("ready_o", ready, cycle);
      check_known("tx_flit_o.valid", tx_valid, cycle);
      check_known("rx_credit_o.valid", rx_credit_valid, cycle);
      check_known("pready_o", {3'b0, pready}, cycle);
      check_known("pslverr_o", {3'b0, pslverr}, cycle);
      check_known("irq_o", {3'b0, irq}, cycle);
    end
    if (errors == 0) begin
      $display("TEST PASSED control outputs known for %0d cycles after reset", CheckCycles);
    end else begin
      $display("TEST FAILED %0d unknown control output samples", errors);
    end
    $finish;
  end

endmodule
