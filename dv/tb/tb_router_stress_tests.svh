    // PORT RESET UNDER FULL LOAD
    // Every port offers full load, with a large share of packets sent back to their own port
    // and to the ports of the next port reset. One to three ports at a time go through port
    // reset, some while their neighbors pay no credits, so that their input buffers hold
    // packets for their own outputs and for each other's. Each port must be ready again within
    // a bound of the clear, however full its buffer. Every packet that is not delivered must
    // have met one of its outputs in port reset, and the counters must show each such packet
    // once as tx port reset.
    localparam int unsigned StressReadyBound = 100 * NumCols;  // testbench bound, clear to ready_o
    localparam int unsigned StressGiveUp = 5000;  // wait for a late ready_o, for the report
    localparam int unsigned StressStopMax = 600;  // below the watchdog's reset value with margin
    localparam int unsigned StressEpisodes = NumPorts >= 16 ? 24 : 40;

    bit              stress_stop;
    int unsigned     stress_hot     [$];  // ports of the current episode
    okr_packet       stress_sent    [$];
    int unsigned     stress_out     [$];  // output port of each packet sent
    bit              stress_stopped [NumPorts];
    bit              stress_clearing[NumPorts];
    longint unsigned stress_set_at  [NumPorts];
    longint unsigned stress_clear_at[NumPorts];
    longint unsigned stress_rise    [NumPorts];
    longint unsigned stress_win_set  [NumPorts] [$];  // first cycle of each port reset
    longint unsigned stress_win_clear[NumPorts] [$];  // cycle its clear took effect
    bit [NumPorts-1:0] stress_win_ports[NumPorts] [$];  // ports reset with it
    int unsigned     stress_win_episode[NumPorts] [$];

    function okr_packet stress_packet(int unsigned in_port, int unsigned out_port);
      int unsigned in_vc;
      bit mclass;
      bit [1:0] tclass;
      do in_vc = rng.below(NumVcs); while (!cfg.in_vc_legal(in_port, in_vc));
      mclass = rng.chance(50);
      tclass = 2'(rng.below(4));
      return sb.create(in_port, in_vc, make_header(cfg.dest_for_port(out_port), mclass, tclass,
                                                   rng.chance(25)), mix_length());
    endfunction

    function int unsigned stress_target(int unsigned in_port);
      int unsigned pick;
      pick = rng.below(100);
      if (pick < 30) return in_port;
      if (pick < 60 && stress_hot.size() != 0) return stress_hot[rng.below(stress_hot.size())];
      return rng.below(NumPorts);
    endfunction

    task stress_traffic();
      while (!stress_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          while (rx_agents[p].queued() < 4) begin
            okr_packet pkt;
            int unsigned out_port;
            out_port = stress_target(p);
            pkt = stress_packet(p, out_port);
            if (pkt.pred.fate != FateDeliver) begin
              dv_error($sformatf("testbench built a packet that is not delivered: %s", pkt.describe()));
              stress_stop = 1'b1;
              break;
            end
            send(pkt);
            stress_sent.push_back(pkt);
            stress_out.push_back(out_port);
          end
        end
        @(posedge clk);
      end
    endtask

    // Sinks that are not stopped draw a new credit policy every 100 to 300 cycles
    task stress_policies();
      while (!stress_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          int unsigned choice;
          if (stress_stopped[p]) continue;
          choice = rng.below(4);
          case (choice)
            0: tx_agents[p].policy = CreditImmediate;
            1, 2: begin
              tx_agents[p].policy = CreditDelay;
              tx_agents[p].delay_min = rng.range(0, 8);
              tx_agents[p].delay_max = tx_agents[p].delay_min + rng.range(0, 60);
            end
            default: begin
              tx_agents[p].policy = CreditRate;
              tx_agents[p].rate_period = rng.range(2, 6);
            end
          endcase
        end
        wait_cycles(rng.range(100, 300));
      end
    endtask

    // The caller marks the sink stopped before the fork, so that no second stop overlaps it
    task stress_stop_sink(int unsigned port, int unsigned cycles);
      tx_agents[port].policy = CreditStop;
      wait_cycles(cycles);
      tx_agents[port].policy = CreditImmediate;
      stress_stopped[port] = 1'b0;
    endtask

    // The link layer holds link_up_i for its reaction time after ready_o falls, keeps it low
    // for 1 to 20 cycles and then asks for a new session, which it starts once ready_o is high
    task stress_link_layer(int unsigned port, int unsigned reaction);
      int unsigned low_cycles;
      @(negedge clk);
      while (ready[port]) @(negedge clk);
      for (int n = 0; n < int'(reaction); n++) @(negedge clk);
      link_hold[port] = 1'b0;
      low_cycles = rng.range(1, 20);
      for (int n = 1; n < int'(low_cycles); n++) @(negedge clk);
      rx_agents[port].want_up = 1'b1;
    endtask

    // ready_o is low from the second cycle of port reset until the clear, then its rise is noted
    task stress_watch_ready(int unsigned port);
      bit reported;
      reported = 1'b0;
      @(negedge clk);
      while (!stress_clearing[port]) begin
        if (ready[port] && cycle > stress_set_at[port] && !reported) begin
          dv_error($sformatf("port %0d: ready_o high in cycle %0d, in the port reset that began in cycle %0d",
                             port, cycle, stress_set_at[port]));
          reported = 1'b1;
        end
        @(negedge clk);
      end
      while (!ready[port]) @(negedge clk);
      stress_rise[port] = cycle;
    endtask

    // Packets sent whole from the reset inputs for their own outputs and for each other's that
    // have not left, other than those an earlier port reset of their output may have discarded.
    // This port reset may have discarded some of them.
    int unsigned     stress_first_open;  // no packet before it can be counted again
    longint unsigned stress_last_clear[NumPorts];

    function bit stress_in_router(int unsigned index);
      okr_packet pkt;
      pkt = stress_sent[index];
      return pkt.pred.fate == FateDeliver && !pkt.started && !pkt.done &&
          pkt.hdr_cycle > stress_last_clear[stress_out[index]];
    endfunction

    function void stress_held(int unsigned ports[$], output int unsigned own,
                              output int unsigned each_other);
      own = 0;
      each_other = 0;
      while (stress_first_open < stress_sent.size() && stress_sent[stress_first_open].sent &&
             !stress_in_router(stress_first_open))
        stress_first_open++;
      for (int i = int'(stress_first_open); i < stress_sent.size(); i++) begin
        okr_packet pkt;
        pkt = stress_sent[i];
        if (!pkt.sent || !stress_in_router(i)) continue;
        if (!stress_member(pkt.in_port, ports) || !stress_member(stress_out[i], ports)) continue;
        if (stress_out[i] == pkt.in_port) own++;
        else each_other++;
      end
    endfunction

    // Order holds per input VC and output VC, and each packet here has one legal output VC
    function int unsigned stress_stream(okr_packet pkt, int unsigned out_port);
      int unsigned out_vc;
      out_vc = 0;
      for (int v = 0; v < NumVcs; v++) if (pkt.pred.legal[out_port*NumVcs+v]) out_vc = v;
      return ((pkt.in_port * NumVcs + pkt.in_vc) * NumPorts + out_port) * NumVcs + out_vc;
    endfunction

    function bit stress_member(int unsigned port, int unsigned ports[$]);
      foreach (ports[i]) if (ports[i] == port) return 1'b1;
      return 1'b0;
    endfunction

    // The window of a port reset at this port in which the packet can have been discarded. Its
    // header reached the rx before the clear, packets of its stream sent before it left by the
    // clear, and those sent after it left from the first cycle of the port reset on.
    function int stress_window(okr_packet pkt, int unsigned port, longint unsigned earlier,
                               longint unsigned later);
      foreach (stress_win_set[port][w]) begin
        if (pkt.hdr_cycle < stress_win_clear[port][w] && earlier <= stress_win_clear[port][w] + 2 &&
            later >= stress_win_set[port][w] - 2)
          return w;
      end
      return -1;
    endfunction

    task test_port_reset_stress();
      int unsigned episodes;
      int unsigned wdog;
      int unsigned size_count[4];
      int unsigned stopped_episodes;
      int unsigned uturn_episodes;
      int unsigned cross_episodes;
      int unsigned apart_episodes;
      int unsigned late_release;
      int unsigned clears;
      longint unsigned ready_sum;
      longint unsigned ready_worst;
      int unsigned discarded;
      int unsigned cut;
      int unsigned misplaced;
      longint unsigned flits_before;
      int unsigned quiet;
      int unsigned stream_started[int unsigned][$];
      bit uturn_seen[int unsigned];
      bit cross_seen[int unsigned];

      episodes = StressEpisodes;
      void'($value$plusargs("episodes=%d", episodes));
      build_env(1'b0);
      wdog = (seed % 2 == 1) ? 0 : 32'h400;
      for (int p = 0; p < NumPorts; p++) cfg.wdog_timeout[p] = wdog;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      max_cycles = cycle + 2000 * episodes + 100000;
      foreach (size_count[i]) size_count[i] = 0;
      stopped_episodes = 0;
      uturn_episodes = 0;
      cross_episodes = 0;
      apart_episodes = 0;
      late_release = 0;
      clears = 0;
      ready_sum = 0;
      ready_worst = 0;
      for (int p = 0; p < NumPorts; p++) begin
        stress_stopped[p] = 1'b0;
        stress_last_clear[p] = 0;
        rx_agents[p].gap_percent = 0;
        rx_agents[p].max_active = rng.range(1, 4);
      end

      stress_first_open = 0;
      flits_before = 0;
      stress_stop = 1'b0;
      fork
        stress_traffic();
        stress_policies();
      join_none

      for (int episode = 0; episode < int'(episodes); episode++) begin
        int unsigned ports[$];
        int unsigned order[$];
        int unsigned late[$];
        int unsigned size;
        int unsigned uturn_held;
        int unsigned cross_held;
        bit together;
        bit stopped;
        bit [NumPorts-1:0] mask;
        longint unsigned clear_last;

        // Ports of this episode, which the traffic now favours
        size = rng.range(1, NumPorts < 3 ? NumPorts : 3);
        while (ports.size() < size) begin
          int unsigned port;
          port = rng.below(NumPorts);
          if (!stress_member(port, ports)) ports.push_back(port);
        end
        stress_hot = ports;
        size_count[size]++;
        mask = '0;
        foreach (ports[i]) mask[ports[i]] = 1'b1;

        // Their neighbors stop paying in most episodes, and now and then another neighbor too
        stopped = rng.chance(60);
        if (stopped) begin
          stopped_episodes++;
          foreach (ports[i]) begin
            automatic int unsigned port = ports[i];
            automatic int unsigned span = rng.range(100, StressStopMax);
            if (!stress_stopped[port] && (i == 0 || rng.chance(75))) begin
              stress_stopped[port] = 1'b1;
              fork
                stress_stop_sink(port, span);
              join_none
            end
          end
        end
        if (rng.chance(25)) begin
          automatic int unsigned port = rng.below(NumPorts);
          automatic int unsigned span = rng.range(100, StressStopMax);
          if (!stress_stopped[port]) begin
            stress_stopped[port] = 1'b1;
            fork
              stress_stop_sink(port, span);
            join_none
          end
        end
        wait_cycles(rng.range(50, 300));

        // The senders pause between flits, and the link layer holds link_up_i from here
        @(negedge clk);
        foreach (ports[i]) begin
          rx_agents[ports[i]].gap_percent = 100;
          rx_agents[ports[i]].ready_may_fall = 1'b1;
          link_hold[ports[i]] = 1'b1;
          stress_clearing[ports[i]] = 1'b0;
          stress_rise[ports[i]] = 0;
        end
        wait_cycles(2);

        // Port reset on every port of the episode, back to back
        foreach (ports[i]) begin
          automatic int unsigned port = ports[i];
          automatic int unsigned reaction = rng.range(0, 60);
          apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h01});
          stress_set_at[port] = apb_done_at - 2;
          rx_agents[port].want_up = 1'b0;
          fork
            stress_watch_ready(port);
            stress_link_layer(port, reaction);
          join_none
        end
        wait_cycles(rng.range(1, 100));

        // What the reset inputs hold for their own outputs and for each other's
        stress_held(ports, uturn_held, cross_held);

        // Clears in a random order, back to back or apart
        order = ports;
        shuffle(order);
        together = rng.chance(50);
        if (!together && size > 1) apart_episodes++;
        foreach (order[i]) begin
          automatic int unsigned port = order[i];
          if (!together && i != 0) wait_cycles(rng.range(1, 40));
          stress_clearing[port] = 1'b1;
          apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h00});
          stress_clear_at[port] = apb_done_at - 2;
          stress_win_set[port].push_back(stress_set_at[port]);
          stress_win_clear[port].push_back(stress_clear_at[port]);
          stress_last_clear[port] = stress_clear_at[port];
          stress_win_ports[port].push_back(mask);
          stress_win_episode[port].push_back(episode);
          if (link_hold[port]) late_release++;
          clears++;
        end
        clear_last = stress_clear_at[order[order.size()-1]];

        // ready_o of every port within the bound of its own clear
        while (cycle <= clear_last + StressReadyBound) begin
          bit all_up;
          all_up = 1'b1;
          foreach (ports[i]) if (stress_rise[ports[i]] == 0) all_up = 1'b0;
          if (all_up) break;
          @(negedge clk);
        end
        late.delete();
        foreach (ports[i]) begin
          automatic int unsigned port = ports[i];
          longint unsigned rise;
          rise = stress_rise[port];
          if (rise == 0 || rise > stress_clear_at[port] + StressReadyBound) begin
            bit [31:0] status;
            bit [31:0] buffer;
            bit [31:0] tx_status;
            apb_read(port_addr(port, OffStatus), status);
            apb_read(port_addr(port, OffBufStatus), buffer);
            apb_read(port_addr(port, OffTxCreditStatus), tx_status);
            dv_error($sformatf(
                "port %0d: ready_o %s %0d cycles after the clear of cycle %0d (port reset of %0d cycles, %0d ports, WDOG_TIMEOUT %0d): STATUS 0x%08h BUF_STATUS 0x%08h TX_CREDIT_STATUS 0x%08h, and at the clear %0d packets from the reset inputs to their own outputs and %0d to each other's had not left",
                port, choose(rise == 0, "still low", "rose more than"), StressReadyBound,
                stress_clear_at[port], stress_clear_at[port] - stress_set_at[port], size, wdog,
                status, buffer, tx_status, uturn_held, cross_held));
            late.push_back(port);
          end else if (rise < stress_clear_at[port]) begin
            dv_error($sformatf("port %0d: ready_o rose in cycle %0d, before the clear took effect in cycle %0d",
                               port, rise, stress_clear_at[port]));
          end
        end

        // A late port is followed for the report, and the test ends if it never comes back
        foreach (late[i]) begin
          automatic int unsigned port = late[i];
          while (stress_rise[port] == 0 && cycle < stress_clear_at[port] + StressGiveUp)
            @(negedge clk);
          metrics.push_back($sformatf("METRIC %s port_reset_stress late_ready port=%0d clear=%0d rise=%0d",
                                      cfg.name(), port, stress_clear_at[port], stress_rise[port]));
          if (stress_rise[port] == 0) begin
            dv_error($sformatf("port %0d: ready_o still low %0d cycles after the clear of cycle %0d",
                               port, StressGiveUp, stress_clear_at[port]));
            finish_test();
          end
        end
        foreach (ports[i]) begin
          if (stress_rise[ports[i]] >= stress_clear_at[ports[i]]) begin
            ready_sum += stress_rise[ports[i]] - stress_clear_at[ports[i]];
            if (stress_rise[ports[i]] - stress_clear_at[ports[i]] > ready_worst)
              ready_worst = stress_rise[ports[i]] - stress_clear_at[ports[i]];
          end
        end

        // Links back, then full load from the ports again
        foreach (ports[i]) wait_link(ports[i], 200);
        foreach (ports[i]) begin
          rx_agents[ports[i]].ready_may_fall = 1'b0;
          rx_agents[ports[i]].gap_percent = 0;
        end
        wait_cycles(rng.range(100, 400));
      end

      // Drain. Only a packet discarded in port reset may stay undelivered.
      stress_stop = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        while (stress_stopped[p]) @(posedge clk);
        tx_agents[p].policy = CreditImmediate;
      end
      quiet = 0;
      for (int n = 0; n < 50000 && quiet < 1000; n++) begin
        bit busy;
        longint unsigned flits;
        busy = 1'b0;
        flits = 0;
        for (int p = 0; p < NumPorts; p++) begin
          if (!rx_agents[p].idle()) busy = 1'b1;
          flits += tx_agents[p].flits_seen;
        end
        if (busy || flits != flits_before) quiet = 0;
        else quiet++;
        flits_before = flits;
        @(posedge clk);
      end
      if (quiet < 1000) dv_error("traffic did not settle after the last port reset");
      for (int p = 0; p < NumPorts; p++) begin
        apb_read_expect(port_addr(p, OffStatus), 32'h0000_FF07, 32'h0000_0007,
                        $sformatf("port %0d STATUS after the traffic", p));
      end

      // Episodes in which a reset input held packets for its own output or for another reset
      // port's output across the clear. Such a packet was sent whole before the port reset and
      // left after the clear.
      foreach (stress_sent[i]) begin
        okr_packet pkt;
        int unsigned out_port;
        pkt = stress_sent[i];
        out_port = stress_out[i];
        if (!pkt.started || pkt.pred.fate != FateDeliver) continue;
        foreach (stress_win_set[out_port][w]) begin
          if (stress_win_ports[out_port][w][pkt.in_port] && pkt.tail_cycle < stress_win_set[out_port][w] &&
              pkt.out_cycle > stress_win_clear[out_port][w]) begin
            if (pkt.in_port == out_port) uturn_seen[stress_win_episode[out_port][w]] = 1'b1;
            else cross_seen[stress_win_episode[out_port][w]] = 1'b1;
          end
        end
      end
      foreach (uturn_seen[e]) if (uturn_seen[e]) uturn_episodes++;
      foreach (cross_seen[e]) if (cross_seen[e]) cross_episodes++;

      // Fates. A packet that never left met its output in port reset, and in its stream it lies
      // between the packets that left before that port reset and those that left after it.
      foreach (stress_sent[i]) begin
        if (stress_sent[i].started) stream_started[stress_stream(stress_sent[i], stress_out[i])].push_back(i);
      end
      discarded = 0;
      misplaced = 0;
      foreach (stress_sent[i]) begin
        okr_packet pkt;
        longint unsigned earlier;
        longint unsigned later;
        int unsigned port;
        int unsigned members[$];
        pkt = stress_sent[i];
        if (pkt.pred.fate != FateDeliver || pkt.started || pkt.done || !pkt.sent) continue;
        port = stress_out[i];
        earlier = 0;
        later = 64'hFFFF_FFFF_FFFF_FFFF;
        members.delete();
        if (stream_started.exists(stress_stream(pkt, port))) members = stream_started[stress_stream(pkt, port)];
        foreach (members[j]) begin
          okr_packet other;
          other = stress_sent[members[j]];
          if (other.seq < pkt.seq && other.out_cycle > earlier) earlier = other.out_cycle;
          if (other.seq > pkt.seq && other.out_cycle < later) later = other.out_cycle;
        end
        if (stress_window(pkt, port, earlier, later) < 0) begin
          if (misplaced < 10)
            dv_error($sformatf(
                "not delivered, and no port reset of output %0d fits it (header at the rx in cycle %0d, stream's packet before it out in cycle %0d, after it in cycle %0d): %s",
                port, pkt.hdr_cycle, earlier, later, pkt.describe()));
          misplaced++;
          continue;
        end
        sb.expect_counts.unaccount(pkt, cfg.ports);
        sb.expect_counts.rx_flits[pkt.in_port] += pkt.nflits;
        sb.expect_counts.rx_pkts[pkt.in_port]++;
        sb.expect_counts.add_cause(port, CauseTxPortReset);
        sb.pending--;
        pkt.done = 1'b1;
        sb.pkts.delete(pkt.id);
        discarded++;
      end
      if (misplaced != 0) dv_error($sformatf("%0d packets not delivered outside any port reset", misplaced));

      // Every link-down here follows a port reset, so a packet cut at the pins is a tx port reset
      cut = 0;
      for (int p = 0; p < NumPorts; p++) begin
        cut += sb.expect_counts.cause[p][CauseTxLinkDown];
        sb.expect_counts.cause[p][CauseTxPortReset] += sb.expect_counts.cause[p][CauseTxLinkDown];
        sb.expect_counts.cause[p][CauseTxLinkDown] = 0;
      end

      metrics.push_back($sformatf(
          "METRIC %s port_reset_stress episodes=%0d ports_1=%0d ports_2=%0d ports_3=%0d stopped=%0d uturn_across_clear=%0d cross_across_clear=%0d clears_apart=%0d link_held_past_clear=%0d wdog=%0d",
          cfg.name(), episodes, size_count[1], size_count[2], size_count[3], stopped_episodes,
          uturn_episodes, cross_episodes, apart_episodes, late_release, wdog));
      metrics.push_back($sformatf(
          "METRIC %s port_reset_stress packets=%0d discarded=%0d cut_at_pins=%0d clear_to_ready_mean=%0d clear_to_ready_worst=%0d bound=%0d",
          cfg.name(), stress_sent.size(), discarded, cut, clears != 0 ? ready_sum / clears : 0,
          ready_worst, StressReadyBound));

      // The stimulus must have reached the case of the hang
      if (uturn_episodes == 0) dv_error("testbench: no reset input held packets for its own output at the clear");
      if (NumPorts >= 3 && (size_count[2] + size_count[3] == 0 || cross_episodes == 0))
        dv_error("testbench: no reset inputs held packets for each other's outputs at the clear");
      if (discarded == 0) dv_error("testbench: no packet was discarded in port reset");
      drain_and_check();
    endtask
