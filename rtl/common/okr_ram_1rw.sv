// Single-port RAM wrapper with synchronous read.
module okr_ram_1rw #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,   // checks only
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "okr_assert.svh"

  // A depth that is a power of two needs no range check, which leaves rst_ni unread.
  logic unused_reset;
  assign unused_reset = rst_ni;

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
    // Shallow arrays take the wide macros. Deep arrays are stacked from 256x32 tiles,
    // which cost less than half the area of one 2048x39 macro for a 1024x20 table.
    localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 128) ? 128 : 256;
    localparam int unsigned MacroWidth = (MacroDepth == 64) ? 256 : (MacroDepth == 128) ? 64 : 32;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrW = MacroAddrW + RowSelW;
    localparam int unsigned FullWidth = Cols * MacroWidth;

    logic [FullAddrW-1:0] full_addr;
    logic [RowSelW-1:0] row_sel;
    logic [RowSelW-1:0] read_row_q;
    logic [FullWidth-1:0] full_wdata;
    logic [Rows-1:0][FullWidth-1:0] row_rdata;
    // Padding bits of the last macro column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FullWidth-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign full_addr = FullAddrW'(addr_i);
    assign row_sel = (Rows > 1) ? full_addr[MacroAddrW+:RowSelW] : '0;
    assign full_wdata = FullWidth'(wdata_i);

    // MACRO ARRAY
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_enable;
      assign row_enable = req_i && (row_sel == RowSelW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (MacroDepth == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(full_addr[MacroAddrW-1:0]),
              .wd_in  (full_wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(full_addr[MacroAddrW-1:0]),
              .wd_in  (full_wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable),
              .we_in  (we_i),
              .addr_in(full_addr[MacroAddrW-1:0]),
              .wd_in  (full_wdata[col*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // READ ROW SELECT
    // The select is datapath of the array and, like the macro outputs, needs no reset.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row_sel;
      end
    end

    assign read_word = row_rdata[read_row_q];
    assign rdata_o   = read_word[Width-1:0];

  end else begin : g_flops

    // BEHAVIORAL MODEL
    // Synthesis keeps the last word read. With OKR_RAM_X_UNREAD, simulation and formal
    // builds promise no more than the macros: the output after a cycle without a read,
    // a write cycle included, is unknown.
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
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
  if ((1 << AddrW) != Depth) begin : g_range_check
    addr_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> (addr_i < AddrW'(Depth)))
    else $error("%m: address %0d beyond depth %0d", addr_i, Depth);
  end
`endif

endmodule
