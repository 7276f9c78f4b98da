// Testbench that reads and writes every register at the address the register header gives.

module tb_regs #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 2,
    parameter int unsigned NumCols = 2
);

  import okr_pkg::*;
  import okr_tlm_pkg::*;

  localparam int unsigned NumPorts = NumRows * NumCols;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned TreeTimeout = 64;
  localparam bit [31:0] PortBase = 32'h1_0000;
  localparam bit [31:0] PortDestLimit = 32'h04;

  localparam int AccessRo = 0;
  localparam int AccessRw = 1;
  localparam int AccessW1c = 2;
  localparam int AccessWc = 3;
  localparam int AccessWo = 4;

  // HEADER TABLE
  import "DPI-C" function int okr_regs_build(
    int build,
    int rows,
    int cols
  );
  import "DPI-C" function string okr_reg_name(int i);
  import "DPI-C" function int unsigned okr_reg_addr(int i);
  import "DPI-C" function int unsigned okr_reg_reset(int i);
  import "DPI-C" function int unsigned okr_reg_mask(int i);
  import "DPI-C" function int okr_reg_access(int i);
  import "DPI-C" function int okr_header_reset_errors();
  import "DPI-C" function int unsigned okr_header_cause(int n);
  import "DPI-C" function int unsigned okr_header_num_causes();
  import "DPI-C" function int unsigned okr_table_addr(
    int table_sel,
    int unsigned index
  );
  import "DPI-C" function int unsigned okr_table_entries(int table_sel);
  import "DPI-C" function int unsigned okr_table_codeword(int unsigned entry);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == MaxCycles) begin
      dv_error($sformatf("cycle watchdog: test still running after %0d cycles", MaxCycles));
      finish_test();
    end
  end

  // DESIGN
  link_flit_t   [NumPorts-1:0] rx_flit;
  link_credit_t [NumPorts-1:0] rx_credit;
  link_flit_t   [NumPorts-1:0] tx_flit;
  link_credit_t [NumPorts-1:0] tx_credit;
  logic         [NumPorts-1:0] link_up;
  logic         [NumPorts-1:0] ready;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic         [        31:0] paddr;
  logic         [        31:0] pwdata;
  logic         [         3:0] pstrb;
  logic         [         2:0] pprot;
  logic         [        31:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  assign rx_flit   = '0;
  assign tx_credit = '0;
  assign link_up   = '0;

  okr_router #(
      .Build  (Build),
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rx_flit_i  (rx_flit),
      .rx_credit_o(rx_credit),
      .tx_flit_o  (tx_flit),
      .tx_credit_i(tx_credit),
      .link_up_i  (link_up),
      .ready_o    (ready),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .irq_o      (irq)
  );

  okr_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // REPORT
  string test_name = "map";
  int unsigned checked = 0;
  int unsigned max_wait = 0;

  function automatic void finish_test();
    $display("METRIC regs registers=%0d max_wait=%0d", checked, max_wait);
    if (dv_errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, dv_first_error, dv_errors);
      $fatal(1, "test failed");
    end
  endfunction

  // ACCESS HELPERS
  task automatic expect_read(string what, bit [31:0] addr, bit [31:0] expected);
    bit [31:0] data;
    bit error;
    u_apb.access(1'b0, addr, 32'h0, 4'h0, 3'b001, data, error);
    if (u_apb.last_wait > max_wait) max_wait = u_apb.last_wait;
    if (error) dv_error($sformatf("%s (0x%05h): read refused", what, addr));
    else if (data !== expected)
      dv_error($sformatf("%s (0x%05h): read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic write(string what, bit [31:0] addr, bit [31:0] data, bit refuse);
    bit [31:0] rdata;
    bit error;
    u_apb.access(1'b1, addr, data, 4'hF, 3'b001, rdata, error);
    if (u_apb.last_wait > max_wait) max_wait = u_apb.last_wait;
    if (error != refuse)
      dv_error($sformatf("%s (0x%05h): write %s", what, addr, refuse ? "accepted" : "refused"));
  endtask

  // REGISTERS
  // Each register is read at its reset value, then written with all ones. A read-write register
  // must read back exactly the header's fields, a read-only one must refuse the write.
  task automatic check_registers();
    int count;
    count = okr_regs_build(int'(Build), int'(NumRows), int'(NumCols));
    for (int i = 0; i < count; i++) begin
      string name;
      bit [31:0] addr;
      bit [31:0] reset;
      int access;
      name   = okr_reg_name(i);
      addr   = okr_reg_addr(i);
      reset  = okr_reg_reset(i);
      access = okr_reg_access(i);
      expect_read({name, " reset"}, addr, reset);
      case (access)
        AccessRo: begin
          write(name, addr, 32'hFFFF_FFFF, 1'b1);
          expect_read({name, " after a refused write"}, addr, reset);
        end
        AccessRw: begin
          write(name, addr, 32'hFFFF_FFFF, 1'b0);
          expect_read({name, " fields"}, addr, okr_reg_mask(i));
          write(name, addr, reset, 1'b0);
          expect_read({name, " restored"}, addr, reset);
        end
        AccessW1c, AccessWc, AccessWo: begin
          write(name, addr, 32'hFFFF_FFFF, 1'b0);
          expect_read({name, " after a write"}, addr, 32'h0);
        end
        default: dv_error($sformatf("%s: unknown access %0d", name, access));
      endcase
      checked++;
    end
  endtask

  // CAUSES
  task automatic check_causes();
    if (okr_header_num_causes() != NumCauses - 1)
      dv_error($sformatf(
               "header names %0d causes, the package %0d", okr_header_num_causes(), NumCauses - 1));
    for (int n = 1; n < NumCauses; n++) begin
      cause_e cause;
      cause = cause_e'(n);
      if (okr_header_cause(n) != n)
        dv_error(
            $sformatf(
            "header cause for %s is %0d, the package has %0d", cause.name(), okr_header_cause(n), n
            ));
    end
  endtask

  // TABLES
  // The first and last entry of each table are written and read back as codewords.
  task automatic check_tables();
    for (int t = 0; t < 3; t++) begin
      int unsigned last;
      last = okr_table_entries(t) - 1;
      for (int k = 0; k < 2; k++) begin
        int unsigned index;
        bit [31:0] entry;
        index = (k == 0) ? 0 : last;
        entry = 32'h2000 | (32'(t) << 8) | (32'(k) << 4) | 32'h5;
        write($sformatf("table %0d entry %0d", t, index), okr_table_addr(t, index), entry, 1'b0);
        expect_read($sformatf("table %0d entry %0d", t, index), okr_table_addr(t, index),
                    okr_table_codeword(entry));
        checked++;
      end
    end
    write("terminal entry past the table", okr_table_addr(2, okr_table_entries(2)), 32'h0, 1'b1);
  endtask

  // TREE TIME-OUT
  // The array's answers are hidden for one access, which must end with pslverr after the
  // time-out. The next access must get its own answer.
  task automatic check_tree_timeout();
    bit [31:0] addr;
    bit [31:0] data;
    bit error;
    addr = PortBase + PortDestLimit;
    force u_dut.csr_rsp_q = '0;
    u_apb.access(1'b0, addr, 32'h0, 4'h0, 3'b001, data, error);
    release u_dut.csr_rsp_q;
    if (!error || data != 0)
      dv_error($sformatf("unanswered read: pslverr %0b, data 0x%08h", error, data));
    if (u_apb.last_wait < TreeTimeout || u_apb.last_wait > TreeTimeout + 4)
      dv_error($sformatf("unanswered read ended after %0d cycles", u_apb.last_wait));
    $display("METRIC regs tree_timeout_wait=%0d", u_apb.last_wait);
    expect_read("DEST_LIMIT after the time-out", addr, 32'h000F_FFFF);
    checked++;
  endtask

  // TEST
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "map";

    // Reset falls after time 0, so that every flop sees its edge.
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);

    case (test_name)
      "map": begin
        if (okr_header_reset_errors() != 0)
          dv_error("header reset values differ from the document");
        check_causes();
        check_registers();
        check_tables();
      end
      "tree_timeout": check_tree_timeout();
      default: dv_error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
