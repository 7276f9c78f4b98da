    // PIN TRACE ACCESS
    task trace_start();
      for (int p = 0; p < NumPorts; p++) pin_trace[p].delete();
      trace_on = 1'b1;
      @(posedge clk);
    endtask

    function pin_sample_t sample_at(int unsigned port, longint unsigned at);
      longint unsigned first;
      int index;
      pin_sample_t none;
      none = '0;
      if (pin_trace[port].size() == 0) begin
        dv_error($sformatf("testbench: pin trace of port %0d is empty", port));
        return none;
      end
      first = pin_trace[port][0].cycle;
      if (at < first || at - first >= longint'(pin_trace[port].size())) begin
        dv_error($sformatf("testbench: cycle %0d of port %0d is outside the pin trace (%0d to %0d)",
                           at, port, first, first + pin_trace[port].size() - 1));
        return none;
      end
      index = int'(at - first);
      return pin_trace[port][index];
    endfunction

    // First cycle from the given one on with link_up_i at the given value, 0 for none
    function longint unsigned link_edge(int unsigned port, longint unsigned from, bit value);
      for (int i = 0; i < pin_trace[port].size(); i++) begin
        if (pin_trace[port][i].cycle >= from && pin_trace[port][i].link_up == value)
          return pin_trace[port][i].cycle;
      end
      return 0;
    endfunction

    // Last cycle up to the given one with a return at tx_credit_i, 0 for none
    function longint unsigned last_tx_return(int unsigned port, longint unsigned upto);
      for (int i = pin_trace[port].size() - 1; i >= 0; i--) begin
        if (pin_trace[port][i].cycle <= upto && pin_trace[port][i].tx_credit.valid)
          return pin_trace[port][i].cycle;
      end
      return 0;
    endfunction

    function int unsigned rx_returns(int unsigned port, longint unsigned first, longint unsigned last);
      int unsigned count;
      count = 0;
      for (longint unsigned c = first; c <= last; c++) if (sample_at(port, c).rx_credit.valid) count++;
      return count;
    endfunction

    function int unsigned tx_returns(int unsigned port, longint unsigned first, longint unsigned last);
      int unsigned count;
      count = 0;
      for (longint unsigned c = first; c <= last; c++) if (sample_at(port, c).tx_credit.valid) count++;
      return count;
    endfunction

    function void expect_ready(int unsigned port, longint unsigned first, longint unsigned last,
                               bit value, string what);
      for (longint unsigned c = first; c <= last; c++) begin
        if (sample_at(port, c).ready != value) begin
          dv_error($sformatf("port %0d %s: ready_o %0d in cycle %0d, expected %0d from cycle %0d to %0d",
                             port, what, !value, c, value, first, last));
          return;
        end
      end
    endfunction

    function void expect_no_rx_credit(int unsigned port, longint unsigned first, longint unsigned last,
                                      string what);
      for (longint unsigned c = first; c <= last; c++) begin
        pin_sample_t sample;
        sample = sample_at(port, c);
        if (sample.rx_credit.valid) begin
          dv_error($sformatf("port %0d %s: rx_credit_o valid in cycle %0d (vc %0d count %0d), expected low from cycle %0d to %0d",
                             port, what, c, sample.rx_credit.vc, sample.rx_credit.count, first, last));
          return;
        end
      end
    endfunction

    // The first owed credits are VC 0's reserve, so the first payment is on VC 0 and holds at
    // most its 9 credits
    function void expect_first_owed(int unsigned port, longint unsigned up_at, string what);
      pin_sample_t sample;
      sample = sample_at(port, up_at + 6);
      if (!sample.rx_credit.valid || sample.rx_credit.vc != 0 || sample.rx_credit.count == 0 ||
          sample.rx_credit.count > VcReserve) begin
        dv_error($sformatf("port %0d %s: session from cycle %0d, rx_credit_o in cycle %0d is valid %0d vc %0d count %0d, expected the first owed credits on vc 0",
                           port, what, up_at, up_at + 6, sample.rx_credit.valid, sample.rx_credit.vc,
                           sample.rx_credit.count));
      end
    endfunction

    task wait_until(longint unsigned at);
      while (cycle < at) @(posedge clk);
    endtask

    task wait_link_low(int unsigned port, int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (link_up[port] && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      if (link_up[port]) dv_error($sformatf("port %0d: link still up %0d cycles after the link layer dropped it", port, limit));
    endtask

    // PORT RESET WITH THE LINK HELD UP
    // Port reset is set and cleared while the link layer holds link_up_i high. Port reset ends
    // the session, and the next one needs link_up_i low for a cycle, which the link layer then
    // gives for 1 to 4 cycles.
    task port_reset_held(int unsigned port, bit check_status);
      longint unsigned up_at;
      longint unsigned set_done;
      longint unsigned clear_done;
      longint unsigned rise_at;
      longint unsigned release_at;
      int unsigned low_cycles;
      int unsigned waited;
      // The sender stops with packets open and credits still owed to it
      trace_start();
      wait_cycles(24);
      rx_agents[port].gap_percent = 100;
      wait_cycles(2);
      if (rx_agents[port].held_total() == 0)
        dv_error($sformatf("testbench: nothing owed to input %0d at the port reset", port));
      @(negedge clk);
      link_hold[port] = 1'b1;
      rx_agents[port].ready_may_fall = 1'b1;
      apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h01});
      set_done = apb_done_at;
      rx_agents[port].want_up = 1'b0;
      wait_cycles(rng.range(10, 40));
      apb_write(port_addr(port, OffCtrl), {16'h0, cfg.legal_vcs[port], 8'h00});
      clear_done = apb_done_at;
      waited = 0;
      while (!ready[port] && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!ready[port]) dv_error($sformatf("port %0d: ready_o not back after port reset", port));
      wait_cycles(rng.range(20, 60));

      // No session starts while link_up_i stays high
      if (check_status) begin
        apb_read_expect(port_addr(port, OffStatus), 32'h0000_0007, 32'h0000_0001,
                        $sformatf("port %0d STATUS after port reset with link_up_i held high", port));
      end
      wait_cycles(rng.range(0, 20));

      // The link layer takes link_up_i low for 1 to 4 cycles and brings it up again
      low_cycles = rng.range(1, 4);
      @(negedge clk);
      release_at = cycle;
      link_hold[port] = 1'b0;
      for (int n = 1; n < int'(low_cycles); n++) @(negedge clk);
      rx_agents[port].want_up = 1'b1;
      wait_link(port, 100);
      wait_cycles(32);
      rx_agents[port].ready_may_fall = 1'b0;
      rx_agents[port].gap_percent = 0;

      up_at = link_edge(port, release_at, 1'b1);
      rise_at = 0;
      for (longint unsigned c = clear_done - 2; c <= up_at && rise_at == 0; c++) begin
        if (sample_at(port, c).ready) rise_at = c;
      end
      if (rx_returns(port, set_done - 24, set_done - 2) == 0)
        dv_error($sformatf("testbench: port %0d returned no credit before the port reset", port));
      if (up_at - release_at != low_cycles)
        dv_error($sformatf("testbench: link_up_i low for %0d cycles, wanted %0d", up_at - release_at,
                           low_cycles));
      for (longint unsigned c = set_done - 3; c < release_at; c++) begin
        if (!sample_at(port, c).link_up) begin
          dv_error($sformatf("testbench: link_up_i of port %0d not held in cycle %0d", port, c));
          break;
        end
      end
      expect_ready(port, set_done - 3, set_done - 3, 1'b1, "before port reset");
      expect_ready(port, set_done - 1, clear_done - 3, 1'b0, "in port reset");
      if (rise_at == 0) dv_error($sformatf("port %0d: ready_o not high when its session started", port));
      else expect_ready(port, rise_at, up_at + 24, 1'b1, "after port reset");
      expect_no_rx_credit(port, set_done - 1, up_at + 5, "at port reset");
      expect_first_owed(port, up_at, "after port reset");
      metrics.push_back($sformatf("METRIC %s port_reset_held port=%0d set_pready=%0d clear_pready=%0d ready_rise=%0d link_low=%0d up=%0d",
                                  cfg.name(), port, set_done, clear_done, rise_at, low_cycles, up_at));
      trace_on = 1'b0;
      if (check_status) begin
        wait_cycles(64);
        apb_read_expect(port_addr(port, OffStatus), 32'h0000_0007, 32'h0000_0007,
                        $sformatf("port %0d STATUS in the session after link_up_i went low", port));
      end
    endtask

    // SESSION EDGES
    // Link-downs under traffic, one of them with packets held in the input buffer, and a port
    // reset during which the link layer holds link_up_i high. ready_o and rx_credit_o are
    // checked cycle by cycle at each session end and the next session start.
    bit edge_stop;

    task edge_traffic(int unsigned port, int unsigned stuck);
      while (!edge_stop) begin
        for (int p = 0; p < NumPorts; p++) begin
          int unsigned out_port;
          out_port = other_port(port);
          if (out_port == stuck || rx_agents[p].queued() >= 3 || !rng.chance(40)) continue;
          send(uniform_packet(p, out_port, random_length(), 1'b0));
        end
        @(posedge clk);
      end
    endtask

    task test_session_edges();
      int unsigned port;
      int unsigned stuck;
      longint unsigned up_at;
      longint unsigned down_at;
      longint unsigned mark;
      bit [31:0] data;
      build_env(1'b0);
      port = rng.below(NumPorts);
      stuck = other_port(port);
      cfg.wdog_timeout[stuck] = 0;
      reset_router();
      configure_router();
      trace_start();
      bring_up();
      clean_test = 1'b0;

      // First session of every port
      for (int p = 0; p < NumPorts; p++) begin
        up_at = link_edge(p, 0, 1'b1);
        if (up_at == 0) begin
          dv_error($sformatf("testbench: no link-up of port %0d in the pin trace", p));
          continue;
        end
        expect_no_rx_credit(p, pin_trace[p][0].cycle, up_at + 5, "in the first session start");
        expect_first_owed(p, up_at, "in the first session");
        expect_ready(p, up_at, up_at + 24, 1'b1, "in the first session");
      end

      // Link-downs, the second with packets for a stopped output in the buffer
      rx_agents[port].max_active = 3;
      edge_stop = 1'b0;
      fork
        edge_traffic(port, stuck);
      join_none
      for (int round = 0; round < 2; round++) begin
        string what;
        what = round == 0 ? "at a link-down" : "at a link-down with a residue";
        if (round == 1) begin
          tx_agents[stuck].policy = CreditStop;
          for (int n = 0; n < 30; n++) send(vc_packet(port, 0, stuck, MaxPktFlits));
          wait_cycles(600);
          apb_read(port_addr(port, OffBufStatus), data);
          if (data[8:0] < VcReserve || data[8:0] >= IbufSlots - VcReserve)
            dv_error($sformatf("testbench: port %0d holds %0d slots before the link-down", port, data[8:0]));
        end else begin
          wait_cycles(rng.range(200, 400));
        end
        trace_start();
        wait_cycles(24);
        for (int n = 0; n < 2000 && !rx_credit[port].valid; n++) @(negedge clk);
        mark = cycle;
        rx_agents[port].want_up = 1'b0;
        wait_link_low(port, 100);
        wait_cycles(rng.range(0, 40));
        rx_agents[port].want_up = 1'b1;
        wait_link(port, 100);
        wait_cycles(32);

        down_at = link_edge(port, mark, 1'b0);
        up_at = link_edge(port, down_at, 1'b1);
        if (rx_returns(port, down_at - 16, down_at - 1) == 0)
          dv_error($sformatf("testbench: port %0d returned no credit in the 16 cycles before its link-down", port));
        expect_ready(port, down_at, down_at + 1, 1'b1, what);
        expect_ready(port, down_at + 2, down_at + 2, 1'b0, what);
        expect_ready(port, down_at + 3, up_at + 24, 1'b1, what);
        expect_no_rx_credit(port, down_at + 2, up_at + 5, what);
        expect_first_owed(port, up_at, what);
        metrics.push_back($sformatf("METRIC %s session_edges round=%0d port=%0d down=%0d up=%0d returns_before_down=%0d",
                                    cfg.name(), round, port, down_at, up_at,
                                    rx_returns(port, down_at - 16, down_at - 1)));
        if (round == 1) tx_agents[stuck].policy = CreditImmediate;
      end

      // Port reset with the link held up
      wait_cycles(300);
      port_reset_held(port, 1'b0);

      // Traffic through the port again
      wait_cycles(500);
      edge_stop = 1'b1;
      wait_cycles(2);
      drain_and_check();
    endtask

    // SESSION RESTART AFTER PORT RESET
    // With link_up_i held high through port reset and after ready_o is back, STATUS must show
    // no session, and a session once link_up_i has been low.
    task test_session_restart();
      int unsigned port;
      build_env(1'b0);
      port = rng.below(NumPorts);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      traffic_stop = 1'b0;
      fork
        other_traffic(port, 1'b0);
      join_none
      rx_agents[port].max_active = 3;
      for (int n = 0; n < 20; n++) send(uniform_packet(port, other_port(port), random_length(), 1'b0));
      wait_cycles(rng.range(20, 60));
      port_reset_held(port, 1'b1);
      for (int n = 0; n < 20; n++) send(uniform_packet(port, other_port(port), random_length(), 1'b0));
      wait_cycles(300);
      traffic_stop = 1'b1;
      wait_cycles(2);
      drain_and_check();
    endtask

    // FIRST-CYCLE CREDIT
    // A return in the first cycle of a session is ignored. One is placed there at each link-up
    // of one port, while the sink pays its advertisement from the second cycle on. Neither an
    // excess credit nor a credit more than the downstream advertised may follow: stopped, the
    // sink fills with exactly the VC's reserve and the shared pool.
    function int unsigned fillable_vc(bit not_zero);
      if (Build == BuildClos) return not_zero ? rng.range(1, NumVcs - 1) : rng.below(NumVcs);
      return (not_zero || rng.chance(50)) ? 4 : 0;
    endfunction

    task test_first_cycle_credit();
      int unsigned port;
      int unsigned fill;
      bit [31:0] data;
      build_env(1'b0);
      port = rng.below(NumPorts);
      cfg.wdog_timeout[port] = 0;
      reset_router();
      configure_router();
      bring_up();
      tx_agents[port].advertise = AdvertiseSpecOrder;
      fill = VcReserve + SharedSlots;

      for (int round = 0; round < 4; round++) begin
        int unsigned vc;
        int unsigned count;
        int unsigned fill_vc;
        longint unsigned mark;
        longint unsigned up_at;
        pin_sample_t first;
        pin_sample_t second;
        case (round)
          0: begin
            vc = 0;
            count = 15;
          end
          1: begin
            vc = fillable_vc(1'b1);
            count = 15;
          end
          2: begin
            vc = rng.below(NumVcs);
            count = rng.range(1, 15);
          end
          default: begin
            vc = fillable_vc(1'b0);
            count = rng.range(1, VcReserve);
          end
        endcase
        fill_vc = (Build == BuildClos || vc == 0 || vc == 4) ? vc : fillable_vc(1'b0);

        // Down and up with the return armed
        start_credit[port] = {1'b1, 3'(vc), 4'(count)};
        start_credit_armed[port] = 1'b1;
        trace_start();
        mark = cycle;
        rx_agents[port].want_up = 1'b0;
        wait_link_low(port, 100);
        wait_cycles(rng.range(4, 30));
        rx_agents[port].want_up = 1'b1;
        wait_link(port, 100);
        @(negedge clk);
        start_credit_armed[port] = 1'b0;
        wait_cycles(4);
        up_at = link_edge(port, link_edge(port, mark, 1'b0), 1'b1);
        first = sample_at(port, up_at);
        second = sample_at(port, up_at + 1);
        trace_on = 1'b0;
        if (first.tx_credit != start_credit[port])
          dv_error($sformatf("testbench: tx_credit_i in cycle %0d, the first of the session, is %p", up_at, first.tx_credit));
        if (!second.tx_credit.valid)
          dv_error($sformatf("testbench: the sink made no return in cycle %0d, the second of the session", up_at + 1));

        // The advertisement paid, nothing counted and nothing in use
        for (int n = 0; n < 4000 && !tx_agents[port].advertisement_paid(); n++) @(posedge clk);
        if (!tx_agents[port].advertisement_paid()) dv_error("the sink did not pay its advertisement");
        wait_cycles(16);
        apb_read_expect(port_addr(port, OffCountCause + 4 * CauseExcessCredit), 32'hFFFF_FFFF,
                        sb.expect_counts.cause[port][CauseExcessCredit], $sformatf(
                        "port %0d COUNT_CAUSE[14] after a return of %0d on vc %0d in the first cycle",
                        port, count, vc));
        apb_read_expect(port_addr(port, OffTxCreditStatus), 32'h0000_01FF, 32'h0, $sformatf(
                        "port %0d TX_CREDIT_STATUS after a return in the first cycle", port));

        // The stopped sink takes exactly the VC's reserve and the shared pool
        tx_agents[port].policy = CreditStop;
        for (int n = 0; n < int'(fill + 64 * NumRows); n++) send(vc_packet(n % NumPorts, fill_vc, port, 1));
        wait_output_still(port, 300);
        if (tx_agents[port].held[fill_vc] != int'(fill) || sink_held(port) != int'(fill)) begin
          dv_error($sformatf("port %0d: stopped sink holds %0d flits of vc %0d (%0d in all) after a return of %0d on vc %0d in the first cycle, expected exactly %0d",
                             port, tx_agents[port].held[fill_vc], fill_vc, sink_held(port), count, vc, fill));
        end
        apb_read_expect(port_addr(port, OffTxCreditStatus), 32'h0000_01FF, 32'(fill), $sformatf(
                        "port %0d TX_CREDIT_STATUS with the sink full", port));
        metrics.push_back($sformatf("METRIC %s first_cycle_credit round=%0d port=%0d vc=%0d count=%0d fill_vc=%0d sink_full=%0d",
                                    cfg.name(), round, port, vc, count, fill_vc, sink_held(port)));
        tx_agents[port].policy = CreditImmediate;
        wait_quiet();
      end

      // Traffic through the port
      for (int n = 0; n < 40; n++) begin
        send(uniform_packet(port, rng.below(NumPorts), random_length(), 1'b0));
        send(uniform_packet(other_port(port), port, random_length(), 1'b0));
      end
      wait_quiet();
      sb.link_downs[port] = 0;
      drain_and_check();
    endtask

    // OPEN-PACKET TIMEOUT AT ITS EDGE
    // One flit of a packet is held back so that it follows the flit before it on its VC after
    // exactly OPEN_TIMEOUT cycles, which continues the packet, or one cycle more, which finds it
    // cut and counted once as truncation. The rest of a cut packet is dropped without a count,
    // and the next packet on the VC is delivered.
    task test_open_timeout_edge();
      int unsigned port;
      int unsigned legal[$];
      int unsigned limit;
      build_env(1'b0);
      port = rng.below(NumPorts);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      rx_agents[port].max_active = 1;
      rx_agents[port].gap_percent = 0;
      for (int v = 0; v < NumVcs; v++) if (cfg.in_vc_legal(port, v)) legal.push_back(v);
      apb_read_expect(port_addr(port, OffOpenTimeout), 32'hFFFF_FFFF, 32'h100, "OPEN_TIMEOUT reset value");

      for (int round = 0; round < 8; round++) begin
        bit cut_first;
        if (round < 2) limit = 256;
        else if (round < 5) limit = rng.range(4, 40);
        else limit = rng.range(41, 300);
        if (round >= 2) apb_write(port_addr(port, OffOpenTimeout), 32'(limit));
        cut_first = rng.chance(50);

        for (int side = 0; side < 2; side++) begin
          bit cut;
          int unsigned vc;
          int unsigned len;
          int unsigned position;
          int unsigned gap;
          longint unsigned at[MaxPktFlits];
          int unsigned seen;
          okr_packet pkt;
          okr_packet next;
          int side_vc;
          int unsigned side_flits;
          cut = (side == 0) == cut_first;
          vc = legal[rng.below(legal.size())];
          len = rng.range(2, MaxPktFlits);
          position = rng.range(1, len - 1);
          gap = limit + (cut ? 1 : 0);
          pkt = vc_packet(port, vc, other_port(port), len);
          if (cut) pkt.pred = pred_drop(CauseTruncation);
          rx_agents[port].hold_position[vc] = position;
          rx_agents[port].hold_cycles[vc] = position - 1 + gap;
          trace_start();
          send(pkt);

          // In some cases a short packet on another VC arrives inside the gap, which must not
          // restart the timeout of the held VC
          side_vc = -1;
          if (limit >= 16 && legal.size() > 1 && rng.chance(50)) begin
            for (int n = 0; n < 2000 && !(rx_agents[port].active[vc] == pkt &&
                                           rx_agents[port].position[vc] == position); n++) begin
              @(posedge clk);
            end
            do side_vc = legal[rng.below(legal.size())]; while (side_vc == int'(vc));
            rx_agents[port].max_active = 2;
            send(vc_packet(port, side_vc, other_port(port), rng.range(1, 4)));
          end
          wait_sent(pkt, 1000 + gap, "packet with a held flit");
          rx_agents[port].max_active = 1;
          if (!cut) wait_delivered(pkt, 2000, "packet whose flit came at the timeout");
          next = vc_packet(port, vc, other_port(port), random_length());
          send(next);
          wait_delivered(next, 2000, "packet after the held one");
          wait_cycles(8);
          trace_on = 1'b0;

          // The gap as sent at the pins
          seen = 0;
          foreach (at[i]) at[i] = 0;
          for (int i = 0; i < pin_trace[port].size(); i++) begin
            pin_sample_t sample;
            sample = pin_trace[port][i];
            if (!sample.rx_valid || sample.rx_vc != vc) continue;
            if (sample.rx_first ? sample.rx_data[63:32] == pkt.id : sample.rx_data[31:0] == pkt.id) begin
              if (seen < MaxPktFlits) at[seen] = sample.cycle;
              seen++;
            end
          end
          if (seen != len || at[position] - at[position-1] != gap)
            dv_error($sformatf("testbench: %0d of %0d flits seen, flit %0d came %0d cycles after flit %0d, wanted %0d",
                               seen, len, position, at[position] - at[position-1], position - 1, gap));
          side_flits = 0;
          for (int i = 0; i < pin_trace[port].size(); i++) begin
            if (pin_trace[port][i].rx_valid && int'(pin_trace[port][i].rx_vc) == side_vc &&
                pin_trace[port][i].cycle > at[position-1] && pin_trace[port][i].cycle < at[position])
              side_flits++;
          end
          if (side_vc >= 0 && side_flits == 0)
            dv_error($sformatf("testbench: no flit of vc %0d inside the gap", side_vc));

          apb_read_expect(port_addr(port, OffCountCause + 4 * CauseTruncation), 32'hFFFF_FFFF,
                          sb.expect_counts.cause[port][CauseTruncation], $sformatf(
                          "port %0d COUNT_CAUSE[4] after a gap of %0d at OPEN_TIMEOUT %0d", port, gap, limit));
          apb_read_expect(port_addr(port, OffCountCause + 4 * CauseFraming), 32'hFFFF_FFFF,
                          sb.expect_counts.cause[port][CauseFraming], $sformatf(
                          "port %0d COUNT_CAUSE[7] after a gap of %0d at OPEN_TIMEOUT %0d", port, gap, limit));
          metrics.push_back($sformatf("METRIC %s open_timeout_edge port=%0d vc=%0d limit=%0d gap=%0d flit=%0d of %0d outcome=%s other_vc_flits_in_gap=%0d",
                                      cfg.name(), port, vc, limit, gap, position, len,
                                      cut ? "cut" : "continued", side_flits));
        end
      end
      wait_quiet();
      drain_and_check();
    endtask

    // DRAIN ENTRY AND END
    // The sink of one output stops between two flits of a stream, so the timer of VC 0 runs
    // from that last return. The VC must enter drain WDOG_TIMEOUT + 2 cycles after it, leave
    // two cycles after a single return in drain, enter again WDOG_TIMEOUT + 2 cycles after that
    // return, and leave two cycles after the first cycle of the next session. STATUS is read
    // back to back across each edge and every read is checked at its sample cycle. One read
    // per edge is held back so that it samples the edge's cycle or the cycle before.
    longint unsigned poll_setup[$];
    longint unsigned poll_sample[$];
    bit [7:0]        poll_drain[$];

    task poll_drain_bits(int unsigned port, longint unsigned aim, longint unsigned stop_after);
      bit [31:0] data;
      int unsigned reads;
      longint unsigned span;
      longint unsigned next_sample;
      bit aimed;
      reads = 0;
      span = 0;
      aimed = 1'b0;
      do begin
        @(negedge clk);

        // A read issued now would sample span - PortReadLag + 1 cycles on. Hold it back if the
        // one after it would sample past the aim.
        next_sample = cycle + 1 + span - PortReadLag;
        if (reads != 0 && !aimed && next_sample <= aim && aim < next_sample + span + 2) begin
          repeat (aim - next_sample) @(negedge clk);
        end
        apb_read(port_addr(port, OffStatus), data);
        span = apb_done_at - apb_setup_at;
        poll_setup.push_back(apb_setup_at);
        poll_sample.push_back(apb_done_at - PortReadLag);
        poll_drain.push_back(data[15:8]);
        if (apb_done_at - PortReadLag == aim) aimed = 1'b1;
        reads++;
      end while (apb_setup_at <= stop_after && reads < 20000);
    endtask

    // Drain shows from the stated cycle on, so a read that samples the cycle before still
    // shows the old value
    function void check_drain_reads(int unsigned port, longint unsigned stated, longint unsigned aim,
                                    bit [7:0] expect_before, bit [7:0] expect_after, string what);
      int unsigned early;
      int unsigned late;
      bit hit;
      early = 0;
      late = 0;
      hit = 1'b0;
      foreach (poll_sample[i]) begin
        bit [7:0] expected;
        expected = poll_sample[i] < stated ? expect_before : expect_after;
        if (poll_sample[i] < stated) early++;
        else late++;
        if (poll_sample[i] == aim) hit = 1'b1;
        if (poll_drain[i] != expected)
          dv_error($sformatf("port %0d %s: STATUS sampled in cycle %0d shows drain 0x%02h, expected 0x%02h with the edge in cycle %0d",
                             port, what, poll_sample[i], poll_drain[i], expected, stated));
      end
      if (!hit || early == 0 || late == 0)
        dv_error($sformatf("testbench: %s, no STATUS read sampled cycle %0d, %0d reads before cycle %0d and %0d from it",
                           what, aim, early, stated, late));
      metrics.push_back($sformatf("METRIC %s drain_end %s port=%0d cycle=%0d aimed_at=%0d reads_before=%0d reads_from=%0d",
                                  cfg.name(), what, port, stated, longint'(aim) - longint'(stated), early, late));
    endfunction

    function void clear_polls();
      poll_setup.delete();
      poll_sample.delete();
      poll_drain.delete();
    endfunction

    task stop_between_flits(int unsigned port, output longint unsigned stop_at);
      bit shown_before;
      shown_before = 1'b0;
      stop_at = 0;
      for (int n = 0; n < 4000; n++) begin
        @(negedge clk);
        if (shown_before && tx_flit[port].valid && link_up[port]) begin
          tx_agents[port].policy = CreditStop;
          stop_at = cycle;
          return;
        end
        shown_before = tx_flit[port].valid && link_up[port];
      end
      dv_error($sformatf("testbench: output %0d never sent two flits in a row", port));
    endtask

    task settle_drain(int unsigned port, string what);
      bit [31:0] data;
      int unsigned waited;
      for (int p = 0; p < NumPorts; p++) while (!rx_agents[p].idle()) @(posedge clk);
      waited = 0;
      data[16] = 1'b1;
      while (data[16] && waited < 200) begin
        apb_read(port_addr(port, OffTxCreditStatus), data);
        waited++;
      end
      wait_cycles(64);
      sb.settle_drained();
      apb_read_expect(port_addr(port, OffCountCause + 4 * CauseDrain), 32'hFFFF_FFFF,
                      sb.expect_counts.cause[port][CauseDrain], $sformatf(
                      "port %0d COUNT_CAUSE[15] %s", port, what));
    endtask

    task spread_packets(int unsigned port, int unsigned count);
      for (int n = 0; n < int'(count); n++) begin
        send(uniform_packet(other_port(port), port, MaxPktFlits, 1'b1));
        wait_cycles(rng.range(10, 40));
      end
    endtask

    task test_drain_end();
      int unsigned stuck;
      int unsigned timeout;
      int unsigned drained;
      int unsigned down_reads;
      longint unsigned stop_at;
      longint unsigned last_return;
      longint unsigned entry;
      longint unsigned return_at;
      longint unsigned down_req;
      longint unsigned up_req;
      longint unsigned down_at;
      longint unsigned up_at;
      bit entry_before;
      bit end_before;
      pin_sample_t sample;
      build_env(1'b0);
      stuck = rng.below(NumPorts);
      timeout = rng.range(500, 700);
      cfg.wdog_timeout[stuck] = timeout;
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      trace_start();

      // Of the two entries and the two ends, one of each is read in the cycle before its edge
      // and the other in the cycle of the edge
      entry_before = rng.chance(50);
      end_before = rng.chance(50);

      // Entry after the last return
      sb.mark_stuck(stuck);
      for (int n = 0; n < 30; n++) send(uniform_packet(other_port(stuck), stuck, MaxPktFlits, 1'b1));
      stop_between_flits(stuck, stop_at);
      wait_cycles(4);
      last_return = last_tx_return(stuck, cycle);
      if (last_return != stop_at)
        dv_error($sformatf("testbench: last return at output %0d in cycle %0d, the sink stopped in cycle %0d",
                           stuck, last_return, stop_at));
      entry = last_return + timeout + 2;
      wait_until(entry - 40 + rng.below(8));
      if (sink_held(stuck) + int'(MaxPktFlits) <= int'(VcReserve + SharedSlots))
        dv_error($sformatf("testbench: output %0d took only %0d downstream credits before its timeout",
                           stuck, sink_held(stuck)));
      poll_drain_bits(stuck, entry - entry_before, entry + 24);
      check_drain_reads(stuck, entry, entry - entry_before, 8'h00, 8'h01, "entry");
      clear_polls();
      settle_drain(stuck, "after the drain entry");
      drained = sb.expect_counts.cause[stuck][CauseDrain];
      if (drained == 0) dv_error("testbench: no packet was waiting at the drain entry");

      // End on a single return in drain, with packets arriving, then entry again
      fork
        spread_packets(stuck, 6);
      join_none
      return_at = cycle + rng.range(60, 140);
      tx_agents[stuck].single_vc = 0;
      tx_agents[stuck].single_at = return_at;
      poll_drain_bits(stuck, return_at + 2 - end_before, return_at + 2 + 24);
      sample = sample_at(stuck, return_at);
      if (!sample.tx_credit.valid || sample.tx_credit.vc != 0 || sample.tx_credit.count != 1 ||
          tx_returns(stuck, stop_at + 1, return_at) != 1)
        dv_error($sformatf("testbench: output %0d did not get its single return in cycle %0d", stuck, return_at));
      check_drain_reads(stuck, return_at + 2, return_at + 2 - end_before, 8'h01, 8'h00, "end on a return");
      clear_polls();
      entry = return_at + timeout + 2;
      wait_until(entry - 40 + rng.below(8));
      poll_drain_bits(stuck, entry - !entry_before, entry + 24);
      if (tx_returns(stuck, return_at + 1, entry + 24) != 0)
        dv_error($sformatf("testbench: output %0d got a return after cycle %0d", stuck, return_at));
      check_drain_reads(stuck, entry, entry - !entry_before, 8'h00, 8'h01, "entry after the return");
      clear_polls();
      settle_drain(stuck, "after the second drain entry");

      // End at the next link-up, the link going down in drain. The link layer sees want_up in
      // the cycle it is set and raises link_up_i in the next, since ready_o is long back.
      down_req = cycle;
      up_req = cycle + rng.range(40, 80);
      rx_agents[stuck].want_up = 1'b0;
      fork
        begin
          while (cycle < up_req) @(negedge clk);
          rx_agents[stuck].want_up = 1'b1;
        end
      join_none
      poll_drain_bits(stuck, up_req + 1 + 2 - !end_before, up_req + 40);
      down_at = link_edge(stuck, down_req, 1'b0);
      up_at = link_edge(stuck, down_at, 1'b1);
      if (down_at == 0 || up_at != up_req + 1)
        dv_error($sformatf("testbench: output %0d went down in cycle %0d and up in cycle %0d, expected up in cycle %0d",
                           stuck, down_at, up_at, up_req + 1));
      down_reads = 0;
      foreach (poll_setup[i]) if (poll_setup[i] >= down_at && poll_sample[i] < up_at) down_reads++;
      if (down_reads == 0) dv_error("testbench: no STATUS read while the link was down");
      check_drain_reads(stuck, up_at + 2, up_req + 1 + 2 - !end_before, 8'h01, 8'h00, "end at link-up");
      clear_polls();

      // Nothing waits and no credit is taken, so the timer does not run
      wait_until(up_at + timeout + 24);
      apb_read_expect(port_addr(stuck, OffStatus), 32'h0000_FF00, 32'h0, $sformatf(
                      "port %0d STATUS drain bits a timeout after the link-up", stuck));
      trace_on = 1'b0;

      // The sink resumes and the output delivers again
      sb.stuck_port[stuck] = 1'b0;
      tx_agents[stuck].policy = CreditImmediate;
      for (int n = 0; n < 4000 && !tx_agents[stuck].advertisement_paid(); n++) @(posedge clk);
      for (int n = 0; n < 4; n++) begin
        okr_packet pkt;
        pkt = uniform_packet(other_port(stuck), stuck, random_length(), 1'b1);
        send(pkt);
        wait_delivered(pkt, 2000, "packet after the drain");
      end
      apb_read_expect(port_addr(stuck, OffCountCause + 4 * CauseDrain), 32'hFFFF_FFFF,
                      sb.expect_counts.cause[stuck][CauseDrain], $sformatf(
                      "port %0d COUNT_CAUSE[15] after the drain", stuck));
      metrics.push_back($sformatf("METRIC %s drain_end port=%0d timeout=%0d drained_first=%0d drained_total=%0d down_reads=%0d",
                                  cfg.name(), stuck, timeout, drained,
                                  sb.expect_counts.cause[stuck][CauseDrain], down_reads));
      sb.link_downs[stuck] = 0;
      drain_and_check();
    endtask

    // TABLE WRITES AND STROBES
    // Table entries are written whole whatever pstrb_i. Each write leaves out at least one byte
    // lane in which the entry changes, so that a write that honoured the strobes would leave
    // another entry behind. The terminal entries are then committed and every input sends to
    // every terminal through them.
    task table_write(bit [31:0] addr, bit [EntryW-1:0] entry, bit [3:0] strobe);
      bit [31:0] rdata;
      bit error;
      apb_access(1'b1, addr, 32'(entry), strobe, 3'b001, rdata, error);
      if (error) dv_error($sformatf("table write 0x%05h with pstrb_i %b: pslverr", addr, strobe));
    endtask

    function bit [3:0] strobe_missing(bit [EntryW-1:0] old_entry, bit [EntryW-1:0] new_entry);
      bit [1:0] lanes;
      bit [3:0] strobe;
      lanes = {(old_entry[EntryW-1:8] != new_entry[EntryW-1:8]), (old_entry[7:0] != new_entry[7:0])};
      do strobe = 4'(rng.below(16)); while ((strobe[1:0] & lanes) == lanes);
      return strobe;
    endfunction

    task test_table_strobes();
      int unsigned shift;
      int unsigned invalid;
      int unsigned unknown;
      bit [31:0] bank;
      build_env(1'b0);
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;

      // Group and switch entries of the shadow bank, none of them used by the uniform setup
      for (int n = 0; n < 12; n++) begin
        bit group;
        int unsigned index;
        bit [31:0] addr;
        bit [EntryW-1:0] first;
        bit [EntryW-1:0] second;
        bit [3:0] strobe;
        group = rng.chance(50);
        index = group ? rng.below(GroupEntries) : rng.below(SwitchEntries);
        addr = (group ? AddrGroupTable : AddrSwitchTable) + 4 * index;
        first = EntryW'(rng.next64());
        second = first ^ {6'(rng.range(1, 63)), 8'(rng.range(1, 255))};
        strobe = n == 0 ? 4'h0 : strobe_missing(first, second);
        table_write(addr, first, 4'hF);
        table_write(addr, second, strobe);
        apb_read_expect(addr, 32'h3FFF, 32'(second), $sformatf(
                        "%s entry %0d written with pstrb_i %b", group ? "group" : "switch", index, strobe));
        if (group) begin
          cfg.group_table[index] = second;
          cfg.group_written[index] = 1'b1;
        end else begin
          cfg.switch_table[index] = second;
          cfg.switch_written[index] = 1'b1;
        end
      end

      // Terminal entries moved to other ports, one made invalid
      shift = rng.range(1, NumPorts - 1);
      invalid = rng.below(NumPorts);
      for (int t = 0; t < NumPorts; t++) begin
        bit [EntryW-1:0] entry;
        bit [3:0] strobe;
        int unsigned target;
        target = (t + shift) % NumPorts;
        if (t == invalid) entry = table_entry(1'b0, 1'b0, 0, t);
        else entry = table_entry(1'b1, rng.chance(50), target, target);
        strobe = strobe_missing(cfg.term_table[t], entry);
        table_write(AddrTermTable + 4 * t, entry, strobe);
        apb_read_expect(AddrTermTable + 4 * t, 32'h3FFF, 32'(entry), $sformatf(
                        "terminal entry %0d written with pstrb_i %b", t, strobe));
        cfg.term_table[t] = entry;
      end
      apb_read(AddrTableBank, bank);
      apb_write(AddrTableBank, {31'h0, !bank[0]});
      apb_read_expect(AddrTableBank, 32'h1, {31'h0, !bank[0]}, "TABLE_BANK after the commit");

      // Every input to every terminal
      for (int round = 0; round < 3; round++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int t = 0; t < NumPorts; t++) send(uniform_packet(p, t, random_length(), 1'b0));
        end
      end
      wait_quiet();
      unknown = 0;
      for (int p = 0; p < NumPorts; p++) unknown += sb.expect_counts.cause[p][CauseUnknownDest];
      if (unknown == 0) dv_error("testbench: no packet met the invalid terminal entry");
      metrics.push_back($sformatf("METRIC %s table_strobes shift=%0d invalid_entry=%0d unknown_dest=%0d delivered=%0d",
                                  cfg.name(), shift, invalid, unknown, sb.delivered_pkts));
      drain_and_check();
    endtask
