// Testbench that reads and writes every register at the address the register header gives.

module tb_regs #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 2,
    parameter int unsigned NumCols = 2
);

  import okr_pkg::*;
  import okr_tlm_pkg::*;
  import okr_unit_pkg::*;

  localparam int unsigned NumPorts = NumRows * NumCols;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned TreeTimeout = 64;
  localparam int unsigned HoldCycles = 16;

  // Global registers
  localparam bit [31:0] AddrId = 32'h000;
  localparam bit [31:0] AddrBuild = 32'h004;
  localparam bit [31:0] AddrTableBank = 32'h008;
  localparam bit [31:0] AddrCoord = 32'h010;
  localparam bit [31:0] AddrDfBias = 32'h014;
  localparam bit [31:0] AddrEccInject = 32'h01C;
  localparam bit [31:0] AddrIrqEnable = 32'h044;
  localparam bit [31:0] AddrLogCount = 32'h048;
  localparam bit [31:0] AddrLogData = 32'h04C;
  localparam bit [31:0] AddrRoles0 = 32'h100;

  // Per-port registers
  localparam bit [31:0] PortBase = 32'h1_0000;
  localparam bit [31:0] PortStride = 32'h100;
  localparam bit [31:0] OffCtrl = 32'h00;
  localparam bit [31:0] OffDestLimit = 32'h04;
  localparam bit [31:0] OffStatus = 32'h18;
  localparam bit [31:0] OffBufStatus = 32'h1C;
  localparam bit [31:0] OffTxCreditStatus = 32'h24;

  localparam bit [31:0] DestLimitReset = 32'h000F_FFFF;
  localparam bit [31:0] CtrlReset = 32'h0000_FF01;

  // Tables
  localparam int TableSelGroup = 0;
  localparam int TableSelTerm = 2;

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
  int unsigned refusals = 0;
  int unsigned max_wait = 0;

  function automatic void finish_test();
    $display("METRIC regs registers=%0d refusals=%0d max_wait=%0d", checked, refusals, max_wait);
    report_result(test_name, dv_errors, dv_first_error, "");
  endfunction

  // ACCESS HELPERS
  function automatic bit [31:0] port_addr(int unsigned port, bit [31:0] offset);
    return PortBase + PortStride * port + offset;
  endfunction

  task automatic note_wait(string what, bit [31:0] addr);
    if (u_apb.last_wait > max_wait) max_wait = u_apb.last_wait;
    if (u_apb.last_wait < 1) dv_error($sformatf("%s (0x%05h): no wait state", what, addr));
  endtask

  task automatic read_prot(string what, bit [31:0] addr, bit [2:0] prot, output bit [31:0] data);
    bit error;
    u_apb.access(1'b0, addr, 32'h0, 4'h0, prot, data, error);
    note_wait(what, addr);
    if (error) dv_error($sformatf("%s (0x%05h): read refused", what, addr));
  endtask

  task automatic expect_read(string what, bit [31:0] addr, bit [31:0] expected);
    bit [31:0] data;
    read_prot(what, addr, 3'b001, data);
    if (data !== expected)
      dv_error($sformatf("%s (0x%05h): read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic write_full(string what, bit [31:0] addr, bit [31:0] data, bit [3:0] strb,
                            bit [2:0] prot, bit refuse);
    bit [31:0] rdata;
    bit error;
    u_apb.access(1'b1, addr, data, strb, prot, rdata, error);
    note_wait(what, addr);
    if (error != refuse)
      dv_error($sformatf("%s (0x%05h): write %s", what, addr, refuse ? "accepted" : "refused"));
  endtask

  task automatic write(string what, bit [31:0] addr, bit [31:0] data, bit refuse);
    write_full(what, addr, data, 4'hF, 3'b001, refuse);
  endtask

  // A refused read must return zero.
  task automatic refused_read(string what, bit [31:0] addr, bit [3:0] strb = 4'h0);
    bit [31:0] data;
    bit error;
    u_apb.access(1'b0, addr, 32'h0, strb, 3'b001, data, error);
    note_wait(what, addr);
    if (!error) dv_error($sformatf("%s (0x%05h): read accepted", what, addr));
    else if (data != 0)
      dv_error($sformatf("%s (0x%05h): refused read returned 0x%08h", what, addr, data));
    refusals++;
  endtask

  task automatic refused_write(string what, bit [31:0] addr, bit [31:0] data,
                               bit [2:0] prot = 3'b001);
    write_full(what, addr, data, 4'hF, prot, 1'b1);
    refusals++;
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
  // The array's answers are hidden for one access at a time, which must end with pslverr after
  // the time-out. The next access must get its own answer. A write that timed out may still have
  // taken effect, so its register is not checked.
  task automatic unanswered(string what, bit write_access, bit [31:0] addr);
    bit [31:0] data;
    bit error;
    force u_dut.csr_rsp_q = '0;
    u_apb.access(write_access, addr, 32'h0, write_access ? 4'hF : 4'h0, 3'b001, data, error);
    release u_dut.csr_rsp_q;
    if (!error || data != 0)
      dv_error($sformatf("unanswered %s: pslverr %0b, data 0x%08h", what, error, data));
    if (u_apb.last_wait < TreeTimeout || u_apb.last_wait > TreeTimeout + 4)
      dv_error($sformatf("unanswered %s ended after %0d cycles", what, u_apb.last_wait));
    if (u_apb.last_wait > max_wait) max_wait = u_apb.last_wait;
    $display("METRIC regs tree_timeout_wait=%0d [%s]", u_apb.last_wait, what);
  endtask

  task automatic check_tree_timeout();
    bit [31:0] entry;
    entry = 32'h1A5;
    unanswered("port read", 1'b0, port_addr(0, OffDestLimit));
    expect_read("DEST_LIMIT after the time-out", port_addr(0, OffDestLimit), DestLimitReset);
    checked++;

    write("terminal entry 1", okr_table_addr(TableSelTerm, 1), entry, 1'b0);
    unanswered("table read", 1'b0, okr_table_addr(TableSelTerm, 1));
    expect_read("terminal entry 1 after the time-out", okr_table_addr(TableSelTerm, 1),
                okr_table_codeword(entry));
    checked++;

    unanswered("port write", 1'b1, port_addr(NumPorts - 1, OffDestLimit));
    unanswered("table write", 1'b1, okr_table_addr(TableSelGroup, 7));
    expect_read("CTRL after the time-outs", port_addr(NumPorts - 1, OffCtrl), CtrlReset);
    checked++;
  endtask

  // ERROR RESPONSES
  // Registers are first given values other than their reset values, so that a refused write that
  // lands anyway, on its own register or on an alias, shows in the final read-back.
  function automatic bit [31:0] ctrl_value(int unsigned port);
    return {16'h0, 8'(8'h5A ^ port), 8'h01};
  endfunction

  function automatic bit [31:0] dest_value(int unsigned port);
    return 32'h0001_2340 + port;
  endfunction

  task automatic check_errors();
    bit [31:0] term_entry;
    bit [31:0] group_entry;
    bit [31:0] data;
    int unsigned absent[$];
    bit [31:0] global_holes[$];
    bit [31:0] no_region[$];
    bit [31:0] port_holes[$];
    bit [2:0] user_prot[$];

    term_entry  = 32'h2C3;
    group_entry = 32'h1E4;
    write("DF_BIAS", AddrDfBias, 32'h9, 1'b0);
    write("COORD", AddrCoord, 32'h002A_0155, 1'b0);
    for (int p = 0; p < NumPorts; p++) begin
      write("CTRL", port_addr(p, OffCtrl), ctrl_value(p), 1'b0);
      write("DEST_LIMIT", port_addr(p, OffDestLimit), dest_value(p), 1'b0);
    end
    write("terminal entry 0", okr_table_addr(TableSelTerm, 0), term_entry, 1'b0);
    write("group entry 5", okr_table_addr(TableSelGroup, 5), group_entry, 1'b0);

    // Unaligned addresses
    for (int offset = 1; offset < 4; offset++) begin
      refused_read("unaligned ID", AddrId + offset);
      refused_write("unaligned DF_BIAS", AddrDfBias + offset, 32'hFFFF_FFFF);
      refused_read("unaligned DEST_LIMIT", port_addr(0, OffDestLimit) + offset);
      refused_write("unaligned CTRL", port_addr(NumPorts - 1, OffCtrl) + offset, 32'h0);
      refused_write("unaligned terminal entry", okr_table_addr(TableSelTerm, 0) + offset, 32'h3FFF);
      refused_read("unaligned group entry", okr_table_addr(TableSelGroup, 5) + offset);
    end

    // Words of the global block with no register
    global_holes = '{32'h03C, 32'h054, 32'h058, 32'h0FC, 32'h110, 32'h1FC, 32'hFFC};
    foreach (global_holes[i]) begin
      refused_read("unmapped global word", global_holes[i]);
      refused_write("unmapped global word", global_holes[i], 32'hFFFF_FFFF);
    end

    // Addresses in no block, including the word after the terminal table
    no_region = '{32'h0_1000, 32'h0_FFFC, 32'h2_1200, 32'h2_1FFC, 32'h2_2000, 32'h3_FFFC};
    foreach (no_region[i]) begin
      refused_read("address in no block", no_region[i]);
      refused_write("address in no block", no_region[i], 32'h0);
    end

    // Ports at or above NumPorts, up to the last port number the address field can hold
    absent = '{NumPorts, NumPorts + 1, MaxPorts - 1, MaxPorts, 255};
    foreach (absent[i]) begin
      refused_read($sformatf("CTRL of absent port %0d", absent[i]), port_addr(absent[i], OffCtrl));
      refused_write($sformatf("CTRL of absent port %0d", absent[i]), port_addr(absent[i], OffCtrl),
                    32'h0);
      refused_write($sformatf("DEST_LIMIT of absent port %0d", absent[i]), port_addr(
                    absent[i], OffDestLimit), 32'h0);
    end

    // Offsets of a port with no register, among them cause 0 and cause 21
    port_holes = '{32'h28, 32'h3C, 32'h40, 32'h94, 32'h9C, 32'hB0, 32'hFC};
    foreach (port_holes[i]) begin
      refused_read("unmapped port offset", port_addr(0, port_holes[i]));
      refused_write("unmapped port offset", port_addr(NumPorts - 1, port_holes[i]), 32'h0);
    end

    // Read-only registers
    refused_write("ID", AddrId, 32'h0);
    refused_write("BUILD", AddrBuild, 32'hFFFF_FFFF);
    refused_write("LOG_COUNT", AddrLogCount, 32'hFFFF_FFFF);
    refused_write("LOG_DATA", AddrLogData, 32'hFFFF_FFFF);
    refused_write("STATUS", port_addr(0, OffStatus), 32'hFFFF_FFFF);
    refused_write("BUF_STATUS", port_addr(0, OffBufStatus), 32'hFFFF_FFFF);
    refused_write("TX_CREDIT_STATUS", port_addr(NumPorts - 1, OffTxCreditStatus), 32'hFFFF_FFFF);

    // Unprivileged writes, with every combination of the other protection bits
    user_prot = '{3'b000, 3'b010, 3'b100, 3'b110};
    foreach (user_prot[i]) begin
      refused_write("unprivileged DF_BIAS", AddrDfBias, 32'h0, user_prot[i]);
      refused_write("unprivileged IRQ_ENABLE", AddrIrqEnable, 32'hFFFF_FFFF, user_prot[i]);
      refused_write("unprivileged ROLES0", AddrRoles0, 32'hFFFF_FFFF, user_prot[i]);
      refused_write("unprivileged commit", AddrTableBank, 32'h1, user_prot[i]);
      refused_write("unprivileged CTRL", port_addr(0, OffCtrl), 32'h0, user_prot[i]);
      refused_write("unprivileged DEST_LIMIT", port_addr(NumPorts - 1, OffDestLimit), 32'h0,
                    user_prot[i]);
      refused_write("unprivileged table write", okr_table_addr(TableSelTerm, 0), 32'h0,
                    user_prot[i]);
    end

    // Reads with strobes
    for (int b = 0; b < 4; b++) begin
      refused_read("DF_BIAS read with a strobe", AddrDfBias, 4'(1 << b));
      refused_read("DEST_LIMIT read with a strobe", port_addr(0, OffDestLimit), 4'(1 << b));
      refused_read("terminal entry read with a strobe", okr_table_addr(TableSelTerm, 0),
                   4'(1 << b));
    end
    refused_read("ID read with every strobe", AddrId, 4'hF);

    // Nothing was written
    expect_read("DF_BIAS after refusals", AddrDfBias, 32'h9);
    expect_read("COORD after refusals", AddrCoord, 32'h002A_0155);
    expect_read("TABLE_BANK after refusals", AddrTableBank, 32'h0);
    expect_read("IRQ_ENABLE after refusals", AddrIrqEnable, 32'h0);
    expect_read("ROLES0 after refusals", AddrRoles0, 32'h0);
    expect_read("ID after refusals", AddrId, 32'h4F4B_5210);
    for (int p = 0; p < NumPorts; p++) begin
      expect_read($sformatf("port %0d CTRL after refusals", p), port_addr(p, OffCtrl), ctrl_value(p
                  ));
      expect_read($sformatf("port %0d DEST_LIMIT after refusals", p), port_addr(p, OffDestLimit),
                  dest_value(p));
    end
    expect_read("terminal entry 0 after refusals", okr_table_addr(TableSelTerm, 0),
                okr_table_codeword(term_entry));
    expect_read("group entry 5 after refusals", okr_table_addr(TableSelGroup, 5),
                okr_table_codeword(group_entry));

    // Only pprot_i[0] of a write matters, and reads are never restricted
    write_full("DF_BIAS with every protection bit", AddrDfBias, 32'h3, 4'hF, 3'b111, 1'b0);
    read_prot("unprivileged DF_BIAS read", AddrDfBias, 3'b000, data);
    if (data != 32'h3) dv_error($sformatf("unprivileged DF_BIAS read 0x%08h, expected 0x3", data));
    read_prot("unprivileged DEST_LIMIT read", port_addr(0, OffDestLimit), 3'b110, data);
    if (data != dest_value(0))
      dv_error($sformatf("unprivileged DEST_LIMIT read 0x%08h, expected 0x%08h", data, dest_value(0)
               ));
    checked++;
  endtask

  // BYTE STROBES
  // Each read-write register of the header is written with ones under one strobe at a time and
  // must change in that byte's fields only. A write with no strobe is accepted and changes
  // nothing.
  task automatic check_strobes();
    int count;
    count = okr_regs_build(int'(Build), int'(NumRows), int'(NumCols));
    for (int i = 0; i < count; i++) begin
      string name;
      bit [31:0] addr;
      bit [31:0] reset;
      bit [31:0] mask;
      bit [31:0] lanes;
      if (okr_reg_access(i) != AccessRw) continue;
      name  = okr_reg_name(i);
      addr  = okr_reg_addr(i);
      reset = okr_reg_reset(i);
      mask  = okr_reg_mask(i);
      for (int b = 0; b < 4; b++) begin
        lanes = 32'hFF << (8 * b);
        write_full({name, " one strobe"}, addr, 32'hFFFF_FFFF, 4'(1 << b), 3'b001, 1'b0);
        expect_read($sformatf("%s after ones in byte %0d", name, b), addr,
                    ((reset & ~lanes) | lanes) & mask);
        write(name, addr, reset, 1'b0);
      end
      write_full({name, " no strobe"}, addr, ~reset, 4'h0, 3'b001, 1'b0);
      expect_read({name, " after a write with no strobe"}, addr, reset);
      checked++;
    end
  endtask

  // SHADOW BANK
  // A write goes to the shadow bank and a read returns the shadow bank of port 0. After a commit
  // the first table access must wait out the hold, and writing the active bank again is no
  // commit.
  task automatic commit_bank(bit bank, output longint unsigned done);
    write("TABLE_BANK", AddrTableBank, 32'(bank), 1'b0);
    done = cycle;
  endtask

  task automatic table_access_after(string what, bit write_access, bit [31:0] addr, bit [31:0] data,
                                    longint unsigned since, bit expect_hold, longint unsigned limit,
                                    output longint unsigned took);
    bit [31:0] rdata;
    bit error;
    u_apb.access(write_access, addr, data, write_access ? 4'hF : 4'h0, 3'b001, rdata, error);
    note_wait(what, addr);
    if (error) dv_error($sformatf("%s (0x%05h): refused", what, addr));
    if (!write_access && rdata != okr_table_codeword(data))
      dv_error(
          $sformatf(
          "%s (0x%05h): read 0x%08h, expected 0x%08h", what, addr, rdata, okr_table_codeword(data)
          ));
    took = cycle - since;
    if (expect_hold && took < longint'(HoldCycles))
      dv_error($sformatf("%s ended %0d cycles after the commit", what, took));
    if (!expect_hold && took > limit)
      dv_error($sformatf("%s took %0d cycles, %0d without a commit", what, took, limit));
    $display("METRIC regs after_commit=%0d [%s]", took, what);
  endtask

  task automatic check_commit();
    bit [31:0] addr;
    bit [31:0] first;
    bit [31:0] second;
    bit [31:0] inject;
    longint unsigned done;
    longint unsigned base;
    longint unsigned took;
    addr   = okr_table_addr(TableSelTerm, 3);
    first  = 32'h0A5C;
    second = 32'h1357;
    inject = 32'h8_0001;

    expect_read("TABLE_BANK at reset", AddrTableBank, 32'h0);
    write("terminal entry 3, bank 1", addr, first, 1'b0);
    write("DF_BIAS", AddrDfBias, 32'h0, 1'b0);
    done = cycle;
    table_access_after("read with no commit before", 1'b0, addr, first, done, 1'b0, '1, base);
    commit_bank(1'b1, done);
    table_access_after("write of terminal entry 3, bank 0", 1'b1, addr, second, done, 1'b1, 0,
                       took);
    expect_read("terminal entry 3 from bank 0", addr, okr_table_codeword(second));
    expect_read("TABLE_BANK after the commit", AddrTableBank, 32'h1);

    commit_bank(1'b0, done);
    table_access_after("read of terminal entry 3, bank 1", 1'b0, addr, first, done, 1'b1, 0, took);

    commit_bank(1'b0, done);
    table_access_after("read after writing the active bank", 1'b0, addr, first, done, 1'b0, base,
                       took);
    expect_read("TABLE_BANK unchanged", AddrTableBank, 32'h0);

    write("ECC_INJECT", AddrEccInject, inject, 1'b0);
    write("terminal entry 3 with injection", addr, second, 1'b0);
    write("ECC_INJECT cleared", AddrEccInject, 32'h0, 1'b0);
    expect_read("terminal entry 3 with injection", addr, okr_table_codeword(second) ^ inject);
    checked += 6;
  endtask

  // RESET
  // pready_o must stay low while rst_ni is low and for the four cycles after it rises. An access
  // held across a reset, and one that starts in the first cycle after it, must complete against
  // the reset values.
  int unsigned since_rise = 0;
  bit reset_seen = 1'b0;  // flops hold random values before the first reset

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      since_rise <= 0;
    end else if (since_rise < 4) begin
      since_rise <= since_rise + 1;
    end
    if (reset_seen && pready && !rst_n) dv_error("pready_o high in reset");
    else if (reset_seen && pready && since_rise < 4)
      dv_error("pready_o high within four cycles of reset");
  end

  task automatic pulse_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic check_reset();
    bit [31:0] data;
    bit error;

    write("DF_BIAS", AddrDfBias, 32'h6, 1'b0);
    write("IRQ_ENABLE", AddrIrqEnable, 32'h0000_0006, 1'b0);
    write("CTRL", port_addr(0, OffCtrl), ctrl_value(0), 1'b0);
    write("DEST_LIMIT", port_addr(NumPorts - 1, OffDestLimit), dest_value(NumPorts - 1), 1'b0);

    // Reset in the middle of a port read
    fork
      u_apb.access(1'b0, port_addr(NumPorts - 1, OffDestLimit), 32'h0, 4'h0, 3'b001, data, error);
      begin
        repeat (4) @(posedge clk);
        pulse_reset(3);
      end
    join
    if (error || data != DestLimitReset)
      dv_error($sformatf("read across a reset: pslverr %0b, data 0x%08h", error, data));

    // An access waiting in reset, and one in the first cycle after
    fork
      u_apb.access(1'b0, port_addr(0, OffCtrl), 32'h0, 4'h0, 3'b001, data, error);
      pulse_reset(6);
    join
    if (error || data != CtrlReset)
      dv_error($sformatf("read held in reset: pslverr %0b, data 0x%08h", error, data));

    pulse_reset(3);
    write("DF_BIAS right after reset", AddrDfBias, 32'h5, 1'b0);
    expect_read("DF_BIAS after the write", AddrDfBias, 32'h5);
    pulse_reset(2);
    u_apb.access(1'b0, port_addr(NumPorts - 1, OffDestLimit), 32'h0, 4'h0, 3'b001, data, error);
    if (error || data != DestLimitReset)
      dv_error($sformatf("read right after reset: pslverr %0b, data 0x%08h", error, data));

    expect_read("DF_BIAS after reset", AddrDfBias, 32'h0);
    expect_read("IRQ_ENABLE after reset", AddrIrqEnable, 32'h0);
    checked += 5;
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
      "errors": check_errors();
      "strobes": check_strobes();
      "commit": check_commit();
      "reset": check_reset();
      default: dv_error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
