// Two-port RAM wrapper, one write and one synchronous read port.
module okr_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,   // checks only
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  `include "okr_assert.svh"

  `include "okr_ram_unknown.svh"

`ifdef OKR_RAM_X_UNREAD
  localparam bit UnreadUnknown = 1'b1;
`else
  localparam bit UnreadUnknown = 1'b0;
`endif

`ifdef OKR_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro

    // TILE SHAPE
    // Register files are 64 bits wide. Arrays deeper than 128 words are stacked.
    localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrW = MacroAddrW + RowSelW;
    localparam int unsigned FullWidth = Cols * MacroWidth;

    logic [FullAddrW-1:0] full_waddr;
    logic [FullAddrW-1:0] full_raddr;
    logic [RowSelW-1:0] write_row;
    logic [RowSelW-1:0] read_row;
    logic [RowSelW-1:0] read_row_q;
    logic [FullWidth-1:0] full_wdata;
    logic [Rows-1:0][FullWidth-1:0] row_rdata;
    // Padding bits of the last macro column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FullWidth-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign full_waddr = FullAddrW'(waddr_i);
    assign full_raddr = FullAddrW'(raddr_i);
    assign write_row  = (Rows > 1) ? full_waddr[MacroAddrW+:RowSelW] : '0;
    assign read_row   = (Rows > 1) ? full_raddr[MacroAddrW+:RowSelW] : '0;
    assign full_wdata = FullWidth'(wdata_i);

    // MACRO ARRAY
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_write;
      logic row_read;
      assign row_write = we_i && (write_row == RowSelW'(row));
      assign row_read  = re_i && (read_row == RowSelW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_write),
              .waddr_in (full_waddr[MacroAddrW-1:0]),
              .wdata_in (full_wdata[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_read),
              .raddr_in (full_raddr[MacroAddrW-1:0]),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_write),
              .waddr_in (full_waddr[MacroAddrW-1:0]),
              .wdata_in (full_wdata[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_read),
              .raddr_in (full_raddr[MacroAddrW-1:0]),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // READ ROW SELECT
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign read_word = row_rdata[read_row_q];
    assign rdata_o   = read_word[Width-1:0];

  end else begin : g_flops

    // BEHAVIORAL MODEL
    // Synthesis keeps the last word read. With OKR_RAM_X_UNREAD, simulation and formal
    // builds promise no more than the macros: the word read along with a write to its
    // address, and the output after a cycle without a read, are unknown.
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i && !(UnreadUnknown && we_i && (waddr_i == raddr_i))) begin
        rdata_q <= mem_q[raddr_i];
      end else if (UnreadUnknown) begin
        rdata_q <= unknown_word();
      end
    end

    assign rdata_o = rdata_q;

  end

  // ASSERTIONS
  // The storage has no reset. rst_ni only holds off the checks, because a caller's enables
  // are random until its own reset has cleared them.
`ifndef OKR_NO_ASSERT
  // The macros leave a read of the word being written undefined, and no caller needs one.
  same_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i && re_i |-> (waddr_i != raddr_i))
  else $error("%m: read and write of address %0d in one cycle", raddr_i);

  if ((1 << AddrW) != Depth) begin : g_range_check
    waddr_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> (waddr_i < AddrW'(Depth)))
    else $error("%m: write address %0d beyond depth %0d", waddr_i, Depth);
    raddr_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> (raddr_i < AddrW'(Depth)))
    else $error("%m: read address %0d beyond depth %0d", raddr_i, Depth);
  end
`endif

endmodule
