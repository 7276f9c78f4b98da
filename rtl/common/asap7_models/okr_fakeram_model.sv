// Simulation model of an ASAP7 single-port fake RAM macro.
module okr_fakeram_model #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  `include "okr_ram_unknown.svh"

  logic [Width-1:0] mem_q[Depth];

  // Read data is driven unknown after any cycle without a read, so that a caller
  // relying on held output data fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= unknown_word();
    end
  end

endmodule
