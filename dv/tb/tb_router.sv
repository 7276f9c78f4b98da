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

  // This router as a downstream, as the interface notes state it
  localparam int unsigned LoopAfterHeader = 11;
  localparam int unsigned LoopAfterTail = 6;
  localparam int unsigned LoopCycles[MaxPktFlits+1] = '{0, 11, 11, 11, 11, 11, 11, 12, 13, 14};
  localparam int unsigned LoopWait = 7;
  localparam int unsigned LoopGap = 149;
  localparam int unsigned WdogSafe = 150;

  // The neighbor sinks, set so that their zero-load round trip is the router's
  localparam int unsigned NeighborAfterHeader = 10;
  localparam int unsigned NeighborAfterTail = 5;
  localparam int unsigned NeighborRateBound = 10;  // 1.0% of all outputs, two runs of the same streams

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
  logic [NumPorts-1:0] link_cut;  // link_up_i held low a cycle before the link layer drops it
  logic [NumPorts-1:0] link_hold = '0;  // link_up_i held high whatever the link layer does
  logic [NumPorts-1:0] link_up_q;
  bit   [NumPorts-1:0] start_credit_armed = '0;
  link_credit_t        start_credit      [NumPorts];

  // A flit lost inside the link after its sender took the credit. The flit whose data matches
  // never reaches the far end, and the model and the sink learn of it in the cycle it is lost.
  bit   [NumPorts-1:0] lose_rx_armed = '0;
  bit   [NumPorts-1:0] lose_tx_armed = '0;
  bit   [   FlitW-1:0] lose_rx_data  [NumPorts];
  bit   [   FlitW-1:0] lose_tx_data  [NumPorts];
  int unsigned         lose_rx_hits  [NumPorts];
  int unsigned         lose_tx_hits  [NumPorts];
  longint unsigned     lose_cycle    [NumPorts];  // the cycle of the last flit lost either way
  logic [NumPorts-1:0] rx_lost;
  logic [NumPorts-1:0] tx_lost;
  link_flit_t   [NumPorts-1:0] rx_flit_sent;  // from the upstream, before the loss

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    link_flit_t   port_rx_flit;
    link_credit_t port_tx_credit;
    logic         port_link_up;
    link_flit_t   port_tx_seen;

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
        .tx_flit_i  (port_tx_seen),
        .tx_credit_o(port_tx_credit),
        .link_up_i  (link_up[p])
    );

    assign rx_lost[p] = lose_rx_armed[p] && port_rx_flit.valid &&
        port_rx_flit.data == lose_rx_data[p];
    assign tx_lost[p] = lose_tx_armed[p] && tx_flit[p].valid && tx_flit[p].data == lose_tx_data[p];
    assign rx_flit_sent[p] = port_rx_flit;
    assign rx_flit[p] = rx_lost[p] ? '0 : port_rx_flit;
    assign port_tx_seen = tx_lost[p] ? '0 : tx_flit[p];
    assign tx_credit[p] = (start_credit_armed[p] && link_up[p] && !link_up_q[p]) ?
        start_credit[p] : port_tx_credit;
    assign link_up[p] = (port_link_up || link_hold[p]) && !link_cut[p];
  end

  // SESSION-START CREDIT
  // An armed return replaces the sink's output in the first cycle of each session, where the
  // sink, which has not yet seen the link, sends nothing. The sink does not count it.
  always @(posedge clk) link_up_q <= link_up;

  // PIN TRACE
  // Sampled at the clock edge, so each record holds the values of the cycle that ends there.
  // Tests change their drives at the falling edge, and those are recorded in their own cycle.
  typedef struct packed {
    longint unsigned cycle;
    logic            link_up;
    logic            ready;
    link_credit_t    rx_credit;
    link_credit_t    tx_credit;
    logic            rx_valid;
    logic            rx_first;
    logic [VcW-1:0]  rx_vc;
    logic [63:0]     rx_data;
    logic            tx_valid;
    logic [VcW-1:0]  tx_vc;
  } pin_sample_t;

  bit          trace_on = 1'b0;
  pin_sample_t pin_trace[NumPorts][$];

  always @(posedge clk) begin
    if (trace_on) begin
      for (int p = 0; p < NumPorts; p++) begin
        pin_trace[p].push_back({cycle, link_up[p], ready[p], rx_credit[p], tx_credit[p],
                                rx_flit[p].valid, rx_flit[p].first, rx_flit[p].vc,
                                rx_flit[p].data[63:0], tx_flit[p].valid, tx_flit[p].vc});
      end
    end
  end

  // APB ACCESS CYCLES
  // Setup cycle and pready cycle of the last access, taken at the falling edge so that a test
  // finds them as soon as its access returns.
  longint unsigned apb_setup_at;
  longint unsigned apb_done_at;
  localparam int unsigned PortReadLag = 3;  // a per-port read samples this long before pready_o

  always @(negedge clk) begin
    if (psel && !penable) apb_setup_at <= cycle;
    if (psel && penable && pready) apb_done_at <= cycle;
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

  // LINK LOSS
  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rx_lost[p]) begin
        lose_rx_hits[p]++;
        lose_cycle[p] = cycle;
        rx_link_lost(p, rx_flit_sent[p]);
      end
      if (tx_lost[p] && link_up[p]) begin
        lose_tx_hits[p]++;
        lose_cycle[p] = cycle;
        tx_agents[p].link_lost(tx_flit[p]);
      end
    end
  end

  // A tail lost on its way to the rx leaves the packet open there, as a tail the upstream
  // never sent does.
  function automatic void rx_link_lost(int unsigned port, link_flit_t flit);
    int unsigned id;
    id = flit.first ? flit.data[63:32] : flit.data[31:0];
    if (sb == null || !sb.pkts.exists(id)) begin
      dv_error($sformatf("rx %0d: flit of packet %0d lost in the link, which is not a packet in flight",
                         port, id));
      return;
    end
    sb.rx_link_loss(sb.pkts[id], flit.first);
    if (flit.last) begin
      rx_agents[port].tail_missing[flit.vc] = sb.pkts[id];
      rx_agents[port].tail_cycle[flit.vc] = cycle;
    end
  endfunction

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

  // CREDIT LOOP METERS
  // A meter follows one link from its sending side. Every flit waits for a credit on its VC,
  // oldest first, and a VC with flits not yet paid runs a timer that each return on it
  // restarts, as the output watchdog's timer does.
  class okr_loop_meter;
    longint unsigned sent_at    [NumVcs] [$];
    bit              sent_last  [NumVcs] [$];
    longint unsigned sent_header[NumVcs] [$];
    int unsigned     sent_index [NumVcs] [$];
    int unsigned     sent_packet[NumVcs] [$];
    longint unsigned tail_at    [int unsigned];
    int unsigned     packets;
    int unsigned     packet_of  [NumVcs];
    longint unsigned header_at  [NumVcs];
    int unsigned     position   [NumVcs];
    longint unsigned progress   [NumVcs];
    bit              on;
    int unsigned     flit_max;
    int unsigned     flit_min;
    int unsigned     last_max;
    int unsigned     last_min;
    longint unsigned flit_sum;
    longint unsigned flit_count;
    int unsigned     gap_max;
    int unsigned     span_max;  // header to tail of one packet
    int unsigned     late_max;  // return after the zero-load time of the flit
    int unsigned     early_max;  // return before it
    int unsigned     before_tail;  // returns before the tail of their packet was sent
    int unsigned     run;  // consecutive cycles with a return
    int unsigned     run_max;
    int unsigned     count_max;
    bit [NumVcs-1:0] vcs_seen;
    int unsigned     stray;

    function new();
      on = 1'b0;
      stray = 0;
      packets = 0;
      clear_figures();
    endfunction

    function void clear_figures();
      flit_max = 0;
      flit_min = 32'hFFFF_FFFF;
      last_max = 0;
      last_min = 32'hFFFF_FFFF;
      flit_sum = 0;
      flit_count = 0;
      gap_max = 0;
      span_max = 0;
      late_max = 0;
      early_max = 0;
      before_tail = 0;
      run = 0;
      run_max = 0;
      count_max = 0;
      vcs_seen = '0;
    endfunction

    function bit paid();
      for (int v = 0; v < NumVcs; v++) if (sent_at[v].size() != 0) return 1'b0;
      return 1'b1;
    endfunction

    function void sample(longint unsigned cycle, link_flit_t flit, link_credit_t credit);
      if (!on) return;

      // Credit return
      if (credit.valid) begin
        int unsigned vc;
        int unsigned gap;
        vc = credit.vc;
        run++;
        if (run > run_max) run_max = run;
        if (credit.count > count_max) count_max = credit.count;
        if (int'(credit.count) > sent_at[vc].size()) stray++;
        if (sent_at[vc].size() != 0) begin
          gap = int'(cycle - progress[vc]);
          if (gap > gap_max) gap_max = gap;
        end
        progress[vc] = cycle;
        for (int n = 0; n < int'(credit.count) && sent_at[vc].size() != 0; n++) begin
          int unsigned trip;
          bit last;
          trip = int'(cycle - sent_at[vc].pop_front());
          last = sent_last[vc].pop_front();
          late_from(cycle, sent_header[vc].pop_front(), sent_index[vc].pop_front(),
                    sent_packet[vc].pop_front(), last);
          flit_sum += trip;
          flit_count++;
          if (trip > flit_max) flit_max = trip;
          if (trip < flit_min) flit_min = trip;
          if (last && trip > last_max) last_max = trip;
          if (last && trip < last_min) last_min = trip;
        end
      end else begin
        run = 0;
      end

      // Flit sent
      if (flit.valid) begin
        if (flit.first) begin
          header_at[flit.vc] = cycle;
          position[flit.vc] = 0;
          packets++;
          packet_of[flit.vc] = packets;
        end
        if (sent_at[flit.vc].size() == 0) progress[flit.vc] = cycle;
        sent_at[flit.vc].push_back(cycle);
        sent_last[flit.vc].push_back(flit.last);
        sent_header[flit.vc].push_back(header_at[flit.vc]);
        sent_index[flit.vc].push_back(position[flit.vc]);
        sent_packet[flit.vc].push_back(packet_of[flit.vc]);
        position[flit.vc]++;
        if (flit.last) begin
          tail_at[packet_of[flit.vc]] = cycle;
          if (int'(cycle - header_at[flit.vc]) > span_max) span_max = int'(cycle - header_at[flit.vc]);
        end
        vcs_seen[flit.vc] = 1'b1;
      end
    endfunction

    // The zero-load time of a flit's return is that of the router as a downstream, from its
    // header and its tail. A return before the tail is early by at least LoopAfterTail cycles,
    // and is counted apart because its time is not known yet.
    function void late_from(longint unsigned cycle, longint unsigned header, int unsigned index,
                            int unsigned packet, bit last);
      longint unsigned expected;
      if (!tail_at.exists(packet)) begin
        before_tail++;
        return;
      end
      expected = header + LoopAfterHeader;
      if (tail_at[packet] + LoopAfterTail > expected) expected = tail_at[packet] + LoopAfterTail;
      expected += index;
      if (cycle > expected && int'(cycle - expected) > late_max) late_max = int'(cycle - expected);
      if (cycle < expected && int'(expected - cycle) > early_max) early_max = int'(expected - cycle);
      if (last) tail_at.delete(packet);
    endfunction
  endclass

  okr_loop_meter rx_meters[NumPorts];  // this router as the downstream
  okr_loop_meter tx_meters[NumPorts];  // a sink as the downstream

  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rx_meters[p] != null) rx_meters[p].sample(cycle, rx_flit[p], rx_credit[p]);
      if (tx_meters[p] != null) begin
        link_flit_t sent;
        sent = tx_flit[p];
        sent.valid = tx_flit[p].valid && link_up[p];
        tx_meters[p].sample(cycle, sent, tx_credit[p]);
      end
    end
  end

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
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5210, "ID");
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

      // Both advertisements paid: the router's to the upstream, and the sinks' to the router
      waited = 0;
      while (!advertisements_home() && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (!rx_agents[p].credits_home()) begin
          dv_error($sformatf("rx %0d: advertisement not paid %0d cycles after link-up, still held %p",
                             p, waited, rx_agents[p].outstanding));
        end
      end
      wait_cycles(16);
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffStatus), 32'h0000_FF07, 32'h0000_0007, $sformatf(
                          "port %0d STATUS after link-up", p));
      end
    endtask

    function bit advertisements_home();
      for (int p = 0; p < NumPorts; p++) begin
        if (!rx_agents[p].credits_home() || !tx_agents[p].advertisement_paid()) return 1'b0;
      end
      return 1'b1;
    endfunction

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
    int avoid_port = -1;  // no packet may reach this output
    okr_router_cfg avoid_tables;  // tables still to be committed, checked for avoid_port too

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
        if (spare_vc7 && Build == BuildClos && {tclass, mclass} == 3'd7) continue;
        if (no_loopback && pkt.pred.legal[in_port*NumVcs+:NumVcs] != '0) continue;
        if (avoid_port >= 0 && !avoids(pkt, avoid_port)) continue;
        return pkt;
      end
      return null;
    endfunction

    function bit avoids(okr_packet pkt, int unsigned port);
      okr_pred_t next;
      if (pkt.pred.legal[port*NumVcs+:NumVcs] != '0) return 1'b0;
      if (avoid_tables == null) return 1'b1;
      next = avoid_tables.predict(pkt.in_port, pkt.in_vc, pkt.wire_header());
      return next.fate == FateDeliver && next.legal[port*NumVcs+:NumVcs] == '0;
    endfunction

    // Good packets are kept here while watch_good is set, so that a test can follow each to
    // its end.
    bit        watch_good = 1'b0;
    okr_packet good_sent[$];

    function void send(okr_packet pkt);
      sb.commit(pkt);
      rx_agents[pkt.in_port].push(pkt);
      if (watch_good && pkt.fault == FaultNone && pkt.pred.fate == FateDeliver) good_sent.push_back(pkt);
    endfunction

    // A packet sent whatever the credits, none of whose flits is credited
    function void send_uncredited(okr_packet bad);
      bad.ignore_credits = 1'b1;
      bad.uncredited = bad.nflits;
      sb.commit(bad);
      rx_agents[bad.in_port].queue[bad.in_vc].push_front(bad);
    endfunction

    // A good packet may only be lost once a flit of it has reached the pins
    function void check_none_unseen();
      int unsigned shown;
      shown = 0;
      foreach (sb.pkts[id]) begin
        okr_packet pkt;
        pkt = sb.pkts[id];
        if (pkt.pred.fate == FateDeliver && pkt.sent && !pkt.started && shown < 10) begin
          dv_error($sformatf("good packet lost without a flit at the pins (header sent at %0d): %s",
                             pkt.hdr_cycle, pkt.describe()));
          shown++;
        end
      end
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
      report_shown_at_down();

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

    function void report_shown_at_down();
      int unsigned shown[NumPositions];
      int unsigned kept;
      foreach (shown[i]) shown[i] = 0;
      kept = 0;
      for (int p = 0; p < NumPorts; p++) begin
        foreach (shown[i]) shown[i] += tx_agents[p].shown_down[i];
        kept += tx_agents[p].kept_delivered;
      end
      if (shown[PositionFirst] + shown[PositionMiddle] + shown[PositionLast] + shown[PositionSingle] != 0) begin
        metrics.push_back($sformatf("METRIC %s tx_shown_at_down first=%0d middle=%0d last=%0d single=%0d kept_started_again=%0d",
                                    cfg.name(), shown[PositionFirst], shown[PositionMiddle],
                                    shown[PositionLast], shown[PositionSingle], kept));
      end
    endfunction

    task check_counters(int unsigned p, bit report = 1'b1);
      bit [31:0] data;
      okr_expect expected;
      expected = sb.expect_counts;
      for (int c = 1; c < NumCauses; c++) begin
        if (sb.link_downs[p] != 0 && c inside {CauseDrain, CauseTxLinkDown}) continue;
        apb_read_expect(port_addr(p, OffCountCause + 4 * c), 32'hFFFF_FFFF, expected.cause[p][c],
                          $sformatf("port %0d COUNT_CAUSE[%0d] (%s)", p, c, cause_e'(c)));
      end
      if (sb.link_downs[p] != 0) check_lost(p, report);
      apb_read_expect(port_addr(p, OffRxPkts), 32'hFFFF_FFFF, expected.rx_pkts[p], $sformatf(
                        "port %0d RX_PKTS", p));
      apb_read_expect(port_addr(p, OffRxFlits), 32'hFFFF_FFFF, expected.rx_flits[p], $sformatf(
                        "port %0d RX_FLITS", p));
      // TX_PKTS counts packets whose last flit left, so neither a packet that never left
      // nor one cut at the pins has a part in it
      apb_read(port_addr(p, OffTxPkts), data);
      if (data != sb.obs_tx_pkts[p] || data < expected.tx_pkts_min[p] ||
          data > expected.tx_pkts_max[p]) begin
        dv_error($sformatf(
                 "port %0d TX_PKTS %0d: taken by the sink %0d (+%0d cut), model allows %0d..%0d, %0d flits shown at link-downs not taken",
                 p,
                 data,
                 sb.obs_tx_pkts[p],
                 sb.tx_cut_count[p],
                 expected.tx_pkts_min[p],
                 expected.tx_pkts_max[p],
                 tx_agents[p].shown_down_flits
                 ));
      end
      apb_read(port_addr(p, OffTxFlits), data);
      if (data != sb.obs_tx_flits[p] || data < expected.tx_flits_min[p] ||
          data > expected.tx_flits_max[p] + MaxPktFlits * sb.tx_cut_count[p]) begin
        dv_error($sformatf(
                 "port %0d TX_FLITS %0d: taken by the sink %0d, model allows %0d..%0d, %0d flits shown at link-downs not taken",
                 p,
                 data,
                 sb.obs_tx_flits[p],
                 expected.tx_flits_min[p],
                 expected.tx_flits_max[p],
                 tx_agents[p].shown_down_flits
                 ));
      end
    endtask

    // At a port whose link went down, every packet cut at the pins is a tx link-down, and
    // nothing else is. A packet that sent nothing is kept for the next session, so one that
    // never came out was drained by the watchdog, at any of its legal outputs, and the lost
    // packets are checked in total over the ports that went down.

    task check_lost(int unsigned p, bit report);
      bit [31:0] drained;
      bit [31:0] cut;
      apb_read(port_addr(p, OffCountCause + 4 * CauseDrain), drained);
      apb_read(port_addr(p, OffCountCause + 4 * CauseTxLinkDown), cut);
      lost_counted += drained;
      if (report) metrics.push_back($sformatf(
                        "METRIC %s link_down port=%0d downs=%0d cut_at_pins=%0d drain_count=%0d tx_link_down_count=%0d",
                        cfg.name(),
                        p,
                        sb.link_downs[p],
                        sb.expect_counts.cause[p][CauseTxLinkDown],
                        drained,
                        cut
                        ));
      if (cut != sb.expect_counts.cause[p][CauseTxLinkDown]) begin
        dv_error($sformatf(
                 "port %0d: %0d packets cut at the pins, %0d link-downs, but %0d counted as tx link down",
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
              // A sink never stops for two windows in a row, so that no stall reaches the
              // watchdog timeout, which would drain good packets as the specification allows.
              default:
              tx_agents[p].policy = (tx_agents[p].policy == CreditStop) ? CreditImmediate : CreditStop;
            endcase
          end
          next_policy = cycle + rng.range(100, 300);
        end

        if (!inject_step()) break;
        @(posedge clk);
      end

      // A sink left stopped would stall past the watchdog timeout while the inputs drain
      for (int p = 0; p < NumPorts; p++) begin
        if (tx_agents[p].policy == CreditStop) tx_agents[p].policy = CreditImmediate;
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
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5210, "ID in the first cycle after reset");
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

    // PORT RESET AND LINK-DOWN ACROSS A TABLE COMMIT
    // One port is in port reset with its link down while the tables are rewritten and
    // committed, and another port's link falls around the bank switch. Once the packets near
    // the commit are out, every packet, including those of the port that was in reset, must
    // take an output of the new tables.
    bit quiet_port[NumPorts];
    int watched_port = -1;
    okr_router_cfg replaced_tables;
    int unsigned moved_packets;  // from watched_port, with no legal output under replaced_tables

    task commit_traffic(int unsigned load);
      while (!traffic_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (quiet_port[p] || rx_agents[p].queued() >= 3 || !rng.chance(load)) continue;
          begin
            okr_packet pkt;
            okr_pred_t old_route;
            pkt = random_packet(p, random_length());
            if (pkt == null) continue;
            send(pkt);
            if (p != watched_port || replaced_tables == null) continue;
            old_route = replaced_tables.predict(pkt.in_port, pkt.in_vc, pkt.wire_header());
            if ((old_route.legal & pkt.pred.legal) == '0) moved_packets++;
          end
        end
        @(posedge clk);
      end
    endtask

    // A packet still on its way that may take the port, under either set of tables
    function bit pending_at(int unsigned port);
      foreach (sb.pkts[id]) begin
        okr_packet pkt;
        pkt = sb.pkts[id];
        if (pkt.pred.fate != FateDeliver || pkt.done) continue;
        if (pkt.started ? pkt.out_port == port : !avoids(pkt, port)) return 1'b1;
      end
      return 1'b0;
    endfunction

    task test_commit_port_reset();
      int unsigned victim;
      int unsigned downed;
      int unsigned waited;
      int unsigned bank;
      okr_router_cfg previous;
      okr_router_cfg upcoming;
      build_env(1'b1);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      no_ordered = 1'b1;
      victim = rng.below(NumPorts);
      downed = other_port(victim);
      for (int p = 0; p < NumPorts; p++) begin
        quiet_port[p] = 1'b0;
        rx_agents[p].gap_percent = rng.range(0, 10);
        rx_agents[p].max_active = rng.range(1, 3);
        tx_agents[p].policy = CreditDelay;
        tx_agents[p].delay_max = rng.range(0, 20);
      end
      traffic_stop = 1'b0;
      fork
        commit_traffic(60);
      join_none
      wait_cycles(rng.range(300, 800));

      // Nothing more for the victim's output under the present tables or the next, and the
      // victim itself goes quiet
      upcoming = new cfg;
      upcoming.remap_tables(rng);
      avoid_tables = upcoming;
      avoid_port = victim;
      quiet_port[victim] = 1'b1;
      waited = 0;
      while ((pending_at(victim) || !rx_agents[victim].idle() || !rx_agents[victim].credits_home() ||
              !tx_agents[victim].credits_home()) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited == 20000) dv_error($sformatf("port %0d did not go quiet before its port reset", victim));

      // Port reset, then the link layer drops the link
      rx_agents[victim].ready_may_fall = 1'b1;
      apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h01});
      wait_cycles(2);
      rx_agents[victim].want_up = 1'b0;
      wait_cycles(rng.range(4, 40));
      $display("tb_router: cycle %0d port %0d in port reset, commit starts", cycle, victim);

      // Commit, with a link-down at another port close to the bank switch
      previous = new cfg;
      cfg.take_tables(upcoming);
      sb.old_cfg = previous;
      sb.widen_pending();
      write_tables();
      fork
        begin
          wait_cycles(rng.range(0, 40));
          rx_agents[downed].want_up = 1'b0;
          $display("tb_router: cycle %0d link down at port %0d", cycle, downed);
          wait_cycles(rng.range(5, 100));
          rx_agents[downed].want_up = 1'b1;
        end
      join_none
      apb_read(AddrTableBank, bank);
      apb_write(AddrTableBank, 32'(!bank[0]));
      write_tables();
      apb_read_expect(AddrTableBank, 32'h1, 32'(!bank[0]), "TABLE_BANK after the commit");
      check_tables(4);
      commit_mark = sb.next_id - 1;
      $display("tb_router: cycle %0d commit written, packets up to %0d may use either table", cycle,
               commit_mark);

      // The victim comes back and sends again
      wait_cycles(rng.range(0, 200));
      apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h00});
      rx_agents[victim].want_up = 1'b1;
      wait_link(victim, 2000);
      rx_agents[victim].ready_may_fall = 1'b0;
      wait_link(downed, 5000);
      avoid_port = -1;
      avoid_tables = null;
      quiet_port[victim] = 1'b0;

      // Only the new tables once every packet near the commit is out
      waited = 0;
      while (sb.older_pending(commit_mark) && waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      sb.old_cfg = null;
      $display("tb_router: cycle %0d every packet near the commit is out", cycle);
      moved_packets = 0;
      watched_port = victim;
      replaced_tables = previous;
      wait_cycles(3000);
      traffic_stop = 1'b1;
      wait_cycles(2);

      // A good packet may only be lost by being cut at the pins
      wait_settled();
      check_none_unseen();
      sb.settle_lost();
      if (sb.lost_total != 0) dv_error($sformatf("%0d good packets lost", sb.lost_total));
      for (int p = 0; p < NumPorts; p++) sb.link_downs[p] = 0;
      wait_cycles(32);
      drain_and_check();
      metrics.push_back($sformatf(
                        "METRIC %s commit_port_reset victim=%0d link_down_port=%0d cut_at_pins=%0d delivered=%0d victim_packets_off_old_tables=%0d",
                        cfg.name(), victim, downed, total_tx_cut(), sb.delivered_pkts, moved_packets));
    endtask

    // Every other input sends to one output at full load, and each must be served. Each input
    // must get at least half of its fair share of the output. The gap check is a testbench
    // bound, not one of the specification: between two packets of one input, the output
    // carries at most one maximum packet of every (input, VC) pair (gap_bound). It is loose on
    // purpose, and catches an input that stalls rather than a merely uneven share.
    task test_hotspot();
      int unsigned target;
      int unsigned warmup;
      int unsigned window;
      int unsigned senders;
      longint unsigned least;
      longint unsigned most;
      longint unsigned gap_worst;
      longint unsigned gap_bound;
      longint unsigned share_floor;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      target = rng.below(NumPorts);
      senders = NumPorts - 1;
      warmup = 1000;
      window = 4000;
      gap_bound = NumPorts * NumVcs * MaxPktFlits;
      share_floor = window / senders / 2;
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 2;
      end
      for (int n = 0; n < int'(warmup + window); n++) begin
        if (n == int'(warmup)) begin
          sb.window_on = 1'b1;
          for (int p = 0; p < NumPorts; p++) sb.window_last_header[p] = cycle;
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (p == target) continue;
          while (rx_agents[p].queued() < 8) begin
            send(uniform_packet(p, target, mix_length(), 1'b0));
          end
        end
        @(posedge clk);
      end
      sb.window_on = 1'b0;

      // Service by input over the window, with the gap still open at its end
      least = 0;
      most = 0;
      gap_worst = 0;
      for (int p = 0; p < NumPorts; p++) begin
        longint unsigned gap;
        if (p == target) continue;
        gap = sb.window_gap_max[p];
        if (cycle - sb.window_last_header[p] > gap) gap = cycle - sb.window_last_header[p];
        if (gap > gap_worst) gap_worst = gap;
        if (least == 0 || sb.window_in_flits[p] < least) least = sb.window_in_flits[p];
        if (sb.window_in_flits[p] > most) most = sb.window_in_flits[p];
        if (sb.window_in_flits[p] < share_floor) begin
          dv_error($sformatf("input %0d: %0d flits to output %0d in %0d cycles, less than %0d",
                             p, sb.window_in_flits[p], target, window, share_floor));
        end
        if (gap > gap_bound) begin
          dv_error($sformatf("input %0d: %0d cycles without a packet at output %0d, bound %0d",
                             p, gap, target, gap_bound));
        end
      end
      metrics.push_back($sformatf(
                        "METRIC %s hotspot output=%0d accepted=%0.4f per_input_flits_min=%0d max=%0d floor=%0d window=%0d",
                        cfg.name(), target, real'(sb.window_tx_flits) / real'(window), least, most,
                        share_floor, window));
      metrics.push_back($sformatf("METRIC %s hotspot_gap worst=%0d testbench_bound=%0d %s", cfg.name(),
                                  gap_worst, gap_bound, choose(gap_worst <= gap_bound, "met",
                                                               "MISSED")));
      drain_and_check();
    endtask

    // CONVERGING TRAFFIC
    // Every other input sends to one output, with the share and bounds of the interface notes
    // (Sharing an output). A row has one sender fewer when the output sits in it.
    localparam int unsigned ShareSigmas = 4;
    localparam int unsigned LinkTurnCycles = NumVcs;  // dragonfly VCs, or 2 * 4 unit Clos quanta
    localparam int unsigned SwitchGrantBound = (16 + 2 * NumVcs - 1) * NumCols;

    function int unsigned row_senders(int unsigned port, int unsigned target);
      return (port / NumCols == target / NumCols) ? NumCols - 1 : NumCols;
    endfunction

    // Each packet of its row that may reach the output VC first costs at most one packet of
    // every other row there, and each of their flits one turn of the link.
    function longint unsigned stream_bound(int unsigned older, int unsigned senders);
      return longint'(LinkTurnCycles) * MaxPktFlits * NumRows * (older + senders + VcDepth + 2) +
          SwitchGrantBound + LatencyTarget;
    endfunction

    task converge_start();
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 2;
      end
    endtask

    // Packets are counted at their header on the output over the window, after the input
    // buffers have filled and every wait has passed the saturated age.
    task test_converge_share();
      int unsigned target;
      int unsigned warmup;
      int unsigned window;
      longint unsigned total;
      longint unsigned flits;
      real lowest;
      real highest;
      converge_start();
      target = rng.below(NumPorts);
      warmup = 2000;
      window = NumPorts >= 64 ? 20000 : (NumPorts >= 16 ? 36000 : 8000);
      void'($value$plusargs("window=%d", window));
      for (int n = 0; n < int'(warmup + window); n++) begin
        if (n == int'(warmup)) sb.window_on = 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          if (p == target) continue;
          while (rx_agents[p].queued() < 8) send(uniform_packet(p, target, mix_length(), 1'b0));
        end
        @(posedge clk);
      end
      sb.window_on = 1'b0;

      // Each input against its share of the packets
      total = 0;
      flits = 0;
      for (int p = 0; p < NumPorts; p++) begin
        total += sb.window_in_pkts[p];
        flits += sb.window_in_flits[p];
      end
      lowest = 0.0;
      highest = 0.0;
      for (int p = 0; p < NumPorts; p++) begin
        real share;
        real tolerance;
        real ratio;
        if (p == target) continue;
        share = real'(total) / real'(NumRows * row_senders(p, target));
        tolerance = ShareSigmas * $sqrt(share);
        ratio = real'(sb.window_in_pkts[p]) / share;
        if (lowest == 0.0 || ratio < lowest) lowest = ratio;
        if (ratio > highest) highest = ratio;
        metrics.push_back($sformatf(
                          "METRIC %s converge_share input=%0d row_senders=%0d packets=%0d flits=%0d share=%0.1f tolerance=%0.1f %s",
                          cfg.name(), p, row_senders(p, target), sb.window_in_pkts[p],
                          sb.window_in_flits[p], share, tolerance,
                          choose(real'(sb.window_in_pkts[p]) < share - tolerance, "SHORT",
                                 choose(real'(sb.window_in_pkts[p]) > share + tolerance, "OVER",
                                        "met"))));
        if (real'(sb.window_in_pkts[p]) < share - tolerance ||
            real'(sb.window_in_pkts[p]) > share + tolerance) begin
          dv_error($sformatf("input %0d: %0d packets to output %0d in %0d cycles, share %0.1f +/- %0.1f",
                             p, sb.window_in_pkts[p], target, window, share, tolerance));
        end
      end
      metrics.push_back($sformatf(
                        "METRIC %s converge_share output=%0d window=%0d packets=%0d flits_per_cycle=%0.4f least=%0.3f most=%0.3f of share",
                        cfg.name(), target, window, total, real'(flits) / real'(window), lowest,
                        highest));
      drain_and_check();
    endtask

    // A packet of an (input, VC) stream is ready once its tail has arrived and the packet
    // before it in the stream has left, and must leave within stream_bound of the packets of
    // its row and VC that are older than it and still in the router at that time.
    task test_converge_vc();
      int unsigned target;
      int unsigned run;
      okr_packet stream[NumPorts][NumVcs][$];
      int unsigned ready_next[NumPorts][NumVcs];
      int unsigned out_next[NumPorts][NumVcs];
      longint unsigned ready_at[int unsigned];
      int unsigned older_at[int unsigned];
      int unsigned waiting;
      int unsigned violations;
      int unsigned checked;
      longint unsigned worst_wait;
      longint unsigned worst_wait_bound;
      real worst_ratio;
      string worst_what;
      converge_start();
      target = rng.below(NumPorts);
      run = NumPorts >= 16 ? 6000 : 5000;
      void'($value$plusargs("window=%d", run));
      foreach (ready_next[p, v]) begin
        ready_next[p][v] = 0;
        out_next[p][v] = 0;
      end

      waiting = 0;
      for (int n = 0; n < int'(run) + 200000; n++) begin
        if (n < int'(run)) begin
          for (int p = 0; p < NumPorts; p++) begin
            if (p == target) continue;
            while (rx_agents[p].queued() < 8) begin
              okr_packet pkt;
              pkt = uniform_packet(p, target, mix_length(), 1'b0);
              send(pkt);
              stream[p][pkt.in_vc].push_back(pkt);
            end
          end
        end else if (waiting == 0) break;
        @(posedge clk);

        // Readiness of each stream's next packet, with its older packets of the row
        waiting = 0;
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) begin
            while (out_next[p][v] < stream[p][v].size() && stream[p][v][out_next[p][v]].out_cycle != 0)
              out_next[p][v]++;
            waiting += stream[p][v].size() - out_next[p][v];
            while (ready_next[p][v] < stream[p][v].size()) begin
              okr_packet pkt;
              okr_packet previous;
              int unsigned older;
              pkt = stream[p][v][ready_next[p][v]];
              previous = ready_next[p][v] == 0 ? null : stream[p][v][ready_next[p][v]-1];
              if (pkt.tail_cycle == 0 || (previous != null && previous.out_cycle == 0)) break;
              older = 0;
              for (int q = (p / NumCols) * NumCols; q < (p / NumCols + 1) * NumCols; q++) begin
                if (q == p || q == target) continue;
                for (int k = out_next[q][v]; k < stream[q][v].size(); k++) begin
                  if (stream[q][v][k].hdr_cycle != 0 && stream[q][v][k].hdr_cycle < pkt.hdr_cycle &&
                      stream[q][v][k].out_cycle == 0)
                    older++;
                end
              end
              ready_at[pkt.id] = (previous != null && previous.out_cycle > pkt.tail_cycle) ?
                  previous.out_cycle : pkt.tail_cycle;
              older_at[pkt.id] = older;
              ready_next[p][v]++;
            end
          end
        end
      end

      // Every packet against its bound
      violations = 0;
      checked = 0;
      worst_wait = 0;
      worst_wait_bound = 0;
      worst_ratio = 0.0;
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          foreach (stream[p][v][k]) begin
            okr_packet pkt;
            longint unsigned wait_cycles;
            longint unsigned bound;
            pkt = stream[p][v][k];
            if (!ready_at.exists(pkt.id) || pkt.out_cycle == 0) continue;
            wait_cycles = pkt.out_cycle - ready_at[pkt.id];
            bound = stream_bound(older_at[pkt.id], row_senders(p, target));
            checked++;
            if (wait_cycles > worst_wait) begin
              worst_wait = wait_cycles;
              worst_wait_bound = bound;
            end
            if (real'(wait_cycles) / real'(bound) > worst_ratio) begin
              worst_ratio = real'(wait_cycles) / real'(bound);
              worst_what = $sformatf("input %0d vc %0d: %0d cycles with %0d older, bound %0d", p, v,
                                     wait_cycles, older_at[pkt.id], bound);
            end
            if (wait_cycles > bound) begin
              violations++;
              if (violations <= 5) begin
                int unsigned row_ahead;
                int unsigned row_later;
                int unsigned others_ahead;

                // What took its VC at the output while it waited
                row_ahead = 0;
                row_later = 0;
                others_ahead = 0;
                for (int q = 0; q < NumPorts; q++) begin
                  foreach (stream[q][v][j]) begin
                    okr_packet other;
                    other = stream[q][v][j];
                    if (q == p || other.out_cycle <= ready_at[pkt.id] || other.out_cycle >= pkt.out_cycle)
                      continue;
                    if (q / NumCols != p / NumCols) others_ahead++;
                    else begin
                      row_ahead++;
                      if (other.hdr_cycle > pkt.hdr_cycle) row_later++;
                    end
                  end
                end
                dv_error($sformatf("input %0d vc %0d: packet %0d ready at %0d left at %0d, %0d older in its row, bound %0d. Meanwhile its VC took %0d packets of its row (%0d with later headers) and %0d of other rows",
                                   p, v, pkt.id, ready_at[pkt.id], pkt.out_cycle,
                                   older_at[pkt.id], bound, row_ahead, row_later, others_ahead));
              end
            end
          end
        end
      end
      if (checked == 0) dv_error("no packet of any stream was measured");
      if (violations > 5) dv_error($sformatf("%0d packets over their bound", violations));
      metrics.push_back($sformatf(
                        "METRIC %s converge_vc output=%0d packets=%0d over_bound=%0d worst_wait=%0d (bound %0d) worst_of_bound=%0.3f (%s)",
                        cfg.name(), target, checked, violations, worst_wait, worst_wait_bound,
                        worst_ratio, worst_what));
      drain_and_check();
    endtask

    // One input holds the last flit of a packet on VC 0 for a given time after its header, while
    // the other inputs of its row and one input of another row keep the same output and VC
    // busy with 1-flit packets. Only these few contend, so that their packets wait a few hundred
    // cycles: long enough to outrank a wrapped stamp, and short enough that their headers
    // arrive after the held header. Once its tail has arrived, the held packet may be passed
    // by packets of its row whose headers came later only as far as the interface notes allow.
    task test_stamp_wrap();
      int unsigned target;
      int unsigned held_port;
      int unsigned outsider;
      int unsigned senders;
      int unsigned holds[2];
      okr_packet row_pkts[$];
      build_env(1'b0);
      reset_router();
      configure_router();
      for (int p = 0; p < NumPorts; p++) apb_write(port_addr(p, OffOpenTimeout), 32'h0);
      bring_up();
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 1;
      end
      target = rng.below(NumPorts);
      do held_port = rng.below(NumPorts); while (held_port / NumCols == target / NumCols);
      do outsider = rng.below(NumPorts);
      while (outsider / NumCols == held_port / NumCols || outsider == target);
      senders = row_senders(held_port, target);
      holds[0] = 1500;
      holds[1] = 1040;

      foreach (holds[h]) begin
        okr_packet held;
        int unsigned passes;
        int unsigned young_passes;
        int unsigned bound;
        int unsigned row_left;
        longint unsigned row_wait;
        held = null;
        for (int n = 0; held == null || held.out_cycle == 0; n++) begin
          for (int p = 0; p < NumPorts; p++) begin
            if (p == target || p == held_port) continue;
            if (p / NumCols != held_port / NumCols && p != outsider) continue;
            while (rx_agents[p].queued() < 4) begin
              okr_packet pkt;
              pkt = uniform_packet(p, target, 1, 1'b1);
              send(pkt);
              if (p / NumCols == held_port / NumCols) row_pkts.push_back(pkt);
            end
          end
          if (n == 3000) begin
            held = uniform_packet(held_port, target, MaxPktFlits, 1'b1);
            rx_agents[held_port].hold_position[held.in_vc] = held.nflits - 1;
            rx_agents[held_port].hold_cycles[held.in_vc] = holds[h];
            send(held);
          end
          if (n > 3000 + int'(holds[h]) + 50000) begin
            dv_error($sformatf("held packet not delivered: %s", held.describe()));
            break;
          end
          @(posedge clk);
        end
        if (held.out_cycle == 0) break;

        // Passes after the tail by packets whose headers came later
        passes = 0;
        young_passes = 0;
        row_left = 0;
        row_wait = 0;
        foreach (row_pkts[k]) begin
          okr_packet pkt;
          pkt = row_pkts[k];
          if (pkt.out_cycle <= held.tail_cycle || pkt.out_cycle >= held.out_cycle) continue;
          row_left++;
          row_wait += pkt.out_cycle - pkt.hdr_cycle;
          if (pkt.hdr_cycle <= held.hdr_cycle) continue;
          passes++;
          if (pkt.hdr_cycle > held.tail_cycle) young_passes++;
        end
        bound = LatencyTarget + VcDepth + senders;
        metrics.push_back($sformatf(
                          "METRIC %s stamp_wrap input=%0d output=%0d hold=%0d tail_after_header=%0d wait_after_tail=%0d row_wait=%0d passes=%0d after_tail=%0d bound=%0d %s",
                          cfg.name(), held_port, target, holds[h], held.tail_cycle - held.hdr_cycle,
                          held.out_cycle - held.tail_cycle, row_left == 0 ? 0 : row_wait / row_left,
                          passes, young_passes, bound,
                          choose(passes <= bound, "met", "MISSED")));
        if (passes > bound) begin
          dv_error($sformatf("input %0d, tail %0d cycles after the header: passed by %0d later packets of its row (%0d after its tail), bound %0d",
                             held_port, held.tail_cycle - held.hdr_cycle, passes, young_passes,
                             bound));
        end
        row_pkts.delete();
      end

      drain_and_check();
    endtask

    // STUCK OUTPUT
    // The neighbor behind one output stops returning credits (StuckCredits), its link goes down
    // and stays down (StuckLinkDown, DR-5), or it stops and resumes while the output drains
    // (StuckResume, DR-2). Packets for that output must be discarded within the watchdog
    // timeout plus 64 cycles, and in the first two forms the other outputs must keep their
    // rate within 5 percent of a fault-free window with the same traffic. The first discard is
    // seen at irq_o with only the drain cause enabled, so the figure includes the interrupt's
    // own delay. At 40% load the stuck output's packets all take VC 0. At full load they take
    // every VC the build gives them, so the limit is taken per output VC.
    typedef enum int {
      StuckCredits,
      StuckLinkDown,
      StuckResume
    } stuck_mode_e;

    longint unsigned drain_irq_cycle;
    bit              drain_watch_stop;

    task watch_drain_irq();
      drain_irq_cycle = 0;
      while (!drain_watch_stop) begin
        @(negedge clk);
        if (irq) begin
          drain_irq_cycle = cycle;
          break;
        end
      end
    endtask

    // STATUS of the stuck port is read back to back, and the first sample cycle that shows
    // each VC in drain is kept (0 for never).
    longint unsigned vc_drain_seen[NumVcs];
    bit              vc_watch_done;

    task watch_vc_drains(int unsigned port);
      bit [31:0] data;
      vc_watch_done = 1'b0;
      for (int v = 0; v < NumVcs; v++) vc_drain_seen[v] = 0;
      while (!drain_watch_stop) begin
        apb_read(port_addr(port, OffStatus), data);
        for (int v = 0; v < NumVcs; v++) begin
          if (data[8+v] && vc_drain_seen[v] == 0) vc_drain_seen[v] = apb_done_at - PortReadLag;
        end
      end
      vc_watch_done = 1'b1;
    endtask

    // Full-load roles of the dragonfly build. The stuck port is local and every other port in
    // turn global or terminal, so that the packets of global inputs reach the stuck output on
    // levels 1 and 2 as well as 0.
    function void stuck_roles(int unsigned stuck);
      int unsigned others;
      if (Build != BuildDragonfly) return;
      others = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (p == stuck) cfg.role[p] = RoleLocal;
        else begin
          cfg.role[p] = others % 2 == 0 ? RoleGlobal : RoleTerminal;
          others++;
        end
      end
    endfunction

    // A packet on a random input VC that delivers it to the output, or null. A local input is
    // never sent to the local stuck output, which would be a bad turn.
    function okr_packet spread_packet(int unsigned in_port, int unsigned out_port);
      int unsigned len;
      len = mix_length();
      for (int attempt = 0; attempt < 64; attempt++) begin
        int unsigned in_vc;
        okr_packet pkt;
        in_vc = rng.below(NumVcs);
        if (!cfg.in_vc_legal(in_port, in_vc)) continue;
        pkt = vc_packet(in_port, in_vc, out_port, len);
        if (pkt.pred.fate == FateDeliver) return pkt;
      end
      return null;
    endfunction

    // Load is a percentage of flits, and the 1/5/9 mix averages five flits a packet. At full
    // load every input keeps 12 packets queued, each from a stream of its own, so that both
    // windows offer each input the same packets in the same order.
    localparam int unsigned StuckFullQueue = 12;

    task stuck_traffic(int unsigned cycles, int unsigned stuck, int unsigned load,
                       bit [63:0] traffic_seed, bit skip_stuck_input, bit full_load = 1'b0);
      okr_rng saved;
      okr_rng streams[NumPorts];
      saved = rng;
      rng   = new(traffic_seed);
      for (int p = 0; p < NumPorts; p++) streams[p] = new(traffic_seed ^ (64'(p + 1) << 40));
      for (int n = 0; n < int'(cycles); n++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (full_load) begin
            if (skip_stuck_input && p == stuck) continue;
            rng = streams[p];
            while (rx_agents[p].queued() < StuckFullQueue) begin
              int unsigned out_port;
              okr_packet pkt;
              out_port = rng.below(NumPorts);
              if (Build == BuildDragonfly && p == stuck && out_port == stuck) continue;
              pkt = spread_packet(p, out_port);
              if (pkt == null) begin
                dv_error($sformatf("testbench: no input VC of port %0d delivers to output %0d", p,
                                   out_port));
                break;
              end
              send(pkt);
              if (out_port == stuck) stuck_packets.push_back(pkt);
            end
          end else if (rx_agents[p].queued() < 4 && rng.below(500) < load) begin
            int unsigned out_port;
            out_port = rng.below(NumPorts);
            if (skip_stuck_input && p == stuck) continue;
            begin
              okr_packet pkt;
              pkt = uniform_packet(p, out_port, mix_length(), out_port == stuck);
              send(pkt);
              if (out_port == stuck) stuck_packets.push_back(pkt);
            end
          end
        end
        @(posedge clk);
      end
      rng = saved;
    endtask

    okr_packet stuck_packets[$];  // every packet sent to the stuck output

    // Header cycle at the rx pins of the earliest packet for the stuck output on the given
    // output VC that had not reached its tx pins by the given cycle. Zero when there is none.
    function longint unsigned first_waiting_header(int unsigned stuck, int unsigned vc,
                                                   longint unsigned since);
      longint unsigned first;
      first = 0;
      foreach (stuck_packets[i]) begin
        okr_packet pkt;
        pkt = stuck_packets[i];
        if (!pkt.pred.legal[stuck*NumVcs+vc]) continue;
        if (pkt.hdr_cycle == 0 || (pkt.started && pkt.out_cycle <= since)) continue;
        if (first == 0 || pkt.hdr_cycle < first) first = pkt.hdr_cycle;
      end
      return first;
    endfunction

    // Header cycle of the earliest packet that only the stuck output could take, on the given
    // output VC, and that never started, which is the first one that VC's drain discards. Zero
    // when there is none.
    function longint unsigned first_drained_header(int unsigned stuck, int unsigned vc);
      longint unsigned first;
      first = 0;
      foreach (sb.pkts[id]) begin
        okr_packet pkt;
        pkt = sb.pkts[id];
        if (pkt.pred.fate != FateDeliver || !pkt.may_drain || pkt.started || pkt.done ||
            pkt.hdr_cycle == 0 || !pkt.pred.legal[stuck*NumVcs+vc])
          continue;
        if (first == 0 || pkt.hdr_cycle < first) first = pkt.hdr_cycle;
      end
      return first;
    endfunction

    task test_stuck_output(stuck_mode_e mode, bit full_load = 1'b0);
      int unsigned stuck;
      int unsigned timeout;
      int unsigned window;
      int unsigned load;
      longint unsigned base[NumPorts];
      longint unsigned stop_cycle;
      longint unsigned last_credit;
      longint unsigned resume_cycle;
      longint unsigned vc_last[NumVcs];  // last return on each VC, before any resume
      int              vc_unpaid[NumVcs];  // flits the sink held after it
      longint unsigned vc_next[NumVcs];  // first flit taken after it
      bit [NumVcs-1:0] stuck_vcs;
      longint unsigned vc_start[NumVcs];  // where each VC's timer can start, 0 for never
      longint unsigned timer_start;
      longint unsigned first_header;
      longint unsigned limit_cycle;
      bit [63:0] traffic_seed;
      bit skip_input;
      int worst;
      bit [63:0] start_state;
      string first_drain;

      // At 40% load the reference is the window before the fault, with the same traffic. At
      // full load the outputs are saturated and two windows of the same traffic differ by up
      // to about 5% at radix 4, so the whole run is first made from reset without the fault,
      // and its second window is the reference. Both runs start from the same random state.
      start_state = rng.state;
      for (int pass = full_load ? 0 : 1; pass < 2; pass++) begin
        rng.state = start_state;
        stuck_packets.delete();
        build_env(1'b0);
        stuck = rng.below(NumPorts);
        timeout = 256;
        window = 10000;
        load = full_load ? 100 : 40;
        skip_input = mode == StuckLinkDown;
        cfg.wdog_timeout[stuck] = timeout;
        if (full_load) stuck_roles(stuck);
        reset_router();
        configure_router();
        bring_up();
        clean_test   = 1'b0;
        traffic_seed = rng.next64();
        for (int p = 0; p < NumPorts; p++) begin
          rx_agents[p].gap_percent = 0;
          rx_agents[p].max_active  = 1;
        end
        apb_write(AddrIrqEnable, 32'h1 << CauseDrain);

        // Fault-free window
        stuck_traffic(1000, stuck, load, rng.next64(), skip_input, full_load);
        sb.window_on = 1'b1;
        stuck_traffic(window, stuck, load, traffic_seed, skip_input, full_load);
        sb.window_on = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          if (!full_load) base[p] = sb.window_out_flits[p];
          sb.window_out_flits[p] = 0;
        end
        if (irq) dv_error("irq_o high before any output was stuck");

        // The second window of the reference run
        if (pass == 0) begin
          sb.window_on = 1'b1;
          stuck_traffic(window, stuck, load, traffic_seed, skip_input, full_load);
          sb.window_on = 1'b0;
          for (int p = 0; p < NumPorts; p++) begin
            base[p] = sb.window_out_flits[p];
            sb.window_out_flits[p] = 0;
          end
        end
      end

      // Same traffic with the fault
      sb.mark_stuck(stuck);
      if (mode == StuckLinkDown) rx_agents[stuck].want_up = 1'b0;
      else tx_agents[stuck].policy = CreditStop;
      stop_cycle = cycle;
      drain_watch_stop = 1'b0;
      resume_cycle = 0;
      for (int v = 0; v < NumVcs; v++) begin
        vc_last[v] = 0;
        vc_unpaid[v] = 0;
        vc_next[v] = 0;
      end
      vc_watch_done = 1'b1;
      fork
        watch_drain_irq();
      join_none
      if (full_load) begin
        vc_watch_done = 1'b0;
        fork
          watch_vc_drains(stuck);
        join_none
      end
      sb.window_on = 1'b1;
      if (mode == StuckResume) begin
        // Credits return a few cycles into the drain, with 9-flit packets in the mix
        fork
          begin
            while (drain_irq_cycle == 0 && cycle < stop_cycle + 4 * timeout) @(posedge clk);
            wait_cycles(rng.range(1, 24));
            for (int v = 0; v < NumVcs; v++) begin
              vc_last[v] = tx_agents[stuck].last_credit[v];
              vc_unpaid[v] = tx_agents[stuck].unpaid_after_credit[v];
              vc_next[v] = tx_agents[stuck].flit_after_credit[v];
            end
            tx_agents[stuck].policy = CreditImmediate;
            resume_cycle = cycle;
          end
        join_none
      end
      stuck_traffic(window, stuck, load, traffic_seed, skip_input, full_load);
      sb.window_on = 1'b0;
      drain_watch_stop = 1'b1;
      wait_cycles(16);
      wait (vc_watch_done);
      if (mode != StuckResume) begin
        for (int v = 0; v < NumVcs; v++) begin
          vc_last[v] = tx_agents[stuck].last_credit[v];
          vc_unpaid[v] = tx_agents[stuck].unpaid_after_credit[v];
          vc_next[v] = tx_agents[stuck].flit_after_credit[v];
        end
      end
      last_credit = 0;
      for (int v = 0; v < NumVcs; v++) if (vc_last[v] > last_credit) last_credit = vc_last[v];
      if (last_credit < stop_cycle - 2) last_credit = stop_cycle;
      stuck_vcs = '0;
      foreach (stuck_packets[i]) stuck_vcs |= stuck_packets[i].pred.legal[stuck*NumVcs+:NumVcs];

      // Each VC's timer runs from its last return only if flits were still unpaid then.
      // Otherwise it starts with the VC's next flit at the pins or with a packet waiting for
      // it, taken here at its header at the rx pins, and no earlier than the port's last
      // return, which restarts a VC with nothing outstanding. A discard needs a packet, so a
      // VC whose first packet to discard arrives after its limit must discard it within 64
      // cycles of its header at the rx pins. The first discard at the port is due by the
      // earliest limit of a VC that has a packet to discard.
      //
      // At full load with the link up, the header is not used. A packet can wait in its input
      // far longer than its latency behind the full load, and in a session a VC with nothing
      // outstanding starts its timer only with its next flit, because any packet fits its
      // unused reserve.
      timer_start = 0;
      first_header = 0;
      limit_cycle = 0;
      for (int v = 0; v < NumVcs; v++) begin
        longint unsigned start;
        longint unsigned header;
        longint unsigned limit;
        vc_start[v] = 0;
        if (!stuck_vcs[v]) continue;
        start = vc_last[v] < stop_cycle - 2 ? stop_cycle : vc_last[v];
        if (vc_unpaid[v] == 0) begin
          longint unsigned waiting_header;
          waiting_header = full_load && mode == StuckCredits ? 0 :
              first_waiting_header(stuck, v, last_credit);
          start = vc_next[v];
          if (waiting_header != 0 && (start == 0 || waiting_header < start)) start = waiting_header;
          if (start != 0) vc_start[v] = start < last_credit ? last_credit : start;
          if (start < last_credit) start = last_credit;
        end else begin
          vc_start[v] = start;
        end
        header = first_drained_header(stuck, v);
        limit = start + timeout + 64;
        if (header != 0 && header + 64 > limit) limit = header + 64;
        if (limit_cycle == 0 || (header != 0 && first_header == 0) ||
            ((header != 0) == (first_header != 0) && limit < limit_cycle)) begin
          timer_start = start;
          first_header = header;
          limit_cycle = limit;
        end
      end
      if (limit_cycle == 0) dv_error($sformatf("testbench: no packet was sent to port %0d", stuck));
      first_drain = drain_irq_cycle == 0 ? "none" : $sformatf("%0d", drain_irq_cycle - last_credit);
      metrics.push_back($sformatf(
                        "METRIC %s %s port=%0d timeout=%0d load=%0d%% stuck_vcs=%0d first_drain_after_last_credit=%0s (seen at irq_o) timer_start_after_last_credit=%0d first_discarded_header_after_last_credit=%0d target<=%0d %s",
                        cfg.name(), test_name, stuck, timeout, load, $countones(stuck_vcs),
                        first_drain, timer_start - last_credit,
                        longint'(first_header) - longint'(last_credit), limit_cycle - last_credit,
                        choose(drain_irq_cycle != 0 && drain_irq_cycle <= limit_cycle, "met",
                               "MISSED")));
      if (drain_irq_cycle == 0) begin
        dv_error($sformatf("port %0d: no drain seen at irq_o after its credits stopped", stuck));
      end else if (drain_irq_cycle > limit_cycle) begin
        dv_error($sformatf("port %0d: first drain seen %0d cycles after the last credit, limit %0d",
                           stuck, drain_irq_cycle - last_credit, limit_cycle - last_credit));
      end

      // Drain of each VC at full load, seen in STATUS. With the link up, each VC whose timer
      // can start must be in drain by the same limit, and no other VC may drain. With the link
      // down a VC can wait behind a packet kept by another VC, so the figures are only reported.
      if (full_load) begin
        string figures;
        int unsigned late_vcs;
        figures = "";
        late_vcs = 0;
        for (int v = 0; v < NumVcs; v++) begin
          bit late;
          if (vc_start[v] == 0 && vc_drain_seen[v] == 0) continue;
          late = vc_start[v] == 0 || vc_drain_seen[v] == 0 ||
              vc_drain_seen[v] > vc_start[v] + timeout + 64;
          figures = {figures, $sformatf(" vc%0d=%0s/%0s", v,
                                        choose(vc_start[v] == 0, "none", $sformatf("%0d", longint'(vc_start[v]) - longint'(last_credit))),
                                        choose(vc_drain_seen[v] == 0, "none", $sformatf("%0d", longint'(vc_drain_seen[v]) - longint'(last_credit))))};
          if (late) late_vcs++;
          if (mode == StuckCredits && late) begin
            if (vc_start[v] == 0) begin
              dv_error($sformatf("port %0d vc %0d: in drain %0d cycles after the last credit, with no timer running",
                                 stuck, v, vc_drain_seen[v] - last_credit));
            end else begin
              dv_error($sformatf("port %0d vc %0d: timer from %0d cycles after the last credit, drain %0s, limit %0d",
                                 stuck, v, vc_start[v] - last_credit,
                                 choose(vc_drain_seen[v] == 0, "never seen",
                                        $sformatf("seen at %0d", vc_drain_seen[v] - last_credit)),
                                 vc_start[v] + timeout + 64 - last_credit));
            end
          end
        end
        metrics.push_back($sformatf(
                          "METRIC %s %s vc_timer_start/drain_seen_after_last_credit:%s limit=timer+%0d %s",
                          cfg.name(), test_name, figures, timeout + 64,
                          choose(mode != StuckCredits, "reported", choose(late_vcs == 0, "met", "MISSED"))));
      end

      // Rate of the other outputs
      if (mode != StuckResume) begin
        worst = 0;
        for (int p = 0; p < NumPorts; p++) begin
          int change;
          if (p == stuck || base[p] == 0) continue;
          change = int'((longint'(sb.window_out_flits[p]) - longint'(base[p])) * 1000 /
                        longint'(base[p]));
          if (change < 0) change = -change;
          if (change > worst) worst = change;
          if (change > 50) begin
            dv_error($sformatf("output %0d: %0d flits with port %0d stuck, %0d without", p,
                               sb.window_out_flits[p], stuck, base[p]));
          end
        end
        metrics.push_back($sformatf(
                          "METRIC %s %s other_outputs_worst_change=%0.1f%% window=%0d load=%0d%% target<=5%% %s",
                          cfg.name(), test_name, real'(worst) / 10.0, window, load,
                          choose(worst <= 50, "met", "MISSED")));
      end else begin
        if (resume_cycle == 0) dv_error("the neighbor never resumed");
        metrics.push_back($sformatf("METRIC %s %s resumed_after_first_drain=%0d", cfg.name(),
                                    test_name, resume_cycle - drain_irq_cycle));
      end

      // The neighbor is back, drain ends, and whatever is left is delivered
      if (mode == StuckLinkDown) begin
        rx_agents[stuck].want_up = 1'b1;
        wait_link(stuck, 5000);
      end
      tx_agents[stuck].policy = CreditImmediate;
      wait_cycles(4000);
      sb.settle_drained();

      // Every loss at the stuck port is known here, cut at the pins or drained, so its counters
      // are checked exactly rather than with the allowance for link-down losses.
      sb.link_downs[stuck] = 0;
      apb_write(AddrIrqEnable, 32'h0);
      drain_and_check();
    endtask

    // STUCK OUTPUT WITH LINK FLAPS
    // An output whose neighbor returns no credits drains while its link goes down and comes
    // back several times, and another port's link flaps too. The neighbor pays no advertisement
    // either, so after each link-up nothing may start at the stuck output and its VC drains
    // again. Once the neighbor resumes, every packet for another output must have been
    // delivered, and each packet for the stuck output delivered, cut at the pins or drained.
    task flap_traffic(int unsigned stuck, int unsigned load, bit [63:0] traffic_seed);
      okr_rng traffic_rng;
      traffic_rng = new(traffic_seed);
      while (!traffic_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          int unsigned out_port;
          int unsigned len;
          if (rx_agents[p].queued() >= 4 || traffic_rng.below(500) >= load) continue;
          out_port = traffic_rng.below(NumPorts);
          len = traffic_rng.below(3) == 0 ? 1 : (traffic_rng.chance(50) ? 5 : 9);
          send(uniform_packet(p, out_port, len, out_port == stuck));
        end
        @(posedge clk);
      end
    endtask

    task flap_link(int unsigned port);
      rx_agents[port].want_up = 1'b0;
      $display("tb_router: cycle %0d link down at port %0d", cycle, port);
      wait_cycles(rng.range(10, 90));
      rx_agents[port].want_up = 1'b1;
      wait_link(port, 100);
      $display("tb_router: cycle %0d link up at port %0d", cycle, port);
    endtask

    task test_stuck_flap();
      int unsigned stuck;
      int unsigned other;
      int unsigned flaps;
      bit [31:0] drained;
      build_env(1'b0);
      stuck = rng.below(NumPorts);
      other = other_port(stuck);
      cfg.wdog_timeout[stuck] = 256;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active = 1;
      end
      traffic_stop = 1'b0;
      fork
        flap_traffic(stuck, 40, rng.next64());
      join_none
      wait_cycles(1000);

      // The neighbor stops, and the links flap before, in and after the drains
      sb.mark_stuck(stuck);
      tx_agents[stuck].policy = CreditStop;
      flaps = rng.range(3, 5);
      for (int round = 0; round < int'(flaps); round++) begin
        wait_cycles(rng.range(50, 700));
        flap_link(stuck);
        if (round == 1) flap_link(other);
      end
      wait_cycles(rng.range(400, 1000));
      traffic_stop = 1'b1;
      wait_cycles(2);

      // The neighbor resumes and whatever is left is delivered
      apb_read(port_addr(stuck, OffCountCause + 4 * CauseDrain), drained);
      if (drained == 0) dv_error($sformatf("port %0d: nothing drained while its neighbor was stuck", stuck));
      tx_agents[stuck].policy = CreditImmediate;
      wait_settled();
      wait_cycles(500);
      sb.settle_drained();
      check_none_unseen();
      sb.settle_lost();
      if (sb.lost_total != 0) dv_error($sformatf("%0d good packets lost", sb.lost_total));
      for (int p = 0; p < NumPorts; p++) sb.link_downs[p] = 0;
      wait_cycles(32);
      drain_and_check();
      metrics.push_back($sformatf(
                        "METRIC %s stuck_flap port=%0d flaps=%0d other_port=%0d drained=%0d cut_at_pins=%0d delivered=%0d",
                        cfg.name(), stuck, flaps, other, sb.drained[stuck], total_tx_cut(),
                        sb.delivered_pkts));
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
      if (waited == 50000)
        dv_error($sformatf("router not quiet after 50000 cycles: %0d packets pending", sb.pending));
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
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5210, "ID");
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
      apb_read_expect(AddrId, 32'hFFFF_FFFF, 32'h4F4B_5210, "ID after a refused write");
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
      rx_agents[victim].ready_may_fall = 1'b1;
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
      rx_agents[victim].ready_may_fall = 1'b0;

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


    // DIRECTED PACKETS AND WAITS
    // A packet on a chosen input VC to one output of the uniform setup. The header carries
    // the VC's classes, so the output VC follows the input VC where the build allows it.
    function okr_packet vc_packet(int unsigned in_port, int unsigned in_vc, int unsigned out_port,
                                  int unsigned len);
      bit mclass;
      bit [1:0] tclass;
      if (Build == BuildClos) {tclass, mclass} = 3'(in_vc);
      else begin
        mclass = in_vc[2];
        tclass = 2'(rng.below(4));
      end
      return sb.create(in_port, in_vc, make_header(cfg.dest_for_port(out_port), mclass, tclass,
                                                   1'b0), len);
    endfunction

    function void shuffle(ref int unsigned values[$]);
      for (int i = values.size() - 1; i > 0; i--) begin
        int unsigned j;
        int unsigned held;
        j = rng.below(i + 1);
        held = values[i];
        values[i] = values[j];
        values[j] = held;
      end
    endfunction

    function int unsigned port_in_other_column(int unsigned port);
      int unsigned choices[$];
      for (int p = 0; p < NumPorts; p++) if (p % NumCols != port % NumCols) choices.push_back(p);
      return choices[rng.below(choices.size())];
    endfunction

    task wait_sent(okr_packet pkt, int unsigned limit, string what);
      int unsigned waited;
      waited = 0;
      while (!pkt.sent && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (!pkt.sent) dv_error($sformatf("%s: not sent in %0d cycles: %s", what, limit, pkt.describe()));
    endtask

    task wait_link(int unsigned port, int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (!link_up[port] && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (!link_up[port]) begin
        dv_error($sformatf("port %0d: link not up %0d cycles after the link layer asked (ready %0d)",
                           port, limit, ready[port]));
      end
    endtask

    // Waits until an input has neither sent a flit nor seen a credit for the given time.
    task wait_input_still(int unsigned port, int unsigned quiet_cycles);
      longint unsigned sent;
      longint unsigned back;
      int unsigned quiet;
      quiet = 0;
      for (int n = 0; n < 50000 && quiet < quiet_cycles; n++) begin
        sent = rx_agents[port].sent_flits;
        back = rx_agents[port].credits_back;
        @(posedge clk);
        if (rx_agents[port].sent_flits == sent && rx_agents[port].credits_back == back) quiet++;
        else quiet = 0;
      end
      if (quiet < quiet_cycles) dv_error($sformatf("input %0d never went still", port));
    endtask

    // Waits until a sink has received nothing for the given time.
    task wait_output_still(int unsigned port, int unsigned quiet_cycles);
      longint unsigned seen;
      int unsigned quiet;
      quiet = 0;
      for (int n = 0; n < 50000 && quiet < quiet_cycles; n++) begin
        seen = tx_agents[port].flits_seen;
        @(posedge clk);
        if (tx_agents[port].flits_seen == seen) quiet++;
        else quiet = 0;
      end
      if (quiet < quiet_cycles) dv_error($sformatf("output %0d never went still", port));
    endtask

    function bit [31:0] buf_status(int unsigned owned);
      return {7'h0, 9'(IbufSlots - owned), 7'h0, 9'(owned)};
    endfunction

    // No traffic went to a port while its link was down, so nothing was lost at a tx
    task check_no_tx_loss();
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffCountCause + 4 * CauseDrain), 32'hFFFF_FFFF, 32'h0,
                        $sformatf("port %0d COUNT_CAUSE[15]", p));
        apb_read_expect(port_addr(p, OffCountCause + 4 * CauseTxLinkDown), 32'hFFFF_FFFF, 32'h0,
                        $sformatf("port %0d COUNT_CAUSE[16]", p));
      end
    endtask

    // TAIL LOST BEFORE LINK-DOWN
    // A packet loses its tail in the link, and the link goes down before the open-packet
    // timeout. The packet is still open when the session ends, so it counts once as link down
    // at its input and never as truncation, and its VC carries a new packet in the next session.
    task test_tail_lost();
      int unsigned rounds;
      int unsigned cut_total;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rounds   = 6;
      cut_total = 0;
      for (int round = 0; round < int'(rounds); round++) begin
        int unsigned victim;
        int unsigned legal[$];
        int unsigned lossy;
        okr_packet cut[$];
        victim = rng.below(NumPorts);
        for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(victim, v)) legal.push_back(v);
        shuffle(legal);
        lossy = 1 + rng.below(legal.size() < 3 ? legal.size() : 3);
        traffic_stop = 1'b0;
        fork
          other_traffic(victim, 1'b0);
        join_none

        // Good packets, then on each lossy VC a packet that loses its tail
        for (int i = 0; i < int'(lossy); i++) begin
          okr_packet pkt;
          for (int n = 0; n < int'(rng.below(3)); n++) begin
            send(vc_packet(victim, legal[i], other_port(victim), random_length()));
          end
          pkt = vc_packet(victim, legal[i], other_port(victim), rng.range(2, MaxPktFlits));
          pkt.fault = FaultTruncation;
          pkt.nflits = pkt.len - 1;
          send(pkt);
          cut.push_back(pkt);
        end
        foreach (cut[i]) wait_sent(cut[i], 3000, "tail-lost packet");

        // Down within the open-packet timeout, so the packets are still open
        wait_cycles(rng.chance(30) ? 0 : rng.range(1, 40));
        rx_agents[victim].want_up = 1'b0;
        cut_total += cut.size();
        $display("tb_router: cycle %0d link down at port %0d with %0d tails lost", cycle, victim,
                 cut.size());
        wait_cycles(rng.range(5, 60));
        rx_agents[victim].want_up = 1'b1;
        wait_link(victim, 3000);
        for (int i = 0; i < int'(lossy); i++) begin
          send_and_wait(vc_packet(victim, legal[i], other_port(victim), random_length()));
        end
        traffic_stop = 1'b1;
        wait_quiet();
      end

      check_no_tx_loss();
      metrics.push_back($sformatf("METRIC %s tail_lost rounds=%0d tails_lost=%0d", cfg.name(),
                                  rounds, cut_total));
      drain_and_check();
    endtask

    // EXCESS CREDIT
    // Returns count credits on a VC of a sink that holds none there, which the output must
    // clip and count once.
    task excess_return(int unsigned port, int unsigned vc, int unsigned count);
      if (tx_agents[port].held[vc] != 0) begin
        dv_error($sformatf("testbench: excess return on port %0d vc %0d, which holds %0d credits",
                           port, vc, tx_agents[port].held[vc]));
      end
      tx_agents[port].excess_count = count;
      tx_agents[port].excess_vc = vc;
      sb.expect_counts.add_cause(port, CauseExcessCredit);
      while (tx_agents[port].excess_vc >= 0) @(posedge clk);
      wait_cycles(2);
    endtask

    // Credit returns for VCs with nothing outstanding are clipped and counted once each, and
    // leave the credit state exact. A stopped sink then fills with exactly the reserve and the
    // shared pool of the VC that it takes, and never one flit more.
    task test_excess_credit();
      int unsigned port;
      int unsigned fill;
      int unsigned idle_vc;
      build_env(1'b0);
      port = rng.below(NumPorts);
      cfg.wdog_timeout[port] = 0;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      fill = VcReserve + SharedSlots;
      idle_vc = 3;  // never an output VC in this test

      // Every VC of an idle port, then random ports and VCs
      for (int v = 0; v < NumVcs; v++) excess_return(port, v, v == 0 ? 15 : rng.range(1, 15));
      for (int n = 0; n < 6; n++) excess_return(rng.below(NumPorts), rng.below(NumVcs), rng.range(1, 15));
      wait_cycles(16);
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffTxCreditStatus), 32'h0001_01FF, 32'h0, $sformatf(
                        "port %0d TX_CREDIT_STATUS after excess returns", p));
        apb_read_expect(port_addr(p, OffCountCause + 4 * CauseExcessCredit), 32'hFFFF_FFFF,
                        sb.expect_counts.cause[p][CauseExcessCredit], $sformatf(
                        "port %0d COUNT_CAUSE[14] after excess returns", p));
      end

      // The sink stops and VC 0 fills it
      tx_agents[port].policy = CreditStop;
      for (int n = 0; n < int'(fill + 64 * NumRows); n++) begin
        send(vc_packet(n % NumPorts, 0, port, 1));
      end
      wait_output_still(port, 300);
      if (tx_agents[port].held[0] != int'(fill)) begin
        dv_error($sformatf("port %0d: stopped sink holds %0d flits of vc 0, expected exactly %0d",
                           port, tx_agents[port].held[0], fill));
      end
      apb_read_expect(port_addr(port, OffTxCreditStatus), 32'h0000_01FF, 32'(fill),
                      "TX_CREDIT_STATUS with the sink full");

      // An excess return on an idle VC must not open the full shared pool
      excess_return(port, idle_vc, 15);
      wait_output_still(port, 200);
      if (tx_agents[port].held[0] != int'(fill)) begin
        dv_error($sformatf("port %0d: sink holds %0d flits of vc 0 after an excess return on vc %0d",
                           port, tx_agents[port].held[0], idle_vc));
      end
      apb_read_expect(port_addr(port, OffTxCreditStatus), 32'h0000_01FF, 32'(fill),
                      "TX_CREDIT_STATUS after an excess return with the sink full");
      metrics.push_back($sformatf("METRIC %s excess_credit port=%0d returns=%0d sink_full=%0d",
                                  cfg.name(), port, tx_agents[port].excess_events,
                                  tx_agents[port].held[0]));

      tx_agents[port].policy = CreditImmediate;
      drain_and_check();
    endtask

    // COMMIT RACING LOOKUPS
    // Every input streams packets to one destination across a commit whose entry names one
    // output in the old bank and another in the new. Each packet must leave at one of the two,
    // and in each input's order no packet goes back to the old output after one took the new,
    // because every lookup samples the bank once, in order. With rewrite set, the entry of the
    // old bank, now the shadow, is written with a third output right after the commit. No
    // packet may take it, because table accesses wait until every lookup of the old bank ends.
    bit          race_stop;
    okr_packet   race_packets[$];

    task race_stream(int unsigned term);
      while (!race_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (rx_agents[p].queued() < 2) begin
            okr_packet pkt;
            pkt = uniform_packet(p, term, rng.chance(70) ? 1 : random_length(), 1'b0);
            send(pkt);
            race_packets.push_back(pkt);
          end
        end
        @(posedge clk);
      end
    endtask

    task test_commit_race(bit rewrite);
      int unsigned bank;
      int unsigned trials;
      int unsigned straddled;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      for (int p = 0; p < NumPorts; p++) rx_agents[p].max_active = 2;
      bank = 1;
      trials = 8;
      straddled = 0;
      for (int trial = 0; trial < int'(trials); trial++) begin
        int unsigned term;
        int unsigned old_port;
        int unsigned new_port;
        int unsigned at_old;
        int unsigned at_new;
        okr_router_cfg previous;
        term = rng.below(NumPorts);
        old_port = cfg.term_table[term][5:0];
        new_port = (old_port + 1 + rng.below(NumPorts - 1)) % NumPorts;
        previous = new cfg;
        cfg.term_table[term] = table_entry(1'b1, 1'b0, 0, new_port);
        apb_write(AddrTermTable + 4 * term, 32'(cfg.term_table[term]));
        sb.old_cfg = previous;

        // Stream across the commit
        race_packets.delete();
        race_stop = 1'b0;
        fork
          race_stream(term);
        join_none
        wait_cycles(rng.range(8, 40));
        bank ^= 1;
        apb_write(AddrTableBank, 32'(bank));
        if (rewrite) begin
          int unsigned third;
          do third = rng.below(NumPorts); while (third == old_port || third == new_port);
          apb_write(AddrTermTable + 4 * term, 32'(table_entry(1'b1, 1'b0, 0, third)));
        end
        wait_cycles(rng.range(40, 100));
        race_stop = 1'b1;
        wait_quiet();
        sb.old_cfg = null;
        apb_write(AddrTermTable + 4 * term, 32'(cfg.term_table[term]));

        // One switch point per input, in the order the headers arrived
        at_old = 0;
        at_new = 0;
        for (int p = 0; p < NumPorts; p++) begin
          okr_packet arrived[$];
          okr_packet first_new;
          foreach (race_packets[i]) begin
            if (race_packets[i].in_port == p && race_packets[i].started) begin
              arrived.push_back(race_packets[i]);
            end
          end
          arrived.sort(x) with (x.hdr_cycle);
          first_new = null;
          foreach (arrived[i]) begin
            if (arrived[i].out_port == new_port) begin
              at_new++;
              if (first_new == null) first_new = arrived[i];
            end else begin
              at_old++;
              if (first_new != null) begin
                dv_error($sformatf("input %0d: packet %0d (header at %0d) took the old route to %0d after packet %0d (header at %0d) took the new route to %0d",
                                   p, arrived[i].id, arrived[i].hdr_cycle, old_port, first_new.id,
                                   first_new.hdr_cycle, new_port));
              end
            end
          end
        end
        if (at_old == 0 || at_new == 0) begin
          dv_error($sformatf("trial %0d: %0d packets took the old route and %0d the new one, so the commit was not raced",
                             trial, at_old, at_new));
        end else straddled++;
        $display("tb_router: cycle %0d commit %0d: entry %0d moved from %0d to %0d, %0d packets before and %0d after",
                 cycle, trial, term, old_port, new_port, at_old, at_new);
      end
      metrics.push_back($sformatf("METRIC %s commit_race rewrite=%0d trials=%0d straddled=%0d",
                                  cfg.name(), rewrite, trials, straddled));
      drain_and_check();
    endtask

    // RESERVATION BOUNDARY
    // One input VC fills the shared pool toward a stopped output and another holds exactly its
    // 9 reserved slots. Packets that then arrive on that VC find no slot: each is an overrun,
    // counted once and never credited, while a third VC carries good packets to an output in
    // another column. Nothing is written for the bad packets, so the buffer stays as it was.
    task test_reservation_boundary();
      int unsigned in_port;
      int unsigned stuck;
      int unsigned good_out;
      int unsigned legal[$];
      int unsigned fill_vc;
      int unsigned edge_vc;
      int unsigned good_vc;
      int unsigned bad_count;
      int unsigned owned;
      build_env(1'b0);
      // Only the input is a local port in the dragonfly build, for its three legal VCs, so both
      // outputs must be other ports
      in_port = rng.below(NumPorts);
      stuck = other_port(in_port);
      do good_out = port_in_other_column(stuck); while (good_out == in_port);
      if (Build == BuildDragonfly) cfg.role[in_port] = RoleLocal;
      cfg.wdog_timeout[stuck] = 0;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rx_agents[in_port].max_active = 2;
      for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(in_port, v)) legal.push_back(v);
      shuffle(legal);
      fill_vc = legal[0];
      edge_vc = legal[1];
      good_vc = legal[2];
      $display("tb_router: input %0d, output %0d stopped, vc %0d fills, vc %0d at its reserve, vc %0d to output %0d",
               in_port, stuck, fill_vc, edge_vc, good_vc, good_out);

      // Shared pool exhausted by one VC
      tx_agents[stuck].policy = CreditStop;
      for (int n = 0; n < 2 * int'(IbufSlots); n++) send(vc_packet(in_port, fill_vc, stuck, 1));
      wait_input_still(in_port, 300);
      if (rx_agents[in_port].outstanding[fill_vc] != int'(VcReserve + SharedSlots)) begin
        dv_error($sformatf("vc %0d holds %0d slots, expected %0d", fill_vc,
                           rx_agents[in_port].outstanding[fill_vc], VcReserve + SharedSlots));
      end

      // Another VC exactly at its reserve
      for (int n = 0; n < 80; n++) send(vc_packet(in_port, edge_vc, stuck, 1));
      wait_input_still(in_port, 300);
      if (rx_agents[in_port].outstanding[edge_vc] != int'(VcReserve) ||
          rx_agents[in_port].queue[edge_vc].size() == 0) begin
        dv_error($sformatf("vc %0d holds %0d slots with %0d packets waiting, expected %0d and some",
                           edge_vc, rx_agents[in_port].outstanding[edge_vc],
                           rx_agents[in_port].queue[edge_vc].size(), VcReserve));
      end
      owned = VcReserve + SharedSlots + VcReserve;
      apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                      "BUF_STATUS at the reservation boundary");

      // Bad packets at the boundary, good packets on a third VC
      for (int n = 0; n < 40; n++) send(vc_packet(in_port, good_vc, good_out, random_length()));
      bad_count = 4;
      for (int n = 0; n < int'(bad_count); n++) begin
        okr_packet bad;
        bad = vc_packet(in_port, edge_vc, n % 2 == 0 ? stuck : good_out,
                        n == 0 ? 1 : (n == 1 ? MaxPktFlits : random_length()));
        bad.fault = FaultOverrun;
        send_uncredited(bad);
        wait_sent(bad, 2000, "overrun packet");
        wait_cycles(rng.range(0, 30));
      end
      wait_input_still(in_port, 300);
      apb_read_expect(port_addr(in_port, OffCountCause + 4 * CauseOverrun), 32'hFFFF_FFFF,
                      32'(bad_count), "COUNT_CAUSE[9] at the reservation boundary");
      apb_read_expect(port_addr(in_port, OffRxFlits), 32'hFFFF_FFFF,
                      32'(rx_agents[in_port].sent_flits), "RX_FLITS at the reservation boundary");
      apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                      "BUF_STATUS after the overruns");
      if (rx_agents[in_port].queue[good_vc].size() != 0 || rx_agents[in_port].active[good_vc] != null)
        dv_error($sformatf("vc %0d: good packets stalled behind the overruns", good_vc));
      metrics.push_back($sformatf("METRIC %s reservation_boundary overruns=%0d owned=%0d",
                                  cfg.name(), bad_count, owned));

      // The output resumes and everything else is delivered
      tx_agents[stuck].policy = CreditImmediate;
      drain_and_check();
    endtask

    // ERROR LOG UNDER A BURST
    // One port receives bad packets back to back, far faster than the log can be read. Every
    // bad packet is counted by its cause, and the records read plus LOG_LOST must equal the
    // bad packets: with the log left alone, while it is read as fast as APB allows, and with
    // every port bursting at once.
    bit          log_reader_stop;
    int unsigned log_popped;
    int unsigned log_by_cause[NumPorts][NumCauses];

    task log_reader();
      bit [31:0] record;
      while (!log_reader_stop) begin
        apb_read(AddrLogData, record);
        if (record[31]) begin
          log_popped++;
          check_record(record);
        end
      end
    endtask

    function void check_record(bit [31:0] record);
      int unsigned port;
      int unsigned cause;
      port  = record[29:24];
      cause = record[20:16];
      if (port >= NumPorts || cause == 0 || cause >= NumCauses) begin
        dv_error($sformatf("log record 0x%08h: no such port or cause", record));
        return;
      end
      log_by_cause[port][cause]++;
      if (log_by_cause[port][cause] > sb.expect_counts.cause[port][cause]) begin
        dv_error($sformatf("log record 0x%08h: more records of cause %0d at port %0d than its %0d packets",
                           record, cause, port, sb.expect_counts.cause[port][cause]));
      end
    endfunction

    task test_log_lost();
      int unsigned port;
      fault_e classes[$];
      bit [31:0] count;
      bit [31:0] lost;
      bit [31:0] record;
      build_env(1'b0);
      for (int p = 0; p < NumPorts; p++) cfg.legal_vcs[p] = 8'h7F;
      cfg.dest_limit_all();
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      port = rng.below(NumPorts);
      for (int p = 0; p < NumPorts; p++) rx_agents[p].max_active = 4;
      classes = '{FaultHdrCheck, FaultPoison, FaultOverlength, FaultBadVc, FaultDestRange};
      foreach (log_by_cause[p, c]) log_by_cause[p][c] = 0;

      for (int phase = 0; phase < 3; phase++) begin
        int unsigned burst;
        burst = 0;
        log_popped = 0;
        log_reader_stop = 1'b0;
        if (phase == 1) begin
          fork
            log_reader();
          join_none
        end

        // The burst, mostly 1-flit packets so that one arrives every cycle
        for (int n = 0; n < (phase == 0 ? 64 : 160); n++) begin
          for (int p = 0; p < NumPorts; p++) begin
            okr_packet pkt;
            if (phase != 2 && p != port) continue;
            pkt = fault_packet(p, classes[rng.below(classes.size())]);
            if (pkt == null) begin
              dv_error("testbench: no bad packet could be made");
              continue;
            end
            if (pkt.fault != FaultOverlength && rng.chance(80)) begin
              pkt.len = 1;
              pkt.nflits = 1;
              pkt.fault_pos = 0;
            end
            send(pkt);
            burst++;
          end
        end
        wait_quiet();
        wait_cycles(64);
        log_reader_stop = 1'b1;
        wait_cycles(64);

        // What is left in the log, then the lost count
        apb_read(AddrLogCount, count);
        for (int n = 0; n < int'(count); n++) begin
          apb_read(AddrLogData, record);
          if (!record[31]) dv_error($sformatf("log record %0d of %0d not valid", n, count));
          else begin
            log_popped++;
            check_record(record);
          end
        end
        apb_read(AddrLogLost, lost);
        metrics.push_back($sformatf(
                          "METRIC %s log_lost phase=%0d bad_packets=%0d records_read=%0d log_lost=%0d %s",
                          cfg.name(), phase, burst, log_popped, lost,
                          choose(log_popped + lost == burst, "met", "MISSED")));
        if (log_popped + lost != burst) begin
          dv_error($sformatf("phase %0d: %0d bad packets, but %0d records read and LOG_LOST %0d",
                             phase, burst, log_popped, lost));
        end
        if (lost != 0) begin
          apb_read(AddrIrqStatus, record);
          if (!record[31]) dv_error("IRQ_STATUS bit 31 clear after lost records");
        end
        apb_write(AddrLogLost, 32'h0);
        apb_read_expect(AddrLogLost, 32'hFFFF_FFFF, 32'h0, "LOG_LOST after a write");
        apb_write(AddrIrqStatus, 32'h8000_0000);
      end
      drain_and_check();
    endtask


    // ADAPTIVE ROUTING AROUND A SLOW GLOBAL PORT
    // Dragonfly only. The terminal ports send every packet to another group, whose table entry
    // names one global port. Every other port is global too, so a Valiant path exists through
    // each of them. The minimal port's neighbor returns credits at a quarter of line rate, and
    // the group's traffic must get at least twice the throughput with adaptive routing on that
    // it gets with adaptivity forced off in ROUTE_CTRL, with the same offered traffic.
    task test_adaptive_detour();
      int unsigned terminals;
      int unsigned minimal;
      bit [9:0] group;
      bit [DestW-1:0] dests[$];
      real rate[2];
      int unsigned warmup;
      int unsigned window;
      bit [63:0] traffic_seed;
      if (Build != BuildDragonfly) begin
        dv_error("adaptive_detour needs the dragonfly build");
        return;
      end
      build_env(1'b0);
      terminals = NumPorts / 2;
      minimal = terminals + rng.below(NumPorts - terminals);
      for (int p = 0; p < NumPorts; p++) cfg.role[p] = p < int'(terminals) ? RoleTerminal : RoleGlobal;
      group = cfg.my_group + 10'(1 + rng.below(1023));
      cfg.group_table[group] = table_entry(1'b1, 1'b0, 0, minimal);
      cfg.group_written[group] = 1'b1;
      for (int n = 0; n < 32; n++) dests.push_back(cfg.make_dest(group, rng.below(16), rng.below(64)));
      cfg.adaptive_en = 1'b0;
      reset_router();
      configure_router();
      bring_up();
      warmup = 1000;
      window = 4000;
      traffic_seed = rng.next64();
      tx_agents[minimal].policy = CreditRate;
      tx_agents[minimal].rate_period = 4;
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 2;
      end

      // Adaptivity off, then on, with the same traffic
      for (int phase = 0; phase < 2; phase++) begin
        okr_rng saved;
        longint unsigned total;
        if (phase == 1) begin
          cfg.adaptive_en = 1'b1;
          apb_write(AddrRouteCtrl, {18'h0, 2'(cfg.clos_level), 4'(cfg.switch_bits),
                                    4'(cfg.term_bits), 3'h0, 1'b1});
        end
        for (int p = 0; p < NumPorts; p++) sb.window_out_flits[p] = 0;
        saved = rng;
        rng = new(traffic_seed);
        for (int n = 0; n < int'(warmup + window); n++) begin
          if (n == int'(warmup)) sb.window_on = 1'b1;
          for (int p = 0; p < int'(terminals); p++) begin
            while (rx_agents[p].queued() < 8) begin
              bit mclass;
              mclass = rng.chance(50);
              send(sb.create(p, {mclass, 2'b00}, make_header(dests[rng.below(dests.size())],
                                                               mclass, 2'(rng.below(4)), 1'b0),
                             mix_length()));
            end
          end
          @(posedge clk);
        end
        sb.window_on = 1'b0;
        rng = saved;
        total = 0;
        for (int p = terminals; p < NumPorts; p++) total += sb.window_out_flits[p];
        rate[phase] = real'(total) / real'(window);
        wait_quiet();
      end
      metrics.push_back($sformatf(
                        "METRIC %s adaptive_detour minimal_port=%0d credit_rate=0.25 adaptive_off=%0.3f adaptive_on=%0.3f ratio=%0.2f target>=2.00 %s",
                        cfg.name(), minimal, rate[0], rate[1],
                        rate[0] > 0.0 ? rate[1] / rate[0] : 0.0,
                        choose(rate[1] >= 2.0 * rate[0] && rate[0] > 0.0, "met", "MISSED")));
      if (rate[0] == 0.0) dv_error("no traffic reached the group with adaptivity off");
      else if (rate[1] < 2.0 * rate[0]) begin
        dv_error($sformatf("group throughput %0.3f flits a cycle with adaptivity on, %0.3f off, target twice",
                           rate[1], rate[0]));
      end
      tx_agents[minimal].policy = CreditImmediate;
      drain_and_check();
    endtask

    // CLOS UP-PORT BALANCE
    // Clos only. Half the ports are down ports that send at full load to destinations above
    // this switch, and the other half are up ports. Each packet draws two up ports and takes
    // the less congested one, so no up port may collect the traffic of the others. We check
    // each up port's share in every 1000-cycle slice against its fair share, within 40 percent
    // either way. The herding that the two draws prevent moves about 500 flits at once to one
    // port, which puts a slice far outside that band, while the random spread of a fair
    // choice stays well inside it at these counts.
    task test_up_balance();
      int unsigned downs;
      int unsigned ups;
      int unsigned slices;
      int unsigned slice;
      int worst;
      longint unsigned total;
      bit [DestW-1:0] dests[$];
      if (Build != BuildClos) begin
        dv_error("up_balance needs the Clos build");
        return;
      end
      build_env(1'b0);
      downs = NumPorts / 2;
      ups = NumPorts - downs;
      for (int p = 0; p < NumPorts; p++) cfg.role[p] = p < int'(downs) ? RoleDown : RoleUp;
      cfg.clos_level = 0;
      for (int n = 0; n < 64; n++) begin
        dests.push_back(cfg.make_dest(cfg.my_group, (cfg.my_switch + 1 + rng.below(15)) % 16,
                                      rng.below(64)));
      end
      reset_router();
      configure_router();
      bring_up();
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = 2;
        tx_agents[p].policy = CreditDelay;
        tx_agents[p].delay_min = 0;
        tx_agents[p].delay_max = rng.range(10, 60);
      end
      slices = 5;
      slice = 1000;
      worst = 0;
      total = 0;
      for (int n = 0; n < int'(1000 + slices * slice); n++) begin
        if (n >= 1000 && (n - 1000) % slice == 0) begin
          if (n > 1000) check_up_slice(downs, ups, (n - 1000) / slice - 1, worst, total);
          for (int p = 0; p < NumPorts; p++) sb.window_out_flits[p] = 0;
          sb.window_on = 1'b1;
        end
        for (int p = 0; p < int'(downs); p++) begin
          while (rx_agents[p].queued() < 8) begin
            bit mclass;
            bit [1:0] tclass;
            mclass = rng.chance(50);
            tclass = 2'(rng.below(4));
            send(sb.create(p, {tclass, mclass}, make_header(dests[rng.below(dests.size())], mclass,
                                                              tclass, 1'b0), mix_length()));
          end
        end
        @(posedge clk);
      end
      check_up_slice(downs, ups, slices - 1, worst, total);
      sb.window_on = 1'b0;
      metrics.push_back($sformatf(
                        "METRIC %s up_balance up_ports=%0d worst_share_deviation=%0d%% bound=40%% up_throughput=%0.3f %s",
                        cfg.name(), ups, worst, real'(total) / real'(slices * slice * ups),
                        choose(worst <= 40, "met", "MISSED")));
      drain_and_check();
    endtask

    function void check_up_slice(int unsigned downs, int unsigned ups, int unsigned index,
                                 inout int worst, inout longint unsigned total);
      longint unsigned sum;
      sum = 0;
      for (int p = downs; p < NumPorts; p++) sum += sb.window_out_flits[p];
      total += sum;
      if (sum == 0) begin
        dv_error($sformatf("slice %0d: nothing left by an up port", index));
        return;
      end
      for (int p = downs; p < NumPorts; p++) begin
        int deviation;
        deviation = int'((longint'(sb.window_out_flits[p]) * ups * 100) / longint'(sum)) - 100;
        if (deviation < 0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
        if (deviation > 40) begin
          dv_error($sformatf("slice %0d: up port %0d carried %0d of %0d flits, fair share %0d",
                             index, p, sb.window_out_flits[p], sum, sum / ups));
        end
      end
    endfunction

    // A BAD NEIGHBOR UNDER FULL LOAD
    // Every port offers full load, and packets are damaged in each fault class of the
    // acceptance test: header check, poison, truncation, overlength, bad VC, unknown
    // destination, excess credit and link-down mid-packet. Each packet made draws one number
    // below fault_rate, and the first eight values pick a class, so each class has a chance of
    // one in fault_rate. The requirement's 500 applies at radix 64. At radix 4 and 16 the runs
    // are short, so fault_rate defaults to 50 there so that every class occurs many times.
    // An excess credit is returned on output VC 7, which no packet uses in this test, so
    // that the sink knows exactly that nothing is outstanding there. A link-down is made at a
    // port with a packet half sent and lasts 5 to 100 cycles. A packet cut at the tx by a
    // link-down is lost as the specification requires and counted as tx link down.
    bit spare_vc7 = 1'b0;  // no packet may leave on output VC 7

    localparam int unsigned BadNeighborClasses = 8;
    localparam int unsigned ClassExcessCredit = 6;
    localparam int unsigned ClassLinkDown = 7;

    // Draws of the last packets can find no packet left to damage or cut
    localparam int unsigned BadNeighborShortfall = 3;

    // DRAWS KEPT UNTIL THEY CAN ACT
    // A draw that cannot act at once stays pending: a packet class whose packet cannot be made
    // at the drawing port is made at the next port that can, an excess credit waits for a sink
    // with none pending and its link up, and a link-down waits for a port with a packet half
    // sent and its link up. Several ports can be down at once, so that link-downs keep the
    // drawn rate at radix 64.
    int unsigned bad_drawn[BadNeighborClasses];
    int unsigned bad_injected[BadNeighborClasses];
    int unsigned bad_pending[BadNeighborClasses];
    int unsigned down_state[NumPorts];  // 0 up, 1 down, 2 coming back up
    longint unsigned down_until[NumPorts];
    int unsigned downs_made[NumPorts];

    function fault_e bad_class_fault(int unsigned index);
      case (index)
        0: return FaultHdrCheck;
        1: return FaultPoison;
        2: return FaultTruncation;
        3: return FaultOverlength;
        4: return FaultBadVc;
        default: return FaultUnknownDest;
      endcase
    endfunction

    function bit half_sent(int unsigned port);
      for (int v = 0; v < NumVcs; v++) begin
        if (rx_agents[port].active[v] != null && rx_agents[port].position[v] != 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A truncated packet is closed by a good packet on its VC
    function void send_bad_packet(int unsigned port, okr_packet pkt);
      send(pkt);
      if (pkt.fault == FaultTruncation) begin
        okr_packet closer;
        for (int attempt = 0; attempt < 50; attempt++) begin
          closer = random_packet(port, random_length());
          if (closer != null && closer.in_vc == pkt.in_vc) break;
          closer = null;
        end
        if (closer != null) send(closer);
      end
    endfunction

    // Makes the next packet of a port: a pending packet fault if one can be made here, or a
    // good packet.
    function void make_bad_neighbor_packet(int unsigned port);
      okr_packet pkt;
      for (int c = 0; c < ClassExcessCredit; c++) begin
        if (bad_pending[c] == 0) continue;
        pkt = fault_packet(port, bad_class_fault(c));
        if (pkt == null) continue;
        bad_pending[c]--;
        bad_injected[c]++;
        send_bad_packet(port, pkt);
        return;
      end
      pkt = random_packet(port, mix_length());
      if (pkt != null) send(pkt);
    endfunction

    function void place_excess_credits();
      int unsigned ports[$];
      if (bad_pending[ClassExcessCredit] == 0) return;
      for (int p = 0; p < NumPorts; p++) begin
        if (tx_agents[p].excess_vc < 0 && tx_agents[p].excess_sent_vc < 0 && link_up[p] &&
            down_state[p] == 0)
          ports.push_back(p);
      end
      shuffle(ports);
      foreach (ports[i]) begin
        if (bad_pending[ClassExcessCredit] == 0) break;
        tx_agents[ports[i]].excess_count = rng.range(1, 15);
        tx_agents[ports[i]].excess_vc = 7;
        sb.expect_counts.add_cause(ports[i], CauseExcessCredit);
        bad_pending[ClassExcessCredit]--;
        bad_injected[ClassExcessCredit]++;
      end
    endfunction

    // A port is not taken down near the open-packet timeout of a truncated packet, where the
    // outcome depends on pipeline delays.
    task step_link_downs();
      int unsigned ports[$];
      for (int p = 0; p < NumPorts; p++) begin
        case (down_state[p])
          1: begin
            if (cycle >= down_until[p]) begin
              rx_agents[p].want_up = 1'b1;
              down_until[p] = cycle + 5000;
              down_state[p] = 2;
            end
          end
          2: begin
            if (link_up[p]) down_state[p] = 0;
            else if (cycle >= down_until[p]) begin
              dv_error($sformatf("port %0d: link not back up 5000 cycles after link-down", p));
              down_state[p] = 0;
            end
          end
          default: begin
            if (link_up[p] && half_sent(p) && !rx_agents[p].open_near_timeout(cycle))
              ports.push_back(p);
          end
        endcase
      end
      shuffle(ports);
      foreach (ports[i]) begin
        if (bad_pending[ClassLinkDown] == 0) break;
        rx_agents[ports[i]].want_up = 1'b0;
        $display("tb_router: cycle %0d link down at port %0d", cycle, ports[i]);
        down_until[ports[i]] = cycle + rng.range(5, 100);
        down_state[ports[i]] = 1;
        downs_made[ports[i]]++;
        bad_pending[ClassLinkDown]--;
        bad_injected[ClassLinkDown]++;
      end
    endtask

    function bit links_settled();
      for (int p = 0; p < NumPorts; p++) if (down_state[p] != 0) return 1'b0;
      return 1'b1;
    endfunction

    // With with_link_down clear, the link-down class is left out and the other seven classes
    // run alone.
    task test_bad_neighbor(bit with_link_down);
      int unsigned per_port;
      int unsigned fault_rate;
      int unsigned made[NumPorts];
      string class_name[BadNeighborClasses];
      bit more;
      int unsigned drained_at_down;
      build_env(1'b1);
      cfg.force_fault_entries(rng);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      spare_vc7 = 1'b1;
      no_loopback = 1'b1;
      per_port = NumPorts >= 64 ? 2000 : (NumPorts >= 16 ? 1000 : 2500);
      fault_rate = NumPorts >= 64 ? 500 : 50;
      void'($value$plusargs("packets=%d", per_port));
      void'($value$plusargs("fault_rate=%d", fault_rate));
      class_name = '{"hdr_check", "poison", "truncation", "overlength", "bad_vc",
                     "unknown_dest", "excess_credit", "link_down"};
      for (int c = 0; c < BadNeighborClasses; c++) begin
        bad_drawn[c] = 0;
        bad_injected[c] = 0;
        bad_pending[c] = 0;
      end
      watch_good = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        made[p] = 0;
        down_state[p] = 0;
        downs_made[p] = 0;
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active = rng.range(1, 4);
        tx_agents[p].policy = rng.chance(50) ? CreditImmediate : CreditDelay;
        tx_agents[p].delay_max = rng.range(0, 30);
      end

      // Traffic until every packet is made and sent, every link is up and every excess
      // credit is placed
      while (1) begin
        more = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          while (made[p] < per_port && rx_agents[p].queued() < 8) begin
            int unsigned draw;
            draw = rng.below(fault_rate);
            made[p]++;
            if (draw < BadNeighborClasses && (draw != ClassLinkDown || with_link_down)) begin
              bad_drawn[draw]++;
              bad_pending[draw]++;
            end
            make_bad_neighbor_packet(p);
          end
          if (made[p] < per_port || !rx_agents[p].idle()) more = 1'b1;
        end
        place_excess_credits();
        step_link_downs();
        if (!more && links_settled() && bad_pending[ClassExcessCredit] == 0) break;
        @(posedge clk);
      end

      // Drain, then the exact end checks over APB. A good packet may only be lost by being cut
      // at the pins of a port whose link went down, so every counter is checked exactly.
      wait_settled();
      check_none_unseen();
      sb.settle_lost();
      drained_at_down = 0;
      for (int p = 0; p < NumPorts; p++) begin
        bit [31:0] drained;
        if (sb.link_downs[p] == 0) continue;
        apb_read(port_addr(p, OffCountCause + 4 * CauseDrain), drained);
        drained_at_down += drained;
      end
      metrics.push_back($sformatf("METRIC %s bad_neighbor good_lost=%0d drained_at_ports_that_went_down=%0d",
                                  cfg.name(), sb.lost_total, drained_at_down));
      if (sb.lost_total != 0) begin
        dv_error($sformatf("%0d good packets lost, %0d drained by the watchdog at ports whose link went down",
                           sb.lost_total, drained_at_down));
      end
      for (int p = 0; p < NumPorts; p++) sb.link_downs[p] = 0;
      wait_cycles(32);
      drain_and_check();
      for (int c = 0; c < BadNeighborClasses; c++) begin
        metrics.push_back($sformatf("METRIC %s bad_neighbor_%s drawn=%0d injected=%0d rate=1/%0d",
                                    cfg.name(), class_name[c], bad_drawn[c], bad_injected[c],
                                    fault_rate));
        if (bad_injected[c] == 0 && (c != ClassLinkDown || with_link_down)) begin
          dv_error($sformatf("fault class %s never occurred", class_name[c]));
        end
        if (bad_injected[c] + BadNeighborShortfall < bad_drawn[c]) begin
          dv_error($sformatf("fault class %s drawn %0d times but injected %0d times",
                             class_name[c], bad_drawn[c], bad_injected[c]));
        end
      end
      metrics.push_back($sformatf("METRIC %s bad_neighbor packets=%0d delivered=%0d lost_at_link_down=%0d",
                                  cfg.name(), sb.next_id - 1, sb.delivered_pkts, sb.lost_total));
      check_good_fates();
    endtask

    // FATE OF EVERY GOOD PACKET
    // A good packet is one sent without a fault and predicted delivered. After drain it must be
    // delivered whole, cut at the tx pins of a port whose link the test took down, or cut at
    // its own input when the test took that link down with the packet half sent. A link-down
    // leaves at most one packet open on each output VC.
    function void check_good_fates();
      int unsigned delivered;
      int unsigned cut_tx;
      int unsigned cut_rx;
      int unsigned other;
      int unsigned cut_tx_at[NumPorts];
      int unsigned downs;
      delivered = 0;
      cut_tx = 0;
      cut_rx = 0;
      other = 0;
      downs = 0;
      for (int p = 0; p < NumPorts; p++) begin
        cut_tx_at[p] = 0;
        downs += downs_made[p];
      end
      foreach (good_sent[i]) begin
        okr_packet pkt;
        pkt = good_sent[i];
        if (pkt.pred.fate == FateDrop && pkt.pred.cause == CauseLinkDown) begin
          cut_rx++;
        end else if (pkt.done && pkt.started && pkt.cut) begin
          cut_tx++;
          cut_tx_at[pkt.out_port]++;
        end else if (pkt.done && pkt.started && !pkt.tx_lost) begin
          delivered++;
        end else begin
          other++;
          if (other <= 10) begin
            dv_error($sformatf("good packet neither delivered nor cut at a link-down (%s, %s): %s",
                               choose(pkt.started, "started", "not started"),
                               choose(pkt.done, "settled", "not settled"), pkt.describe()));
          end
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (cut_tx_at[p] > NumVcs * downs_made[p]) begin
          dv_error($sformatf("port %0d: %0d good packets cut at the tx pins by %0d link-downs",
                             p, cut_tx_at[p], downs_made[p]));
        end
      end
      metrics.push_back($sformatf(
                        "METRIC %s bad_neighbor_good packets=%0d delivered=%0d cut_at_tx_pins=%0d cut_at_input=%0d other_lost=%0d link_downs=%0d",
                        cfg.name(), good_sent.size(), delivered, cut_tx, cut_rx, other, downs));
      if (other != 0) dv_error($sformatf("%0d good packets lost other than by a cut at a link-down", other));
      watch_good = 1'b0;
      good_sent.delete();
    endfunction

    // TAIL IN THE LINK-DOWN CYCLE
    // A packet's tail reaches the pins in the first cycle in which link_up_i is low, so it is
    // outside the session and ignored. The packet is open at the session end and counts once
    // as link down at its input, and its VC carries a new packet in the next session. The
    // link layer drops its own link a cycle later, so link_up_i is held low for that cycle.
    task test_tail_at_down();
      int unsigned rounds;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rounds = 6;
      for (int round = 0; round < int'(rounds); round++) begin
        int unsigned victim;
        int unsigned legal[$];
        int unsigned vc;
        int unsigned waited;
        okr_packet pkt;
        victim = rng.below(NumPorts);
        for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(victim, v)) legal.push_back(v);
        vc = legal[rng.below(legal.size())];
        traffic_stop = 1'b0;
        fork
          other_traffic(victim, 1'b0);
        join_none
        for (int n = 0; n < int'(rng.below(3)); n++) begin
          send(vc_packet(victim, vc, other_port(victim), random_length()));
        end
        pkt = vc_packet(victim, vc, other_port(victim), rng.range(2, MaxPktFlits));
        send(pkt);

        // The tail is on the wire from the edge that set sent
        waited = 0;
        while (!pkt.sent && waited < 3000) begin
          @(negedge clk);
          waited++;
        end
        if (!pkt.sent || !rx_flit[victim].valid || !rx_flit[victim].last ||
            rx_flit[victim].data[31:0] != pkt.id) begin
          dv_error($sformatf("round %0d: tail of packet %0d not seen on the wire", round, pkt.id));
        end
        link_cut[victim] = 1'b1;
        rx_agents[victim].want_up = 1'b0;
        sb.rx_cut(pkt, pkt.nflits - 1);
        @(negedge clk);
        link_cut[victim] = 1'b0;
        $display("tb_router: cycle %0d link down at port %0d with the tail of packet %0d", cycle,
                 victim, pkt.id);

        wait_cycles(rng.range(5, 60));
        rx_agents[victim].want_up = 1'b1;
        wait_link(victim, 3000);
        send_and_wait(vc_packet(victim, vc, other_port(victim), random_length()));
        traffic_stop = 1'b1;
        wait_quiet();
      end
      check_no_tx_loss();
      metrics.push_back($sformatf("METRIC %s tail_at_down rounds=%0d", cfg.name(), rounds));
      drain_and_check();
    endtask

    // TX FLIT AT THE LINK-DOWN
    // link_up_i of one output falls in the very cycle its tx register shows a flit, aimed in
    // each round at one position of the flit in its packet. The flit has not left. A first
    // flit, of a longer packet or of a 1-flit packet, keeps its packet, which must start
    // again whole before any other packet of the next session. A middle or last flit leaves
    // its packet cut, counted once as tx link down. Only the output's own packets go to it,
    // and its input sends nothing, so each round's counter changes are known exactly.
    localparam int unsigned TxDownGiveUp = 4000;  // cycles to find the aimed position

    function okr_packet position_packet(int unsigned victim, position_e aim);
      int unsigned in_port;
      int unsigned in_vc;
      int unsigned len;
      int unsigned legal[$];
      in_port = other_port(victim);
      for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(in_port, v)) legal.push_back(v);
      in_vc = legal[rng.below(legal.size())];
      case (aim)
        PositionSingle: len = rng.chance(50) ? 1 : random_length();
        PositionMiddle: len = rng.range(3, MaxPktFlits);
        default: len = rng.chance(20) ? 1 : rng.range(2, MaxPktFlits);
      endcase
      return vc_packet(in_port, in_vc, victim, len);
    endfunction

    task read_tx_counts(int unsigned port, output bit [31:0] counts[4]);
      apb_read(port_addr(port, OffTxPkts), counts[0]);
      apb_read(port_addr(port, OffTxFlits), counts[1]);
      apb_read(port_addr(port, OffCountCause + 4 * CauseTxLinkDown), counts[2]);
      apb_read(port_addr(port, OffCountCause + 4 * CauseDrain), counts[3]);
    endtask

    task test_tx_down_position();
      int unsigned rounds;
      int unsigned hits[NumPositions];
      int unsigned aimed[NumPositions];
      string position_name[NumPositions];
      position_e plan[$];
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rounds = 3;
      void'($value$plusargs("rounds=%d", rounds));
      position_name = '{"first", "middle", "last", "single"};
      foreach (hits[i]) begin
        hits[i] = 0;
        aimed[i] = 0;
      end
      for (int r = 0; r < int'(rounds); r++) begin
        for (int i = 0; i < NumPositions; i++) plan.push_back(position_e'(i));
      end
      for (int i = plan.size() - 1; i > 0; i--) begin
        int unsigned j;
        position_e held;
        j = rng.below(i + 1);
        held = plan[i];
        plan[i] = plan[j];
        plan[j] = held;
      end
      for (int p = 0; p < NumPorts; p++) begin
        tx_agents[p].policy = rng.chance(50) ? CreditImmediate : CreditDelay;
        tx_agents[p].delay_max = rng.range(0, 12);
        tx_agents[p].kept_strict = 1'b1;
      end

      foreach (plan[round]) begin
        int unsigned victim;
        position_e aim;
        okr_packet to_victim[int unsigned];
        bit [31:0] start_counts[4];
        bit [31:0] end_counts[4];
        longint unsigned obs_pkts;
        longint unsigned obs_flits;
        int unsigned cuts;
        int unsigned shown_before[NumPositions];
        int unsigned kept_before;
        int unsigned waited;
        int unsigned shown_id;
        longint unsigned delta_pkts;
        bit found;
        bit hit;
        link_flit_t flit;
        to_victim.delete();
        aim = plan[round];
        aimed[aim]++;
        victim = rng.below(NumPorts);
        read_tx_counts(victim, start_counts);
        obs_pkts = sb.obs_tx_pkts[victim];
        obs_flits = sb.obs_tx_flits[victim];
        cuts = sb.tx_cut_count[victim];
        shown_before = tx_agents[victim].shown_down;
        kept_before = tx_agents[victim].kept_delivered;
        traffic_stop = 1'b0;
        fork
          other_traffic(victim, 1'b0);
        join_none

        // Packets for the victim until its tx register shows the aimed position
        found = 1'b0;
        waited = 0;
        while (!found && waited < TxDownGiveUp) begin
          int unsigned open_count;
          open_count = 0;
          foreach (to_victim[id]) if (!to_victim[id].done) open_count++;
          if (open_count < 6) begin
            okr_packet pkt;
            pkt = position_packet(victim, aim);
            send(pkt);
            to_victim[pkt.id] = pkt;
          end
          @(negedge clk);
          waited++;
          flit = tx_flit[victim];
          found = flit.valid && link_up[victim] && flit_position(flit) == aim && waited > 8;
        end
        if (!found) begin
          dv_error($sformatf("round %0d: output %0d never showed a %s flit in %0d cycles", round,
                             victim, position_name[aim], TxDownGiveUp));
          traffic_stop = 1'b1;
          wait_quiet();
          continue;
        end

        // link_up_i low from this cycle on, the link layer's own drop a cycle later
        shown_id = flit.first ? flit.data[63:32] : flit.data[31:0];
        link_cut[victim] = 1'b1;
        rx_agents[victim].want_up = 1'b0;
        @(negedge clk);
        link_cut[victim] = 1'b0;
        $display("tb_router: cycle %0d link down at port %0d as it showed the %s flit of packet %0d",
                 cycle, victim, position_name[aim], shown_id);
        if (!to_victim.exists(shown_id)) begin
          dv_error($sformatf("round %0d: output %0d showed a flit of packet %0d, not sent to it",
                             round, victim, shown_id));
        end
        wait_cycles(rng.range(5, 60));
        rx_agents[victim].want_up = 1'b1;
        wait_link(victim, 3000);
        traffic_stop = 1'b1;
        wait_quiet();

        // The flit at the pins as the link fell
        hit = 1'b0;
        for (int i = 0; i < NumPositions; i++) begin
          int unsigned seen;
          seen = tx_agents[victim].shown_down[i] - shown_before[i];
          if (i == aim && seen == 1) hit = 1'b1;
          else if (seen != 0) begin
            dv_error($sformatf("round %0d: aimed at a %s flit, the pins showed %0d %s flits at the link-down",
                               round, position_name[aim], seen, position_name[i]));
          end
        end
        if (hit) hits[aim]++;
        if (hit && tx_agents[victim].last_shown_down != flit) begin
          dv_error($sformatf("round %0d: the flit shown at the link-down changed within its cycle",
                             round));
        end

        // Fate of its packet
        if (to_victim.exists(shown_id)) begin
          okr_packet pkt;
          pkt = to_victim[shown_id];
          if (aim inside {PositionFirst, PositionSingle}) begin
            if (!pkt.done || pkt.cut) begin
              dv_error($sformatf("round %0d: packet whose %s flit was shown at the link-down %s: %s",
                                 round, position_name[aim], choose(pkt.cut, "was cut", "never came"),
                                 pkt.describe()));
            end else if (hit && (tx_agents[victim].kept_valid ||
                                 tx_agents[victim].kept_delivered != kept_before + 1)) begin
              dv_error($sformatf("round %0d: output %0d did not start kept packet %0d again",
                                 round, victim, shown_id));
            end
          end else if (!pkt.cut) begin
            dv_error($sformatf("round %0d: packet whose %s flit was shown at the link-down was not cut: %s",
                               round, position_name[aim], pkt.describe()));
          end
        end

        // Counters of the round, from what the sink took
        read_tx_counts(victim, end_counts);
        obs_pkts = sb.obs_tx_pkts[victim] - obs_pkts;
        obs_flits = sb.obs_tx_flits[victim] - obs_flits;
        cuts = sb.tx_cut_count[victim] - cuts;
        if (end_counts[1] - start_counts[1] != obs_flits) begin
          dv_error($sformatf("round %0d: port %0d TX_FLITS rose by %0d, the sink took %0d flits and ignored %0d shown at the link-down",
                             round, victim, end_counts[1] - start_counts[1], obs_flits, hit ? 1 : 0));
        end
        if (end_counts[2] - start_counts[2] != cuts) begin
          dv_error($sformatf("round %0d: port %0d COUNT_CAUSE[16] rose by %0d, %0d packets cut at the pins",
                             round, victim, end_counts[2] - start_counts[2], cuts));
        end
        if (end_counts[3] != start_counts[3]) begin
          dv_error($sformatf("round %0d: port %0d COUNT_CAUSE[15] rose by %0d", round, victim,
                             end_counts[3] - start_counts[3]));
        end

        // TX_PKTS counts a packet at its last flit, so a cut packet never counts
        delta_pkts = end_counts[0] - start_counts[0];
        if (delta_pkts != obs_pkts) begin
          dv_error($sformatf("round %0d: port %0d TX_PKTS rose by %0d, the sink took %0d packets whole and %0d were cut",
                             round, victim, delta_pkts, obs_pkts, cuts));
        end
      end

      for (int i = 0; i < NumPositions; i++) begin
        metrics.push_back($sformatf("METRIC %s tx_down_position %s aimed=%0d hit=%0d", cfg.name(),
                                    position_name[i], aimed[i], hits[i]));
        if (hits[i] == 0) begin
          dv_error($sformatf("no %s flit was shown at the pins as link_up_i fell", position_name[i]));
        end
      end
      metrics.push_back($sformatf("METRIC %s tx_down_position cut_at_pins=%0d", cfg.name(),
                                  total_tx_cut()));
      for (int p = 0; p < NumPorts; p++) sb.link_downs[p] = 0;
      drain_and_check();
    endtask

    // BAD PACKETS AT THE RESERVATION BOUNDARY
    // One input VC holds exactly its 9 reserved slots toward a stopped output. With 16 shared
    // slots still free, credited packets with a header check, poison, overlength or truncation
    // fault arrive on that VC, so their flits would take shared slots. Each is discarded whole
    // and fully credited, and the buffer is as before. Another VC then takes exactly the 16
    // free slots. With the pool full, packets with a header fault arrive without credit and
    // count by their own cause, never credited.
    localparam int unsigned BoundaryFree = 16;  // fits an overlength packet of 13 flits

    // An input with its legal VCs, and another output with its watchdog off for the test to stop
    task open_stalled_input(int unsigned max_active, output int unsigned in_port,
                            output int unsigned stuck, ref int unsigned legal[$]);
      build_env(1'b0);
      in_port = rng.below(NumPorts);
      stuck = other_port(in_port);
      if (Build == BuildDragonfly) cfg.role[in_port] = RoleLocal;
      cfg.wdog_timeout[stuck] = 0;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rx_agents[in_port].max_active = max_active;
      legal.delete();
      for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(in_port, v)) legal.push_back(v);
    endtask

    // Stages behind the buffer take part of each batch, so the count is reached in rounds
    task hold_credits(int unsigned in_port, int unsigned vc, int unsigned out_port, int target);
      for (int round = 0; round < 20; round++) begin
        int missing;
        missing = target - rx_agents[in_port].outstanding[vc];
        if (missing <= 0) break;
        for (int n = 0; n < missing; n++) send(vc_packet(in_port, vc, out_port, 1));
        wait_input_still(in_port, 200);
      end
      if (rx_agents[in_port].outstanding[vc] != target) begin
        dv_error($sformatf("vc %0d holds %0d slots, expected %0d", vc,
                           rx_agents[in_port].outstanding[vc], target));
      end
    endtask

    function okr_packet boundary_fault(int unsigned in_port, int unsigned vc, int unsigned out_port,
                                       fault_e fault);
      okr_packet pkt;
      pkt = vc_packet(in_port, vc, out_port, rng.range(2, MaxPktFlits));
      pkt.fault = fault;
      case (fault)
        FaultHdrCheck: pkt.check_flip = 8'(rng.range(1, 255));
        FaultPoison: pkt.fault_pos = rng.range(1, pkt.len - 1);
        FaultOverlength: pkt.nflits = rng.range(MaxPktFlits + 1, 13);
        FaultTruncation: pkt.nflits = rng.range(1, pkt.len - 1);
        default: ;
      endcase
      return pkt;
    endfunction

    task test_reservation_faults();
      int unsigned in_port;
      int unsigned stuck;
      int unsigned legal[$];
      int unsigned fill_vc;
      int unsigned edge_vc;
      int unsigned owned;
      fault_e credited[$];
      open_stalled_input(1, in_port, stuck, legal);
      shuffle(legal);
      fill_vc = legal[0];
      edge_vc = legal[1];
      $display("tb_router: input %0d, output %0d stopped, vc %0d fills, vc %0d at its reserve",
               in_port, stuck, fill_vc, edge_vc);

      // Edge VC at its reserve, shared pool short of full
      tx_agents[stuck].policy = CreditStop;
      hold_credits(in_port, fill_vc, stuck, VcReserve + SharedSlots - BoundaryFree);
      hold_credits(in_port, edge_vc, stuck, VcReserve);
      owned = 2 * VcReserve + SharedSlots - BoundaryFree;
      apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                      "BUF_STATUS with the VC at its reserve");

      // Credited bad packets, one at a time
      credited = '{FaultHdrCheck, FaultPoison, FaultOverlength, FaultTruncation};
      foreach (credited[i]) begin
        okr_packet bad;
        bad = boundary_fault(in_port, edge_vc, stuck, credited[i]);
        send(bad);
        wait_sent(bad, 2000, "bad packet at the reserve");
        if (credited[i] == FaultTruncation) wait_cycles(400);
        wait_input_still(in_port, 200);
        if (rx_agents[in_port].outstanding[edge_vc] != int'(VcReserve)) begin
          dv_error($sformatf("vc %0d holds %0d credits after a %s packet at its reserve, expected %0d",
                             edge_vc, rx_agents[in_port].outstanding[edge_vc],
                             credited[i].name(), VcReserve));
        end
        apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                        $sformatf("BUF_STATUS after a %s packet at the reserve", credited[i].name()));
      end

      // The free shared slots are all still there, and no more
      hold_credits(in_port, fill_vc, stuck, VcReserve + SharedSlots);
      owned = 2 * VcReserve + SharedSlots;
      send(vc_packet(in_port, fill_vc, stuck, 1));
      wait_input_still(in_port, 300);
      if (rx_agents[in_port].outstanding[fill_vc] != int'(VcReserve + SharedSlots) ||
          rx_agents[in_port].queue[fill_vc].size() == 0) begin
        dv_error($sformatf("vc %0d holds %0d slots with %0d packets waiting, expected %0d and one",
                           fill_vc, rx_agents[in_port].outstanding[fill_vc],
                           rx_agents[in_port].queue[fill_vc].size(), VcReserve + SharedSlots));
      end
      apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                      "BUF_STATUS with the shared pool full");

      // Header faults without credit at the boundary take precedence over overrun
      for (int n = 0; n < 4; n++) begin
        okr_packet bad;
        bad = vc_packet(in_port, edge_vc, stuck, n == 0 ? 1 : random_length());
        bad.fault = n % 2 == 0 ? FaultHdrCheck : FaultPoison;
        bad.check_flip = 8'(rng.range(1, 255));
        bad.fault_pos = 0;
        send_uncredited(bad);
        wait_sent(bad, 2000, "bad packet without credit");
        wait_cycles(rng.range(0, 30));
      end
      wait_input_still(in_port, 300);
      apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                      "BUF_STATUS after the header faults without credit");
      if (rx_agents[in_port].outstanding[edge_vc] != int'(VcReserve)) begin
        dv_error($sformatf("vc %0d holds %0d credits after the header faults without credit, expected %0d",
                           edge_vc, rx_agents[in_port].outstanding[edge_vc], VcReserve));
      end
      apb_read_expect(port_addr(in_port, OffRxFlits), 32'hFFFF_FFFF,
                      32'(rx_agents[in_port].sent_flits), "RX_FLITS at the reservation boundary");
      metrics.push_back($sformatf("METRIC %s reservation_faults credited=%0d uncredited=4 free=%0d",
                                  cfg.name(), credited.size(), BoundaryFree));

      // The output resumes, and the counters are checked by cause
      tx_agents[stuck].policy = CreditImmediate;
      drain_and_check();
    endtask

    // EXCESS CREDIT RECORDS
    // Each excess return writes a record with the outstanding count before it, the VC and the
    // returned count. Half the returns find nothing outstanding, and half come from a stopped
    // sink that holds a few credits of the VC and returns them with the excess.
    task wait_done(okr_packet pkt, int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (!pkt.done && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (!pkt.done) dv_error($sformatf("not delivered in %0d cycles: %s", limit, pkt.describe()));
      wait_cycles(8);
    endtask

    localparam bit [31:0] RecordFields = 32'hBF1F_FF7F;  // valid, port, cause, detail fields

    task test_excess_record();
      int unsigned returns;
      int unsigned with_outstanding;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      returns = 8;
      with_outstanding = 0;
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h0, "LOG_COUNT before the excess returns");
      for (int n = 0; n < int'(returns); n++) begin
        int unsigned port;
        int unsigned vc;
        int unsigned outstanding;
        int unsigned extra;
        bit [31:0] expected;
        port = rng.below(NumPorts);
        vc = rng.below(NumVcs);
        outstanding = 0;
        if (n % 2 == 1) begin
          okr_packet pkt;
          tx_agents[port].policy = CreditStop;
          pkt = uniform_packet(other_port(port), port, rng.range(1, 6), 1'b0);
          send(pkt);
          wait_done(pkt, 2000);
          vc = pkt.out_vc;
          outstanding = tx_agents[port].held[vc];
          if (outstanding != 0) with_outstanding++;
        end
        extra = rng.range(1, 15 - outstanding);
        expected = {1'b1, 1'b0, 6'(port), 3'h0, 5'(CauseExcessCredit), 8'(outstanding), 1'b0, 3'(vc),
                    4'(outstanding + extra)};
        tx_agents[port].excess_count = extra;
        tx_agents[port].excess_vc = vc;
        sb.expect_counts.add_cause(port, CauseExcessCredit);
        while (tx_agents[port].excess_vc >= 0) @(posedge clk);
        tx_agents[port].policy = CreditImmediate;
        wait_cycles(NumPorts + 16);
        apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'h1, $sformatf(
                        "LOG_COUNT after excess return %0d", n));
        apb_read_expect(AddrLogData, RecordFields, expected, $sformatf(
                        "LOG_DATA of excess return %0d (port %0d vc %0d, %0d outstanding, %0d returned)",
                        n, port, vc, outstanding, outstanding + extra));
      end
      apb_read_expect(AddrLogLost, 32'hFFFF_FFFF, 32'h0, "LOG_LOST after the excess returns");
      metrics.push_back($sformatf("METRIC %s excess_record returns=%0d with_outstanding=%0d",
                                  cfg.name(), returns, with_outstanding));
      if (with_outstanding == 0) dv_error("no excess return found credits outstanding");
      drain_and_check();
    endtask

    // A NEIGHBOR THAT IGNORES CREDITS
    // One input's neighbor first fills the input buffer toward a stopped output on every legal
    // VC, then sends packets on random VCs and lengths without regard to its credits. With the
    // output stopped nothing leaves the buffer, so every such packet finds no slot and must be
    // an overrun, counted once and never credited, while the other inputs carry good traffic
    // to the other outputs. When the output resumes, everything that was accepted arrives.
    bit spare_stop;

    task spare_traffic(int unsigned in_port, int unsigned stuck);
      while (!spare_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          int unsigned out_port;
          if (p == in_port || rx_agents[p].queued() >= 3 || !rng.chance(40)) continue;
          out_port = rng.below(NumPorts);
          if (out_port == stuck) continue;
          send(uniform_packet(p, out_port, random_length(), 1'b0));
        end
        @(posedge clk);
      end
    endtask

    task test_overrun();
      int unsigned in_port;
      int unsigned stuck;
      int unsigned legal[$];
      int unsigned bad_count;
      int unsigned bad_flits;
      int unsigned owned;
      open_stalled_input(4, in_port, stuck, legal);
      spare_stop = 1'b0;
      fork
        spare_traffic(in_port, stuck);
      join_none

      // Fill with credits on every legal VC
      tx_agents[stuck].policy = CreditStop;
      for (int n = 0; n < 120; n++) begin
        foreach (legal[i]) send(vc_packet(in_port, legal[i], stuck, 1));
      end
      wait_input_still(in_port, 400);
      owned = 0;
      for (int v = 0; v < NumVcs; v++) owned += rx_agents[in_port].outstanding[v];
      if (owned != legal.size() * VcReserve + SharedSlots) begin
        dv_error($sformatf("input %0d holds %0d slots after the fill, expected %0d", in_port, owned,
                           legal.size() * VcReserve + SharedSlots));
      end
      apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                      "BUF_STATUS after the fill");

      // Packets without credits, ahead of whatever still waits on their VC
      bad_count = 0;
      bad_flits = 0;
      for (int n = 0; n < 40; n++) begin
        okr_packet bad;
        int unsigned vc;
        vc  = legal[rng.below(legal.size())];
        bad = vc_packet(in_port, vc, rng.chance(50) ? stuck : other_port(in_port), random_length());
        if (rx_agents[in_port].shared_in_use() < int'(SharedSlots) ||
            rx_agents[in_port].outstanding[vc] < int'(VcReserve)) begin
          continue;  // a slot is free for this VC, so it would not be an overrun
        end
        bad.fault = FaultOverrun;
        send_uncredited(bad);
        bad_count++;
        bad_flits += bad.nflits;
        if (rng.chance(30)) wait_sent(bad, 2000, "overrun packet");
      end
      wait_input_still(in_port, 300);
      apb_read_expect(port_addr(in_port, OffCountCause + 4 * CauseOverrun), 32'hFFFF_FFFF,
                      32'(bad_count), "COUNT_CAUSE[9] after packets without credits");
      apb_read_expect(port_addr(in_port, OffBufStatus), 32'h01FF_01FF, buf_status(owned),
                      "BUF_STATUS after packets without credits");
      metrics.push_back($sformatf("METRIC %s overrun packets=%0d flits=%0d buffer_owned=%0d",
                                  cfg.name(), bad_count, bad_flits, owned));
      if (bad_count == 0) dv_error("no packet was sent without credits");

      // The output resumes, and the spare traffic stops so that the router can go quiet
      tx_agents[stuck].policy = CreditImmediate;
      wait_cycles(500);
      spare_stop = 1'b1;
      wait_quiet();
      drain_and_check();
    endtask

    // LINK FLAP UNDER FULL LOAD
    // Every port offers full load to uniform destinations, its own output included. In each
    // round one port's link goes down, and once the input of a second port holds packets for
    // its own output and for the first port, the second port's link goes down for tens of
    // cycles. Its buffer keeps packets of the old session that cannot leave, and the credits
    // of the new session are advertised, so its link must be back within a few cycles of the
    // link layer asking. Only packets cut at the pins may be lost, and after drain every
    // credit view must be back at its idle value.
    task full_load_traffic();
      while (!traffic_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          while (rx_agents[p].queued() < 8) begin
            send(uniform_packet(p, rng.below(NumPorts), mix_length(), 1'b0));
          end
        end
        @(posedge clk);
      end
    endtask

    function int unsigned waiting_packets(int unsigned in_port, int unsigned out_port);
      int unsigned count;
      count = 0;
      foreach (sb.pkts[id]) begin
        okr_packet pkt;
        pkt = sb.pkts[id];
        if (pkt.in_port == in_port && pkt.sent && !pkt.started && !pkt.done &&
            pkt.pred.fate == FateDeliver && pkt.pred.legal[out_port*NumVcs+:NumVcs] != '0)
          count++;
      end
      return count;
    endfunction

    task test_link_flap();
      int unsigned rounds;
      int unsigned own_least;
      int unsigned other_least;
      longint unsigned ready_worst;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rounds = 6;
      void'($value$plusargs("rounds=%d", rounds));
      own_least = '1;
      other_least = '1;
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active = rng.range(1, 3);
        tx_agents[p].policy = rng.chance(50) ? CreditImmediate : CreditDelay;
        tx_agents[p].delay_max = rng.range(0, 20);
      end
      traffic_stop = 1'b0;
      fork
        full_load_traffic();
      join_none
      wait_cycles(500);

      for (int round = 0; round < int'(rounds); round++) begin
        int unsigned first;
        int unsigned flap;
        int unsigned outage;
        int unsigned own_waiting;
        int unsigned other_waiting;
        int unsigned waited;
        first = rng.below(NumPorts);
        flap = other_port(first);

        // The first port goes down, and packets for it collect at the second port's input
        rx_agents[first].want_up = 1'b0;
        $display("tb_router: cycle %0d link down at port %0d", cycle, first);
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
          own_waiting = waiting_packets(flap, flap);
          other_waiting = waiting_packets(flap, first);
        end while ((own_waiting == 0 || other_waiting == 0 || waited < 40) && waited < 300);
        if (own_waiting == 0 || other_waiting == 0) begin
          dv_error($sformatf("round %0d: input %0d holds %0d packets for itself and %0d for port %0d",
                             round, flap, own_waiting, other_waiting, first));
        end
        if (own_waiting < own_least) own_least = own_waiting;
        if (other_waiting < other_least) other_least = other_waiting;

        // The short outage of the second port
        outage = rng.range(10, 90);
        rx_agents[flap].want_up = 1'b0;
        $display("tb_router: cycle %0d link down at port %0d for %0d cycles, its input holding %0d packets for itself and %0d for port %0d",
                 cycle, flap, outage, own_waiting, other_waiting, first);
        wait_cycles(outage);
        rx_agents[flap].want_up = 1'b1;
        wait_link(flap, 4);
        wait_cycles(rng.range(20, 150));
        rx_agents[first].want_up = 1'b1;
        wait_link(first, 4);
        $display("tb_router: cycle %0d links up at ports %0d and %0d", cycle, flap, first);
        wait_cycles(rng.range(200, 500));
      end
      traffic_stop = 1'b1;
      wait_cycles(2);

      // A good packet may only be lost by being cut at the pins
      wait_settled();
      check_none_unseen();
      sb.settle_lost();
      if (sb.lost_total != 0) dv_error($sformatf("%0d good packets lost", sb.lost_total));
      for (int p = 0; p < NumPorts; p++) sb.link_downs[p] = 0;
      wait_cycles(32);
      drain_and_check();
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffStatus), 32'h0000_FF07, 32'h0000_0007,
                        $sformatf("port %0d STATUS after drain", p));
      end
      ready_worst = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (rx_agents[p].ready_back_worst > ready_worst) ready_worst = rx_agents[p].ready_back_worst;
      end
      metrics.push_back($sformatf(
                        "METRIC %s link_flap rounds=%0d least_waiting_own=%0d least_waiting_other=%0d ready_back_worst=%0d testbench_bound=%0d cut_at_pins=%0d delivered=%0d",
                        cfg.name(), rounds, own_least, other_least, ready_worst, ReadyBackCycles,
                        total_tx_cut(), sb.delivered_pkts));
    endtask

    function int unsigned total_tx_cut();
      int unsigned total;
      total = 0;
      for (int p = 0; p < NumPorts; p++) total += sb.tx_cut_count[p];
      return total;
    endfunction

    // RESIDUE HELD AT LINK-UP
    // One port's output is held by a downstream that returns no credit, and the port's own
    // input fills with packets for it on two VCs. The link then goes down and up with those
    // packets in the input buffer. The router must advertise every credit but the residue,
    // held back on VC 0 first. Refilled against the advertised credits, the buffer takes
    // exactly what the upstream's view allows, with no overrun, and packets sent beyond the
    // credits are overruns, counted once and never credited. When the downstream resumes,
    // everything is delivered and every credit comes home.
    task test_link_residue();
      int unsigned port;
      int unsigned legal[$];
      int unsigned second_vc;
      int unsigned target;
      int residue;
      int expected[NumVcs];
      int unsigned fill;
      int unsigned bad_count;
      build_env(1'b0);
      port = rng.below(NumPorts);
      cfg.wdog_timeout[port] = 0;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rx_agents[port].max_active = 2;
      rx_agents[port].gap_percent = 0;
      for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(port, v)) legal.push_back(v);
      second_vc = legal[1+rng.below(legal.size()-1)];
      spare_stop = 1'b0;
      fork
        spare_traffic(port, port);
      join_none

      // The output stops, and its own input fills toward it
      tx_agents[port].policy = CreditStop;
      target = rng.range(30, 200);
      for (int n = 0; n < 200 && rx_agents[port].held_total() < int'(target); n++) begin
        for (int i = 0; i < 8; i++) begin
          send(vc_packet(port, rng.chance(75) ? 0 : second_vc, port, random_length()));
        end
        wait_input_still(port, 100);
      end
      rx_agents[port].paused = 1'b1;
      wait_input_still(port, 100);
      residue = rx_agents[port].held_total();
      if (residue < int'(target)) begin
        dv_error($sformatf("input %0d holds %0d slots toward its stopped output, wanted %0d", port,
                           residue, target));
      end
      apb_read_expect(port_addr(port, OffBufStatus), 32'h01FF_01FF, buf_status(residue),
                      "BUF_STATUS before the link-down");

      // Down and up with the residue in the buffer
      rx_agents[port].want_up = 1'b0;
      wait_cycles(rng.range(10, 60));
      rx_agents[port].want_up = 1'b1;
      wait_link(port, 4);
      wait_input_still(port, 100);
      owed_held_back(residue, expected);
      foreach (expected[v]) begin
        if (rx_agents[port].outstanding[v] != expected[v]) begin
          dv_error($sformatf("input %0d: residue %0d, advertisement holds back %p by vc, expected %p",
                             port, residue, rx_agents[port].outstanding, expected));
          break;
        end
      end
      apb_read_expect(port_addr(port, OffBufStatus), 32'h01FF_01FF, buf_status(residue),
                      "BUF_STATUS after the link-up");

      // Refill against the advertised credits. A residue above VC 0's share is held back on
      // other VCs, within their reserves, and adds to the fill where such a VC is not legal here.
      fill = legal.size() * VcReserve + SharedSlots;
      for (int v = 1; v < NumVcs; v++) begin
        if (!cfg.in_vc_legal(port, v)) fill += rx_agents[port].outstanding[v];
      end
      for (int n = 0; n < 120; n++) begin
        foreach (legal[i]) send(vc_packet(port, legal[i], port, 1));
      end
      rx_agents[port].paused = 1'b0;
      wait_input_still(port, 300);
      if (rx_agents[port].held_total() != int'(fill)) begin
        dv_error($sformatf("input %0d holds %0d slots after the refill, expected %0d", port,
                           rx_agents[port].held_total(), fill));
      end
      apb_read_expect(port_addr(port, OffBufStatus), 32'h01FF_01FF, buf_status(fill),
                      "BUF_STATUS after the refill");
      apb_read_expect(port_addr(port, OffCountCause + 4 * CauseOverrun), 32'hFFFF_FFFF, 32'h0,
                      "COUNT_CAUSE[9] after the refill");

      // Packets beyond the credits, some of them beyond the residue's held-back credits
      bad_count = 0;
      for (int n = 0; n < 12; n++) begin
        okr_packet bad;
        int unsigned vc;
        vc = n < 4 ? 0 : legal[rng.below(legal.size())];
        bad = vc_packet(port, vc, port, random_length());
        if (rx_agents[port].shared_in_use() < int'(SharedSlots) ||
            rx_agents[port].outstanding[vc] < int'(VcReserve)) begin
          continue;  // a slot is free for this VC, so it would not be an overrun
        end
        bad.fault = FaultOverrun;
        send_uncredited(bad);
        bad_count++;
        wait_sent(bad, 2000, "overrun packet");
      end
      wait_input_still(port, 200);
      apb_read_expect(port_addr(port, OffCountCause + 4 * CauseOverrun), 32'hFFFF_FFFF,
                      32'(bad_count), "COUNT_CAUSE[9] after packets beyond the credits");
      apb_read_expect(port_addr(port, OffBufStatus), 32'h01FF_01FF, buf_status(fill),
                      "BUF_STATUS after packets beyond the credits");
      if (bad_count == 0) dv_error("no packet was sent beyond the credits");
      metrics.push_back($sformatf("METRIC %s link_residue port=%0d residue=%0d held_back_vc0=%0d held_back_others=%0d refill=%0d overruns=%0d",
                                  cfg.name(), port, residue, expected[0], residue - expected[0],
                                  fill, bad_count));

      // The downstream resumes
      spare_stop = 1'b1;
      tx_agents[port].policy = CreditImmediate;
      wait_quiet();
      sb.settle_lost();
      if (sb.lost_total != 0) dv_error($sformatf("%0d good packets lost", sb.lost_total));
      sb.link_downs[port] = 0;
      drain_and_check();
    endtask

    // PORT RESET WITH A HELD BUFFER
    // An input fills with packets for an output whose downstream returns no credit, and then
    // goes through port reset. Those packets stay in its buffer. Nothing is bound for the port's
    // own output, so no discard is under way at its tx, and ready_o must be high from the cycle
    // before the pready_o of the write that clears port reset. The next session pays the free
    // slots in the pay order and holds back exactly the residue while the output stays stopped.
    // The output then resumes a few credits at a time, and at each pause every slot freed has
    // paid one owed credit and the credits still held back are the slots still owned.
    localparam int unsigned HoldStall = 300;  // output still stopped in the new session
    localparam int unsigned HoldSteps = 200;  // resume steps allowed to empty the buffer
    localparam int unsigned HoldQuiet = 60;

    // Walks the returns of a session that carries no flit of its own through the pay order of
    // the owed credits. Each return must fall within the step that is being paid, on its VC.
    // Returns the credits paid.
    function int unsigned walk_owed(int unsigned port, longint unsigned first, longint unsigned last,
                                    string what);
      int unsigned vcs[$];
      int unsigned amounts[$];
      int unsigned step;
      int unsigned left;
      int unsigned paid;
      owed_order(vcs, amounts);
      step = 0;
      left = amounts[0];
      paid = 0;
      for (longint unsigned c = first; c <= last; c++) begin
        pin_sample_t sample;
        sample = sample_at(port, c);
        if (!sample.rx_credit.valid) continue;
        while (left == 0 && step < vcs.size()) begin
          step++;
          if (step < vcs.size()) left = amounts[step];
        end
        if (step == vcs.size() || sample.rx_credit.vc != vcs[step] ||
            int'(sample.rx_credit.count) > int'(left) || sample.rx_credit.count == 0) begin
          dv_error($sformatf("port %0d %s: return of %0d on vc %0d in cycle %0d, with %0d credits paid, where the pay order owes %0d more on vc %0d",
                             port, what, sample.rx_credit.count, sample.rx_credit.vc, c, paid,
                             step == vcs.size() ? 0 : left, step == vcs.size() ? 0 : vcs[step]));
          return paid;
        end
        left -= sample.rx_credit.count;
        paid += sample.rx_credit.count;
      end
      return paid;
    endfunction

    // The upstream's view of what the rx still owes it on each VC
    function void expect_held_back(int unsigned port, int residue, string what);
      int expected[NumVcs];
      owed_held_back(residue, expected);
      foreach (expected[v]) begin
        if (rx_agents[port].outstanding[v] != expected[v]) begin
          dv_error($sformatf("port %0d %s: residue %0d, the upstream is owed %p by vc, expected %p",
                             port, what, residue, rx_agents[port].outstanding, expected));
          return;
        end
      end
    endfunction

    task test_port_reset_hold();
      int unsigned victim;
      int unsigned stuck;
      int held;
      int owned;
      int unsigned paid;
      int unsigned steps;
      int unsigned partial;
      int unsigned settled;
      longint unsigned set_done;
      longint unsigned clear_done;
      longint unsigned up_at;
      longint unsigned stalled_at;
      longint unsigned rise_at;
      bit [31:0] data;
      build_env(1'b0);
      victim = rng.below(NumPorts);
      stuck = other_port(victim);
      cfg.wdog_timeout[stuck] = 0;
      reset_router();
      configure_router();
      bring_up();
      rx_agents[victim].max_active = 2;

      // The output stops and the input fills toward it
      tx_agents[stuck].policy = CreditStop;
      for (int n = 0; n < 200 && rx_agents[victim].held_total() < 40; n++) begin
        for (int i = 0; i < 8; i++) send(vc_packet(victim, 0, stuck, random_length()));
        wait_input_still(victim, 100);
      end
      rx_agents[victim].paused = 1'b1;
      wait_input_still(victim, 100);
      held = rx_agents[victim].held_total();
      if (held == 0) dv_error($sformatf("input %0d holds nothing toward stopped output %0d", victim, stuck));
      apb_read_expect(port_addr(victim, OffBufStatus), 32'h01FF_01FF, buf_status(held),
                      "BUF_STATUS before the port reset");
      foreach (sb.pkts[id]) begin
        if (sb.pkts[id].pred.legal[victim*NumVcs+:NumVcs] != '0)
          dv_error($sformatf("testbench: a packet is bound for the reset port: %s", sb.pkts[id].describe()));
      end

      // Port reset set and cleared with the packets still in the buffer
      trace_start();
      wait_cycles(4);
      rx_agents[victim].ready_may_fall = 1'b1;
      apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h01});
      set_done = apb_done_at;
      wait_cycles(20);
      if (link_up[victim]) dv_error($sformatf("port %0d: link still up in port reset", victim));
      apb_read_expect(port_addr(victim, OffStatus), 32'h0000_FF07, 32'h0,
                      "STATUS in port reset");
      apb_read_expect(port_addr(victim, OffTxCreditStatus), 32'h0001_0000, 32'h0,
                      "TX_CREDIT_STATUS busy in port reset, with nothing bound for the port");
      settled = sb.settle_port_reset(victim);
      if (settled != 0) dv_error($sformatf("port %0d: the model discards %0d packets in port reset", victim, settled));
      apb_read_expect(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), 32'hFFFF_FFFF,
                      sb.expect_counts.cause[victim][CauseTxPortReset], "COUNT_CAUSE[17] in port reset");
      apb_read_expect(port_addr(victim, OffBufStatus), 32'h01FF_01FF, buf_status(held),
                      "BUF_STATUS in port reset");
      apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h00});
      clear_done = apb_done_at;

      // The link comes back at once, and the rx pays every free slot while the output stays
      // stopped
      wait_link(victim, 16);
      rx_agents[victim].ready_may_fall = 1'b0;
      wait_input_still(victim, 100);
      wait_cycles(HoldStall);
      stalled_at = cycle - 1;
      up_at = link_edge(victim, clear_done - 1, 1'b1);
      expect_ready(victim, set_done - 1, clear_done - 2, 1'b0, "in port reset");
      expect_ready(victim, clear_done - 1, stalled_at, 1'b1, "after port reset");
      if (up_at == 0) begin
        dv_error($sformatf("port %0d: no session after port reset", victim));
      end else begin
        expect_no_rx_credit(victim, set_done - 1, up_at + 5, "at port reset");
        expect_first_owed(victim, up_at, "after port reset");
        paid = walk_owed(victim, up_at, stalled_at, "with the output stopped");
        if (int'(paid) != int'(IbufSlots) - held)
          dv_error($sformatf("port %0d: %0d owed credits paid with %0d slots of residue, expected %0d",
                             victim, paid, held, int'(IbufSlots) - held));
      end
      expect_held_back(victim, held, "with the output stopped");
      apb_read_expect(port_addr(victim, OffBufStatus), 32'h01FF_01FF, buf_status(held),
                      "BUF_STATUS in the session with the output stopped");
      apb_read_expect(port_addr(victim, OffStatus), 32'h0000_FF07, 32'h0000_0007,
                      "STATUS in the session with the output stopped");

      // The output resumes in steps of 1 to 12 credits, one per cycle
      owned = held;
      partial = 0;
      tx_agents[stuck].rate_period = 1;
      for (steps = 0; steps < HoldSteps && owned != 0; steps++) begin
        int last_owned;
        last_owned = owned;
        tx_agents[stuck].policy = CreditRate;
        wait_cycles(rng.range(1, 12));
        tx_agents[stuck].policy = CreditStop;
        wait_output_still(stuck, HoldQuiet);
        wait_input_still(victim, HoldQuiet);
        apb_read(port_addr(victim, OffBufStatus), data);
        owned = int'(data[8:0]);
        if (int'(data[24:16]) != int'(IbufSlots) - owned || owned > last_owned) begin
          dv_error($sformatf("port %0d: BUF_STATUS 0x%08h after resume step %0d, with %0d slots owned before it",
                             victim, data, steps, last_owned));
        end
        paid = walk_owed(victim, up_at, cycle - 1, $sformatf("after resume step %0d", steps));
        if (int'(paid) != int'(IbufSlots) - owned) begin
          dv_error($sformatf("port %0d: %0d owed credits paid after resume step %0d with %0d slots still owned, expected %0d",
                             victim, paid, steps, owned, int'(IbufSlots) - owned));
        end
        expect_held_back(victim, owned, $sformatf("after resume step %0d", steps));
        if (owned != 0 && owned < last_owned) partial++;
      end
      if (partial == 0) dv_error("testbench: no resume step left part of the residue in the buffer");
      if (owned != 0) dv_error($sformatf("port %0d: %0d slots still owned after %0d resume steps", victim, owned, steps));
      if (!rx_agents[victim].credits_home())
        dv_error($sformatf("port %0d: the upstream is still owed %p with the buffer empty", victim,
                           rx_agents[victim].outstanding));
      expect_ready(victim, clear_done - 1, cycle - 1, 1'b1, "while the residue drains");
      rise_at = 0;
      for (longint unsigned c = set_done - 1; c < stalled_at && rise_at == 0; c++) begin
        if (sample_at(victim, c).ready) rise_at = c;
      end
      trace_on = 1'b0;
      tx_agents[stuck].policy = CreditImmediate;
      metrics.push_back($sformatf("METRIC %s port_reset_hold port=%0d held=%0d clear_pready=%0d ready_rise=%0d link_up=%0d resume_steps=%0d partial_steps=%0d",
                                  cfg.name(), victim, held, clear_done, rise_at, up_at, steps, partial));

      // Traffic from the port in its new session, then the drain check
      rx_agents[victim].paused = 1'b0;
      for (int n = 0; n < 4; n++) send(vc_packet(victim, 0, other_port(victim), random_length()));
      sb.link_downs[victim] = 0;
      drain_and_check();
    endtask

    // DOWNSTREAM RESIDUE
    // The neighbor behind one output comes back from a link-down with a residue of its own,
    // so it pays back all but that many of the 256 credits, in the rx's pay order. For more
    // than the watchdog timeout the output gets packets on another VC only, while VC 0 has
    // nothing of its own outstanding, and then packets on VC 0. Owed credits alone must not
    // run the watchdog, so no packet is drained, and the router must never use a credit
    // that is still owed. A residue above 184 also holds back the reserves at the end of the
    // pay order, which this test does not use.
    task test_downstream_residue();
      int unsigned port;
      int unsigned timeout;
      int unsigned residue;
      int unsigned side_vc;
      okr_packet to_port[$];
      int unsigned waited;
      bit all_done;
      build_env(1'b0);
      port = rng.below(NumPorts);
      timeout = 256;
      cfg.wdog_timeout[port] = timeout;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      residue = rng.chance(30) ? rng.range(185, 200) : rng.range(20, 184);
      side_vc = Build == BuildClos ? rng.range(1, 5) : 4;
      traffic_stop = 1'b0;
      fork
        other_traffic(port, 1'b0);
      join_none
      wait_cycles(200);

      // The neighbor's link goes down and comes back holding its residue
      tx_agents[port].hold_back = residue;
      rx_agents[port].want_up = 1'b0;
      wait_cycles(rng.range(10, 40));
      rx_agents[port].want_up = 1'b1;
      wait_link(port, 4);
      wait_cycles(100);
      if (tx_agents[port].owed_total() != int'(residue)) begin
        dv_error($sformatf("testbench: sink %0d owes %0d after link-up, meant %0d", port,
                           tx_agents[port].owed_total(), residue));
      end

      // Another VC only, for three timeouts, then VC 0 as well
      for (int n = 0; n < int'(5 * timeout); n++) begin
        if (n % 8 == 0) begin
          okr_packet pkt;
          pkt = vc_packet(other_port(port), n < int'(3 * timeout) ? side_vc : (n % 16 == 0 ? 0 : side_vc),
                          port, random_length());
          send(pkt);
          to_port.push_back(pkt);
        end
        @(posedge clk);
      end
      waited = 0;
      do begin
        all_done = 1'b1;
        foreach (to_port[i]) if (!to_port[i].done) all_done = 1'b0;
        @(posedge clk);
        waited++;
      end while (!all_done && waited < 5000);
      foreach (to_port[i]) begin
        if (!to_port[i].done) begin
          dv_error($sformatf("output %0d with the neighbor's residue held: not delivered: %s", port,
                             to_port[i].describe()));
          break;
        end
      end
      apb_read_expect(port_addr(port, OffCountCause + 4 * CauseDrain), 32'hFFFF_FFFF, 32'h0,
                      $sformatf("port %0d COUNT_CAUSE[15] with the neighbor's residue held", port));
      apb_read_expect(port_addr(port, OffStatus), 32'h0000_FF00, 32'h0,
                      $sformatf("port %0d STATUS drain bits with the neighbor's residue held", port));
      metrics.push_back($sformatf("METRIC %s downstream_residue port=%0d residue=%0d timeout=%0d side_vc=%0d packets=%0d",
                                  cfg.name(), port, residue, timeout, side_vc, to_port.size()));

      // The residue frees
      tx_agents[port].hold_back = 0;
      traffic_stop = 1'b1;
      wait_cycles(2);
      wait_settled();
      sb.settle_lost();
      if (sb.lost_total != 0) dv_error($sformatf("%0d good packets lost", sb.lost_total));
      sb.link_downs[port] = 0;
      drain_and_check();
    endtask

    // CREDIT ROUND TRIP
    // The router as a downstream, measured at its rx pins. In the dragonfly build the second
    // half of the ports are local, so that their inputs take six VCs, and every input sends to
    // the port half the array away, so that no two inputs share an output.
    function void split_roles();
      if (Build == BuildDragonfly) begin
        for (int p = 0; p < NumPorts; p++) cfg.role[p] = p < NumPorts / 2 ? RoleTerminal : RoleLocal;
      end
    endfunction

    function int unsigned partner(int unsigned port);
      return (port + NumPorts / 2) % NumPorts;
    endfunction

    function okr_packet partner_packet(int unsigned in_port, int unsigned in_vc, int unsigned len);
      okr_packet pkt;
      pkt = vc_packet(in_port, in_vc, partner(in_port), len);
      if (pkt.pred.fate != FateDeliver) begin
        dv_error($sformatf("testbench: input %0d vc %0d to output %0d is not delivered (%s)", in_port,
                           in_vc, partner(in_port), pkt.describe()));
      end
      return pkt;
    endfunction

    function int unsigned loop_length(int unsigned pattern);
      return pattern == 0 ? mix_length() : pattern;
    endfunction

    // Every legal VC of every input keeps two packets queued
    task partner_load(int unsigned cycles, int unsigned pattern);
      for (int n = 0; n < int'(cycles); n++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (cfg.in_vc_legal(p, v) && rx_agents[p].queued_vc(v) < 2)
              send(partner_packet(p, v, loop_length(pattern)));
          end
        end
        @(posedge clk);
      end
    endtask

    function void rx_figures(output int unsigned flit_max, output int unsigned flit_min,
                             output int unsigned last_max, output int unsigned gap_max,
                             output real flit_mean, output int unsigned run_max,
                             output int unsigned count_max, output int unsigned vcs,
                             output int unsigned span_max, output int unsigned late_max);
      longint unsigned sum;
      longint unsigned count;
      flit_max = 0;
      flit_min = 32'hFFFF_FFFF;
      last_max = 0;
      gap_max = 0;
      run_max = 0;
      count_max = 0;
      vcs = 0;
      span_max = 0;
      late_max = 0;
      sum = 0;
      count = 0;
      for (int p = 0; p < NumPorts; p++) begin
        okr_loop_meter meter;
        meter = rx_meters[p];
        if (meter.flit_max > flit_max) flit_max = meter.flit_max;
        if (meter.flit_min < flit_min) flit_min = meter.flit_min;
        if (meter.last_max > last_max) last_max = meter.last_max;
        if (meter.gap_max > gap_max) gap_max = meter.gap_max;
        if (meter.run_max > run_max) run_max = meter.run_max;
        if (meter.count_max > count_max) count_max = meter.count_max;
        if (meter.span_max > span_max) span_max = meter.span_max;
        if (meter.late_max > late_max) late_max = meter.late_max;
        if ($countones(meter.vcs_seen) > vcs) vcs = $countones(meter.vcs_seen);
        if (meter.stray != 0) dv_error($sformatf("rx %0d: %0d credit returns beyond the flits sent", p, meter.stray));
        sum += meter.flit_sum;
        count += meter.flit_count;
      end
      flit_mean = count != 0 ? real'(sum) / real'(count) : 0.0;
    endfunction

    function void rx_early(output int unsigned early_max, output int unsigned before_tail);
      early_max = 0;
      before_tail = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (rx_meters[p].early_max > early_max) early_max = rx_meters[p].early_max;
        before_tail += rx_meters[p].before_tail;
      end
    endfunction

    task test_credit_round_trip();
      int unsigned lengths[3] = '{1, 5, 9};
      int unsigned patterns[3] = '{1, 0, 9};
      int unsigned zero_load_one;
      int unsigned window;
      build_env(1'b0);
      split_roles();
      reset_router();
      configure_router();
      bring_up();
      for (int p = 0; p < NumPorts; p++) begin
        rx_meters[p] = new();
        rx_meters[p].on = 1'b1;
      end

      // Zero load, one packet at a time. Every credit must leave in exactly its stated cycle.
      foreach (lengths[i]) begin
        int unsigned flit_max, flit_min, last_max, gap_max, run_max, count_max, vcs, span_max, late_max;
        int unsigned early_max, before_tail;
        real flit_mean;
        for (int p = 0; p < NumPorts; p++) rx_meters[p].clear_figures();
        for (int n = 0; n < int'(2 * NumPorts); n++) begin
          int unsigned p;
          int unsigned vc;
          int unsigned waited;
          p = n % NumPorts;
          do vc = rng.below(NumVcs); while (!cfg.in_vc_legal(p, vc));
          send_and_wait(partner_packet(p, vc, lengths[i]));
          waited = 0;
          while (!rx_meters[p].paid() && waited < 200) begin
            @(posedge clk);
            waited++;
          end
          if (!rx_meters[p].paid()) dv_error($sformatf("rx %0d: zero-load credits not back in 200 cycles", p));
          wait_cycles(4);
        end
        rx_figures(flit_max, flit_min, last_max, gap_max, flit_mean, run_max, count_max, vcs, span_max,
                   late_max);
        rx_early(early_max, before_tail);
        if (lengths[i] == 1) zero_load_one = flit_max;
        metrics.push_back($sformatf(
            "METRIC %s credit_round_trip_zero_load len=%0d per_flit_max=%0d per_flit_min=%0d last_flit_max=%0d last_flit_min=%0d stated=%0d late_max=%0d early_max=%0d before_tail=%0d %s",
            cfg.name(), lengths[i], flit_max, flit_min, last_max, rx_min_last(), LoopCycles[lengths[i]],
            late_max, early_max, before_tail,
            choose(flit_max <= LoopCycles[lengths[i]] && late_max == 0 && early_max == 0 && before_tail == 0,
                   "met", "MISSED")));
        if (late_max != 0) begin
          dv_error($sformatf("a zero-load credit of a %0d-flit packet left %0d cycles after max(header + %0d, tail + %0d) + its index",
                             lengths[i], late_max, LoopAfterHeader, LoopAfterTail));
        end
        if (early_max != 0) begin
          dv_error($sformatf("a zero-load credit of a %0d-flit packet left %0d cycles before max(header + %0d, tail + %0d) + its index",
                             lengths[i], early_max, LoopAfterHeader, LoopAfterTail));
        end
        if (before_tail != 0) begin
          dv_error($sformatf("%0d zero-load credits of %0d-flit packets left before the tail of their packet was sent",
                             before_tail, lengths[i]));
        end
        if (flit_max > LoopCycles[lengths[i]]) begin
          dv_error($sformatf("zero-load credit round trip of %0d-flit packets is %0d cycles, stated %0d",
                             lengths[i], flit_max, LoopCycles[lengths[i]]));
        end
      end

      // Full load on every legal VC of every input
      window = NumPorts >= 16 ? 1500 : 3000;
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = NumVcs;
      end
      foreach (patterns[i]) begin
        int unsigned flit_max, flit_min, last_max, gap_max, run_max, count_max, vcs, span_max, late_max;
        int unsigned early_max, before_tail;
        real flit_mean;
        partner_load(300, patterns[i]);
        for (int p = 0; p < NumPorts; p++) rx_meters[p].clear_figures();
        partner_load(window, patterns[i]);
        wait_quiet();
        rx_figures(flit_max, flit_min, last_max, gap_max, flit_mean, run_max, count_max, vcs, span_max,
                   late_max);
        rx_early(early_max, before_tail);
        metrics.push_back($sformatf(
            "METRIC %s credit_round_trip_full_load packets=%s vcs=%0d per_flit_max=%0d per_flit_mean=%0.1f last_flit_max=%0d span_max=%0d late_max=%0d early_max=%0d before_tail=%0d longest_gap=%0d return_run_max=%0d count_max=%0d window=%0d",
            cfg.name(), patterns[i] == 0 ? "mix" : $sformatf("%0dflit", patterns[i]), vcs, flit_max,
            flit_mean, last_max, span_max, late_max, early_max, before_tail, gap_max, run_max,
            count_max, window));
        if (patterns[i] == 1) begin
          metrics.push_back($sformatf(
              "METRIC %s credit_round_trip_return_wait longest=%0d stated=%0d %s", cfg.name(),
              flit_max - zero_load_one, LoopWait, choose(flit_max <= LoopCycles[1] + LoopWait, "met", "MISSED")));
          if (flit_max > LoopCycles[1] + LoopWait) begin
            dv_error($sformatf("credit round trip of 1-flit packets under full load is %0d cycles, stated %0d + %0d",
                               flit_max, LoopCycles[1], LoopWait));
          end
        end
      end
      drain_and_check();
    endtask

    function int unsigned rx_min_last();
      int unsigned least;
      least = 32'hFFFF_FFFF;
      for (int p = 0; p < NumPorts; p++) if (rx_meters[p].last_min < least) least = rx_meters[p].last_min;
      return least;
    endfunction

    // WATCHDOG AGAINST THIS ROUTER AS A NEIGHBOR
    // Every output sits behind a sink that returns credits as this router does as a
    // downstream, and every port's watchdog has the lowest timeout that the interface notes
    // call safe against such a neighbor. In the dragonfly build the roles repeat global,
    // terminal, local, local, which gives an output up to six VCs. The same packet streams
    // run first with credits returned at once, as the reference for the rate, then with the
    // neighbor sinks. The credits do not limit the rate, so the model predicts the same rate
    // for both, and no VC may enter drain.
    okr_rng port_streams[NumPorts];
    bit     drain_seen;
    bit     status_watch_done;

    function void neighbor_roles();
      if (Build == BuildDragonfly) begin
        for (int p = 0; p < NumPorts; p++) begin
          case (p % 4)
            0: cfg.role[p] = RoleGlobal;
            1: cfg.role[p] = RoleTerminal;
            default: cfg.role[p] = RoleLocal;
          endcase
        end
      end
    endfunction

    function okr_packet neighbor_packet(int unsigned in_port);
      okr_rng saved;
      okr_packet pkt;
      saved = rng;
      rng = port_streams[in_port];
      pkt = null;
      for (int attempt = 0; attempt < 50 && pkt == null; attempt++) begin
        int unsigned vc;
        vc = rng.below(NumVcs);
        if (!cfg.in_vc_legal(in_port, vc)) continue;
        pkt = vc_packet(in_port, vc, rng.below(NumPorts), mix_length());
        if (pkt.pred.fate != FateDeliver) pkt = null;
      end
      rng = saved;
      return pkt;
    endfunction

    task neighbor_load(int unsigned cycles);
      for (int n = 0; n < int'(cycles); n++) begin
        for (int p = 0; p < NumPorts; p++) begin
          while (rx_agents[p].queued() < 8) begin
            okr_packet pkt;
            pkt = neighbor_packet(p);
            if (pkt == null) begin
              dv_error($sformatf("testbench: no deliverable packet found for input %0d", p));
              break;
            end
            send(pkt);
          end
        end
        @(posedge clk);
      end
    endtask

    task watch_drain_status();
      status_watch_done = 1'b0;
      while (!traffic_stop) begin
        for (int p = 0; p < NumPorts && !traffic_stop; p++) begin
          bit [31:0] data;
          apb_read(port_addr(p, OffStatus), data);
          if (data[15:8] != 0 && !drain_seen) begin
            drain_seen = 1'b1;
            dv_error($sformatf("port %0d: VCs %b in drain against a neighbor like this router", p,
                               data[15:8]));
          end
        end
      end
      status_watch_done = 1'b1;
    endtask

    task watch_drain_pin();
      while (!traffic_stop) begin
        @(negedge clk);
        if (irq && !drain_seen) begin
          drain_seen = 1'b1;
          dv_error($sformatf("cycle %0d: drain count seen at irq_o against a neighbor like this router",
                             cycle));
        end
      end
    endtask

    function longint unsigned total_out_flits();
      longint unsigned total;
      total = 0;
      for (int p = 0; p < NumPorts; p++) total += sb.window_out_flits[p];
      return total;
    endfunction

    function int unsigned tx_span_max();
      tx_span_max = 0;
      for (int p = 0; p < NumPorts; p++) if (tx_meters[p].span_max > tx_span_max) tx_span_max = tx_meters[p].span_max;
    endfunction

    function int unsigned tx_late_max();
      tx_late_max = 0;
      for (int p = 0; p < NumPorts; p++) if (tx_meters[p].late_max > tx_late_max) tx_late_max = tx_meters[p].late_max;
    endfunction

    task test_wdog_neighbor();
      int unsigned lengths[3] = '{1, 5, 9};
      int unsigned below;
      int unsigned timeout;
      int unsigned window;
      int unsigned gap_max;
      int unsigned gap_port;
      bit [63:0] stream_seed;
      longint unsigned reference_flits[NumPorts];
      longint unsigned reference_total;
      longint unsigned neighbor_total;
      int worst;
      int change;
      build_env(1'b0);
      neighbor_roles();
      below = 0;
      void'($value$plusargs("wdog_below=%d", below));
      timeout = WdogSafe - below;
      for (int p = 0; p < NumPorts; p++) cfg.wdog_timeout[p] = timeout;
      reset_router();
      configure_router();
      bring_up();
      for (int p = 0; p < NumPorts; p++) begin
        tx_meters[p] = new();
        tx_meters[p].on = 1'b1;
        tx_agents[p].release_after_header = NeighborAfterHeader;
        tx_agents[p].release_after_tail = NeighborAfterTail;
        tx_agents[p].policy = CreditNeighbor;
      end

      // The sinks' own round trip at zero load matches the router's
      foreach (lengths[i]) begin
        for (int p = 0; p < NumPorts; p++) tx_meters[p].clear_figures();
        for (int n = 0; n < int'(NumPorts); n++) begin
          okr_packet pkt;
          int unsigned waited;
          do pkt = uniform_packet(rng.below(NumPorts), n, lengths[i], 1'b0);
          while (pkt.pred.fate != FateDeliver);
          send_and_wait(pkt);
          waited = 0;
          while (!tx_meters[n].paid() && waited < 200) begin
            @(posedge clk);
            waited++;
          end
          wait_cycles(4);
          if (tx_meters[n].flit_max != LoopCycles[lengths[i]] ||
              tx_meters[n].flit_min != LoopCycles[lengths[i]]) begin
            dv_error($sformatf("testbench: sink %0d returns %0d-flit credits after %0d to %0d cycles, the router after %0d",
                               n, lengths[i], tx_meters[n].flit_min, tx_meters[n].flit_max,
                               LoopCycles[lengths[i]]));
          end
        end
      end

      // Reference rate, credits returned at once
      apb_write(AddrIrqEnable, 32'h1 << CauseDrain);
      window = NumPorts >= 16 ? 2000 : 4000;
      stream_seed = rng.next64();
      for (int p = 0; p < NumPorts; p++) begin
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active  = NumVcs;
        tx_agents[p].policy = CreditImmediate;
        port_streams[p] = new(stream_seed ^ (64'(p) << 40));
      end
      neighbor_load(500);
      sb.window_on = 1'b1;
      neighbor_load(window);
      sb.window_on = 1'b0;
      reference_total = total_out_flits();
      for (int p = 0; p < NumPorts; p++) begin
        reference_flits[p] = sb.window_out_flits[p];
        sb.window_out_flits[p] = 0;
      end
      traffic_stop = 1'b1;
      wait_quiet();

      // The same streams against the neighbor sinks
      for (int p = 0; p < NumPorts; p++) begin
        tx_agents[p].policy = CreditNeighbor;
        tx_meters[p].clear_figures();
        port_streams[p] = new(stream_seed ^ (64'(p) << 40));
      end
      traffic_stop = 1'b0;
      drain_seen = 1'b0;
      fork
        watch_drain_status();
        watch_drain_pin();
      join_none
      neighbor_load(500);
      sb.window_on = 1'b1;
      neighbor_load(window);
      sb.window_on = 1'b0;
      neighbor_total = total_out_flits();
      traffic_stop = 1'b1;
      wait (status_watch_done);
      wait_quiet();

      // Rates and the longest wait for a return at the tx pins
      worst = 0;
      for (int p = 0; p < NumPorts; p++) begin
        int output_change;
        output_change = reference_flits[p] == 0 ? 0 :
            int'((longint'(sb.window_out_flits[p]) - longint'(reference_flits[p])) * 1000 / longint'(reference_flits[p]));
        if (output_change < 0) output_change = -output_change;
        if (output_change > worst) worst = output_change;
      end
      gap_max = 0;
      gap_port = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (tx_meters[p].gap_max > gap_max) begin
          gap_max = tx_meters[p].gap_max;
          gap_port = p;
        end
      end
      metrics.push_back($sformatf(
          "METRIC %s wdog_neighbor timeout=%0d stated_safe=%0d drain_seen=%0d longest_gap_at_tx=%0d (port %0d) vcs_at_tx=%0d span_max=%0d late_max=%0d",
          cfg.name(), timeout, WdogSafe, drain_seen, gap_max, gap_port, $countones(tx_meters[gap_port].vcs_seen),
          tx_span_max(), tx_late_max()));
      change = int'((longint'(neighbor_total) - longint'(reference_total)) * 1000 / longint'(reference_total));
      if (change < 0) change = -change;
      metrics.push_back($sformatf(
          "METRIC %s wdog_neighbor accepted_reference=%0.4f accepted_neighbor=%0.4f change=%0.1f%% bound=%0.1f%% worst_output_change=%0.1f%% window=%0d %s",
          cfg.name(), real'(reference_total) / real'(window * NumPorts),
          real'(neighbor_total) / real'(window * NumPorts), real'(change) / 10.0,
          real'(NeighborRateBound) / 10.0, real'(worst) / 10.0, window,
          choose(change <= int'(NeighborRateBound), "met", "MISSED")));
      if (gap_max > LoopGap) begin
        dv_error($sformatf("output %0d waited %0d cycles for a return on a VC with flits in flight, stated %0d",
                           gap_port, gap_max, LoopGap));
      end
      if (change > int'(NeighborRateBound)) begin
        dv_error($sformatf("the rate against the neighbor sinks changed by %0.1f%%, bound %0.1f%%",
                           real'(change) / 10.0, real'(NeighborRateBound) / 10.0));
      end
      drain_and_check();
    endtask

`include "tb_router_link_tests.svh"

    // COUNTERS CLEAR ON WRITE
    // A 1-flit packet with a bad header check, counted once at its input
    function okr_packet bad_header(int unsigned port);
      okr_packet pkt;
      pkt = fault_packet(port, FaultHdrCheck);
      pkt.len = 1;
      pkt.nflits = 1;
      pkt.fault_pos = 0;
      return pkt;
    endfunction

    // The model forgets what a cleared counter held
    function void forget_counter(int unsigned port, bit [31:0] offset);
      case (offset)
        OffRxPkts: sb.expect_counts.rx_pkts[port] = 0;
        OffRxFlits: sb.expect_counts.rx_flits[port] = 0;
        OffTxPkts: begin
          sb.obs_tx_pkts[port] = 0;
          sb.expect_counts.tx_pkts_min[port] = 0;
          sb.expect_counts.tx_pkts_max[port] = 0;
        end
        OffTxFlits: begin
          sb.obs_tx_flits[port] = 0;
          sb.expect_counts.tx_flits_min[port] = 0;
          sb.expect_counts.tx_flits_max[port] = 0;
        end
        default: sb.expect_counts.cause[port][(offset-OffCountCause)/4] = 0;
      endcase
    endfunction

    task test_counter_clear();
      int unsigned port;
      int unsigned target;
      int unsigned first_count;
      int unsigned later_count;
      bit [31:0] offsets[5];
      bit [31:0] data;
      bit error;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      port = rng.below(NumPorts);
      target = other_port(port);
      first_count = rng.range(3, 12);
      later_count = rng.range(3, 12);

      // N faults of one class, counted exactly, beside good traffic through the port
      for (int n = 0; n < int'(first_count); n++) begin
        send(bad_header(port));
        send(uniform_packet(port, target, random_length(), 1'b0));
      end
      wait_quiet();
      apb_read_expect(port_addr(port, OffCountCause + 4 * CauseHdrCheck), 32'hFFFF_FFFF, first_count,
                      $sformatf("port %0d COUNT_CAUSE[1] after %0d faults", port, first_count));
      apb_read_expect(port_addr(port, OffRxPkts), 32'hFFFF_FFFF, first_count,
                      $sformatf("port %0d RX_PKTS", port));

      // Each write clears its own counter and no other. A write of one byte lane is a write.
      offsets = '{OffCountCause + 4 * CauseHdrCheck, OffRxPkts, OffRxFlits, OffTxPkts, OffTxFlits};
      foreach (offsets[i]) begin
        int unsigned p;
        p = offsets[i] inside {OffTxPkts, OffTxFlits} ? target : port;
        apb_read(port_addr(p, offsets[i]), data);
        if (data == 0) dv_error($sformatf("port %0d register 0x%02h is zero before its clear", p,
                                          offsets[i]));
        if (i == 1) apb_access(1'b1, port_addr(p, offsets[i]), 32'h0, 4'b0100, 3'b001, data, error);
        else apb_access(1'b1, port_addr(p, offsets[i]), 32'(rng.next64()), 4'hF, 3'b001, data, error);
        if (error) dv_error($sformatf("port %0d register 0x%02h: write refused", p, offsets[i]));
        forget_counter(p, offsets[i]);
        apb_read_expect(port_addr(p, offsets[i]), 32'hFFFF_FFFF, 32'h0, $sformatf(
                        "port %0d register 0x%02h after a write", p, offsets[i]));
        for (int j = i + 1; j < 5; j++) begin
          int unsigned q;
          q = offsets[j] inside {OffTxPkts, OffTxFlits} ? target : port;
          apb_read(port_addr(q, offsets[j]), data);
          if (data == 0) dv_error($sformatf("port %0d register 0x%02h cleared by a write to 0x%02h",
                                            q, offsets[j], offsets[i]));
        end
      end

      // M more faults and packets, counted from zero
      for (int n = 0; n < int'(later_count); n++) begin
        send(bad_header(port));
        send(uniform_packet(port, target, random_length(), 1'b0));
      end
      wait_quiet();
      apb_read_expect(port_addr(port, OffCountCause + 4 * CauseHdrCheck), 32'hFFFF_FFFF, later_count,
                      $sformatf("port %0d COUNT_CAUSE[1] after %0d more faults", port, later_count));
      apb_read_expect(port_addr(port, OffRxPkts), 32'hFFFF_FFFF, later_count,
                      $sformatf("port %0d RX_PKTS after the clear", port));
      metrics.push_back($sformatf("METRIC %s counter_clear port=%0d first=%0d later=%0d",
                                  cfg.name(), port, first_count, later_count));
      drain_and_check();
    endtask

    // DRAIN AND DRAIN_CLEAR
    localparam int unsigned DrainTimeout = 600;  // the downstream's 193 credits are used first
    localparam int unsigned StallCredits = (VcReserve + SharedSlots) / MaxPktFlits * MaxPktFlits;

    function int sink_held(int unsigned port);
      int total;
      total = 0;
      for (int v = 0; v < NumVcs; v++) total += tx_agents[port].held[v];
      return total;
    endfunction

    task read_drain_state(int unsigned port, bit [7:0] drain, bit busy, string what);
      apb_read_expect(port_addr(port, OffStatus), 32'h0000_FF00, {16'h0, drain, 8'h0}, $sformatf(
                      "port %0d STATUS drain bits %s", port, what));
      apb_read_expect(port_addr(port, OffTxCreditStatus), 32'h0001_01FF,
                      {15'h0, busy, 7'h0, 9'(sink_held(port))}, $sformatf(
                      "port %0d TX_CREDIT_STATUS %s", port, what));
    endtask

    // Stops one sink and sends its output 9-flit packets on VC 0 until they take every credit
    // they can of the VC's 193 (21 packets), the VC drains and every packet that had not started is discarded. The sink
    // is left stopped.
    task stall_and_drain(int unsigned stuck);
      int unsigned waited;
      bit [31:0] data;
      sb.mark_stuck(stuck);
      tx_agents[stuck].policy = CreditStop;
      for (int n = 0; n < 30; n++) send(uniform_packet(other_port(stuck), stuck, MaxPktFlits, 1'b1));

      // Every credit taken, a packet waiting to start, no drain yet
      waited = 0;
      while (sink_held(stuck) < int'(StallCredits) && waited < DrainTimeout) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(8);
      if (sink_held(stuck) != int'(StallCredits)) begin
        dv_error($sformatf("output %0d: %0d downstream credits taken before its timeout, not %0d",
                           stuck, sink_held(stuck), StallCredits));
      end
      read_drain_state(stuck, 8'h00, 1'b1, "with a packet waiting for credits");

      // Drain, then the rest of the packets are discarded as they arrive
      waited = 0;
      data = '0;
      while (data[8] == 1'b0 && waited < 2 * DrainTimeout) begin
        apb_read(port_addr(stuck, OffStatus), data);
        waited++;
      end
      if (data[8] == 1'b0) dv_error($sformatf("output %0d: VC 0 never drained", stuck));
      for (int p = 0; p < NumPorts; p++) while (!rx_agents[p].idle()) @(posedge clk);
      waited = 0;
      data[16] = 1'b1;
      while (data[16] && waited < 200) begin
        apb_read(port_addr(stuck, OffTxCreditStatus), data);
        waited++;
      end
      wait_cycles(64);
      sb.settle_drained();
      sb.stuck_port[stuck] = 1'b0;
      read_drain_state(stuck, 8'h01, 1'b0, "in drain with nothing left to discard");
      apb_read_expect(port_addr(stuck, OffCountCause + 4 * CauseDrain), 32'hFFFF_FFFF,
                      sb.expect_counts.cause[stuck][CauseDrain], $sformatf(
                      "port %0d COUNT_CAUSE[15] in drain", stuck));
    endtask

    task wait_delivered(okr_packet pkt, int unsigned limit, string what);
      int unsigned waited;
      waited = 0;
      while (!pkt.done && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (!pkt.done) dv_error($sformatf("%s: not delivered in %0d cycles: %s", what, limit,
                                        pkt.describe()));
    endtask

    task test_drain_clear();
      int unsigned stuck;
      okr_packet pkt;
      okr_packet discarded[$];
      int unsigned settled;
      bit [31:0] count;
      build_env(1'b0);
      stuck = rng.below(NumPorts);
      cfg.wdog_timeout[stuck] = DrainTimeout;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;

      // DRAIN_CLEAR ends the drain. The watchdog is off first, so that it cannot drain the VC
      // again while its credits stay out. Turning it off does not end the drain.
      stall_and_drain(stuck);
      apb_write(port_addr(stuck, OffWdogTimeout), 32'h0);
      read_drain_state(stuck, 8'h01, 1'b0, "with the watchdog turned off in drain");
      apb_write(port_addr(stuck, OffDrainClear), 32'hFE);
      read_drain_state(stuck, 8'h01, 1'b0, "after DRAIN_CLEAR of the other VCs");
      apb_write(port_addr(stuck, OffDrainClear), 32'h01);
      read_drain_state(stuck, 8'h00, 1'b0, "after DRAIN_CLEAR of VC 0");

      // The next packet waits for credits rather than being discarded, and is delivered
      pkt = uniform_packet(other_port(stuck), stuck, 5, 1'b1);
      send(pkt);
      wait_sent(pkt, 1000, "packet after DRAIN_CLEAR");
      wait_cycles(100);
      read_drain_state(stuck, 8'h00, 1'b1, "with a packet waiting after DRAIN_CLEAR");
      apb_read_expect(port_addr(stuck, OffCountCause + 4 * CauseDrain), 32'hFFFF_FFFF,
                      sb.expect_counts.cause[stuck][CauseDrain], $sformatf(
                      "port %0d COUNT_CAUSE[15] after DRAIN_CLEAR", stuck));
      tx_agents[stuck].policy = CreditImmediate;
      wait_delivered(pkt, 2000, "packet after DRAIN_CLEAR and the credits");
      wait_quiet();
      read_drain_state(stuck, 8'h00, 1'b0, "once the credits came back");
      apb_write(port_addr(stuck, OffWdogTimeout), DrainTimeout);

      // Port reset ends the drain too
      stall_and_drain(stuck);
      rx_agents[stuck].ready_may_fall = 1'b1;
      apb_write(port_addr(stuck, OffCtrl), {16'h0, cfg.legal_vcs[stuck], 8'h01});
      apb_read_expect(port_addr(stuck, OffStatus), 32'h0000_FF07, 32'h0, $sformatf(
                      "port %0d STATUS in port reset after a drain", stuck));
      rx_agents[stuck].want_up = 1'b0;
      wait_cycles(8);

      // Packets that reach it in port reset are discarded there, not drained
      for (int n = 0; n < 3; n++) begin
        pkt = uniform_packet(other_port(stuck), stuck, random_length(), 1'b1);
        send(pkt);
        discarded.push_back(pkt);
      end
      foreach (discarded[i]) wait_sent(discarded[i], 1000, "packet for a port in port reset");
      count = 0;
      for (int n = 0; n < 100 && count < 3; n++) begin
        apb_read(port_addr(stuck, OffCountCause + 4 * CauseTxPortReset), count);
      end
      settled = sb.settle_port_reset(stuck);
      if (count != 3 || settled != 3) begin
        dv_error($sformatf("port %0d: 3 packets sent to it in port reset, COUNT_CAUSE[17] %0d, %0d not delivered",
                           stuck, count, settled));
      end

      // Out of port reset, the next session's packet is delivered
      tx_agents[stuck].policy = CreditImmediate;
      apb_write(port_addr(stuck, OffCtrl), {16'h0, cfg.legal_vcs[stuck], 8'h00});
      rx_agents[stuck].want_up = 1'b1;
      wait_link(stuck, 3000);
      rx_agents[stuck].ready_may_fall = 1'b0;

      // The sink starts its session a cycle after the link, and then pays its advertisement
      wait_cycles(4);
      for (int n = 0; n < 4000 && !tx_agents[stuck].advertisement_paid(); n++) @(posedge clk);
      if (!tx_agents[stuck].advertisement_paid()) dv_error("the sink did not pay its advertisement");
      wait_cycles(16);
      read_drain_state(stuck, 8'h00, 1'b0, "in the session after port reset");
      pkt = uniform_packet(other_port(stuck), stuck, 9, 1'b1);
      send(pkt);
      wait_delivered(pkt, 2000, "packet after port reset");
      metrics.push_back($sformatf("METRIC %s drain_clear port=%0d drained=%0d tx_port_reset=%0d",
                                  cfg.name(), stuck, sb.expect_counts.cause[stuck][CauseDrain],
                                  count));
      sb.link_downs[stuck] = 0;
      drain_and_check();
    endtask

    // CAUSES WITHOUT A LOG RECORD
    int unsigned log_taken[NumPorts][NumCauses];  // records read, by port and cause

    function bit logged_cause(int unsigned cause);
      return cause != 0 && cause < NumCauses &&
          !(cause inside {CauseDrain, CauseTxLinkDown, CauseTxPortReset});
    endfunction

    // Records the model expects in the log, as every logged event since reset less those read
    function int unsigned log_expected();
      int unsigned total;
      total = 0;
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 1; c < NumCauses; c++) begin
          if (logged_cause(c)) total += sb.expect_counts.cause[p][c] - log_taken[p][c];
        end
      end
      return total;
    endfunction

    function int unsigned records_read();
      int unsigned total;
      total = 0;
      foreach (log_taken[p, c]) total += log_taken[p][c];
      return total;
    endfunction

    task check_log_against_model(string what);
      bit [31:0] count;
      bit [31:0] record;
      wait_cycles(NumPorts + 16);
      apb_read_expect(AddrLogLost, 32'hFFFF_FFFF, 32'h0, $sformatf("LOG_LOST %s", what));
      apb_read(AddrLogCount, count);
      if (count != log_expected()) begin
        dv_error($sformatf("LOG_COUNT %0d %s, the model expects %0d records", count, what,
                           log_expected()));
      end
      for (int n = 0; n < int'(count); n++) begin
        int unsigned port;
        int unsigned cause;
        apb_read(AddrLogData, record);
        port  = record[29:24];
        cause = record[20:16];
        if (!record[31] || port >= NumPorts || !logged_cause(cause) ||
            log_taken[port][cause] >= sb.expect_counts.cause[port][cause]) begin
          dv_error($sformatf("log record 0x%08h %s: port %0d cause %0d not expected", record, what,
                             port, cause));
        end else log_taken[port][cause]++;
      end
    endtask

    // Drops the link of one output as its tx shows a middle flit, so that packet is cut.
    task cut_middle(int unsigned victim);
      int unsigned waited;
      int unsigned cuts;
      okr_packet open_pkts[$];
      link_flit_t flit;
      bit found;
      cuts = sb.tx_cut_count[victim];
      found = 1'b0;
      waited = 0;
      while (!found && waited < 4000) begin
        int unsigned open_count;
        open_count = 0;
        foreach (open_pkts[i]) if (!open_pkts[i].done) open_count++;
        if (open_count < 4) begin
          open_pkts.push_back(uniform_packet(other_port(victim), victim, MaxPktFlits, 1'b0));
          send(open_pkts[$]);
        end
        @(negedge clk);
        waited++;
        flit = tx_flit[victim];
        found = flit.valid && link_up[victim] && flit_position(flit) == PositionMiddle;
      end
      if (!found) dv_error($sformatf("output %0d never showed a middle flit", victim));
      link_cut[victim] = 1'b1;
      rx_agents[victim].want_up = 1'b0;
      @(negedge clk);
      link_cut[victim] = 1'b0;
      wait_cycles(20);
      rx_agents[victim].want_up = 1'b1;
      wait_link(victim, 3000);
      wait_quiet();
      if (sb.tx_cut_count[victim] == cuts) dv_error($sformatf("output %0d cut no packet", victim));
    endtask

    task test_log_silent();
      int unsigned ports[$];
      int unsigned stuck;
      int unsigned reset_port;
      int unsigned cut_port;
      int unsigned settled;
      bit [31:0] count;
      okr_packet discarded[$];
      build_env(1'b0);
      foreach (log_taken[p, c]) log_taken[p][c] = 0;
      for (int p = 0; p < NumPorts; p++) ports.push_back(p);
      shuffle(ports);
      stuck = ports[0];
      reset_port = ports[1];
      cut_port = ports[2];
      cfg.wdog_timeout[stuck] = DrainTimeout;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;

      // Drained packets, then the credits come back and end the drain
      stall_and_drain(stuck);
      tx_agents[stuck].policy = CreditImmediate;
      wait_quiet();
      read_drain_state(stuck, 8'h00, 1'b0, "after the credits came back");

      // Packets discarded at a tx in port reset
      rx_agents[reset_port].ready_may_fall = 1'b1;
      apb_write(port_addr(reset_port, OffCtrl), {16'h0, cfg.legal_vcs[reset_port], 8'h01});
      wait_cycles(6);
      rx_agents[reset_port].want_up = 1'b0;
      wait_cycles(8);
      for (int n = 0; n < 4; n++) begin
        discarded.push_back(uniform_packet(other_port(reset_port), reset_port, random_length(),
                                           1'b0));
        send(discarded[$]);
      end
      foreach (discarded[i]) wait_sent(discarded[i], 1000, "packet for a port in port reset");
      count = 0;
      for (int n = 0; n < 100 && count < 4; n++) begin
        apb_read(port_addr(reset_port, OffCountCause + 4 * CauseTxPortReset), count);
      end
      settled = sb.settle_port_reset(reset_port);
      if (settled != 4) dv_error($sformatf("%0d of 4 packets discarded in port reset", settled));
      apb_write(port_addr(reset_port, OffCtrl), {16'h0, cfg.legal_vcs[reset_port], 8'h00});
      rx_agents[reset_port].want_up = 1'b1;
      wait_link(reset_port, 3000);
      rx_agents[reset_port].ready_may_fall = 1'b0;

      // A packet cut at the pins by a link-down
      cut_middle(cut_port);
      for (int p = 0; p < NumPorts; p++) sb.link_downs[p] = 0;

      // None of these wrote a record, and two header faults write one each
      check_log_against_model("after drain, port reset and a cut");
      send(bad_header(stuck));
      send(bad_header(cut_port));
      wait_quiet();
      check_log_against_model("after two header faults");
      metrics.push_back($sformatf(
                        "METRIC %s log_silent drain=%0d tx_link_down=%0d tx_port_reset=%0d records=%0d",
                        cfg.name(), sb.expect_counts.cause[stuck][CauseDrain],
                        sb.expect_counts.cause[cut_port][CauseTxLinkDown],
                        sb.expect_counts.cause[reset_port][CauseTxPortReset], records_read()));
      if (sb.expect_counts.cause[stuck][CauseDrain] == 0) dv_error("no packet was drained");
      drain_and_check();
    endtask

    // RESET RELEASE
    // Nothing moves at a port in reset and in the four cycles of its synchronized release, and
    // every port then sits in port reset, so none comes up before software clears it.
    task watch_reset_outputs(int unsigned cycles, bit in_reset, string what);
      for (int n = 0; n < int'(cycles); n++) begin
        @(negedge clk);
        if (tx_valid_bits() != '0 || credit_valid_bits() != '0 || ready != '0 || link_up != '0 ||
            irq || (in_reset && pready)) begin
          dv_error($sformatf(
                   "cycle %0d %s (%0d): tx valid %b credit valid %b ready %b link_up %b pready %0d irq %0d",
                   cycle, what, n, tx_valid_bits(), credit_valid_bits(), ready, link_up, pready, irq
                   ));
          break;
        end
      end
    endtask

    task test_reset_release();
      int unsigned waited;
      for (int round = 0; round < 2; round++) begin
        if (round == 0) begin
          build_env(1'b1);
          reset_router();
        end
        configure_router();
        bring_up();
        random_traffic(random_packets_per_port(), cycle + rng.range(300, 1500));

        // Reset with flits on the tx pins, a long one and then a single cycle
        waited = 0;
        @(negedge clk);
        while (tx_valid_bits() == '0 && waited < 500) begin
          @(negedge clk);
          waited++;
        end
        if (tx_valid_bits() == '0) dv_error("no tx flit at the pins to reset under");
        $display("tb_router: cycle %0d reset of %0d cycles, tx valid %b", cycle,
                 round == 0 ? 12 : 1, tx_valid_bits());
        rst_n = 1'b0;
        build_env(1'b1);
        for (int p = 0; p < NumPorts; p++) rx_agents[p].want_up = 1'b1;
        watch_reset_outputs(round == 0 ? 12 : 1, 1'b1, "in reset");
        rst_n = 1'b1;
        watch_reset_outputs(4, 1'b1, "in the synchronized release");
        watch_reset_outputs(200, 1'b0, "after reset, in port reset");
      end
      configure_router();
      bring_up();
      random_traffic(random_packets_per_port() / 2, 0);
      drain_and_check();
    endtask

    // FAULTS OF ONE HEADER IN ORDER
    // A header with several faults counts once, by the first in the order of the interface
    // notes: poison, header check, bad VC, destination range. VC 7 is illegal at every port.
    typedef enum int {
      OrderCheckVc,
      OrderVcRange,
      OrderCheckRange,
      OrderPoisonCheck,
      OrderPoisonVc,
      OrderAll
    } order_case_e;

    function okr_packet order_packet(int unsigned port, order_case_e which);
      okr_packet pkt;
      bit [DestW-1:0] dest;
      bit bad_vc;
      bit bad_range;
      bit bad_check;
      bit poison;
      bad_check = which inside {OrderCheckVc, OrderCheckRange, OrderPoisonCheck, OrderAll};
      bad_vc = which inside {OrderCheckVc, OrderVcRange, OrderPoisonVc, OrderAll};
      bad_range = which inside {OrderVcRange, OrderCheckRange, OrderAll};
      poison = which inside {OrderPoisonCheck, OrderPoisonVc, OrderAll};
      dest = bad_range ? cfg.dest_limit[port] + 1 : cfg.dest_for_port(other_port(port));
      pkt = sb.create(port, bad_vc ? 7 : 0, make_header(dest, 1'b0, 2'b00, 1'b0), random_length());
      if (poison) begin
        if (bad_check) pkt.hdr.check ^= 8'(rng.range(1, 255));
        pkt.fault = FaultPoison;
        pkt.fault_pos = 0;
      end else if (bad_check) begin
        pkt.fault = FaultHdrCheck;
        pkt.check_flip = 8'(rng.range(1, 255));
      end else begin
        pkt.fault = FaultBadVc;
      end
      return pkt;
    endfunction

    task test_fault_order();
      cause_e first_fault[order_case_e];
      build_env(1'b0);
      for (int p = 0; p < NumPorts; p++) cfg.legal_vcs[p] = 8'h7F;
      cfg.dest_limit_all();
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      first_fault = '{
          OrderCheckVc: CauseHdrCheck,
          OrderVcRange: CauseBadVc,
          OrderCheckRange: CauseHdrCheck,
          OrderPoisonCheck: CausePoison,
          OrderPoisonVc: CausePoison,
          OrderAll: CausePoison
      };
      for (int round = 0; round < 4; round++) begin
        foreach (first_fault[which]) begin
          okr_packet pkt;
          pkt = order_packet(rng.below(NumPorts), which);
          send(pkt);
          if (pkt.pred.fate != FateDrop || pkt.pred.cause != first_fault[which]) begin
            dv_error($sformatf("model gives %s for %s, the interface order gives %s",
                               fate_name(pkt.pred), which.name(), first_fault[which].name()));
          end
          wait_cycles(rng.range(0, 20));
        end
      end
      wait_quiet();
      wait_cycles(NumPorts + 16);
      check_log();
      drain_and_check();
    endtask

    // DISCARD ACROSS A SESSION END
    // A VC discards the rest of a bad packet, either one with a counted fault that a link-down
    // cuts or one cut by the open-packet timeout, and the session ends while it does. In the
    // next session the VC has no open packet, so flits without first on it are one framing run
    // whatever their poison bits, and a first flit starts a new packet. A poisoned run without
    // first on a closed VC of the same session counts as framing only, too.
    typedef enum int {
      DiscardHeaderCheck,
      DiscardTimeout,
      DiscardPoison
    } discard_e;

    localparam int unsigned DiscardRounds = 9;

    // A run of 1 to 5 flits without first, with poison set on at least one of them
    function okr_packet run_without_first(int unsigned port, int unsigned vc, bit no_last);
      okr_packet run;
      run = vc_packet(port, vc, other_port(port), MaxPktFlits);
      run.fault = FaultFraming;
      run.nflits = rng.range(1, 5);
      run.no_last = no_last;
      do run.poison_flits = 16'(rng.below(1 << run.nflits)); while (run.poison_flits == '0);
      return run;
    endfunction

    // Every cause counter of the port against the model, named by the step just taken
    task check_port_causes(int unsigned port, string what);
      bit [31:0] data;
      for (int c = 1; c < NumCauses; c++) begin
        apb_read(port_addr(port, OffCountCause + 4 * c), data);
        if (data != sb.expect_counts.cause[port][c]) begin
          dv_error($sformatf(
                   "%s: port %0d COUNT_CAUSE[%0d] (%s) is %0d, the model expects %0d",
                   what,
                   port,
                   c,
                   cause_e'(c),
                   data,
                   sb.expect_counts.cause[port][c]
                   ));
        end
      end
    endtask

    task wait_rx_idle(int unsigned port, string what);
      int unsigned waited;
      waited = 0;
      while (!rx_agents[port].idle() && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
      if (!rx_agents[port].idle())
        dv_error($sformatf("testbench: %s, rx %0d did not send its packets", what, port));
    endtask

    task test_session_discard();
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      for (int round = 0; round < int'(DiscardRounds); round++) begin
        discard_e kind;
        int unsigned victim;
        int unsigned legal[$];
        int unsigned vc;
        int unsigned len;
        int unsigned flits_in;
        int unsigned late_flits;
        int unsigned waited;
        int unsigned count;
        cause_e bad_cause;
        okr_packet bad;
        okr_packet run;
        okr_packet side;
        string what;
        kind   = discard_e'(round % 3);
        victim = rng.below(NumPorts);
        legal.delete();
        for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(victim, v)) legal.push_back(v);
        shuffle(legal);
        vc = legal[0];
        what = $sformatf("round %0d (%s, port %0d vc %0d)", round, kind.name(), victim, vc);
        traffic_stop = 1'b0;
        fork
          other_traffic(victim, 1'b0);
        join_none

        // Poisoned run without first on a closed VC, ended by a good packet
        side = run_without_first(victim, legal[legal.size()-1], rng.chance(50));
        send(side);
        send_and_wait(vc_packet(victim, side.in_vc, other_port(victim), random_length()));
        check_port_causes(victim, $sformatf(
                          "%s, after a run of %0d flits without first on vc %0d, poison %b",
                          what,
                          side.nflits,
                          side.in_vc,
                          side.poison_flits
                          ));

        // Good packets on the VC, then the bad packet
        count = rng.below(3);
        for (int n = 0; n < int'(count); n++) begin
          send(vc_packet(victim, vc, other_port(victim), random_length()));
        end
        wait_rx_idle(victim, what);
        len = rng.range(kind == DiscardPoison ? 3 : 2, MaxPktFlits);
        bad = vc_packet(victim, vc, other_port(victim), len);
        late_flits = 0;
        if (kind == DiscardTimeout) begin
          flits_in   = rng.range(1, len - 1);
          bad.fault  = FaultTruncation;
          bad.nflits = flits_in;
          send(bad);
          wait_sent(bad, 3000, what);
          while (cycle < rx_agents[victim].tail_cycle[vc] + OpenTimeoutWait) @(posedge clk);
          sb.rx_open_timeout(bad);
          rx_agents[victim].tail_missing[vc] = null;

          // In some rounds more flits without first come while the VC discards, with no last
          if (rng.chance(50)) begin
            okr_packet late;
            late = run_without_first(victim, vc, 1'b1);
            late_flits = late.nflits;
            send(late);
            wait_sent(late, 3000, what);
            if (late.pred.cause != CauseNone)
              dv_error($sformatf(
                       "%s: model counts a run without first on a discarding VC as %s",
                       what,
                       late.pred.cause.name()
                       ));
          end
        end else begin
          // The upstream holds the flit after flits_in, so the link-down cuts the packet there
          if (kind == DiscardHeaderCheck) begin
            flits_in = rng.range(1, len - 1);
            bad.fault = FaultHdrCheck;
            bad.check_flip = 8'(rng.range(1, 255));
          end else begin
            flits_in = rng.range(2, len - 1);
            bad.fault = FaultPoison;
            bad.fault_pos = rng.range(1, flits_in - 1);
          end
          rx_agents[victim].hold_position[vc] = flits_in;
          rx_agents[victim].hold_cycles[vc]   = 1_000_000;
          send(bad);
          waited = 0;
          while (!(rx_agents[victim].active[vc] == bad && rx_agents[victim].position[vc] == flits_in) &&
                 waited < 3000) begin
            @(posedge clk);
            waited++;
          end
          if (waited == 3000)
            dv_error($sformatf(
                     "testbench: %s, flit %0d of the bad packet never held", what, flits_in));
        end

        // Link-down with the VC discarding
        wait_cycles(rng.range(1, 40));
        rx_agents[victim].want_up = 1'b0;
        waited = 0;
        while (link_up[victim] && waited < 100) begin
          @(posedge clk);
          waited++;
        end
        rx_agents[victim].hold_position[vc] = 0;
        case (kind)
          DiscardHeaderCheck: bad_cause = CauseHdrCheck;
          DiscardTimeout: bad_cause = CauseTruncation;
          default: bad_cause = CausePoison;
        endcase
        if (bad.pred.fate != FateDrop || bad.pred.cause != bad_cause || bad.rx_flits() != flits_in)
          dv_error($sformatf(
                   "%s: model settles the bad packet as %s with %0d flits, sent %0d",
                   what,
                   fate_name(
                       bad.pred
                   ),
                   bad.rx_flits(),
                   flits_in
                   ));
        wait_cycles(8);
        check_port_causes(
            victim, $sformatf(
            "%s, after the link-down that ended the discard of %s", what, bad.describe()));
        wait_cycles(rng.range(5, 60));
        rx_agents[victim].want_up = 1'b1;
        wait_link(victim, 3000);

        // Next session: a run without first on the VC, then good packets on it and the others
        run = run_without_first(victim, vc, rng.chance(50));
        send(run);
        if (run.pred.cause != CauseFraming)
          dv_error($sformatf(
                   "%s: model counts the run without first in the next session as %s",
                   what,
                   run.pred.cause.name()
                   ));
        count = rng.range(1, 3);
        for (int n = 0; n < int'(count); n++) begin
          send(vc_packet(victim, vc, other_port(victim), random_length()));
        end
        for (int i = 1; i < legal.size(); i++) begin
          count = rng.below(3);
          for (int n = 0; n < int'(count); n++) begin
            send(vc_packet(victim, legal[i], other_port(victim), random_length()));
          end
        end
        wait_rx_idle(victim, what);
        traffic_stop = 1'b1;
        wait_quiet();
        check_port_causes(victim, $sformatf(
                          "%s, after a run of %0d flits without first (poison %b, last %0d) in the next session",
                          what,
                          run.nflits,
                          run.poison_flits,
                          !run.no_last
                          ));
        metrics.push_back($sformatf(
                          "METRIC %s session_discard round=%0d case=%s port=%0d vc=%0d bad_flits=%0d late_flits=%0d run_flits=%0d run_poison=%b run_last=%0d framing=%0d poison=%0d",
                          cfg.name(),
                          round,
                          kind.name(),
                          victim,
                          vc,
                          flits_in,
                          late_flits,
                          run.nflits,
                          run.poison_flits,
                          !run.no_last,
                          sb.expect_counts.cause[victim][CauseFraming],
                          sb.expect_counts.cause[victim][CausePoison]
                          ));
      end
      check_no_tx_loss();
      drain_and_check();
    endtask

    // REQUESTS THAT MEET IN ONE CYCLE
    // A bad header is sent at each offset in turn against a write started at a fixed time, so
    // that its count lands before, in and after the cycle of the write. Then a steady stream of
    // bad headers meets repeated writes. The cover bind modules keep the register by the stated
    // rule, from the unit's own request and event inputs, and every read must match it.
    localparam int unsigned RaceLead = 24;
    localparam int unsigned RaceSettle = 80;
    localparam bit [31:0] IrqCauseBits = 32'h001F_FFFE;  // bit 31 fills with the log, unmodelled

    task race_trial(int unsigned port, int unsigned offset, bit [31:0] addr, bit [31:0] wdata);
      okr_packet pkt;
      pkt = bad_header(port);
      fork
        begin
          wait_cycles(offset);
          send(pkt);
        end
      join_none
      wait_cycles(RaceLead);
      apb_write(addr, wdata);
      wait_cycles(RaceSettle);
    endtask

    bit race_stream_stop;
    bit race_writes_done;
    int unsigned race_stream_sent;

    // The writes stop shortly before the stream ends, so that the last reads are not zero.
    task fault_stream(int unsigned port, int unsigned packets);
      race_stream_sent = 0;
      rx_agents[port].gap_percent = 0;
      rx_agents[port].max_active  = 4;
      while (race_stream_sent < packets) begin
        while (rx_agents[port].queued() < 6 && race_stream_sent < packets) begin
          send(bad_header(port));
          race_stream_sent++;
        end
        if (race_stream_sent + 40 >= packets) race_stream_stop = 1'b1;
        @(posedge clk);
      end
      wait_quiet();
      race_stream_stop = 1'b1;
      while (!race_writes_done) @(posedge clk);
    endtask

    task race_writes(bit [31:0] addr, bit [31:0] wdata);
      race_writes_done = 1'b0;
      while (!race_stream_stop) begin
        apb_write(addr, wdata);
        wait_cycles(rng.range(0, 6));
      end
      race_writes_done = 1'b1;
    endtask

`ifdef OKR_RACE_MONITORS
    // The port register block registers its event inputs once before the counters, as the
    // microarchitecture notes place it, so the clear wins against the event of the cycle before
    // its own at the block's inputs, and the event of the clear's own cycle is counted after it.
    task test_counter_race();
      int unsigned port;
      bit [31:0] addr;
      bit [31:0] data;
      longint unsigned sent;
      int unsigned races;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      port = rng.below(NumPorts);
      addr = port_addr(port, OffCountCause + 4 * CauseHdrCheck);
      okr_race_pkg::counter_port = port;
      okr_race_pkg::counter_cause = CauseHdrCheck;
      okr_race_pkg::counter_events = 0;
      okr_race_pkg::counter_races = 0;
      okr_race_pkg::counter_window_races = 0;
      apb_write(addr, 32'h0);
      sent = 0;

      // Offsets around the write
      for (int offset = 0; offset <= 2 * RaceLead; offset++) begin
        race_trial(port, offset, addr, 32'h0);
        sent++;
        apb_read(addr, data);
        if (data != okr_race_pkg::counter_expect) begin
          dv_error($sformatf("offset %0d: COUNT_CAUSE[1] %0d, %0d by the clear-wins rule", offset,
                             data, okr_race_pkg::counter_expect));
        end
      end
      races = okr_race_pkg::counter_races;
      if (races == 0) dv_error("no fault reached the counter inputs in the cycle of a clear");
      metrics.push_back($sformatf("METRIC %s counter_race clears_met_by_an_event=%0d", cfg.name(),
                                  races));

      // A steady stream against repeated clears
      race_stream_stop = 1'b0;
      race_writes_done = 1'b0;
      fork
        race_writes(addr, 32'hFFFF_FFFF);
      join_none
      fault_stream(port, 600);
      sent += race_stream_sent;
      wait_cycles(32);
      apb_read(addr, data);
      if (data != okr_race_pkg::counter_expect) begin
        dv_error($sformatf("after the stream: COUNT_CAUSE[1] %0d, %0d by the clear-wins rule", data,
                           okr_race_pkg::counter_expect));
      end

      // One count each at the block's inputs, and the clears met increments
      if (okr_race_pkg::counter_events != sent) begin
        dv_error($sformatf("%0d bad headers sent, %0d counts at the port's counter inputs", sent,
                           okr_race_pkg::counter_events));
      end
      metrics.push_back($sformatf("METRIC %s counter_race sent=%0d races=%0d window_races=%0d final=%0d",
                                  cfg.name(), sent, okr_race_pkg::counter_races,
                                  okr_race_pkg::counter_window_races, data));
      if (okr_race_pkg::counter_window_races == 0) begin
        dv_error("no clear met increments in its input cycle and the one before");
      end
      sb.expect_counts.cause[port][CauseHdrCheck] = data;
      okr_race_pkg::counter_port = -1;
      drain_and_check();
    endtask

    task test_irq_race();
      bit [31:0] data;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      apb_write(AddrIrqStatus, 32'hFFFF_FFFF);
      okr_race_pkg::irq_expect = '0;
      okr_race_pkg::irq_races = 0;
      okr_race_pkg::irq_watch = 1'b1;

      // Offsets around the W1C, from every port in turn
      for (int offset = 0; offset <= 2 * RaceLead; offset++) begin
        race_trial(offset % NumPorts, offset, AddrIrqStatus, 32'h1 << CauseHdrCheck);
        apb_read(AddrIrqStatus, data);
        if ((data & IrqCauseBits) != okr_race_pkg::irq_expect) begin
          dv_error($sformatf("offset %0d: IRQ_STATUS 0x%08h, causes 0x%08h by the set-wins rule",
                             offset, data, okr_race_pkg::irq_expect));
        end
      end
      metrics.push_back($sformatf("METRIC %s irq_race sweep_races=%0d", cfg.name(),
                                  okr_race_pkg::irq_races));
      if (okr_race_pkg::irq_races == 0) dv_error("no bit was set in the cycle of its W1C in the sweep");

      // A steady stream against repeated clears
      race_stream_stop = 1'b0;
      race_writes_done = 1'b0;
      fork
        race_writes(AddrIrqStatus, 32'h1 << CauseHdrCheck);
      join_none
      fault_stream(rng.below(NumPorts), 600);
      wait_cycles(32);
      apb_read(AddrIrqStatus, data);
      if ((data & IrqCauseBits) != okr_race_pkg::irq_expect) begin
        dv_error($sformatf("after the stream: IRQ_STATUS 0x%08h, causes 0x%08h by the set-wins rule",
                           data, okr_race_pkg::irq_expect));
      end
      metrics.push_back($sformatf("METRIC %s irq_race races=%0d", cfg.name(),
                                  okr_race_pkg::irq_races));

      // One more fault leaves the bit set for the end checks
      send(bad_header(0));
      wait_quiet();
      okr_race_pkg::irq_watch = 1'b0;
      drain_and_check();
    endtask

    task test_log_lost_race();
      int unsigned port;
      bit [31:0] data;
      longint unsigned sent;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      port = rng.below(NumPorts);

      // A full log, filled slowly so that no record is lost on the way, then every later
      // record is lost
      for (int n = 0; n < 16; n++) begin
        send(bad_header(port));
        wait_cycles(16);
      end
      wait_quiet();
      wait_cycles(NumPorts + 16);
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'd16, "LOG_COUNT of a full log");
      apb_read_expect(AddrLogLost, 32'hFFFF_FFFF, 32'h0, "LOG_LOST of a full log");
      okr_race_pkg::lost_expect = 0;
      okr_race_pkg::lost_records = 0;
      okr_race_pkg::lost_races = 0;
      okr_race_pkg::lost_watch = 1'b1;
      sent = 0;

      // Offsets around the write
      for (int offset = 0; offset <= 2 * RaceLead; offset++) begin
        race_trial(port, offset, AddrLogLost, 32'h0);
        sent++;
        apb_read(AddrLogLost, data);
        if (data != okr_race_pkg::lost_expect) begin
          dv_error($sformatf("offset %0d: LOG_LOST %0d, %0d with the record counted after the clear",
                             offset, data, okr_race_pkg::lost_expect));
        end
      end
      metrics.push_back($sformatf("METRIC %s log_lost_race sweep_races=%0d", cfg.name(),
                                  okr_race_pkg::lost_races));
      if (okr_race_pkg::lost_races == 0) dv_error("no record was lost in the cycle of a write in the sweep");

      // A steady stream against repeated writes
      race_stream_stop = 1'b0;
      race_writes_done = 1'b0;
      fork
        race_writes(AddrLogLost, 32'h0);
      join_none
      fault_stream(port, 600);
      sent += race_stream_sent;
      wait_cycles(NumPorts + 16);
      apb_read(AddrLogLost, data);
      if (data != okr_race_pkg::lost_expect) begin
        dv_error($sformatf("after the stream: LOG_LOST %0d, %0d with records counted after the clear",
                           data, okr_race_pkg::lost_expect));
      end
      apb_read_expect(AddrLogCount, 32'hFFFF_FFFF, 32'd16, "LOG_COUNT after the lost records");

      // Every record lost, and the race happened
      if (okr_race_pkg::lost_records != sent) begin
        dv_error($sformatf("%0d records lost to a full log, %0d added at the log's lost count", sent,
                           okr_race_pkg::lost_records));
      end
      metrics.push_back($sformatf("METRIC %s log_lost_race lost=%0d races=%0d final=%0d",
                                  cfg.name(), sent, okr_race_pkg::lost_races, data));
      okr_race_pkg::lost_watch = 1'b0;
      for (int n = 0; n < 16; n++) apb_read(AddrLogData, data);
      drain_and_check();
    endtask
`else
    // The race monitors sit in the cover bind modules, which this build left out
    task test_counter_race();
      dv_error("built without the cover bind modules, so the same-cycle case cannot be seen");
    endtask

    task test_irq_race();
      dv_error("built without the cover bind modules, so the same-cycle case cannot be seen");
    endtask

    task test_log_lost_race();
      dv_error("built without the cover bind modules, so the same-cycle case cannot be seen");
    endtask
`endif

`include "tb_router_rule_tests.svh"
`include "tb_router_reset_tests.svh"
`include "tb_router_stress_tests.svh"

  endclass

  // MAIN
  okr_router_tests tests;

  initial begin
    // Reset falls after time zero, so that every flop sees its edge whatever its initial value
    rst_n = 1'b1;
    link_cut = '0;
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
      "converge_share": tests.test_converge_share();
      "converge_vc": tests.test_converge_vc();
      "stamp_wrap": tests.test_stamp_wrap();
      "stuck_output": tests.test_stuck_output(okr_router_tests::StuckCredits);
      "stuck_link_down": tests.test_stuck_output(okr_router_tests::StuckLinkDown);
      "stuck_resume": tests.test_stuck_output(okr_router_tests::StuckResume);
      "stuck_output_full": tests.test_stuck_output(okr_router_tests::StuckCredits, 1'b1);
      "stuck_link_down_full": tests.test_stuck_output(okr_router_tests::StuckLinkDown, 1'b1);
      "stuck_flap": tests.test_stuck_flap();
      "csr_errors": tests.test_csr_errors();
      "ecc_inject": tests.test_ecc_inject();
      "irq": tests.test_irq();
      "port_reset": tests.test_port_reset();
      "ready_gate": tests.test_ready_gate();
      "tail_lost": tests.test_tail_lost();
      "session_discard": tests.test_session_discard();
      "excess_credit": tests.test_excess_credit();
      "commit_race": tests.test_commit_race(1'b0);
      "commit_rewrite": tests.test_commit_race(1'b1);
      "commit_port_reset": tests.test_commit_port_reset();
      "reservation_boundary": tests.test_reservation_boundary();
      "log_lost": tests.test_log_lost();
      "adaptive_detour": tests.test_adaptive_detour();
      "up_balance": tests.test_up_balance();
      "bad_neighbor": tests.test_bad_neighbor(1'b1);
      "bad_neighbor_links_up": tests.test_bad_neighbor(1'b0);
      "reservation_faults": tests.test_reservation_faults();
      "excess_record": tests.test_excess_record();
      "tail_at_down": tests.test_tail_at_down();
      "tx_down_position": tests.test_tx_down_position();
      "overrun": tests.test_overrun();
      "link_flap": tests.test_link_flap();
      "link_residue": tests.test_link_residue();
      "port_reset_hold": tests.test_port_reset_hold();
      "downstream_residue": tests.test_downstream_residue();
      "credit_round_trip": tests.test_credit_round_trip();
      "wdog_neighbor": tests.test_wdog_neighbor();
      "port_reset_discard": tests.test_port_reset_discard();
      "port_reset_tail": tests.test_port_reset_tail();
      "link_loss": tests.test_link_loss();
      "counter_clear": tests.test_counter_clear();
      "drain_clear": tests.test_drain_clear();
      "log_silent": tests.test_log_silent();
      "reset_release": tests.test_reset_release();
      "counter_race": tests.test_counter_race();
      "irq_race": tests.test_irq_race();
      "log_lost_race": tests.test_log_lost_race();
      "fault_order": tests.test_fault_order();
      "session_edges": tests.test_session_edges();
      "session_restart": tests.test_session_restart();
      "first_cycle_credit": tests.test_first_cycle_credit();
      "open_timeout_edge": tests.test_open_timeout_edge();
      "drain_end": tests.test_drain_end();
      "table_strobes": tests.test_table_strobes();
      "port_reset_uturn": tests.test_port_reset_uturn(okr_router_tests::UturnOne);
      "port_reset_uturn_pair": tests.test_port_reset_uturn(okr_router_tests::UturnPair);
      "port_reset_uturn_wdog": tests.test_port_reset_uturn(okr_router_tests::UturnWatchdog);
      "ds_credits_max": tests.test_ds_credits_max();
      "port_reset_stress": tests.test_port_reset_stress();
      default: dv_error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
