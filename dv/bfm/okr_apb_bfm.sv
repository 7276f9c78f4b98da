// APB4 master with read and write tasks.
module okr_apb_bfm (
  input  logic        clk_i,
  input  logic        rst_ni,
  output logic        psel_o,
  output logic        penable_o,
  output logic        pwrite_o,
  output logic [31:0] paddr_o,
  output logic [31:0] pwdata_o,
  output logic [ 3:0] pstrb_o,
  output logic [ 2:0] pprot_o,
  input  logic [31:0] prdata_i,
  input  logic        pready_i,
  input  logic        pslverr_i
);

  localparam int unsigned WaitLimit = 20000;

  int unsigned last_wait;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // One transfer, setup then access phase until pready
  task automatic access (input bit write, input bit [31:0] addr, input bit [31:0] wdata,
                         input bit [3:0] strb, input bit [2:0] prot, output bit [31:0] rdata,
                         output bit error);
    int unsigned waits;
    @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : 32'h0;
    pstrb_o <= strb;
    pprot_o <= prot;
    @(posedge clk_i);
    penable_o <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk_i);
      waits++;
    end while (!pready_i && waits < WaitLimit);
    if (!pready_i) begin
      okr_tlm_pkg::dv_error($sformatf(
                            "APB %s 0x%05h: no pready in %0d cycles",
                            okr_tlm_pkg::choose(
                                write, "write", "read"
                            ),
                            addr,
                            WaitLimit
                            ));
    end
    last_wait = waits;
    rdata = prdata_i;
    error = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
  endtask

  task automatic write(input bit [31:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    access (1'b1, addr, data, 4'hF, 3'b001, rdata, error);
    if (error) okr_tlm_pkg::dv_error($sformatf("APB write 0x%05h = 0x%08h: pslverr", addr, data));
  endtask

  task automatic read(input bit [31:0] addr, output bit [31:0] data);
    bit error;
    access (1'b0, addr, 32'h0, 4'h0, 3'b001, data, error);
    if (error) okr_tlm_pkg::dv_error($sformatf("APB read 0x%05h: pslverr", addr));
  endtask

  task automatic read_expect(input bit [31:0] addr, input bit [31:0] mask,
                             input bit [31:0] expected, input string what);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      okr_tlm_pkg::dv_error($sformatf(
                            "%s (0x%05h): read 0x%08h, expected 0x%08h under mask 0x%08h",
                            what,
                            addr,
                            data,
                            expected,
                            mask
                            ));
    end
  endtask

endmodule
