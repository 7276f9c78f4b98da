    // PORT RESET WITH A U-TURN BACKLOG
    // A port's neighbor stops returning credits, and the port's own input fills with packets for
    // its own output (for the other port's output in the pair form). Port reset discards what
    // reaches the tx and is cleared 20 to 60 cycles later with packets still in the input
    // buffer. Those packets can leave only in the port's next session, so ready_o must come back
    // without waiting for them, and they must then leave whole.
    typedef enum int {
      UturnOne,  // one port, its input holding packets for its own output
      UturnPair,  // two ports reset together, each input holding packets for the other's output
      UturnWatchdog  // UturnOne with WDOG_TIMEOUT at its reset value
    } uturn_e;

    localparam int unsigned UturnPackets = 40;
    localparam int unsigned UturnStall = 1200;  // from the first U-turn packet to the port reset
    localparam int unsigned UturnReadyBound = 200;  // testbench bound, clear to ready_o
    localparam int unsigned UturnReadyLate = 5000;  // how long a late ready_o is waited for
    localparam int unsigned UturnTimeout = 16'h0400;  // WDOG_TIMEOUT reset value

    bit [NumPorts-1:0] uturn_in_reset;
    bit uturn_ready_seen;

    // ready_o must stay low from the second cycle of port reset until the clear
    task watch_ready_in_reset(int unsigned port);
      @(negedge clk);
      while (uturn_in_reset[port]) begin
        if (ready[port] && !uturn_ready_seen) begin
          uturn_ready_seen = 1'b1;
          dv_error($sformatf("port %0d: ready_o high in cycle %0d of port reset", port, cycle));
        end
        @(negedge clk);
      end
    endtask

    // Packets that take every downstream credit of an output but 4 of the shared pool: one
    // 9-flit packet for each VC's reserve, then 9-flit packets for the pool. The sources share
    // them, and this one makes its share (part of parts).
    function void fill_downstream(int unsigned source, int unsigned out_port, ref okr_packet fill[$],
                                  input int unsigned part, input int unsigned parts);
      int unsigned vcs[$];
      for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(source, v)) vcs.push_back(v);
      foreach (vcs[i]) begin
        if (i % parts == part) fill.push_back(vc_packet(source, vcs[i], out_port, MaxPktFlits));
      end
      for (int n = 0; n < int'(SharedSlots / MaxPktFlits); n++) begin
        if (n % parts != part) continue;
        fill.push_back(vc_packet(source, vcs[rng.below(vcs.size())], out_port, MaxPktFlits));
      end
    endfunction

    function okr_packet uturn_packet(int unsigned in_port, int unsigned out_port);
      bit mclass;
      bit [1:0] tclass;
      int unsigned in_vc;
      mclass = rng.chance(50);
      tclass = 2'(rng.below(4));
      in_vc = Build == BuildClos ? {tclass, mclass} : {mclass, 2'b00};
      return sb.create(in_port, in_vc, make_header(cfg.dest_for_port(out_port), mclass, tclass,
                                                   rng.chance(25)), random_length());
    endfunction

    function int unsigned out_port_of(okr_packet pkt);
      for (int p = 0; p < NumPorts; p++) if (pkt.pred.legal[p*NumVcs+:NumVcs] != '0) return p;
      return 0;
    endfunction

    // Within a stream the packets reach the tx in order, so those that port reset discarded
    // are one run, each of which had left the upstream before port reset began. Packets
    // delivered after a clear were held over the port reset.
    function void uturn_fates(int unsigned first, longint unsigned reset_from[NumPorts],
                              longint unsigned clear_at[NumPorts],
                              output int unsigned discarded[NumPorts],
                              output int unsigned held_over[NumPorts]);
      int unsigned state[int unsigned];
      for (int p = 0; p < NumPorts; p++) begin
        discarded[p] = 0;
        held_over[p] = 0;
      end
      for (int i = int'(first); i < backlog.size(); i++) begin
        okr_packet pkt;
        int unsigned key;
        int unsigned target;
        pkt = backlog[i];
        target = out_port_of(pkt);
        key = pkt.in_port * NumVcs + pkt.in_vc;
        if (!state.exists(key)) state[key] = 0;
        if (!pkt.sent) dv_error($sformatf("U-turn packet never sent: %s", pkt.describe()));
        if (pkt.started && !pkt.done) dv_error($sformatf("U-turn packet left open: %s", pkt.describe()));
        if (!pkt.started) begin
          discarded[target]++;
          if (pkt.tail_cycle >= reset_from[target])
            dv_error($sformatf("%s not delivered, and its tail reached the rx in cycle %0d, after port reset of port %0d began in cycle %0d",
                               pkt.describe(), pkt.tail_cycle, target, reset_from[target]));
          if (state[key] == 2)
            dv_error($sformatf("%s not delivered after a later packet of its stream was", pkt.describe()));
          state[key] = 1;
        end else begin
          if (state[key] != 0) state[key] = 2;
          if (pkt.out_cycle > clear_at[target] && pkt.tail_cycle < reset_from[target]) held_over[target]++;
        end
      end
    endfunction

    task test_port_reset_uturn(uturn_e mode);
      int unsigned victims[$];
      int unsigned targets[$];
      int unsigned fillers[$];
      int unsigned first;
      int unsigned delay;
      int unsigned waited;
      int unsigned discarded[NumPorts];
      int unsigned held_over[NumPorts];
      int unsigned settled;
      int unsigned ports[$];
      longint unsigned uturn_at;
      longint unsigned last_return;
      longint unsigned reset_from[NumPorts];
      longint unsigned clear_at[NumPorts];
      longint unsigned ready_at[NumPorts];
      longint unsigned up_at[NumPorts];
      longint unsigned return_at[NumPorts];
      bit [31:0] count_before[NumPorts];
      bit [31:0] count_at_ready[NumPorts];
      bit [31:0] count_final[NumPorts];
      bit [31:0] drained_at_ready[NumPorts];
      bit [31:0] data;
      bit [31:0] status;
      bit all_ready;
      okr_packet fill[$];
      string name;
      case (mode)
        UturnPair: name = "port_reset_uturn_pair";
        UturnWatchdog: name = "port_reset_uturn_wdog";
        default: name = "port_reset_uturn";
      endcase

      // Victims, the outputs their inputs send to, and the other ports for the filler
      build_env(1'b0);
      for (int p = 0; p < NumPorts; p++) ports.push_back(p);
      shuffle(ports);
      victims.push_back(ports[0]);
      if (mode == UturnPair) victims.push_back(ports[1]);
      for (int i = victims.size(); i < ports.size(); i++) fillers.push_back(ports[i]);
      foreach (victims[i]) targets.push_back(mode == UturnPair ? victims[1 - i] : victims[i]);
      if (mode != UturnWatchdog) foreach (victims[i]) cfg.wdog_timeout[victims[i]] = 0;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;

      // The neighbors stop, and the filler takes their credits
      last_return = 0;
      foreach (victims[i]) begin
        tx_agents[victims[i]].policy = CreditStop;
        for (int v = 0; v < NumVcs; v++)
          if (tx_agents[victims[i]].last_credit[v] + 1 > last_return)
            last_return = tx_agents[victims[i]].last_credit[v] + 1;
        foreach (fillers[f]) fill_downstream(fillers[f], victims[i], fill, f, fillers.size());
      end
      foreach (fillers[f]) rx_agents[fillers[f]].max_active = 2;
      foreach (fill[i]) send(fill[i]);
      foreach (fill[i]) wait_delivered(fill[i], 3000, "filler toward a stopped neighbor");

      // U-turn traffic, as the input's credits allow
      first = backlog.size();
      uturn_at = cycle;
      foreach (victims[i]) begin
        rx_agents[victims[i]].max_active = 2;
        for (int n = 0; n < int'(UturnPackets); n++) begin
          okr_packet pkt;
          pkt = uturn_packet(victims[i], targets[i]);
          if (pkt.pred.fate != FateDeliver) begin
            dv_error($sformatf("testbench: U-turn packet not deliverable: %s", pkt.describe()));
            continue;
          end
          send(pkt);
          backlog.push_back(pkt);
        end
      end
      foreach (victims[i]) wait_input_still(victims[i], mode == UturnWatchdog ? 40 : 100);
      if (mode != UturnWatchdog) while (cycle < uturn_at + UturnStall) @(posedge clk);
      foreach (victims[i]) begin
        int unsigned port;
        int held;
        port = victims[i];
        rx_agents[port].paused = 1'b1;
        rx_agents[port].gap_percent = 100;
        held = rx_agents[port].held_total();
        if (held == 0) dv_error($sformatf("testbench: input %0d holds no slot before its port reset", port));
        apb_read_expect(port_addr(port, OffBufStatus), 32'h01FF_01FF, buf_status(held),
                        $sformatf("port %0d BUF_STATUS before the port reset", port));
        if (tx_agents[targets[i]].any_open())
          dv_error($sformatf("testbench: output %0d has a packet open at the port reset", targets[i]));
        apb_read(port_addr(port, OffCountCause + 4 * CauseTxPortReset), count_before[port]);
      end

      // Port reset of every victim, back to back, cleared 20 to 60 cycles later
      uturn_ready_seen = 1'b0;
      foreach (victims[i]) begin
        int unsigned port;
        port = victims[i];
        rx_agents[port].ready_may_fall = 1'b1;
        apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h01});
        reset_from[port] = apb_done_at - 2;
        rx_agents[port].want_up = 1'b0;
        uturn_in_reset[port] = 1'b1;
        fork
          automatic int unsigned watched = port;
          watch_credits_until_up(watched);
          watch_ready_in_reset(watched);
        join_none
      end
      delay = rng.range(20, 60);
      wait_cycles(delay);
      foreach (victims[i]) begin
        int unsigned port;
        port = victims[i];
        uturn_in_reset[port] = 1'b0;
        apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h00});
        clear_at[port] = apb_done_at;
      end
      foreach (victims[i]) begin
        tx_agents[victims[i]].policy = CreditImmediate;
        rx_agents[victims[i]].want_up = 1'b1;
        ready_at[victims[i]] = 0;
      end

      // ready_o back within the bound of each clear
      waited = 0;
      do begin
        @(negedge clk);
        all_ready = 1'b1;
        foreach (victims[i]) begin
          if (ready[victims[i]] && ready_at[victims[i]] == 0) ready_at[victims[i]] = cycle;
          if (ready_at[victims[i]] == 0) all_ready = 1'b0;
        end
        waited++;
      end while (!all_ready && waited < UturnReadyBound + UturnReadyLate);
      foreach (victims[i]) begin
        int unsigned port;
        port = victims[i];
        if (ready_at[port] != 0 && ready_at[port] <= clear_at[port] + UturnReadyBound) continue;
        if (ready_at[port] != 0) begin
          dv_error($sformatf("port %0d: ready_o rose %0d cycles after the clear of port reset, bound %0d",
                             port, ready_at[port] - clear_at[port], UturnReadyBound));
          continue;
        end
        apb_read(port_addr(port, OffStatus), status);
        apb_read(port_addr(port, OffBufStatus), data);
        dv_error($sformatf("port %0d: ready_o not back %0d cycles after the clear of port reset (STATUS 0x%08h, BUF_STATUS 0x%08h)",
                           port, cycle - clear_at[port], status, data));
      end
      if (!all_ready) begin
        metrics.push_back($sformatf("METRIC %s %s ports=%p port_reset_cycles=%0d ready_back=0",
                                    cfg.name(), name, victims, delay));
        finish_test();
      end

      // The link comes back, and the neighbor pays its advertisement
      foreach (victims[i]) begin
        int unsigned port;
        port = victims[i];
        apb_read(port_addr(port, OffCountCause + 4 * CauseTxPortReset), count_at_ready[port]);
        apb_read(port_addr(port, OffCountCause + 4 * CauseDrain), drained_at_ready[port]);
        wait_link(port, 100);
        rx_agents[port].ready_may_fall = 1'b0;
        rx_agents[port].paused = 1'b0;
        rx_agents[port].gap_percent = 0;
      end
      wait_cycles(2);
      foreach (victims[i]) begin
        int unsigned port;
        port = victims[i];
        up_at[port] = tx_agents[port].up_cycle;
        return_at[port] = 0;
        for (int n = 0; n < 1000 && return_at[port] == 0; n++) begin
          for (int v = 0; v < NumVcs; v++)
            if (tx_agents[port].last_credit[v] >= up_at[port] && return_at[port] == 0)
              return_at[port] = tx_agents[port].last_credit[v] + 1;
          if (return_at[port] == 0) @(posedge clk);
        end
        if (return_at[port] == 0) dv_error($sformatf("port %0d: the neighbor returned nothing after link-up", port));
      end

      // Every U-turn packet is delivered or was discarded in port reset
      foreach (victims[i]) begin
        for (waited = 0; waited < 20000 && !rx_agents[victims[i]].idle(); waited++) @(posedge clk);
        if (!rx_agents[victims[i]].idle())
          dv_error($sformatf("input %0d could not send its packets after the port reset", victims[i]));
      end
      foreach (targets[i]) wait_output_still(targets[i], 200);
      uturn_fates(first, reset_from, clear_at, discarded, held_over);
      foreach (targets[i]) begin
        int unsigned port;
        port = targets[i];
        apb_read(port_addr(port, OffCountCause + 4 * CauseTxPortReset), count_final[port]);
        settled = sb.settle_port_reset(port);
        if (settled != discarded[port] || count_final[port] - count_before[port] != discarded[port])
          dv_error($sformatf("port %0d: %0d U-turn packets not delivered, %0d settled by the model, COUNT_CAUSE[17] rose by %0d",
                             port, discarded[port], settled, count_final[port] - count_before[port]));
        if (count_at_ready[port] != count_final[port])
          dv_error($sformatf("port %0d: COUNT_CAUSE[17] rose by %0d when ready_o rose and by %0d in all",
                             port, count_at_ready[port] - count_before[port],
                             count_final[port] - count_before[port]));
        if (discarded[port] == 0)
          dv_error($sformatf("port %0d: no packet reached the tx in port reset", port));
        if (held_over[port] == 0)
          dv_error($sformatf("testbench: no packet for output %0d was left in the router at the clear", port));
      end

      // With the watchdog on, every restart of a timer came within the timeout of the one before:
      // the last return before the stall, the link-up, and the first return after it. So no VC
      // may drain, in the stall, between the clear and the link-up, or after the link-up.
      if (mode == UturnWatchdog) begin
        foreach (victims[i]) begin
          int unsigned port;
          port = victims[i];
          if (up_at[port] > last_return + UturnTimeout || return_at[port] > up_at[port] + UturnTimeout)
            dv_error($sformatf("port %0d: link-up %0d and first return %0d not within WDOG_TIMEOUT of the last return %0d, so the drain rule cannot be checked",
                               port, up_at[port], return_at[port], last_return));
          if (drained_at_ready[port] != 0)
            dv_error($sformatf("port %0d: %0d packets drained by the time ready_o rose", port,
                               drained_at_ready[port]));
        end
      end

      metrics.push_back($sformatf(
          "METRIC %s %s ports=%p outputs=%p port_reset_cycles=%0d clear_to_ready=%0d discarded=%0d held_over=%0d stall_to_link_up=%0d",
          cfg.name(), name, victims, targets, delay, ready_at[victims[0]] - clear_at[victims[0]],
          discarded[targets[0]], held_over[targets[0]], up_at[victims[0]] - last_return));

      // Traffic both ways through the ports, then the drain check
      traffic_stop = 1'b0;
      fork
        other_traffic(victims[0], 1'b1);
      join_none
      wait_cycles(1000);
      traffic_stop = 1'b1;
      wait_cycles(2);
      foreach (victims[i]) sb.link_downs[victims[i]] = 0;
      drain_and_check();
    endtask

    // LARGEST DOWNSTREAM CREDITS
    // DS_CREDITS is written in port reset to a reserve of 255 per VC and a shared pool of 511,
    // then to 100 and 224. A sink of exactly those sizes takes the output's traffic on every VC
    // that it can carry, pays its advertisement, stalls until the output has used its credits
    // and resumes. The sink fails the test on any flit beyond what it advertised.
    // TX_CREDIT_STATUS shows the credits in use (the outstanding counts, which hold the unpaid
    // advertisement) up to 511 and saturates there.
    localparam int unsigned CreditStatusMax = 511;
    localparam int unsigned CreditFillCycles = 20000;

    int unsigned credit_sources[$];
    int unsigned credit_vcs[$];

    // One (input, input VC) for every way into the port's output VCs
    function void pick_credit_sources(int unsigned port);
      credit_sources.delete();
      credit_vcs.delete();
      for (int p = 0; p < NumPorts; p++) begin
        if (p == port) continue;
        for (int v = 0; v < NumVcs; v++) begin
          okr_packet probe;
          if (!cfg.in_vc_legal(p, v)) continue;
          probe = vc_packet(p, v, port, 1);
          if (probe.pred.fate != FateDeliver) continue;
          credit_sources.push_back(p);
          credit_vcs.push_back(v);
        end
      end
    endfunction

    // Output VCs the port's traffic takes
    function bit [NumVcs-1:0] credit_out_vcs(int unsigned port);
      bit [NumVcs-1:0] vcs;
      vcs = '0;
      foreach (credit_sources[i]) begin
        okr_packet probe;
        probe = vc_packet(credit_sources[i], credit_vcs[i], port, 1);
        vcs |= probe.pred.legal[port*NumVcs+:NumVcs];
      end
      return vcs;
    endfunction

    // Keeps one packet queued on every (input, input VC) of the list
    task credit_traffic(int unsigned port);
      while (!traffic_stop) begin
        foreach (credit_sources[i]) begin
          if (rx_agents[credit_sources[i]].queued_vc(credit_vcs[i]) == 0)
            send(vc_packet(credit_sources[i], credit_vcs[i], port, random_length()));
        end
        @(posedge clk);
      end
    endtask

    function int unsigned expected_in_use(int unsigned port);
      return sink_held(port) > int'(CreditStatusMax) ? CreditStatusMax : sink_held(port);
    endfunction

    task read_credit_status(int unsigned port, bit busy, string what);
      apb_read_expect(port_addr(port, OffTxCreditStatus), 32'h0001_01FF,
                      {15'h0, busy, 7'h0, 9'(expected_in_use(port))},
                      $sformatf("port %0d TX_CREDIT_STATUS %s (sink holds %0d)", port, what,
                                sink_held(port)));
    endtask

    function bit waiting_for(int unsigned port, int unsigned vc);
      foreach (sb.pkts[id]) begin
        okr_packet pkt;
        pkt = sb.pkts[id];
        if (pkt.pred.fate == FateDeliver && pkt.sent && !pkt.started && pkt.pred.legal[port*NumVcs+vc])
          return 1'b1;
      end
      return 1'b0;
    endfunction

    task credit_round(int unsigned port, int unsigned reserve, int unsigned shared);
      int unsigned hold;
      int unsigned budget;
      int unsigned total;
      int unsigned waited;
      int free_shared;
      int used_shared;
      bit [NumVcs-1:0] out_vcs;
      bit [NumVcs-1:0] waiting;
      okr_packet first[$];
      string what;
      what = $sformatf("with reserve %0d and shared pool %0d", reserve, shared);

      // New sizes in port reset, with the link down
      rx_agents[port].ready_may_fall = 1'b1;
      apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h01});
      rx_agents[port].want_up = 1'b0;
      wait_link_low(port, 100);
      wait_cycles(8);
      apb_write(port_addr(port, OffDsCredits), {7'h0, 9'(shared), 8'h0, 8'(reserve)});
      apb_read_expect(port_addr(port, OffDsCredits), 32'hFFFF_FFFF, {7'h0, 9'(shared), 8'h0, 8'(reserve)},
                      $sformatf("port %0d DS_CREDITS", port));
      cfg.ds_reserve[port] = reserve;
      cfg.ds_shared[port] = shared;
      tx_agents[port].reserve = reserve;
      tx_agents[port].shared = shared;
      tx_agents[port].policy = CreditStop;
      tx_agents[port].hold_back = 0;
      apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h00});
      rx_agents[port].want_up = 1'b1;
      wait_link(port, UturnReadyBound);
      rx_agents[port].ready_may_fall = 1'b0;

      // The whole advertisement outstanding, then all of it paid but a held-back part
      wait_cycles(16);
      if (sink_held(port) != int'(NumVcs * reserve + shared))
        dv_error($sformatf("testbench: sink %0d holds %0d at link-up %s", port, sink_held(port), what));
      read_credit_status(port, 1'b0, $sformatf("with the advertisement unpaid %s", what));
      hold = rng.range(16, CreditStatusMax - 16);
      tx_agents[port].hold_back = hold;
      tx_agents[port].policy = CreditImmediate;
      for (waited = 0; waited < 2000 && tx_agents[port].owed_total() != int'(hold); waited++) @(posedge clk);
      wait_cycles(16);
      if (tx_agents[port].owed_total() != int'(hold))
        dv_error($sformatf("testbench: sink %0d owes %0d, meant %0d", port, tx_agents[port].owed_total(), hold));
      read_credit_status(port, 1'b0, $sformatf("with %0d of the advertisement unpaid %s", hold, what));
      tx_agents[port].hold_back = 0;
      for (waited = 0; waited < 2000 && !tx_agents[port].advertisement_paid(); waited++) @(posedge clk);
      wait_cycles(16);
      read_credit_status(port, 1'b0, $sformatf("with the advertisement paid %s", what));

      // The sink stalls. A first batch stays below the saturation.
      tx_agents[port].policy = CreditStop;
      budget = rng.range(150, 450);
      total = 0;
      forever begin
        okr_packet pkt;
        int unsigned pick;
        pick = rng.below(credit_sources.size());
        pkt = vc_packet(credit_sources[pick], credit_vcs[pick], port, random_length());
        if (total + pkt.len > budget) break;
        total += pkt.len;
        send(pkt);
        first.push_back(pkt);
      end
      foreach (first[i]) wait_delivered(first[i], 5000, $sformatf("packet into the stalled sink %s", what));
      wait_output_still(port, 40);
      if (sink_held(port) != int'(total))
        dv_error($sformatf("testbench: sink %0d holds %0d, %0d flits were sent", port, sink_held(port), total));
      read_credit_status(port, 1'b0, $sformatf("with %0d flits in the stalled sink %s", total, what));

      // Traffic on every VC until the output has used its credits
      traffic_stop = 1'b0;
      fork
        credit_traffic(port);
      join_none
      wait_cycles(NumVcs * reserve + shared);
      waited = 0;
      while (waited < CreditFillCycles) begin
        longint unsigned seen;
        seen = tx_agents[port].flits_seen;
        wait_cycles(300);
        waited += 300;
        if (tx_agents[port].flits_seen == seen) break;
      end
      out_vcs = credit_out_vcs(port);
      waiting = '0;
      used_shared = 0;
      for (int v = 0; v < NumVcs; v++) begin
        if (tx_agents[port].held[v] > int'(reserve)) used_shared += tx_agents[port].held[v] - int'(reserve);
        waiting[v] = waiting_for(port, v);
      end
      free_shared = int'(shared) - used_shared;
      for (int v = 0; v < NumVcs; v++) begin
        if (waiting[v] && int'(reserve) - tx_agents[port].held[v] >= int'(MaxPktFlits))
          dv_error($sformatf("port %0d vc %0d: a packet waits with %0d of its reserve unused %s", port, v,
                             int'(reserve) - tx_agents[port].held[v], what));
      end
      if (waiting != '0 && free_shared >= int'(MaxPktFlits))
        dv_error($sformatf("port %0d: packets wait on vcs %b with %0d shared credits free %s", port, waiting,
                           free_shared, what));
      if (waiting != out_vcs)
        dv_error($sformatf("testbench: packets wait on vcs %b of port %0d, its traffic takes %b", waiting, port,
                           out_vcs));
      if (sink_held(port) <= int'(CreditStatusMax))
        dv_error($sformatf("testbench: the stalled sink %0d holds only %0d %s", port, sink_held(port), what));
      read_credit_status(port, 1'b1, $sformatf("with the sink full %s", what));
      metrics.push_back($sformatf("METRIC %s ds_credits_max port=%0d reserve=%0d shared=%0d held_back=%0d first_batch=%0d sink_full=%0d free_shared=%0d out_vcs=%b",
                                  cfg.name(), port, reserve, shared, hold, total, sink_held(port),
                                  free_shared, out_vcs));

      // The sink resumes, and the port drains
      tx_agents[port].policy = CreditImmediate;
      wait_cycles(1000);
      traffic_stop = 1'b1;
      wait_cycles(2);
      wait_quiet();
      read_credit_status(port, 1'b0, $sformatf("after the drain %s", what));
    endtask

    task test_ds_credits_max();
      int unsigned port;
      build_env(1'b0);
      port = rng.below(NumPorts);
      cfg.wdog_timeout[port] = 0;  // the stall is long, and nothing may drain

      // In the dragonfly build the port is local and another port global, so that its output
      // takes levels 0 to 2 on both message classes
      if (Build == BuildDragonfly) begin
        cfg.role[port] = RoleLocal;
        cfg.role[other_port(port)] = RoleGlobal;
      end
      reset_router();
      configure_router();
      bring_up();
      pick_credit_sources(port);
      credit_round(port, 255, 511);
      credit_round(port, 100, 224);
      sb.link_downs[port] = 0;
      drain_and_check();
    endtask
