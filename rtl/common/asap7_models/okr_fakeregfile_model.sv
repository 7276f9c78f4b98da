// Simulation model of an ASAP7 one-read one-write fake register file macro.
module okr_fakeregfile_model #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in,
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [Width-1:0] rdata_out
);

  `include "okr_ram_unknown.svh"

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The macro does not define a read of the word written in the same cycle, nor its
  // output after a cycle without a read, so both read as unknown here.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= unknown_word();
    end
  end

endmodule
