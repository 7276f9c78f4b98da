// Top-level testbench of the router: link and APB models, reference model and tests.

module tb_router #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 2,
    parameter int unsigned NumCols = 2
);

  import okr_pkg::*;
  import okr_tlm_pkg::*;
  import okr_sb_pkg::*;
  import okr_bfm_pkg::*;

  localparam int unsigned NumPorts = NumRows * NumCols;
  localparam int unsigned LatencyTarget = 24;
  localparam real ThroughputTarget = 0.80;

  // GLOBAL REGISTERS
  localparam bit [31:0] AddrId = 32'h0_0000;
  localparam bit [31:0] AddrBuild = 32'h0_0004;
  localparam bit [31:0] AddrTableBank = 32'h0_0008;
  localparam bit [31:0] AddrRouteCtrl = 32'h0_000C;
  localparam bit [31:0] AddrCoord = 32'h0_0010;
  localparam bit [31:0] AddrDfBias = 32'h0_0014;
  localparam bit [31:0] AddrClosWeights = 32'h0_0018;
  localparam bit [31:0] AddrEccInject = 32'h0_001C;
  localparam bit [31:0] AddrCongThresh = 32'h0_0020;
  localparam bit [31:0] AddrIrqStatus = 32'h0_0040;
  localparam bit [31:0] AddrIrqEnable = 32'h0_0044;
  localparam bit [31:0] AddrLogCount = 32'h0_0048;
  localparam bit [31:0] AddrLogData = 32'h0_004C;
  localparam bit [31:0] AddrLogLost = 32'h0_0050;
  localparam bit [31:0] AddrRoles = 32'h0_0100;

  // PORT REGISTERS
  localparam bit [31:0] PortBase = 32'h1_0000;
  localparam bit [31:0] PortStride = 32'h100;
  localparam bit [31:0] OffCtrl = 32'h00;
  localparam bit [31:0] OffDestLimit = 32'h04;
  localparam bit [31:0] OffDsCredits = 32'h08;
  localparam bit [31:0] OffWdogTimeout = 32'h0C;
  localparam bit [31:0] OffOpenTimeout = 32'h10;
  localparam bit [31:0] OffLeakTimeout = 32'h14;
  localparam bit [31:0] OffStatus = 32'h18;
  localparam bit [31:0] OffBufStatus = 32'h1C;
  localparam bit [31:0] OffDrainClear = 32'h20;
  localparam bit [31:0] OffTxCreditStatus = 32'h24;
  localparam bit [31:0] OffCountCause = 32'h40;
  localparam bit [31:0] OffRxPkts = 32'hA0;
  localparam bit [31:0] OffRxFlits = 32'hA4;
  localparam bit [31:0] OffTxPkts = 32'hA8;
  localparam bit [31:0] OffTxFlits = 32'hAC;

  // TABLES
  localparam bit [31:0] AddrGroupTable = 32'h2_0000;
  localparam bit [31:0] AddrSwitchTable = 32'h2_1000;
  localparam bit [31:0] AddrTermTable = 32'h2_1100;

  function automatic bit [31:0] port_addr(int unsigned port, bit [31:0] offset);
    return PortBase + port * PortStride + offset;
  endfunction

  // CLOCK, RESET AND CYCLE COUNT
  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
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

  // LINK MODELS
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    link_flit_t   port_rx_flit;
    link_credit_t port_tx_credit;
    logic         port_link_up;

    okr_rx_bfm #(
        .Port(p)
    ) u_rx (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .cycle_i    (cycle),
        .rx_flit_o  (port_rx_flit),
        .rx_credit_i(rx_credit[p]),
        .link_up_o  (port_link_up),
        .ready_i    (ready[p])
    );

    okr_tx_bfm #(
        .Port(p)
    ) u_tx (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .cycle_i    (cycle),
        .tx_flit_i  (tx_flit[p]),
        .tx_credit_o(port_tx_credit),
        .link_up_i  (port_link_up)
    );

    assign rx_flit[p]   = port_rx_flit;
    assign tx_credit[p] = port_tx_credit;
    assign link_up[p]   = port_link_up;
  end

  // APB MASTER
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

  // TEST STATE
  string           test_name;
  int unsigned     seed;
  longint unsigned max_cycles;
  okr_router_cfg   cfg;
  okr_scoreboard   sb;
  okr_rng          rng;
  string           metrics                                  [$];
  bit              clean_test;  // no cause counter may move
  int unsigned     lost_counted;

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (cycle == max_cycles && max_cycles != 0) begin
      dv_error($sformatf("cycle watchdog: test still running after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // REPORT
  bit test_done = 1'b0;

  // A design assertion stops the simulation before the test can report.
  final begin
    if (!test_done)
      $display(
          "TEST FAILED %s: simulation stopped at cycle %0d before the test ended", test_name, cycle
      );
  end

  function automatic void finish_test();
    test_done = 1'b1;
    if (sb != null) begin
      $display("tb_router: %0d packets (%0d flits) delivered, %0d cycles, %0d errors",
               sb.delivered_pkts, sb.delivered_flits, cycle, dv_errors);
    end
    foreach (metrics[i]) $display("%s", metrics[i]);
    if (dv_errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, dv_first_error, dv_errors);
      $fatal(1, "test failed");
    end
  endfunction

  // TEST CLASS
  // The tests are methods of a class, so that the simulator keeps each one a function of its
  // own rather than inlining all of them into one coroutine of the testbench module.
  class okr_router_tests;

    // APB ACCESS
    // One call site per BFM task keeps the access code out of every test.
    task apb_access(bit write, bit [31:0] addr, bit [31:0] wdata, bit [3:0] strb, bit [2:0] prot,
                    output bit [31:0] rdata, output bit error);
      u_apb.access(write, addr, wdata, strb, prot, rdata, error);
    endtask

    task apb_write(bit [31:0] addr, bit [31:0] data);
      u_apb.write(addr, data);
    endtask

    task apb_read(bit [31:0] addr, output bit [31:0] data);
      u_apb.read(addr, data);
    endtask

    task apb_read_expect(bit [31:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
      u_apb.read_expect(addr, mask, expected, what);
    endtask

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    // CONFIGURATION OVER APB
    task write_tables();
      for (int i = 0; i < GroupEntries; i++) begin
        if (cfg.group_written[i]) apb_write(AddrGroupTable + 4 * i, 32'(cfg.group_table[i]));
      end
      for (int i = 0; i < SwitchEntries; i++) begin
        if (cfg.switch_written[i]) apb_write(AddrSwitchTable + 4 * i, 32'(cfg.switch_table[i]));
      end
      for (int i = 0; i < TermEntries; i++) begin
        if (cfg.term_written[i]) apb_write(AddrTermTable + 4 * i, 32'(cfg.term_table[i]));
      end
    endtask

    task check_tables(int unsigned samples);
      for (int n = 0; n < int'(samples); n++) begin
        int unsigned index;
        index = rng.below(TermEntries);
        if (cfg.term_written[index]) begin
          apb_read_expect(AddrTermTable + 4 * index, 32'h3FFF, 32'(cfg.term_table[index]),
                            $sformatf("terminal table entry %0d", index));
        end
        index = rng.below(SwitchEntries);
        if (cfg.switch_written[index]) begin
          apb_read_expect(AddrSwitchTable + 4 * index, 32'h3FFF, 32'(cfg.switch_table[index]),
                            $sformatf("switch table entry %0d", index));
        end
      end
    endtask

    task configure_router();
      bit [31:0] roles_word;
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5201, "ID");
      apb_read_expect(AddrBuild, 32'h0000_FF01, {16'h0, 4'(NumCols), 4'(NumRows), 7'h0, Build},
                        "BUILD");

      // Global routing registers
      apb_write(
          AddrRouteCtrl, {
          18'h0, 2'(cfg.clos_level), 4'(cfg.switch_bits), 4'(cfg.term_bits), 3'h0, cfg.adaptive_en});
      apb_write(AddrCoord, {10'h0, cfg.my_switch, 6'h0, cfg.my_group});
      for (int word = 0; word < (NumPorts + 15) / 16; word++) begin
        roles_word = '0;
        for (int i = 0; i < 16; i++) begin
          if (word * 16 + i < NumPorts) roles_word[2*i+:2] = cfg.role[word*16+i];
        end
        apb_write(AddrRoles + 4 * word, roles_word);
      end

      // Port registers, port reset still set
      for (int p = 0; p < NumPorts; p++) begin
        apb_write(port_addr(p, OffCtrl), {16'h0, cfg.legal_vcs[p], 8'h01});
        if (cfg.dest_limit[p] != 20'hFFFFF) begin
          apb_write(port_addr(p, OffDestLimit), 32'(cfg.dest_limit[p]));
        end
        if (cfg.wdog_timeout[p] != 32'h400) begin
          apb_write(port_addr(p, OffWdogTimeout), 32'(cfg.wdog_timeout[p]));
        end
      end

      // Tables: shadow bank, commit, then the new shadow bank
      write_tables();
      apb_write(AddrTableBank, 32'h1);
      write_tables();
      apb_read_expect(AddrTableBank, 32'h1, 32'h1, "TABLE_BANK after commit");
      check_tables(4);

      // Out of port reset
      for (int p = 0; p < NumPorts; p++) begin
        apb_write(port_addr(p, OffCtrl), {16'h0, cfg.legal_vcs[p], 8'h00});
      end
    endtask

    task bring_up();
      int unsigned waited;
      for (int p = 0; p < NumPorts; p++) rx_agents[p].want_up = 1'b1;
      waited = 0;
      while (link_up != {NumPorts{1'b1}} && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (link_up != {NumPorts{1'b1}}) begin
        dv_error($sformatf(
                 "links not up after %0d cycles: ready %b link_up %b", waited, ready, link_up));
      end
      wait_cycles(16);
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffStatus), 32'h0000_FF07, 32'h0000_0007, $sformatf(
                          "port %0d STATUS after link-up", p));
      end
    endtask

    // PACKET GENERATION
    function int unsigned random_length();
      return rng.range(1, MaxPktFlits);
    endfunction

    function int unsigned mix_length();
      int unsigned pick;
      pick = rng.below(3);
      case (pick)
        0: return 1;
        1: return 5;
        default: return 9;
      endcase
    endfunction

    // Uniform setup: output port chosen by the caller; single_vc puts everything on VC 0.
    function okr_packet uniform_packet(int unsigned in_port, int unsigned out_port,
                                                 int unsigned len, bit single_vc);
      bit mclass;
      bit [1:0] tclass;
      int unsigned in_vc;
      okr_packet pkt;
      mclass = single_vc ? 1'b0 : rng.chance(50);
      tclass = single_vc ? 2'b00 : 2'(rng.below(4));
      if (Build == BuildClos) in_vc = {tclass, mclass};
      else in_vc = {mclass, 2'b00};
      pkt = sb.create(in_port, in_vc, make_header(cfg.dest_for_port(out_port), mclass, tclass, 1'b0),
                      len);
      return pkt;
    endfunction

    // Random setup: a destination from the pool and a legal input VC, kept if it is delivered.
    // The link-down test keeps packets off their own input's output (no_loopback).
    bit no_loopback = 1'b0;
    bit no_ordered = 1'b0;

    function okr_packet random_packet(int unsigned in_port, int unsigned len);
      okr_packet pkt;
      for (int attempt = 0; attempt < 200; attempt++) begin
        int unsigned in_vc;
        bit mclass;
        bit [1:0] tclass;
        bit [DestW-1:0] dest;
        in_vc = rng.below(NumVcs);
        if (!cfg.in_vc_legal(in_port, in_vc)) continue;
        mclass = (Build == BuildDragonfly) ? in_vc[2] : rng.chance(50);
        tclass = 2'(rng.below(4));
        dest = cfg.dest_pool[rng.below(cfg.dest_pool.size())];
        pkt = sb.create(in_port, in_vc,
                        make_header(dest, mclass, tclass, !no_ordered && rng.chance(25)), len);
        if (pkt.pred.fate != FateDeliver) continue;
        if (no_loopback && pkt.pred.legal[in_port*NumVcs+:NumVcs] != '0) continue;
        return pkt;
      end
      return null;
    endfunction

    function void send(okr_packet pkt);
      sb.commit(pkt);
      rx_agents[pkt.in_port].push(pkt);
    endfunction

    task send_and_wait(okr_packet pkt);
      int unsigned waited;
      send(pkt);
      waited = 0;
      while (!pkt.done && waited < 4000) begin
        @(posedge clk);
        waited++;
      end
      if (!pkt.done)
        dv_error($sformatf("zero-load packet not delivered in %0d cycles: %s", waited, pkt.describe()
                 ));
    endtask

    // ENVIRONMENT
    task build_env(bit random_setup);
      cfg = new(Build, NumRows, NumCols);
      if (random_setup) cfg.setup_random(rng);
      else cfg.setup_uniform(rng);
      sb = new(cfg);
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p] = new(p, sb, 64'(seed));
        tx_agents[p] = new(p, sb, 64'(seed));
      end
    endtask

    task reset_router();
      rst_n = 1'b0;
      wait_cycles(10);
      @(negedge clk);
      rst_n = 1'b1;
      wait_cycles(4);
    endtask

    // END-OF-TEST CHECKS
    task drain_and_check();
      int unsigned waited;
      bit [31:0] data;

      // Everything sent, every credit returned by the sinks
      waited = 0;
      while (waited < 50000) begin
        bit busy;
        busy = 1'b0;
        for (int p = 0; p < NumPorts; p++) if (!rx_agents[p].idle()) busy = 1'b1;
        if (!busy) break;
        @(posedge clk);
        waited++;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (!rx_agents[p].idle()) begin
          dv_error($sformatf(
                   "rx %0d could not send %0d packets (credits outstanding %p)",
                   p,
                   rx_agents[p].queued(),
                   rx_agents[p].outstanding
                   ));
        end
        tx_agents[p].policy = CreditImmediate;
      end
      waited = 0;
      while (sb.pending != 0 && waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      waited = 0;
      while (waited < 5000) begin
        bit home;
        home = 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          if (!rx_agents[p].credits_home() || !tx_agents[p].credits_home()) home = 1'b0;
        end
        if (home && waited > 64) break;
        @(posedge clk);
        waited++;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (!rx_agents[p].credits_home()) begin
          dv_error(
              $sformatf(
              "rx %0d: router kept credits after drain, outstanding %p", p, rx_agents[p].outstanding
              ));
        end
        if (!tx_agents[p].credits_home()) begin
          dv_error($sformatf("tx %0d: sink still holds credits %p", p, tx_agents[p].held));
        end
        if (tx_agents[p].any_open()) begin
          dv_error($sformatf("tx %0d: a packet was left open at the output", p));
        end
      end
      sb.final_check();

      // Buffers, credits and counters through the CSRs
      lost_counted = 0;
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffBufStatus), 32'h01FF_01FF, 32'h0100_0000, $sformatf(
                          "port %0d BUF_STATUS after drain", p));
        apb_read_expect(port_addr(p, OffTxCreditStatus), 32'h0001_01FF, 32'h0, $sformatf(
                          "port %0d TX_CREDIT_STATUS after drain", p));
        check_counters(p);
      end
      if (lost_counted != sb.lost_total) begin
        dv_error(
            $sformatf(
            "%0d packets lost at ports that went down, %0d counted there", sb.lost_total, lost_counted
            ));
      end
      if (clean_test) begin
        apb_read_expect(AddrIrqStatus, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS");
        apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h0, "LOG_COUNT");
      end else begin
        bit [31:0] mask;
        mask = 32'h7FFF_FFFF;
        for (int p = 0; p < NumPorts; p++) begin
          if (sb.link_downs[p] != 0) mask &= ~((32'h1 << CauseDrain) | (32'h1 << CauseTxLinkDown));
        end
        apb_read_expect(AddrIrqStatus, mask, sb.expect_counts.irq_bits(), "IRQ_STATUS");
      end
    endtask

    task check_counters(int unsigned p);
      bit [31:0] data;
      int unsigned lost_allowance;
      okr_expect expected;
      lost_allowance = sb.link_downs[p] != 0 ? sb.lost_total : 0;
      expected = sb.expect_counts;
      for (int c = 1; c < NumCauses; c++) begin
        if (sb.link_downs[p] != 0 && c inside {CauseDrain, CauseTxLinkDown}) continue;
        apb_read_expect(port_addr(p, OffCountCause + 4 * c), 32'hFFFF_FFFF, expected.cause[p][c],
                          $sformatf("port %0d COUNT_CAUSE[%0d] (%s)", p, c, cause_e'(c)));
      end
      if (sb.link_downs[p] != 0) check_lost(p);
      apb_read_expect(port_addr(p, OffRxPkts), 32'hFFFF_FFFF, expected.rx_pkts[p], $sformatf(
                        "port %0d RX_PKTS", p));
      apb_read_expect(port_addr(p, OffRxFlits), 32'hFFFF_FFFF, expected.rx_flits[p], $sformatf(
                        "port %0d RX_FLITS", p));
      apb_read(port_addr(p, OffTxPkts), data);
      if (data < sb.obs_tx_pkts[p] || data > sb.obs_tx_pkts[p] + sb.tx_cut_count[p] + lost_allowance ||
          data < expected.tx_pkts_min[p] ||
          data > expected.tx_pkts_max[p] + sb.tx_cut_count[p] + lost_allowance) begin
        dv_error($sformatf(
                 "port %0d TX_PKTS %0d: seen at the pins %0d (+%0d cut), model allows %0d..%0d",
                 p,
                 data,
                 sb.obs_tx_pkts[p],
                 sb.tx_cut_count[p],
                 expected.tx_pkts_min[p],
                 expected.tx_pkts_max[p]
                 ));
      end
      apb_read(port_addr(p, OffTxFlits), data);
      if (data != sb.obs_tx_flits[p] || data < expected.tx_flits_min[p] ||
          data > expected.tx_flits_max[p] + MaxPktFlits * sb.tx_cut_count[p]) begin
        dv_error($sformatf(
                 "port %0d TX_FLITS %0d: seen at the pins %0d, model allows %0d..%0d",
                 p,
                 data,
                 sb.obs_tx_flits[p],
                 expected.tx_flits_min[p],
                 expected.tx_flits_max[p]
                 ));
      end
    endtask

    // At a port whose link went down, every packet cut at the pins is a tx link-down. A packet
    // that never came out was either discarded whole at a link-down (at most one per VC and
    // link-down) or drained by the watchdog, at any of its legal outputs, so the lost packets
    // are checked in total over the ports that went down.

    task check_lost(int unsigned p);
      bit [31:0] drained;
      bit [31:0] cut;
      int unsigned whole;
      apb_read(port_addr(p, OffCountCause + 4 * CauseDrain), drained);
      apb_read(port_addr(p, OffCountCause + 4 * CauseTxLinkDown), cut);
      whole = cut >= sb.expect_counts.cause[p][CauseTxLinkDown] ?
          cut - sb.expect_counts.cause[p][CauseTxLinkDown] : 0;
      lost_counted += drained + whole;
      metrics.push_back($sformatf(
                        "METRIC %s link_down port=%0d downs=%0d cut_at_pins=%0d drain_count=%0d tx_link_down_count=%0d",
                        cfg.name(),
                        p,
                        sb.link_downs[p],
                        sb.expect_counts.cause[p][CauseTxLinkDown],
                        drained,
                        cut
                        ));
      if (cut < sb.expect_counts.cause[p][CauseTxLinkDown] || whole > sb.link_downs[p] * NumVcs) begin
        dv_error($sformatf(
                 "port %0d: %0d packets cut at the pins, %0d link-downs, but %0d counted",
                 p,
                 sb.expect_counts.cause[p][CauseTxLinkDown],
                 sb.link_downs[p],
                 cut
                 ));
      end
    endtask

    // TESTS
    // Zero-load packets of one length from every input, through the random setup's tables.
    task test_single(int unsigned len);
      build_env(1'b1);
      reset_router();
      configure_router();
      bring_up();
      for (int round = 0; round < 3; round++) begin
        for (int p = 0; p < NumPorts; p++) begin
          okr_packet pkt;
          pkt = random_packet(p, len);
          if (pkt == null) begin
            dv_error($sformatf("no deliverable destination found for input %0d", p));
            continue;
          end
          send_and_wait(pkt);
        end
      end
      drain_and_check();
    endtask

    // Ports leave reset in port reset, so no link can come up before the tables are loaded.
    task test_ready_gate();
      build_env(1'b1);
      reset_router();
      for (int p = 0; p < NumPorts; p++) rx_agents[p].want_up = 1'b1;
      for (int n = 0; n < 500; n++) begin
        @(negedge clk);
        if (ready != '0 || link_up != '0) begin
          dv_error($sformatf(
                   "cycle %0d before configuration: ready %b link_up %b", cycle, ready, link_up));
          break;
        end
      end
      configure_router();
      bring_up();
      for (int p = 0; p < NumPorts; p++) begin
        okr_packet pkt;
        pkt = random_packet(p, 5);
        if (pkt != null) send_and_wait(pkt);
      end
      drain_and_check();
    endtask

    // RANDOM INJECTION
    // Each port offers its packets with its own load. With fault_percent set, that share of the
    // packets carries a fault, each port walking the fault classes in turn.
    int unsigned inject_per_port;
    int unsigned inject_count[NumPorts];
    int unsigned inject_load[NumPorts];
    int unsigned fault_percent;
    fault_e fault_classes[$];
    int unsigned fault_next[NumPorts];
    int unsigned fault_count[fault_e];
    bit fault_dirty[NumPorts][NumVcs];  // last packet left the VC open, so no fault follows

    function void inject_start(int unsigned per_port);
      inject_per_port = per_port;
      for (int p = 0; p < NumPorts; p++) begin
        inject_count[p] = 0;
        for (int v = 0; v < NumVcs; v++) fault_dirty[p][v] = 1'b0;
      end
    endfunction

    // Returns 0 once every port has offered all of its packets.
    function bit inject_step();
      bit more;
      more = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (inject_count[p] < inject_per_port) begin
          more = 1'b1;
          if (rx_agents[p].queued() < 3 && rng.chance(inject_load[p])) begin
            okr_packet pkt;
            pkt = null;
            if (fault_percent != 0 && rng.chance(fault_percent)) begin
              for (int n = 0; n < fault_classes.size() && pkt == null; n++) begin
                pkt = fault_packet(p, fault_classes[fault_next[p]]);
                fault_next[p] = (fault_next[p] + 1) % fault_classes.size();
              end
              if (pkt != null && fault_dirty[p][pkt.in_vc]) pkt = null;
            end
            if (pkt == null) pkt = random_packet(p, random_length());
            if (pkt != null) begin
              send(pkt);
              if (pkt.fault != FaultNone) fault_count[pkt.fault]++;
              fault_dirty[p][pkt.in_vc] = pkt.fault inside {FaultTruncation, FaultFraming};
            end
            inject_count[p]++;
          end
        end
      end
      return more;
    endfunction

    // Uniform random traffic, mixed lengths, valid gaps and random credit return at the sinks.
    // With stop_cycle set, the traffic ends there even if packets remain to be made.
    task random_traffic(int unsigned per_port, longint unsigned stop_cycle);
      longint unsigned next_policy;
      inject_start(per_port);
      for (int p = 0; p < NumPorts; p++) begin
        inject_load[p] = rng.range(20, 100);
        rx_agents[p].gap_percent = rng.chance(50) ? 0 : rng.range(1, 30);
        rx_agents[p].max_active = rng.range(1, 4);
      end
      next_policy = cycle;
      while (stop_cycle == 0 || cycle < stop_cycle) begin

        // Sink credit policies change every few hundred cycles
        if (cycle >= next_policy) begin
          for (int p = 0; p < NumPorts; p++) begin
            int unsigned choice;
            choice = rng.below(5);
            case (choice)
              0: tx_agents[p].policy = CreditImmediate;
              1, 2: begin
                tx_agents[p].policy = CreditDelay;
                tx_agents[p].delay_min = rng.range(0, 8);
                tx_agents[p].delay_max = tx_agents[p].delay_min + rng.range(0, 60);
              end
              3: begin
                tx_agents[p].policy = CreditRate;
                tx_agents[p].rate_period = rng.range(2, 6);
              end
              default: tx_agents[p].policy = CreditStop;
            endcase
          end
          next_policy = cycle + rng.range(100, 300);
        end

        if (!inject_step()) break;
        @(posedge clk);
      end
    endtask

    function int unsigned random_packets_per_port();
      int unsigned per_port;
      per_port = NumPorts >= 64 ? 60 : (NumPorts >= 16 ? 150 : 400);
      void'($value$plusargs("packets=%d", per_port));
      return per_port;
    endfunction

    task test_random();
      build_env(1'b1);
      reset_router();
      configure_router();
      bring_up();
      random_traffic(random_packets_per_port(), 0);
      drain_and_check();
    endtask

    // Router reset in mid-traffic. While rst_ni is low no port may move anything, an APB access
    // in the first cycle after it must answer, and the router must then run a fresh test clean.
    task test_reset();
      longint unsigned reset_at;
      bit [31:0] data;
      build_env(1'b1);
      reset_router();
      configure_router();
      bring_up();
      reset_at = cycle + rng.range(500, 3000);
      random_traffic(random_packets_per_port(), reset_at);
      $display("tb_router: cycle %0d router reset under traffic", cycle);

      @(negedge clk);
      rst_n = 1'b0;
      for (int n = 0; n < 12; n++) begin
        @(negedge clk);
        if (tx_valid_bits() != '0 || credit_valid_bits() != '0 || ready != '0 || pready || irq) begin
          dv_error($sformatf(
                   "cycle %0d in reset: tx valid %b credit valid %b ready %b pready %0d",
                   cycle,
                   tx_valid_bits(),
                   credit_valid_bits(),
                   ready,
                   pready
                   ));
        end
      end

      // A fresh environment, then an access in the first cycle out of reset
      build_env(1'b1);
      rst_n = 1'b1;
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5201, "ID in the first cycle after reset");
      apb_read_expect(port_addr(0, OffCtrl), 32'hFFFF_FFFF, 32'h0000_FF01,
                        "port 0 CTRL after reset");
      configure_router();
      bring_up();
      random_traffic(random_packets_per_port() / 2, 0);
      drain_and_check();
    endtask

    function logic [NumPorts-1:0] tx_valid_bits();
      for (int p = 0; p < NumPorts; p++) tx_valid_bits[p] = tx_flit[p].valid;
    endfunction

    function logic [NumPorts-1:0] credit_valid_bits();
      for (int p = 0; p < NumPorts; p++) credit_valid_bits[p] = rx_credit[p].valid;
    endfunction

    // Zero-load latency, header at the rx pins to header at the tx pins.
    task test_latency();
      int unsigned lengths [3] = '{1, 5, 9};
      int unsigned samples;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      samples = NumPorts * 2;
      foreach (lengths[i]) begin
        for (int n = 0; n < int'(samples); n++) begin
          send_and_wait(uniform_packet(n % NumPorts, rng.below(NumPorts), lengths[i], 1'b0));
          wait_cycles(4);
        end
      end
      drain_and_check();
      foreach (lengths[i]) begin
        int unsigned len;
        real mean;
        len  = lengths[i];
        mean = sb.lat_count[len] != 0 ? real'(sb.lat_sum[len]) / real'(sb.lat_count[len]) : 0.0;
        metrics.push_back($sformatf(
                          "METRIC %s latency_%0dflit_cycles max=%0d min=%0d mean=%0.2f samples=%0d target<=%0d %s",
                          cfg.name(),
                          len,
                          sb.lat_max[len],
                          sb.lat_min[len],
                          mean,
                          sb.lat_count[len],
                          LatencyTarget,
                          choose(
                              sb.lat_max[len] <= int'(LatencyTarget), "met", "MISSED"
                          )
                          ));
        if (sb.lat_count[len] == 0) dv_error($sformatf("no latency sample for %0d flits", len));
        else if (sb.lat_max[len] > int'(LatencyTarget)) begin
          dv_error($sformatf(
                   "zero-load latency of %0d-flit packets is %0d cycles, target %0d",
                   len,
                   sb.lat_max[len],
                   LatencyTarget
                   ));
        end
      end
    endtask

    // Full offered load on every port, uniform random destinations, 1/5/9-flit mix.
    task test_throughput(bit single_vc);
      int unsigned warmup;
      int unsigned window;
      real accepted;
      real offered;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      warmup = NumPorts >= 64 ? 2000 : 1000;
      window = NumPorts >= 64 ? 20000 : 5000;
      void'($value$plusargs("window=%d", window));
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 1;
      end
      for (longint unsigned n = 0; n < longint'(warmup + window); n++) begin
        if (n == warmup) sb.window_on = 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          while (rx_agents[p].queued() < 12) begin
            send(uniform_packet(p, rng.below(NumPorts), mix_length(), single_vc));
          end
        end
        @(posedge clk);
      end
      sb.window_on = 1'b0;
      accepted = real'(sb.window_tx_flits) / (real'(window) * real'(NumPorts));
      offered = real'(sb.window_rx_flits) / (real'(window) * real'(NumPorts));
      metrics.push_back($sformatf(
                        "METRIC %s throughput%s accepted=%0.4f rx_accepted=%0.4f offered=1.00 warmup=%0d window=%0d%s target>=%0.2f %s",
                        cfg.name(),
                        choose(
                            single_vc, "_1vc", ""
                        ),
                        accepted,
                        offered,
                        warmup,
                        window,
                        choose(
                            NumPorts >= 64, "", " (reduced window at this radix)"
                        ),
                        ThroughputTarget,
                        choose(
                            accepted >= ThroughputTarget, "met", "MISSED"
                        )
                        ));
      drain_and_check();
      if (accepted < ThroughputTarget) begin
        dv_error($sformatf(
                 "accepted throughput %0.4f of port rate, target %0.2f", accepted, ThroughputTarget));
      end
    endtask

    // Malformed traffic: one fault class per bad packet, mixed with good traffic.
    function okr_packet fault_packet(int unsigned in_port, fault_e fault);
      okr_packet pkt;
      int unsigned choices[$];
      bit [DestW-1:0] dest;
      case (fault)
        FaultHdrCheck, FaultPoison, FaultOverlength, FaultTruncation, FaultFraming: begin
          pkt = random_packet(in_port, random_length());
          if (pkt == null) return null;
          pkt.fault = fault;
          case (fault)
            FaultHdrCheck: pkt.check_flip = 8'(rng.range(1, 255));
            FaultPoison: pkt.fault_pos = rng.below(pkt.len);
            FaultOverlength: pkt.nflits = rng.range(10, 13);
            FaultTruncation: pkt.nflits = rng.range(1, 8);
            default: pkt.nflits = rng.range(1, 3);
          endcase
          return pkt;
        end
        FaultBadVc: begin
          for (int v = 0; v < NumVcs; v++) if (!cfg.in_vc_legal(in_port, v)) choices.push_back(v);
          if (choices.size() == 0) return null;
          dest = cfg.dest_pool[rng.below(cfg.dest_pool.size())];
          pkt = sb.create(
              in_port,
              choices[rng.below(
                  choices.size()
              )],
              make_header(
                  dest, rng.chance(50), 2'(rng.below(4)), 1'b0
              ),
              random_length()
          );
          pkt.fault = fault;
          return pkt;
        end
        FaultDestRange: begin
          if (cfg.dest_limit[in_port] == 20'hFFFFF) return null;
          dest = cfg.dest_limit[in_port] + 1 + rng.below(20'hFFFFF - cfg.dest_limit[in_port]);
          for (int attempt = 0; attempt < 50; attempt++) begin
            int unsigned in_vc;
            in_vc = rng.below(NumVcs);
            if (!cfg.in_vc_legal(in_port, in_vc)) continue;
            pkt = sb.create(
                in_port,
                in_vc,
                make_header(
                    dest,
                    (Build == BuildDragonfly) ? in_vc[2] : rng.chance(
                        50
                    ),
                    2'(rng.below(
                        4
                    )),
                    1'b0
                ),
                random_length()
            );
            pkt.fault = fault;
            return pkt;
          end
          return null;
        end
        default: begin
          cause_e wanted;
          case (fault)
            FaultUnknownDest: wanted = CauseUnknownDest;
            FaultBadTurn: wanted = CauseBadTurn;
            default: wanted = CauseBadVc;
          endcase
          for (int attempt = 0; attempt < 400; attempt++) begin
            int unsigned in_vc;
            in_vc = rng.below(NumVcs);
            if (!cfg.in_vc_legal(in_port, in_vc)) continue;
            dest = cfg.dest_pool[rng.below(cfg.dest_pool.size())];
            pkt = sb.create(
                in_port,
                in_vc,
                make_header(
                    dest,
                    (Build == BuildDragonfly) ? in_vc[2] : rng.chance(
                        50
                    ),
                    2'(rng.below(
                        4
                    )),
                    rng.chance(
                        25)
                ),
                random_length()
            );
            if (pkt.pred.fate == FateDrop && pkt.pred.cause == wanted) begin
              pkt.fault = fault;
              return pkt;
            end
          end
          return null;
        end
      endcase
    endfunction

    task test_faults();
      int unsigned per_port;
      build_env(1'b1);
      cfg.force_fault_entries(rng);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      per_port = NumPorts >= 64 ? 60 : (NumPorts >= 16 ? 150 : 400);
      fault_percent = 8;
      void'($value$plusargs("packets=%d", per_port));
      void'($value$plusargs("fault_percent=%d", fault_percent));
      fault_classes = '{
          FaultHdrCheck,
          FaultPoison,
          FaultOverlength,
          FaultTruncation,
          FaultBadVc,
          FaultDestRange,
          FaultFraming,
          FaultUnknownDest,
          FaultBadTurn
      };
      if (Build == BuildDragonfly) fault_classes.push_back(FaultRouteVc);
      foreach (fault_classes[i]) fault_count[fault_classes[i]] = 0;
      inject_start(per_port);
      for (int p = 0; p < NumPorts; p++) begin
        fault_next[p] = rng.below(fault_classes.size());
        inject_load[p] = rng.range(50, 100);
        rx_agents[p].gap_percent = rng.chance(50) ? 0 : rng.range(1, 20);
        rx_agents[p].max_active = rng.range(1, 4);
        tx_agents[p].policy = rng.chance(50) ? CreditImmediate : CreditDelay;
        tx_agents[p].delay_max = rng.range(0, 40);
      end
      while (inject_step()) @(posedge clk);

      // An excess credit on a VC with nothing outstanding, once the traffic has drained
      wait_quiet();
      for (int n = 0; n < 2; n++) begin
        int unsigned port;
        port = rng.below(NumPorts);
        tx_agents[port].excess_vc = rng.below(NumVcs);
        sb.expect_counts.add_cause(port, CauseExcessCredit);
        wait_cycles(8);
      end
      wait_cycles(32);
      drain_and_check();
      check_log();
      foreach (fault_classes[i]) begin
        metrics.push_back($sformatf("METRIC %s faults_%s injected=%0d", cfg.name(),
                                    fault_classes[i].name(), fault_count[fault_classes[i]]));
        if (fault_count[fault_classes[i]] == 0) begin
          dv_error($sformatf("fault class %s was never injected", fault_classes[i].name()));
        end
      end
    endtask

    // Links taken down under traffic, often with a packet half sent, then brought back up.
    task test_link_down();
      int unsigned per_port;
      bit more;
      int unsigned state;
      int unsigned victim;
      longint unsigned event_cycle;
      int unsigned downs;
      int unsigned cut_rx;
      build_env(1'b1);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      no_loopback = 1'b1;
      per_port = NumPorts >= 64 ? 60 : (NumPorts >= 16 ? 150 : 400);
      void'($value$plusargs("packets=%d", per_port));
      inject_start(per_port);
      for (int p = 0; p < NumPorts; p++) begin
        inject_load[p] = rng.range(40, 100);
        rx_agents[p].gap_percent = rng.chance(50) ? 0 : rng.range(1, 20);
        rx_agents[p].max_active = rng.range(1, 4);
        tx_agents[p].policy = rng.chance(50) ? CreditImmediate : CreditDelay;
        tx_agents[p].delay_max = rng.range(0, 30);
      end
      state = 0;
      victim = 0;
      downs = 0;
      event_cycle = cycle + rng.range(200, 500);
      while (1) begin
        more = inject_step();

        // Link cycling: pick a port, wait for a packet half sent, down, hold, up
        case (state)
          0:
          if (cycle >= event_cycle) begin
            victim = rng.below(NumPorts);
            event_cycle = cycle + 300;
            state = 1;
          end
          1: begin
            bit midway;
            midway = 1'b0;
            for (int v = 0; v < NumVcs; v++) begin
              if (rx_agents[victim].active[v] != null && rx_agents[victim].position[v] != 0)
                midway = 1'b1;
            end
            if (midway || cycle >= event_cycle) begin
              rx_agents[victim].want_up = 1'b0;
              $display("tb_router: cycle %0d link down at port %0d", cycle, victim);
              downs++;
              event_cycle = cycle + rng.range(5, 100);
              state = 2;
            end
          end
          2:
          if (cycle >= event_cycle) begin
            rx_agents[victim].want_up = 1'b1;
            event_cycle = cycle + 5000;
            state = 3;
          end
          default: begin
            if (link_up[victim]) begin
              $display("tb_router: cycle %0d link up at port %0d", cycle, victim);
              event_cycle = cycle + rng.range(200, 500);
              state = 0;
            end else if (cycle >= event_cycle) begin
              dv_error($sformatf(
                       "port %0d: link not back up 5000 cycles after link-down (ready %0d)",
                       victim,
                       ready[victim]
                       ));
              state = 0;
            end
          end
        endcase
        if (!more && state == 0) break;
        @(posedge clk);
      end
      wait_settled();
      sb.settle_lost();
      drain_and_check();
      cut_rx = 0;
      for (int p = 0; p < NumPorts; p++) cut_rx += sb.expect_counts.cause[p][CauseLinkDown];
      metrics.push_back($sformatf(
                        "METRIC %s link_down events=%0d rx_cut=%0d", cfg.name(), downs, cut_rx));
      if (downs == 0) dv_error("no link-down was made");
    endtask

    // Table commit under traffic: new candidates of the same roles, committed and rewritten
    // while lookups run. Packets near the commit may use either table.
    bit          commit_done;
    int unsigned commit_mark;

    task commit_tables();
      okr_router_cfg previous;
      previous = new cfg;
      cfg.remap_tables(rng);
      sb.old_cfg = previous;
      sb.widen_pending();
      write_tables();
      apb_write(AddrTableBank, 32'h0);
      write_tables();
      apb_read_expect(AddrTableBank, 32'h1, 32'h0, "TABLE_BANK after the second commit");
      check_tables(4);
      commit_mark = sb.next_id - 1;
      commit_done = 1'b1;
      $display("tb_router: cycle %0d commit written, packets up to %0d may use either table", cycle,
               commit_mark);
    endtask

    task test_commit();
      int unsigned per_port;
      int unsigned injected[NumPorts];
      int unsigned total;
      bit commit_started;
      build_env(1'b1);
      reset_router();
      configure_router();
      bring_up();
      no_ordered = 1'b1;
      commit_done = 1'b0;
      commit_started = 1'b0;
      per_port = NumPorts >= 64 ? 60 : (NumPorts >= 16 ? 200 : 600);
      void'($value$plusargs("packets=%d", per_port));
      for (int p = 0; p < NumPorts; p++) begin
        injected[p] = 0;
        rx_agents[p].gap_percent = rng.range(0, 10);
        rx_agents[p].max_active = rng.range(1, 3);
        tx_agents[p].policy = CreditDelay;
        tx_agents[p].delay_max = rng.range(0, 20);
      end
      total = 0;
      while (1) begin
        bit more;
        more = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          if (injected[p] < per_port) begin
            more = 1'b1;
            if (rx_agents[p].queued() < 3) begin
              okr_packet pkt;
              pkt = random_packet(p, random_length());
              if (pkt != null) send(pkt);
              injected[p]++;
              total++;
            end
          end
        end
        if (!commit_started && total >= per_port * NumPorts / 4) begin
          commit_started = 1'b1;
          fork
            commit_tables();
          join_none
        end
        if (commit_done && sb.old_cfg != null && !sb.older_pending(commit_mark)) begin
          sb.old_cfg = null;
          $display("tb_router: cycle %0d every packet near the commit is out", cycle);
        end
        if (!more && commit_done) break;
        @(posedge clk);
      end
      drain_and_check();
    endtask

    // Every input sends to one output at full load; each must be served.
    task test_hotspot();
      int unsigned target;
      int unsigned warmup;
      int unsigned window;
      longint unsigned least;
      longint unsigned most;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      target = rng.below(NumPorts);
      warmup = 1000;
      window = 4000;
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 2;
      end
      for (int n = 0; n < int'(warmup + window); n++) begin
        if (n == int'(warmup)) sb.window_on = 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          while (rx_agents[p].queued() < 8) begin
            send(uniform_packet(p, target, mix_length(), 1'b0));
          end
        end
        @(posedge clk);
      end
      sb.window_on = 1'b0;
      least = sb.window_in_flits[0];
      most = sb.window_in_flits[0];
      for (int p = 1; p < NumPorts; p++) begin
        if (sb.window_in_flits[p] < least) least = sb.window_in_flits[p];
        if (sb.window_in_flits[p] > most) most = sb.window_in_flits[p];
      end
      metrics.push_back($sformatf(
                        "METRIC %s hotspot output=%0d accepted=%0.4f per_input_flits_min=%0d max=%0d window=%0d",
                        cfg.name(),
                        target,
                        real'(sb.window_tx_flits) / real'(window),
                        least,
                        most,
                        window
                        ));
      for (int p = 0; p < NumPorts; p++) begin
        if (sb.window_in_flits[p] == 0) begin
          dv_error($sformatf("input %0d got nothing to output %0d in %0d cycles", p, target, window));
        end
      end
      drain_and_check();
    endtask

    // A neighbor stops returning credits. Its packets must be discarded within the watchdog
    // timeout plus 64 cycles, and the other outputs must keep their rate within 5 percent.
    longint unsigned drain_seen;
    longint unsigned drain_checked;
    bit              drain_poll_stop;

    task poll_drain(int unsigned port);
      bit [31:0] count;
      drain_seen = 0;
      drain_checked = cycle;
      while (!drain_poll_stop) begin
        apb_read(port_addr(port, OffCountCause + 4 * CauseDrain), count);
        if (count != 0) begin
          drain_seen = cycle;
          break;
        end
        drain_checked = cycle;
      end
    endtask

    task stuck_traffic(int unsigned cycles, int unsigned stuck, int unsigned load,
                                 bit [63:0] traffic_seed);
      okr_rng saved;
      saved = rng;
      rng   = new(traffic_seed);
      for (int n = 0; n < int'(cycles); n++) begin
        for (int p = 0; p < NumPorts; p++) begin
          // Load is a percentage of flits, and the 1/5/9 mix averages five flits a packet
          if (rx_agents[p].queued() < 4 && rng.below(500) < load) begin
            int unsigned out_port;
            out_port = rng.below(NumPorts);
            send(uniform_packet(p, out_port, mix_length(), out_port == stuck));
          end
        end
        @(posedge clk);
      end
      rng = saved;
    endtask

    task test_stuck_output();
      int unsigned stuck;
      int unsigned timeout;
      int unsigned window;
      int unsigned load;
      longint unsigned base[NumPorts];
      longint unsigned stop_cycle;
      longint unsigned last_credit;
      bit [63:0] traffic_seed;
      int worst;
      build_env(1'b0);
      stuck = rng.below(NumPorts);
      timeout = 256;
      window = 10000;
      load = 40;
      cfg.wdog_timeout[stuck] = timeout;
      reset_router();
      configure_router();
      bring_up();
      clean_test   = 1'b0;
      traffic_seed = rng.next64();
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 1;
      end

      // Fault-free reference window
      stuck_traffic(1000, stuck, load, rng.next64());
      sb.window_on = 1'b1;
      stuck_traffic(window, stuck, load, traffic_seed);
      sb.window_on = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        base[p] = sb.window_out_flits[p];
        sb.window_out_flits[p] = 0;
      end

      // Same traffic with one output stuck
      sb.mark_stuck(stuck);
      tx_agents[stuck].policy = CreditStop;
      stop_cycle = cycle;
      drain_poll_stop = 1'b0;
      fork
        poll_drain(stuck);
      join_none
      sb.window_on = 1'b1;
      stuck_traffic(window, stuck, load, traffic_seed);
      sb.window_on = 1'b0;
      drain_poll_stop = 1'b1;
      wait_cycles(16);
      last_credit = tx_agents[stuck].last_credit[0];
      if (last_credit < stop_cycle - 2) last_credit = stop_cycle;
      metrics.push_back($sformatf(
                        "METRIC %s stuck_output port=%0d timeout=%0d first_drain_after_last_credit=%0d (seen by APB poll, previous poll at %0d) target<=%0d %s",
                        cfg.name(),
                        stuck,
                        timeout,
                        drain_seen - last_credit,
                        drain_checked - last_credit,
                        timeout + 64,
                        choose(
                            drain_seen != 0 && drain_seen - last_credit <= timeout + 64,
                            "met",
                            "MISSED"
                        )
                        ));
      if (drain_seen == 0)
        dv_error($sformatf("port %0d: no drain count after its credits stopped", stuck));
      else if (drain_seen - last_credit > timeout + 64) begin
        dv_error($sformatf(
                 "port %0d: first drain seen %0d cycles after the last credit, limit %0d",
                 stuck,
                 drain_seen - last_credit,
                 timeout + 64
                 ));
      end
      worst = 0;
      for (int p = 0; p < NumPorts; p++) begin
        int change;
        if (p == stuck || base[p] == 0) continue;
        change = int'((longint'(sb.window_out_flits[p]) - longint'(base[p])) * 1000 /
                      longint'(base[p]));
        if (change < 0) change = -change;
        if (change > worst) worst = change;
        if (change > 50) begin
          dv_error($sformatf(
                   "output %0d: %0d flits with port %0d stuck, %0d without",
                   p,
                   sb.window_out_flits[p],
                   stuck,
                   base[p]
                   ));
        end
      end
      metrics.push_back($sformatf(
                        "METRIC %s stuck_output other_outputs_worst_change=%0.1f%% window=%0d target<=5%% %s",
                        cfg.name(),
                        real'(worst) / 10.0,
                        window,
                        choose(
                            worst <= 50, "met", "MISSED"
                        )
                        ));

      // Credits return, drain ends, and whatever is left is delivered
      tx_agents[stuck].policy = CreditImmediate;
      wait_cycles(4000);
      sb.settle_drained();
      drain_and_check();
    endtask

    // Waits until the rx models are idle and no packet has come out for a while.
    task wait_settled();
      int unsigned quiet;
      int unsigned last;
      quiet = 0;
      last  = sb.delivered_pkts;
      for (int n = 0; n < 50000 && quiet < 3000; n++) begin
        bit busy;
        busy = 1'b0;
        for (int p = 0; p < NumPorts; p++) if (!rx_agents[p].idle()) busy = 1'b1;
        if (sb.pending == 0 && !busy) break;
        if (sb.delivered_pkts != last || busy) quiet = 0;
        else quiet++;
        last = sb.delivered_pkts;
        @(posedge clk);
      end
    endtask

    // Waits until every packet is out and every credit is home.
    task wait_quiet();
      int unsigned waited;
      waited = 0;
      while (waited < 50000) begin
        bit busy;
        busy = sb.pending != 0;
        for (int p = 0; p < NumPorts; p++) begin
          if (!rx_agents[p].idle() || !rx_agents[p].credits_home() || !tx_agents[p].credits_home())
            busy = 1'b1;
        end
        if (!busy) break;
        @(posedge clk);
        waited++;
      end
      wait_cycles(16);
    endtask

    // Every log record names a port and a cause that the model counted there.
    task check_log();
      bit [31:0] count;
      bit [31:0] record;
      apb_read(AddrLogCount, count);
      if (count == 0 || count > 16) dv_error($sformatf("LOG_COUNT %0d after faults", count));
      for (int n = 0; n < int'(count); n++) begin
        int unsigned port;
        int unsigned cause;
        apb_read(AddrLogData, record);
        port  = record[29:24];
        cause = record[20:16];
        if (!record[31] || port >= NumPorts || cause == 0 || cause >= NumCauses ||
            sb.expect_counts.cause[port][cause] == 0) begin
          dv_error($sformatf("log record 0x%08h: port %0d cause %0d not expected", record, port, cause
                   ));
        end
      end
    endtask

    // Register reset values and access errors.
    task test_csr();
      bit [31:0] rdata;
      bit error;
      build_env(1'b0);
      reset_router();
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5201, "ID");
      apb_read_expect(AddrTableBank, 32'hFFFF_FFFF, 32'h0, "TABLE_BANK reset");
      apb_read_expect(AddrRouteCtrl, 32'hFFFF_FFFF, 32'h1, "ROUTE_CTRL reset");
      apb_read_expect(AddrCoord, 32'hFFFF_FFFF, 32'h0, "COORD reset");
      apb_read_expect(AddrClosWeights, 32'hFFFF_FFFF, 32'h0101_0101, "CLOS_WEIGHTS reset");
      apb_read_expect(AddrEccInject, 32'hFFFF_FFFF, 32'h0, "ECC_INJECT reset");
      for (int i = 0; i < NumCongThresh; i++) begin
        apb_read_expect(AddrCongThresh + 4 * i, 32'hFFFF_FFFF, 32 * (i + 1), $sformatf(
                          "CONG_THRESH%0d reset", i));
      end
      apb_read_expect(AddrIrqStatus, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS reset");
      apb_read_expect(AddrIrqEnable, 32'hFFFF_FFFF, 32'h0, "IRQ_ENABLE reset");
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h0, "LOG_COUNT reset");
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffCtrl), 32'hFFFF_FFFF, 32'h0000_FF01, $sformatf(
                          "port %0d CTRL reset", p));
        apb_read_expect(port_addr(p, OffDestLimit), 32'hFFFF_FFFF, 32'h000F_FFFF, $sformatf(
                          "port %0d DEST_LIMIT reset", p));
        apb_read_expect(port_addr(p, OffDsCredits), 32'hFFFF_FFFF, 32'h00B8_0009, $sformatf(
                          "port %0d DS_CREDITS reset", p));
        apb_read_expect(port_addr(p, OffWdogTimeout), 32'hFFFF_FFFF, 32'h400, $sformatf(
                          "port %0d WDOG_TIMEOUT reset", p));
        apb_read_expect(port_addr(p, OffOpenTimeout), 32'hFFFF_FFFF, 32'h100, $sformatf(
                          "port %0d OPEN_TIMEOUT reset", p));
        apb_read_expect(port_addr(p, OffLeakTimeout), 32'hFFFF_FFFF, 32'h1000, $sformatf(
                          "port %0d LEAK_TIMEOUT reset", p));
        apb_read_expect(port_addr(p, OffStatus), 32'h0000_FF07, 32'h0, $sformatf(
                          "port %0d STATUS in port reset", p));
        apb_read_expect(port_addr(p, OffBufStatus), 32'h01FF_01FF, 32'h0100_0000, $sformatf(
                          "port %0d BUF_STATUS reset", p));
      end

      // Byte strobes on a read-write register
      apb_access(1'b1, port_addr(0, OffWdogTimeout), 32'h0000_1234, 4'b0001, 3'b001, rdata, error);
      if (error) dv_error("WDOG_TIMEOUT write with one strobe: pslverr");
      apb_read_expect(port_addr(0, OffWdogTimeout), 32'hFFFF_FFFF, 32'h0000_0434,
                        "WDOG_TIMEOUT after a low-byte write");

      // Access errors
      expect_error(1'b1, AddrId, 4'hF, 3'b001, "write to ID");
      expect_error(1'b1, AddrCoord, 4'hF, 3'b000, "unprivileged write");
      expect_error(1'b0, AddrCoord, 4'hF, 3'b001, "read with strobes");
      expect_error(1'b0, 32'h0_0FFC, 4'h0, 3'b001, "unmapped global address");
      if (NumPorts < MaxPorts) begin
        expect_error(1'b0, port_addr(NumPorts, OffCtrl), 4'h0, 3'b001, "port beyond the radix");
      end
      apb_read_expect(AddrCoord, 32'hFFFF_FFFF, 32'h0, "COORD after refused writes");
      clean_test = 1'b1;
      drain_and_check();
    endtask

    task expect_error(bit write, bit [31:0] addr, bit [3:0] strb, bit [2:0] prot,
                                string what);
      bit [31:0] rdata;
      bit error;
      apb_access(write, addr, 32'hFFFF_FFFF, strb, prot, rdata, error);
      if (!error) dv_error($sformatf("%s (0x%05h): no pslverr", what, addr));
    endtask

    // ACCESS ERRORS ON REGISTERS WITH STATE
    task refused(bit write, bit [31:0] addr, bit [31:0] wdata, bit [3:0] strb,
                           bit [2:0] prot, string what);
      bit [31:0] rdata;
      bit error;
      apb_access(write, addr, wdata, strb, prot, rdata, error);
      if (!error) dv_error($sformatf("%s (0x%05h): no pslverr", what, addr));
      if (!write && rdata != 32'h0)
        dv_error($sformatf("%s (0x%05h): refused read returned 0x%08h", what, addr, rdata));
    endtask

    // Writes to every read-only register, unprivileged writes and reads with strobes are refused
    // and change nothing, also where an access has a side effect (pop, clear, W1C, port reset).
    task test_csr_errors();
      int unsigned ports[2];
      bit [31:0] status_mask;
      bit [31:0] entry;
      bit [31:0] record;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;

      // Two bad headers on two ports leave two log records and two counts
      ports = '{0, NumPorts - 1};
      foreach (ports[i]) send(fault_packet(ports[i], FaultHdrCheck));
      wait_quiet();
      wait_cycles(64);
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h2, "LOG_COUNT after two faults");

      // Global read-only registers
      refused(1'b1, AddrId, 32'h0, 4'hF, 3'b001, "write to ID");
      refused(1'b1, AddrBuild, 32'hFFFF_FFFF, 4'hF, 3'b001, "write to BUILD");
      refused(1'b1, AddrLogCount, 32'h0, 4'hF, 3'b001, "write to LOG_COUNT");
      refused(1'b1, AddrLogData, 32'h0, 4'hF, 3'b001, "write to LOG_DATA");
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5201, "ID after a refused write");
      apb_read_expect(AddrBuild, 32'h0000_FF01, {16'h0, 4'(NumCols), 4'(NumRows), 7'h0, Build},
                        "BUILD after a refused write");
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h2, "LOG_COUNT after refused writes");

      // Per-port read-only registers, written with ones so that an alias of CTRL would reset it
      status_mask = 32'h0000_FF07;
      for (int p = 0; p < NumPorts; p++) begin
        refused(1'b1, port_addr(p, OffStatus), 32'hFFFF_FFFF, 4'hF, 3'b001, "write to STATUS");
        refused(1'b1, port_addr(p, OffBufStatus), 32'hFFFF_FFFF, 4'hF, 3'b001, "write to BUF_STATUS");
        refused(1'b1, port_addr(p, OffTxCreditStatus), 32'hFFFF_FFFF, 4'hF, 3'b001,
                "write to TX_CREDIT_STATUS");
      end
      wait_cycles(16);
      for (int p = 0; p < NumPorts; p++) begin
        if (!ready[p] || !link_up[p])
          dv_error($sformatf("port %0d went down after refused writes", p));
        apb_read_expect(port_addr(p, OffStatus), status_mask, 32'h0000_0007, $sformatf(
                          "port %0d STATUS after refused writes", p));
        apb_read_expect(port_addr(p, OffBufStatus), 32'h01FF_01FF, 32'h0100_0000, $sformatf(
                          "port %0d BUF_STATUS after refused writes", p));
        apb_read_expect(port_addr(p, OffTxCreditStatus), 32'h0001_01FF, 32'h0, $sformatf(
                          "port %0d TX_CREDIT_STATUS after refused writes", p));
        apb_read_expect(port_addr(p, OffCtrl), 32'hFFFF_FFFF, {16'h0, cfg.legal_vcs[p], 8'h00},
                          $sformatf("port %0d CTRL after refused writes", p));
      end

      // Unprivileged writes, with and without the other protection bits
      refused(1'b1, port_addr(0, OffCtrl), {16'h0, cfg.legal_vcs[0], 8'h01}, 4'hF, 3'b000,
              "unprivileged port reset");
      refused(1'b1, port_addr(0, OffCountCause + 4 * CauseHdrCheck), 32'h0, 4'hF, 3'b110,
              "unprivileged counter clear");
      refused(1'b1, AddrIrqStatus, 32'hFFFF_FFFF, 4'hF, 3'b010, "unprivileged IRQ_STATUS clear");
      refused(1'b1, AddrIrqEnable, 32'hFFFF_FFFF, 4'hF, 3'b000, "unprivileged IRQ_ENABLE write");
      refused(1'b1, AddrEccInject, 32'h000F_FFFF, 4'hF, 3'b100, "unprivileged ECC_INJECT write");
      refused(1'b1, AddrLogLost, 32'h0, 4'hF, 3'b000, "unprivileged LOG_LOST write");
      refused(1'b1, AddrTermTable, 32'h0, 4'hF, 3'b000, "unprivileged table write");
      refused(1'b1, AddrTableBank, 32'h0, 4'hF, 3'b000, "unprivileged commit");
      wait_cycles(16);
      if (!ready[0] || !link_up[0]) dv_error("port 0 went down after an unprivileged port reset");
      apb_read_expect(port_addr(0, OffCtrl), 32'hFFFF_FFFF, {16'h0, cfg.legal_vcs[0], 8'h00},
                        "port 0 CTRL after an unprivileged write");
      apb_read_expect(port_addr(0, OffCountCause + 4 * CauseHdrCheck), 32'hFFFF_FFFF, 32'h1,
                        "port 0 COUNT_CAUSE[1] after an unprivileged clear");
      apb_read_expect(AddrIrqStatus, 32'hFFFF_FFFF, 32'h1 << CauseHdrCheck,
                        "IRQ_STATUS after an unprivileged clear");
      apb_read_expect(AddrIrqEnable, 32'hFFFF_FFFF, 32'h0,
                        "IRQ_ENABLE after an unprivileged write");
      apb_read_expect(AddrEccInject, 32'hFFFF_FFFF, 32'h0,
                        "ECC_INJECT after an unprivileged write");
      apb_read_expect(AddrTableBank, 32'hFFFF_FFFF, 32'h1,
                        "TABLE_BANK after an unprivileged commit");
      entry = 32'(secded_encode(cfg.term_table[0]));
      apb_read_expect(AddrTermTable, 32'hFFFF_FFFF, entry,
                        "terminal entry 0 after an unprivileged write");
      if (irq) dv_error("irq_o high with IRQ_ENABLE clear");

      // Reads with strobes, including the popping LOG_DATA
      refused(1'b0, AddrId, 32'h0, 4'b1000, 3'b001, "read of ID with a strobe");
      refused(1'b0, AddrLogData, 32'h0, 4'hF, 3'b001, "read of LOG_DATA with strobes");
      refused(1'b0, port_addr(NumPorts - 1, OffCountCause + 4 * CauseHdrCheck), 32'h0, 4'b0001,
              3'b001, "read of a counter with a strobe");
      refused(1'b0, port_addr(0, OffStatus), 32'h0, 4'b0100, 3'b001, "read of STATUS with a strobe");
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h2,
                        "LOG_COUNT after a refused LOG_DATA read");

      // Both records are still there
      for (int n = 0; n < 2; n++) begin
        apb_read(AddrLogData, record);
        if (!record[31] || record[20:16] != CauseHdrCheck ||
            (record[29:24] != ports[0] && record[29:24] != ports[1]))
          dv_error($sformatf("log record 0x%08h after refused accesses", record));
      end
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h0, "LOG_COUNT after two pops");
      drain_and_check();
    endtask

    // SECDED codeword {check[5:0], entry[13:0]} as the specification gives it
    function bit [CodeW-1:0] secded_encode(bit [EntryW-1:0] data);
      bit [13:0] masks [5];
      bit [ 4:0] check;
      masks = '{14'h2D5B, 14'h366D, 14'h078E, 14'h07F0, 14'h3800};
      for (int j = 0; j < 5; j++) check[j] = ^(data & masks[j]);
      return {^{check, data}, check, data};
    endfunction

    // ECC injection at the top: a single-bit error is corrected at every lookup and counted at
    // the input that looked it up, a double-bit error discards the packet.
    task test_ecc_inject();
      int unsigned target;
      int unsigned bit_a;
      int unsigned bit_b;
      bit [31:0] mask;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;

      // Single-bit error in the terminal entry of one port, committed
      target = rng.below(NumPorts);
      bit_a = rng.below(CodeW);
      mask = 32'h1 << bit_a;
      apb_write(AddrEccInject, mask);
      apb_read_expect(AddrEccInject, 32'hFFFF_FFFF, mask, "ECC_INJECT");
      apb_write(AddrTermTable + 4 * target, 32'(cfg.term_table[target]));
      apb_write(AddrEccInject, 32'h0);
      apb_read_expect(AddrTermTable + 4 * target, 32'hFFFF_FFFF, 32'(secded_encode(
                        cfg.term_table[target])) ^ mask,
                        "terminal entry written with a single-bit mask");
      apb_write(AddrTableBank, 32'h0);
      wait_cycles(32);
      for (int n = 0; n < int'(2 * NumPorts); n++) begin
        int unsigned in_port;
        in_port = n % NumPorts;
        sb.expect_counts.add_cause(in_port, CauseTableCorr);
        send_and_wait(uniform_packet(in_port, target, random_length(), 1'b0));
      end
      wait_quiet();
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffCountCause + 4 * CauseTableCorr), 32'hFFFF_FFFF,
                          sb.expect_counts.cause[p][CauseTableCorr], $sformatf(
                          "port %0d COUNT_CAUSE[13] after lookups of a corrected entry", p));
      end

      // Double-bit error in another port's entry, committed to the other bank
      target = (target + 1) % NumPorts;
      bit_a  = rng.below(CodeW);
      bit_b  = (bit_a + 1 + rng.below(CodeW - 1)) % CodeW;
      mask   = (32'h1 << bit_a) | (32'h1 << bit_b);
      apb_write(AddrEccInject, mask);
      apb_write(AddrTermTable + 4 * target, 32'(cfg.term_table[target]));
      apb_write(AddrEccInject, 32'h0);
      apb_read_expect(AddrTermTable + 4 * target, 32'hFFFF_FFFF, 32'(secded_encode(
                        cfg.term_table[target])) ^ mask,
                        "terminal entry written with a double-bit mask");
      apb_write(AddrTableBank, 32'h1);
      wait_cycles(32);
      for (int n = 0; n < int'(2 * NumPorts); n++) begin
        okr_packet pkt;
        pkt = uniform_packet(n % NumPorts, target, random_length(), 1'b0);
        pkt.pred = pred_drop(CauseTableUncorr);
        send(pkt);
        wait_cycles(rng.range(0, 20));
      end
      wait_quiet();
      drain_and_check();
    endtask

    // The interrupt: only an enabled cause raises irq_o, and W1C of its status bit lowers it.
    task watch_irq_low(int unsigned cycles, string what);
      for (int n = 0; n < int'(cycles); n++) begin
        @(negedge clk);
        if (irq) begin
          dv_error($sformatf("irq_o high %s", what));
          break;
        end
      end
    endtask

    task wait_irq(bit level, int unsigned limit, string what);
      int unsigned waited;
      waited = 0;
      @(negedge clk);
      while (irq != level && waited < limit) begin
        @(negedge clk);
        waited++;
      end
      if (irq != level) dv_error($sformatf("irq_o not %0d within %0d cycles %s", level, limit, what));
    endtask

    task test_irq();
      bit [31:0] count;
      bit [31:0] record;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      if (irq) dv_error("irq_o high after bring-up");
      apb_write(AddrIrqEnable, 32'h1 << CauseHdrCheck);

      // A cause that is not enabled sets its status bit only
      send(fault_packet(0, FaultPoison));
      watch_irq_low(300, "after a poisoned packet with only the header-check cause enabled");
      apb_read_expect(AddrIrqStatus, 32'hFFFF_FFFF, 32'h1 << CausePoison,
                        "IRQ_STATUS after a poisoned packet");

      // The enabled cause raises the line, W1C of its bit lowers it
      send(fault_packet(NumPorts - 1, FaultHdrCheck));
      wait_irq(1'b1, 300, "after a header-check fault");
      apb_read_expect(AddrIrqStatus, 32'hFFFF_FFFF,
                        (32'h1 << CausePoison) | (32'h1 << CauseHdrCheck),
                        "IRQ_STATUS after both faults");
      apb_write(AddrIrqStatus, 32'h1 << CauseHdrCheck);
      wait_irq(1'b0, 8, "after W1C of the header-check bit");
      watch_irq_low(50, "with only a disabled cause pending");
      apb_read_expect(AddrIrqStatus, 32'hFFFF_FFFF, 32'h1 << CausePoison,
                        "IRQ_STATUS after W1C of the header-check bit");

      // Enabling a pending cause raises the line, and clearing it lowers it
      apb_write(AddrIrqEnable, (32'h1 << CauseHdrCheck) | (32'h1 << CausePoison));
      wait_irq(1'b1, 8, "after enabling the pending poison cause");
      apb_write(AddrIrqStatus, 32'h1 << CausePoison);
      wait_irq(1'b0, 8, "after W1C of the poison bit");
      apb_read_expect(AddrIrqStatus, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS after both W1C");

      // Empty the log for the clean end checks
      apb_read(AddrLogCount, count);
      for (int n = 0; n < int'(count); n++) apb_read(AddrLogData, record);
      clean_test = 1'b1;
      drain_and_check();
    endtask

    // PORT RESET IN MID-TRAFFIC
    bit traffic_stop;
    bit credit_watch;

    function int unsigned other_port(int unsigned victim);
      int unsigned port;
      port = rng.below(NumPorts - 1);
      return port >= victim ? port + 1 : port;
    endfunction

    task other_traffic(int unsigned victim, bit include_victim);
      while (!traffic_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (p == victim && !include_victim) continue;
          if (rx_agents[p].queued() < 3 && rng.chance(30)) begin
            send(uniform_packet(
                 p, include_victim ? rng.below(NumPorts) : other_port(victim), random_length(), 1'b0
                 ));
          end
        end
        @(posedge clk);
      end
    endtask

    // No credit leaves the port from the end of its session to the next link-up
    task watch_credits(int unsigned victim);
      while (credit_watch) begin
        @(negedge clk);
        if (credit_watch && rx_credit[victim].valid)
          dv_error($sformatf("port %0d returned a credit in port reset", victim));
      end
    endtask

    task test_port_reset();
      int unsigned victim;
      int unsigned waited;
      int unsigned discards;
      int unsigned settled;
      bit [31:0] count;
      okr_packet to_victim[$];
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      victim = rng.below(NumPorts);
      traffic_stop = 1'b0;
      fork
        other_traffic(victim, 1'b0);
      join_none

      // The victim sends to the others, and is frozen with a packet half sent
      for (int n = 0; n < 30; n++) send(uniform_packet(victim, other_port(victim), 9, 1'b0));
      waited = 0;
      while (waited < 3000) begin
        bit midway;
        midway = 1'b0;
        for (int v = 0; v < NumVcs; v++) begin
          if (rx_agents[victim].active[v] != null && rx_agents[victim].position[v] != 0)
            midway = 1'b1;
        end
        if (midway && waited > 200) break;
        @(posedge clk);
        waited++;
      end
      rx_agents[victim].gap_percent = 100;
      wait_cycles(2);

      // Port reset while the link is still up, then the link layer drops the link
      apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h01});
      wait_cycles(6);
      credit_watch = 1'b1;
      fork
        watch_credits(victim);
      join_none
      if (ready[victim]) dv_error($sformatf("port %0d: ready_o high in port reset", victim));
      apb_read_expect(port_addr(victim, OffStatus), 32'h0000_0003, 32'h0, $sformatf(
                        "port %0d STATUS in port reset", victim));
      rx_agents[victim].want_up = 1'b0;
      wait_cycles(8);

      // Packets for the victim's output are discarded whole at its tx
      for (int n = 0; n < 12; n++) begin
        okr_packet pkt;
        pkt = uniform_packet(other_port(victim), victim, random_length(), 1'b0);
        send(pkt);
        to_victim.push_back(pkt);
        wait_cycles(rng.range(0, 12));
      end
      waited = 0;
      count  = 0;
      while (count < 12 && waited < 100) begin
        apb_read(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), count);
        waited++;
      end
      foreach (to_victim[i]) begin
        if (!to_victim[i].sent)
          dv_error($sformatf("packet for the reset port not sent: %s", to_victim[i].describe()));
      end
      settled = sb.settle_port_reset(victim);
      if (count != 12 || settled != 12)
        dv_error($sformatf(
                 "port %0d: %0d packets sent to it in port reset, COUNT_CAUSE[17] %0d, %0d not delivered",
                 victim,
                 12,
                 count,
                 settled
                 ));
      if (ready[victim]) dv_error($sformatf("port %0d: ready_o high in port reset", victim));

      // Release: an APB access and the link in the first cycle after ready_o rises
      rx_agents[victim].gap_percent = 0;
      rx_agents[victim].want_up = 1'b1;
      for (int n = 0; n < 4; n++) send(uniform_packet(victim, other_port(victim), 1, 1'b0));
      apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h00});
      waited = 0;
      @(negedge clk);
      while (!ready[victim] && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!ready[victim]) dv_error($sformatf("port %0d: ready_o not back after port reset", victim));
      credit_watch = 1'b0;
      apb_read_expect(port_addr(victim, OffStatus), 32'h0000_0001, 32'h1, $sformatf(
                        "port %0d STATUS in the first cycle after ready_o rose", victim));
      waited = 0;
      while (!link_up[victim] && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (!link_up[victim]) dv_error($sformatf("port %0d: link not back after port reset", victim));

      // Everything runs again, to and from the victim
      traffic_stop = 1'b1;
      wait_cycles(2);
      traffic_stop = 1'b0;
      fork
        other_traffic(victim, 1'b1);
      join_none
      wait_cycles(1500);
      traffic_stop = 1'b1;
      wait_cycles(2);
      metrics.push_back($sformatf(
                        "METRIC %s port_reset port=%0d tx_port_reset=%0d rx_link_down=%0d",
                        cfg.name(),
                        victim,
                        count,
                        sb.expect_counts.cause[victim][CauseLinkDown]
                        ));
      if (sb.expect_counts.cause[victim][CauseLinkDown] == 0)
        dv_error("no packet was open at the port reset");
      drain_and_check();
    endtask

  endclass

  // MAIN
  okr_router_tests tests;

  initial begin
    // Reset falls after time zero, so that every flop sees its edge whatever its initial value
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "single_1";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    max_cycles = 2_000_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    rng = new(64'(seed));
    dv_salt = 32'(seed) * 32'h9E37_79B9;
    clean_test = 1'b1;
    if (!crc8_self_test()) dv_error("reference CRC-8 fails its check value");
    $display("tb_router: %s%0dx%0d test %s seed %0d", choose(Build == BuildClos, "clos", "df"),
             NumRows, NumCols, test_name, seed);
    tests = new();
    case (test_name)
      "single_1": tests.test_single(1);
      "single_5": tests.test_single(5);
      "single_9": tests.test_single(9);
      "random": tests.test_random();
      "reset": tests.test_reset();
      "latency": tests.test_latency();
      "throughput": tests.test_throughput(1'b0);
      "throughput_1vc": tests.test_throughput(1'b1);
      "csr": tests.test_csr();
      "faults": tests.test_faults();
      "link_down": tests.test_link_down();
      "commit": tests.test_commit();
      "hotspot": tests.test_hotspot();
      "stuck_output": tests.test_stuck_output();
      "csr_errors": tests.test_csr_errors();
      "ecc_inject": tests.test_ecc_inject();
      "irq": tests.test_irq();
      "port_reset": tests.test_port_reset();
      "ready_gate": tests.test_ready_gate();
      default: dv_error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
