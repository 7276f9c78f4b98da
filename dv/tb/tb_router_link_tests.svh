    // PORT RESET CLEARED IN MID-DISCARD
    // The victim's neighbor stops returning credits, so packets for the victim back up behind
    // its output on several VCs. Port reset then discards them whole at the tx, and it is cleared
    // while that backlog is still passing, so discards begun in port reset are under way. Each
    // must run to its packet's tail, ready_o may rise only after the last of them, and the rest
    // of the backlog must then leave whole in the next session.
    okr_packet backlog[$];

    task backlog_traffic(int unsigned victim);
      while (!traffic_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (p == victim) continue;
          while (rx_agents[p].queued() < 4) begin
            okr_packet pkt;
            pkt = uniform_packet(p, victim, MaxPktFlits, 1'b0);
            send(pkt);
            backlog.push_back(pkt);
          end
        end
        @(posedge clk);
      end
    endtask

    task wait_all_sent(int unsigned limit, string what);
      int unsigned waited;
      bit busy;
      waited = 0;
      do begin
        busy = sb.pending != 0;
        for (int p = 0; p < NumPorts; p++) if (!rx_agents[p].idle()) busy = 1'b1;
        if (busy) @(posedge clk);
        waited++;
      end while (busy && waited < limit);
      if (busy) dv_error($sformatf("%s: traffic still pending after %0d cycles", what, limit));
    endtask

    // Within one stream the packets reach the tx in order, so those discarded in port reset
    // are one run between the packets sent before it and those sent after the clear.
    function void check_discard_runs(int unsigned first, int unsigned round,
                                     output int unsigned discarded, output int unsigned later,
                                     output int unsigned streams_after);
      int unsigned state[int unsigned];
      discarded = 0;
      later = 0;
      streams_after = 0;
      for (int i = int'(first); i < backlog.size(); i++) begin
        okr_packet pkt;
        int unsigned key;
        pkt = backlog[i];
        key = pkt.in_port * NumVcs + pkt.in_vc;
        if (!state.exists(key)) state[key] = 0;
        if (!pkt.sent) dv_error($sformatf("round %0d: packet for the reset port not sent: %s", round, pkt.describe()));
        if (pkt.started && !pkt.done)
          dv_error($sformatf("round %0d: packet for the reset port left open: %s", round, pkt.describe()));
        if (!pkt.started) begin
          discarded++;
          if (state[key] == 2)
            dv_error($sformatf("round %0d: %s discarded after a later packet of its stream was sent",
                               round, pkt.describe()));
          state[key] = 1;
        end else if (state[key] != 0) begin
          later++;
          if (state[key] == 1) streams_after++;
          state[key] = 2;
        end
      end
    endfunction

    task test_port_reset_discard();
      int unsigned victim;
      int unsigned waited;
      bit [31:0] count_before;
      bit [31:0] count_at_ready;
      bit [31:0] count_final;
      longint unsigned set_cycle;
      longint unsigned clear_cycle;
      longint unsigned ready_cycle;
      int unsigned first;
      int unsigned discarded;
      int unsigned later;
      int unsigned streams_after;
      int unsigned settled;
      int unsigned runs_cut;
      build_env(1'b0);
      victim = rng.below(NumPorts);
      cfg.wdog_timeout[victim] = 0;  // no drain, so only port reset discards
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      count_final = 0;
      runs_cut = 0;

      for (int round = 0; round < 6; round++) begin
        count_before = count_final;
        first = backlog.size();

        // Backlog behind the stopped neighbor
        tx_agents[victim].policy = CreditStop;
        traffic_stop = 1'b0;
        fork
          backlog_traffic(victim);
        join_none
        wait_cycles(300);
        wait_output_still(victim, 40);

        // Port reset, cleared while the discards run, a little later in each round
        rx_agents[victim].ready_may_fall = 1'b1;
        set_cycle = cycle;
        apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h01});
        rx_agents[victim].want_up = 1'b0;
        wait_cycles(3 * round + rng.range(0, 2));
        traffic_stop = 1'b1;
        if (ready[victim]) dv_error($sformatf("port %0d: ready_o high in port reset", victim));
        apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h00});
        clear_cycle = cycle;
        tx_agents[victim].policy = CreditImmediate;
        rx_agents[victim].want_up = 1'b1;

        // ready_o rises only once no discard begun in port reset is in the middle. No discard
        // begins after the clear, so the tx port reset count is final by then.
        waited = 0;
        @(negedge clk);
        while (!ready[victim] && waited < 20000) begin
          @(negedge clk);
          waited++;
        end
        if (!ready[victim]) dv_error($sformatf("port %0d: ready_o not back after port reset", victim));
        ready_cycle = cycle;
        apb_read(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), count_at_ready);
        wait_link(victim, 100);
        rx_agents[victim].ready_may_fall = 1'b0;

        // The rest of the backlog leaves whole
        waited = 0;
        while (waited < 50000) begin
          bit busy;
          busy = 1'b0;
          for (int p = 0; p < NumPorts; p++) if (!rx_agents[p].idle()) busy = 1'b1;
          if (!busy) break;
          @(posedge clk);
          waited++;
        end
        wait_output_still(victim, 200);
        apb_read(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), count_final);
        if (count_final != count_at_ready)
          dv_error($sformatf("round %0d: COUNT_CAUSE[17] was %0d when ready_o rose and %0d after the drain",
                             round, count_at_ready - count_before, count_final - count_before));
        check_discard_runs(first, round, discarded, later, streams_after);
        settled = sb.settle_port_reset(victim);
        if (settled != discarded || count_final - count_before != discarded)
          dv_error($sformatf("round %0d: %0d packets not delivered, %0d settled, COUNT_CAUSE[17] rose by %0d",
                             round, discarded, settled, count_final - count_before));
        if (discarded == 0) dv_error($sformatf("round %0d: nothing was discarded in port reset", round));
        if (streams_after != 0) runs_cut++;
        metrics.push_back($sformatf(
            "METRIC %s port_reset_discard round=%0d port=%0d set_to_clear=%0d discarded=%0d sent_after_clear=%0d streams_resumed=%0d clear_to_ready=%0d",
            cfg.name(), round, victim, clear_cycle - set_cycle, discarded, later, streams_after,
            ready_cycle - clear_cycle));
      end

      // The clear must have fallen inside the backlog, with packets of a stream discarded before
      // it and sent after it
      if (runs_cut == 0) dv_error("port reset was never cleared while its backlog was passing");
      drain_and_check();
    endtask

    // FLIT LOST INSIDE THE LINK
    // One port's link loses a flit in each direction after the sender took its credit: a middle
    // flit of a packet from the upstream, which the upstream then holds, and the tail of a
    // packet to the sink. The link goes down and comes back. Both ends must start the new
    // session with every credit, so full load follows with nothing held back, every credit is
    // home on every VC after the drain, and one VC carries back-to-back packets through the
    // port as fast as before the outage.
    localparam int unsigned LineRatePackets = 24;

    task line_rate(int unsigned port, int unsigned out_port, int unsigned source, int unsigned vc,
                   output int unsigned rx_span, output int unsigned tx_span);
      okr_packet last_in;
      okr_packet last_out;
      longint unsigned rx_first;
      longint unsigned rx_last;
      longint unsigned tx_first;
      longint unsigned tx_last;
      int unsigned rx_count;
      int unsigned tx_count;
      int unsigned waited;
      for (int n = 0; n < int'(LineRatePackets); n++) begin
        last_in = vc_packet(port, vc, out_port, MaxPktFlits);
        send(last_in);
        last_out = vc_packet(source, vc, port, MaxPktFlits);
        send(last_out);
      end
      rx_count = 0;
      tx_count = 0;
      waited = 0;
      while (!(last_in.done && last_out.done) && waited < 20000) begin
        @(negedge clk);
        if (rx_flit[port].valid) begin
          if (rx_count == 0) rx_first = cycle;
          rx_last = cycle;
          rx_count++;
        end
        if (tx_flit[port].valid && link_up[port]) begin
          if (tx_count == 0) tx_first = cycle;
          tx_last = cycle;
          tx_count++;
        end
        waited++;
      end
      if (rx_count != LineRatePackets * MaxPktFlits || tx_count != LineRatePackets * MaxPktFlits) begin
        dv_error($sformatf("line rate at port %0d: %0d flits in and %0d out, expected %0d each",
                           port, rx_count, tx_count, LineRatePackets * MaxPktFlits));
        rx_span = 0;
        tx_span = 0;
        return;
      end
      rx_span = int'(rx_last - rx_first) + 1;
      tx_span = int'(tx_last - tx_first) + 1;
    endtask

    task test_link_loss();
      int unsigned port;
      int unsigned source;
      int unsigned out_port;
      int unsigned vc;
      int unsigned rx_before;
      int unsigned tx_before;
      int unsigned rx_after;
      int unsigned tx_after;
      int unsigned flits;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      port = rng.below(NumPorts);
      source = other_port(port);
      out_port = other_port(port);
      vc = (Build == BuildClos) ? rng.below(NumVcs) : (rng.chance(50) ? 4 : 0);
      flits = LineRatePackets * MaxPktFlits;
      line_rate(port, out_port, source, vc, rx_before, tx_before);

      for (int round = 0; round < 3; round++) begin
        okr_packet from_port;
        okr_packet to_port;
        int unsigned lost_index;
        int unsigned rx_hits;
        int unsigned tx_hits;
        int unsigned waited;

        // Other ports only, so that nothing else crosses the port's link
        traffic_stop = 1'b0;
        fork
          other_traffic(port, 1'b0);
        join_none

        // One flit lost each way. The upstream holds the flit after the lost one, so the packet
        // is still open at the link-down.
        from_port = uniform_packet(port, other_port(port), MaxPktFlits, 1'b0);
        to_port = uniform_packet(other_port(port), port, MaxPktFlits, 1'b0);
        lost_index = rng.range(1, MaxPktFlits - 2);
        rx_agents[port].hold_position[from_port.in_vc] = lost_index + 1;
        rx_agents[port].hold_cycles[from_port.in_vc] = 1_000_000;
        lose_rx_data[port] = from_port.payload(lost_index);
        lose_tx_data[port] = to_port.payload(MaxPktFlits - 1);
        rx_hits = lose_rx_hits[port];
        tx_hits = lose_tx_hits[port];
        lose_rx_armed[port] = 1'b1;
        lose_tx_armed[port] = 1'b1;
        send(from_port);
        send(to_port);
        waited = 0;
        while ((lose_rx_hits[port] == rx_hits || lose_tx_hits[port] == tx_hits) && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        lose_rx_armed[port] = 1'b0;
        lose_tx_armed[port] = 1'b0;
        if (lose_rx_hits[port] != rx_hits + 1 || lose_tx_hits[port] != tx_hits + 1)
          dv_error($sformatf("round %0d: %0d flits lost toward port %0d and %0d from it, expected one each",
                             round, lose_rx_hits[port] - rx_hits, port, lose_tx_hits[port] - tx_hits));

        // Link-down within the open-packet timeout, then back after 5 to 100 cycles
        wait_cycles(rng.range(2, 60));
        rx_agents[port].want_up = 1'b0;
        waited = 0;
        while (link_up[port] && waited < 100) begin
          @(posedge clk);
          waited++;
        end
        wait_cycles(4);
        rx_agents[port].hold_position[from_port.in_vc] = 0;

        // The router saw one flit fewer of the packet cut at its rx. It sent the whole packet
        // whose tail the link lost, so that one counts in TX_PKTS and TX_FLITS and not as cut.
        sb.expect_counts.rx_flits[port]--;
        if (!to_port.cut) begin
          dv_error($sformatf("round %0d: the packet that lost its tail was not open at the sink: %s",
                             round, to_port.describe()));
        end else begin
          sb.expect_counts.cause[port][CauseTxLinkDown]--;
          sb.tx_cut_count[port]--;
          sb.expect_counts.tx_pkts_min[port]++;
          sb.expect_counts.tx_pkts_max[port]++;
          sb.expect_counts.tx_flits_min[port] += MaxPktFlits;
          sb.expect_counts.tx_flits_max[port] += MaxPktFlits;
          sb.obs_tx_pkts[port]++;
          sb.obs_tx_flits[port]++;
        end
        wait_cycles(rng.range(5, 100));
        rx_agents[port].want_up = 1'b1;
        wait_link(port, 100);
        traffic_stop = 1'b1;
        wait_cycles(2);

        // Full load on every port, through the port as well
        traffic_stop = 1'b0;
        fork
          full_load_traffic();
        join_none
        wait_cycles(1000);
        traffic_stop = 1'b1;
        wait_cycles(2);
        wait_all_sent(50000, $sformatf("link_loss round %0d", round));
      end

      // Back-to-back packets through the port, in and out, as before the outages
      line_rate(port, out_port, source, vc, rx_after, tx_after);
      metrics.push_back($sformatf(
          "METRIC %s link_loss port=%0d vc=%0d flits=%0d rx_span_before=%0d rx_span_after=%0d tx_span_before=%0d tx_span_after=%0d",
          cfg.name(), port, vc, flits, rx_before, rx_after, tx_before, tx_after));
      if (rx_before != flits || rx_after != flits)
        dv_error($sformatf("port %0d: %0d back-to-back flits took %0d cycles at rx_flit_i before the outages and %0d after",
                           port, flits, rx_before, rx_after));
      if (tx_after > tx_before)
        dv_error($sformatf("port %0d: %0d back-to-back flits took %0d cycles at tx_flit_o after the outages, %0d before",
                           port, flits, tx_after, tx_before));
      drain_and_check();
    endtask
