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

    // PORT RESET CLEARED BEFORE A DISCARD'S TAIL
    // The victim's downstream holds every credit that 9-flit packets can take, and one 9-flit
    // packet per output VC waits at the head of one column buffer of the victim's output, its
    // tail one buffer behind. Port reset discards all of them at once and is cleared a little
    // later in each round, so that in some rounds the clear comes while those discards still
    // run to their tails. Nothing else is bound for the output, so TX_CREDIT_STATUS shows the
    // tx busy exactly until the last tail is gone, and ready_o must be low in the sample cycle
    // of every read that shows it busy. The reads are placed at a new phase in each round, so
    // that across the rounds they sample every cycle of a read period around ready_o's rise.
    // The port may then come back, and each stream carries its next packet whole. In the last
    // rounds one stream sends a further packet after port reset is set, and the clear is written
    // as soon as its header is seen at rx_flit_i, so that the packet is still on its way to the
    // output at the clear and can be kept for the next session.
    localparam int unsigned TailRounds = 10;
    localparam int unsigned KeptRounds = 3;
    localparam int unsigned TailReadyBound = 64;  // testbench bound, first idle sample to ready_o

    typedef struct {
      longint unsigned sample;
      bit              busy;
      bit              ready;  // ready_o in the sample cycle
    } busy_poll_t;

    bit              ready_log[longint unsigned];  // ready_o of the victim by cycle
    bit              ready_watch_on;
    longint unsigned ready_rise;

    // No credit leaves the port from the write that sets port reset to the next link-up
    task watch_credits_until_up(int unsigned port);
      @(negedge clk);
      while (link_up[port]) begin
        if (rx_credit[port].valid) dv_error($sformatf("port %0d returned a credit in port reset", port));
        @(negedge clk);
      end
      while (!link_up[port]) begin
        if (rx_credit[port].valid) dv_error($sformatf("port %0d returned a credit in port reset", port));
        @(negedge clk);
      end
    endtask

    task watch_ready(int unsigned port);
      ready_rise = 0;
      ready_log.delete();
      while (ready_watch_on) begin
        @(negedge clk);
        ready_log[cycle] = ready[port];
        if (ready[port] && ready_rise == 0) ready_rise = cycle;
      end
    endtask

    // One (input, input VC) of the source row per output VC that a packet to the victim can take
    int unsigned tail_sources[$];
    int unsigned tail_vcs[$];

    function void pick_tail_sources(int unsigned row, int unsigned victim);
      bit [NumVcs-1:0] taken;
      taken = '0;
      tail_sources.delete();
      tail_vcs.delete();
      for (int c = 0; c < int'(NumCols); c++) begin
        int unsigned source;
        source = row * NumCols + c;
        if (source == victim) continue;
        for (int v = 0; v < NumVcs; v++) begin
          okr_packet pkt;
          bit [NumVcs-1:0] out_vcs;
          if (!cfg.in_vc_legal(source, v)) continue;
          pkt = vc_packet(source, v, victim, MaxPktFlits);
          out_vcs = pkt.pred.legal[victim*NumVcs+:NumVcs];
          if (pkt.pred.fate != FateDeliver || $countones(out_vcs) != 1 || (out_vcs & taken) != '0) continue;
          taken |= out_vcs;
          tail_sources.push_back(source);
          tail_vcs.push_back(v);
        end
      end
    endfunction

    task test_port_reset_tail();
      int unsigned victim;
      int unsigned row;
      int unsigned in_use;
      int unsigned mid_rounds;
      int unsigned held_rounds;
      int unsigned late_rounds;
      int unsigned polls_busy_total;
      int unsigned span;
      int unsigned period;
      bit covered[$];  // sample phase against ready_o's rise, by cycle of the read period
      longint rise_offset;  // ready_o's rise after the first cycle of port reset, last round
      longint busy_latest;  // latest busy sample and earliest idle one, against the rise
      longint idle_earliest;
      bit [31:0] count_final;
      bit [31:0] data_first;
      build_env(1'b0);
      victim = rng.below(NumPorts);
      cfg.wdog_timeout[victim] = 0;  // no drain, so only port reset discards

      // The packets come from the next row. In the dragonfly build the victim is a local port
      // and an input of that row a global port, so that they leave on levels 0 to 2 and six
      // VCs rather than two.
      row = (victim / NumCols + 1) % NumRows;
      if (Build == BuildDragonfly) begin
        cfg.role[victim] = RoleLocal;
        cfg.role[row * NumCols] = RoleGlobal;
      end
      reset_router();
      configure_router();
      bring_up();
      clean_test = 1'b0;
      pick_tail_sources(row, victim);
      in_use = tail_vcs.size() * VcReserve + (SharedSlots / MaxPktFlits) * MaxPktFlits;
      apb_read(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), count_final);
      mid_rounds = 0;
      held_rounds = 0;
      late_rounds = 0;
      polls_busy_total = 0;
      rise_offset = -1;
      busy_latest = -1_000_000;
      idle_earliest = 1_000_000;

      // Reads of the victim's registers take span cycles from setup to pready_o and follow
      // each other every period cycles
      apb_read(port_addr(victim, OffTxCreditStatus), data_first);
      span = int'(apb_done_at - apb_setup_at);
      period = span + 2;
      covered.delete();
      for (int i = 0; i < int'(period); i++) covered.push_back(1'b0);

      for (int round = 0; round < int'(TailRounds + KeptRounds); round++) begin
        okr_packet fill[$];
        okr_packet kept;
        okr_packet next[$];
        busy_poll_t polls[$];
        int unsigned first;
        int unsigned delay;
        int unsigned waited;
        int unsigned discarded;
        int unsigned later;
        int unsigned streams_after;
        int unsigned settled;
        int unsigned busy_polls;
        int unsigned phase;
        int unsigned residue;
        longint unsigned reset_first;
        longint unsigned clear_done;
        longint unsigned status_sample;
        longint unsigned last_busy;
        longint unsigned first_idle;
        bit [31:0] count_before;
        bit [31:0] count_at_ready;
        bit [31:0] data;
        bit [31:0] status;
        bit count_read;
        bit all_discarded;
        bit idle_seen;
        count_before = count_final;

        // The downstream's advertisement is paid, then it stops and 9-flit packets take every
        // reserve of the VCs in use and all but 4 credits of the shared pool
        waited = 0;
        while (!tx_agents[victim].advertisement_paid() && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        tx_agents[victim].policy = CreditStop;
        foreach (tail_vcs[i]) fill.push_back(vc_packet(tail_sources[i], tail_vcs[i], victim, MaxPktFlits));
        for (int n = 0; n < int'(SharedSlots / MaxPktFlits); n++) begin
          int unsigned pick;
          pick = rng.below(tail_vcs.size());
          fill.push_back(vc_packet(tail_sources[pick], tail_vcs[pick], victim, MaxPktFlits));
        end
        foreach (fill[i]) send(fill[i]);
        foreach (fill[i]) wait_delivered(fill[i], 5000, $sformatf("round %0d filler", round));
        wait_output_still(victim, 40);
        apb_read_expect(port_addr(victim, OffTxCreditStatus), 32'h0001_01FF, in_use,
                        $sformatf("round %0d: port %0d TX_CREDIT_STATUS with the downstream full", round, victim));

        // One 9-flit packet per output VC, none of which fits, so that no packet waits behind
        // another for its output VC
        first = backlog.size();
        foreach (tail_vcs[i]) begin
          okr_packet pkt;
          pkt = vc_packet(tail_sources[i], tail_vcs[i], victim, MaxPktFlits);
          send(pkt);
          backlog.push_back(pkt);
        end
        for (int i = int'(first); i < backlog.size(); i++) wait_sent(backlog[i], 3000, "backlog packet");
        wait_cycles(64);
        apb_read_expect(port_addr(victim, OffTxCreditStatus), 32'h0001_01FF, 32'h0001_0000 | in_use,
                        $sformatf("round %0d: port %0d TX_CREDIT_STATUS with the backlog waiting", round, victim));
        for (int i = int'(first); i < backlog.size(); i++) begin
          if (backlog[i].started) dv_error($sformatf("round %0d: %s started without credits", round, backlog[i].describe()));
        end

        // Port reset, cleared after a delay that walks across the discards. The first cycle of
        // port reset is two cycles before the set's pready_o.
        rx_agents[victim].ready_may_fall = 1'b1;
        apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h01});
        reset_first = apb_done_at - 2;
        rx_agents[victim].want_up = 1'b0;
        ready_watch_on = 1'b1;
        fork
          watch_credits_until_up(victim);
          watch_ready(victim);
        join_none
        kept = null;
        if (round < int'(TailRounds)) begin
          delay = round * tail_vcs.size() / 2 + rng.below(2);
          wait_cycles(delay);
        end else begin
          int unsigned pick;
          pick = rng.below(tail_vcs.size());
          kept = vc_packet(tail_sources[pick], tail_vcs[pick], victim, MaxPktFlits);
          send(kept);
          backlog.push_back(kept);
          waited = 0;
          @(negedge clk);
          while (!(rx_flit[kept.in_port].valid && rx_flit[kept.in_port].first &&
                   rx_flit[kept.in_port].data[63:32] == kept.id) && waited < 500) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 500)
            dv_error($sformatf("testbench: round %0d, header of %s not at rx_flit_i within 500 cycles",
                               round, kept.describe()));
          delay = int'(cycle - reset_first);
        end
        apb_write(port_addr(victim, OffCtrl), {16'h0, cfg.legal_vcs[victim], 8'h00});
        clear_done = cycle;
        tx_agents[victim].policy = CreditImmediate;
        rx_agents[victim].want_up = 1'b1;

        // Every read samples a cycle at the round's phase from the first cycle of port reset.
        // The phase is picked from the rise of the round before, so that the reads of this
        // round fall on a cycle of the read period around the rise that no round has sampled.
        phase = 0;
        if (rise_offset >= 0) begin
          int unsigned wanted;
          wanted = 0;
          while (wanted < period && covered[wanted]) wanted++;
          if (wanted == period) wanted = rng.below(period);
          phase = int'((longint'(wanted) + rise_offset) % longint'(period));
        end

        // The tx is read back to back until it shows idle from ready_o's rise on. STATUS is read
        // once, between the first two reads.
        count_read = 1'b0;
        status = '0;
        status_sample = 0;
        do begin
          busy_poll_t poll;
          longint unsigned next_sample;
          if (polls.size() == 1) begin
            apb_read(port_addr(victim, OffStatus), status);
            status_sample = apb_done_at - PortReadLag;
          end
          if (ready[victim] && !count_read) begin
            apb_read(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), count_at_ready);
            count_read = 1'b1;
          end
          @(negedge clk);
          next_sample = cycle + 1 + span - PortReadLag;
          repeat ((longint'(phase) + period - (next_sample - reset_first) % period) % period) @(negedge clk);
          apb_read(port_addr(victim, OffTxCreditStatus), data);
          poll.sample = apb_done_at - PortReadLag;
          poll.busy = data[16];
          if (!ready_log.exists(poll.sample)) begin
            dv_error($sformatf("testbench: ready_o not watched in cycle %0d", poll.sample));
            poll.ready = 1'b0;
          end else begin
            poll.ready = ready_log[poll.sample];
          end
          if ((poll.sample - reset_first) % period != phase)
            dv_error($sformatf("testbench: read sampled cycle %0d, off the phase %0d from cycle %0d",
                               poll.sample, phase, reset_first));
          polls.push_back(poll);
        end while ((data[16] || ready_rise == 0 || polls[$].sample < ready_rise) &&
                   cycle < clear_done + 20000);
        if (data[16] || ready_rise == 0)
          dv_error($sformatf("round %0d: port %0d tx busy %0d and ready_o %0d 20000 cycles after the clear",
                             round, victim, data[16], ready[victim]));
        ready_watch_on = 1'b0;
        if (!count_read) apb_read(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), count_at_ready);
        wait_link(victim, 100);
        rx_agents[victim].ready_may_fall = 1'b0;

        // Every packet of the round is discarded whole in port reset or sent whole after it
        wait_output_still(victim, 200);
        apb_read(port_addr(victim, OffCountCause + 4 * CauseTxPortReset), count_final);
        check_discard_runs(first, round, discarded, later, streams_after);
        settled = sb.settle_port_reset(victim);
        if (settled != discarded || count_final - count_before != discarded)
          dv_error($sformatf("round %0d: %0d packets not delivered, %0d settled, COUNT_CAUSE[17] rose by %0d",
                             round, discarded, settled, count_final - count_before));
        if (count_at_ready != count_final)
          dv_error($sformatf("round %0d: COUNT_CAUSE[17] rose by %0d when ready_o rose and by %0d in all",
                             round, count_at_ready - count_before, count_final - count_before));

        // With every packet discarded, a busy tx means a discard still running, so ready_o
        // must be low in the sample cycle of each busy read, and the tx stays idle once idle
        all_discarded = discarded == backlog.size() - first;
        busy_polls = 0;
        last_busy = 0;
        first_idle = 0;
        idle_seen = 1'b0;
        foreach (polls[i]) begin
          if (polls[i].busy) begin
            busy_polls++;
            last_busy = polls[i].sample;
          end else if (first_idle == 0) begin
            first_idle = polls[i].sample;
          end
          if (all_discarded && polls[i].busy && polls[i].ready)
            dv_error($sformatf("round %0d: port %0d ready_o high in cycle %0d (risen in cycle %0d), where TX_CREDIT_STATUS shows a discard begun in port reset under way",
                               round, victim, polls[i].sample, ready_rise));
          if (all_discarded && polls[i].busy && idle_seen)
            dv_error($sformatf("round %0d: port %0d TX_CREDIT_STATUS busy in cycle %0d after it showed the tx idle",
                               round, victim, polls[i].sample));
          if (!polls[i].busy) idle_seen = 1'b1;
          if (all_discarded && polls[i].busy && longint'(polls[i].sample) - longint'(ready_rise) > busy_latest)
            busy_latest = longint'(polls[i].sample) - longint'(ready_rise);
          if (all_discarded && !polls[i].busy && busy_polls != 0 &&
              longint'(polls[i].sample) - longint'(ready_rise) < idle_earliest)
            idle_earliest = longint'(polls[i].sample) - longint'(ready_rise);
        end
        if (all_discarded && polls.size() > 1 && status_sample < last_busy && status[2:0] != 3'b000)
          dv_error($sformatf("round %0d: port %0d STATUS 0x%08h sampled in cycle %0d, before a read that shows a discard under way",
                             round, victim, status, status_sample));
        if (all_discarded && ready_rise > first_idle + TailReadyBound)
          dv_error($sformatf("round %0d: port %0d ready_o rose in cycle %0d, %0d cycles after the tx was seen idle",
                             round, victim, ready_rise, ready_rise - first_idle));
        if (!all_discarded) held_rounds++;
        else if (busy_polls != 0) mid_rounds++;
        else late_rounds++;
        if (all_discarded) polls_busy_total += busy_polls;

        // The phase of this round's reads against the rise
        residue = int'((longint'(polls[0].sample) - longint'(ready_rise) + 1000 * longint'(period)) % longint'(period));
        if (all_discarded) covered[residue] = 1'b1;
        rise_offset = longint'(ready_rise) - longint'(reset_first);
        metrics.push_back($sformatf(
            "METRIC %s port_reset_tail round=%0d port=%0d delay=%0d discarded=%0d sent_after_clear=%0d kept_header_to_clear=%0d busy_reads=%0d clear_to_ready=%0d reset_to_ready=%0d last_busy_sample_to_ready=%0d rise_phase=%0d",
            cfg.name(), round, victim, delay, discarded, later,
            kept == null ? -1 : longint'(clear_done) - 2 - longint'(kept.hdr_cycle), busy_polls,
            longint'(ready_rise) - longint'(clear_done), rise_offset,
            busy_polls != 0 ? longint'(ready_rise) - longint'(last_busy) : 0, residue));

        // Each stream carries its next packet whole
        for (int i = int'(first); i < backlog.size(); i++) begin
          okr_packet pkt;
          pkt = vc_packet(backlog[i].in_port, backlog[i].in_vc, victim, random_length());
          send(pkt);
          next.push_back(pkt);
        end
        foreach (next[i]) wait_delivered(next[i], 5000, $sformatf("round %0d: packet after the discards", round));
      end

      // The clear must have come, in some round, while a discard still ran to its tail, and the
      // reads must have sampled every cycle of a read period around ready_o's rise
      metrics.push_back($sformatf(
          "METRIC %s port_reset_tail rounds=%0d clear_inside_discard=%0d clear_after_discards=%0d packets_kept=%0d busy_reads_with_ready_low=%0d rise_phases=%p latest_busy_sample=%0d earliest_idle_sample=%0d",
          cfg.name(), TailRounds + KeptRounds, mid_rounds, late_rounds, held_rounds, polls_busy_total, covered,
          busy_latest, idle_earliest));
      if (mid_rounds == 0) dv_error("port reset was never cleared while a discard ran to its tail");
      if (held_rounds == 0) dv_error("no round kept a packet across the clear for the next session");
      foreach (covered[i]) begin
        if (!covered[i])
          dv_error($sformatf("testbench: no read sampled %0d cycles after ready_o's rise, modulo %0d, in a round where every packet was discarded",
                             i, period));
      end

      // Traffic both ways through the port, then the drain check
      traffic_stop = 1'b0;
      fork
        other_traffic(victim, 1'b1);
      join_none
      wait_cycles(1500);
      traffic_stop = 1'b1;
      wait_cycles(2);
      drain_and_check();
    endtask

    // FLIT LOST INSIDE THE LINK
    // One port's link loses a flit in each direction after the sender took its credit. Toward
    // the port it is a middle flit, whose upstream then holds the rest of the packet or goes on
    // sending it until the link-down, or a tail in one of the last cycles of the session. It is
    // also a header, whose upstream holds the rest, sends the rest whole, or is cut by the
    // link-down while it sends it, and once a header that follows a packet of its VC that lost
    // its tail and was cut by the open-packet timeout. From
    // the port it is a header, a payload flit or a tail, the tail also in one of the last
    // cycles of the session, or a header or payload flit whose packet the link-down then cuts
    // at the pins. The link goes down and comes back, and both ends must start the new session
    // with every credit, so full load follows with nothing held back and every credit is home
    // on every VC after each drain. At the end one VC carries back-to-back packets through the
    // port as fast as before.
    typedef enum int {
      LossMiddle,  // toward the port, the upstream holding the flit after it
      LossHeader,
      LossPayload,
      LossTail,
      LossTailAtDown,  // in one of the last four cycles of the session
      LossMiddleCut,  // toward the port, the link down before the upstream sends the tail
      LossHeaderCut,  // from the port, the link down before the tail leaves
      LossPayloadCut,
      LossInHeaderHeld,  // toward the port, the upstream holding the flit after it
      LossInHeaderWhole,  // toward the port, the rest of the packet sent whole
      LossInHeaderCut,  // toward the port, the link down while the rest is sent
      LossInHeaderTimeout  // as whole, after a packet of the VC cut by the open-packet timeout
    } loss_e;

    localparam int unsigned LossRounds = 13;
    localparam int unsigned OpenTimeoutWait = 320;  // OPEN_TIMEOUT is 256, plus a margin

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

    // Waits for the next flit lost toward (rx) or from (tx) the port.
    task wait_loss(int unsigned port, bit tx_side, int unsigned hits, string what);
      int unsigned waited;
      waited = 0;
      while ((tx_side ? lose_tx_hits[port] : lose_rx_hits[port]) == hits && waited < 5000) begin
        @(negedge clk);
        waited++;
      end
      if (tx_side) lose_tx_armed[port] = 1'b0;
      else lose_rx_armed[port] = 1'b0;
      if ((tx_side ? lose_tx_hits[port] : lose_rx_hits[port]) != hits + 1)
        dv_error($sformatf("%s: %0d flits lost %s port %0d, expected one", what,
                           (tx_side ? lose_tx_hits[port] : lose_rx_hits[port]) - hits,
                           tx_side ? "from" : "toward", port));
    endtask

    // link_up_i falls gap cycles after the cycle that follows the last lost flit, and the link
    // layer drops its own link a cycle later.
    task cut_link_after(int unsigned port, int unsigned gap);
      while (cycle < lose_cycle[port] + 1 + gap) @(negedge clk);
      link_cut[port] = 1'b1;
      rx_agents[port].want_up = 1'b0;
      @(negedge clk);
      link_cut[port] = 1'b0;
    endtask

    // The same for a packet that lost a flit from the port and is cut at the pins. Counts its
    // flits that left after the lost one.
    task cut_packet_after(int unsigned port, int unsigned id, int unsigned gap, output int unsigned left);
      left = 0;
      forever begin
        if (cycle >= lose_cycle[port] + 1 + gap) break;
        if (cycle > lose_cycle[port] && link_up[port] && tx_flit[port].valid &&
            (tx_flit[port].first ? tx_flit[port].data[63:32] : tx_flit[port].data[31:0]) == id)
          left++;
        @(negedge clk);
      end
      link_cut[port] = 1'b1;
      rx_agents[port].want_up = 1'b0;
      @(negedge clk);
      link_cut[port] = 1'b0;
    endtask

    // The link layer takes the link down gap cycles after the cycle of the last lost flit, so
    // link_up_i falls a cycle later and every flit it sent before is in the session. Counts the
    // flits of the packet that reached rx_flit_i after the lost one.
    task drop_link_after(int unsigned port, int unsigned id, int unsigned gap, output int unsigned arrived);
      arrived = 0;
      forever begin
        if (cycle > lose_cycle[port] && link_up[port] && rx_flit[port].valid &&
            (rx_flit[port].first ? rx_flit[port].data[63:32] : rx_flit[port].data[31:0]) == id)
          arrived++;
        if (cycle >= lose_cycle[port] + gap) break;
        @(negedge clk);
      end
      rx_agents[port].want_up = 1'b0;
    endtask

    // Every port idle, every credit home at both ends of every link, every counter as modeled
    task check_idle(string what);
      lost_counted = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (!rx_agents[p].credits_home())
          dv_error($sformatf("%s: rx %0d still owed credits %p", what, p, rx_agents[p].outstanding));
        if (!tx_agents[p].credits_home())
          dv_error($sformatf("%s: tx %0d sink still holds credits %p", what, p, tx_agents[p].held));
        apb_read_expect(port_addr(p, OffBufStatus), 32'h01FF_01FF, 32'h0100_0000,
                        $sformatf("%s: port %0d BUF_STATUS", what, p));
        apb_read_expect(port_addr(p, OffTxCreditStatus), 32'h0001_01FF, 32'h0,
                        $sformatf("%s: port %0d TX_CREDIT_STATUS", what, p));
        check_counters(p, 1'b0);
      end
      if (lost_counted != sb.lost_total)
        dv_error($sformatf("%s: %0d packets drained, %0d expected", what, lost_counted, sb.lost_total));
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
      int unsigned left_whole;
      loss_e in_cases[LossRounds];
      loss_e out_cases[LossRounds];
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

      // Each loss in each direction at least once, at most one of them at the link-down
      in_cases = '{LossMiddle, LossMiddle, LossMiddle, LossTailAtDown, LossTailAtDown, LossMiddle,
                   LossMiddle, LossMiddle, LossMiddleCut, LossInHeaderHeld, LossInHeaderWhole,
                   LossInHeaderCut, LossInHeaderTimeout};
      out_cases = '{LossHeader, LossPayload, LossTailAtDown, LossHeader, LossTail, LossPayload,
                    LossHeaderCut, LossPayloadCut, LossTail, LossHeader, LossPayload, LossTail,
                    LossTailAtDown};
      if (rng.chance(50)) out_cases[3] = LossPayload;
      out_cases[5] = rng.chance(50) ? LossHeader : (rng.chance(50) ? LossPayload : LossTailAtDown);
      out_cases[8] = rng.chance(50) ? LossTail : (rng.chance(50) ? LossHeader : LossPayload);
      out_cases[11] = rng.chance(50) ? LossTail : (rng.chance(50) ? LossHeader : LossPayload);
      for (int r = 9; r < int'(LossRounds); r++) begin
        if (r != 11 && rng.chance(30)) out_cases[r] = LossTailAtDown;
      end
      left_whole = 0;

      for (int round = 0; round < int'(LossRounds); round++) begin
        okr_packet from_port;
        okr_packet to_port;
        okr_packet timed_out;
        int unsigned in_index;
        int unsigned out_index;
        int unsigned gap;
        int unsigned arrived;
        int unsigned left;
        int unsigned waited;
        bit out_whole;
        bit out_cut;
        string what;
        what = $sformatf("link_loss round %0d", round);
        out_whole = out_cases[round] inside {LossHeader, LossPayload, LossTail};
        out_cut = out_cases[round] inside {LossHeaderCut, LossPayloadCut};
        if (!out_cut) left_whole++;

        // Other ports only, so that nothing else crosses the port's link
        traffic_stop = 1'b0;
        fork
          other_traffic(port, 1'b0);
        join_none

        from_port = uniform_packet(port, other_port(port), MaxPktFlits, 1'b0);
        to_port = uniform_packet(other_port(port), port, MaxPktFlits, 1'b0);
        // A cut comes before the tail of the packet that lost a flit, so the flits that follow
        // the lost one before the link-down stop short of it
        case (in_cases[round])
          LossMiddle: in_index = rng.range(1, MaxPktFlits - 2);
          LossMiddleCut: in_index = rng.range(1, MaxPktFlits - 3);
          LossInHeaderHeld, LossInHeaderWhole, LossInHeaderCut, LossInHeaderTimeout: in_index = 0;
          default: in_index = MaxPktFlits - 1;
        endcase
        case (out_cases[round])
          LossHeader, LossHeaderCut: out_index = 0;
          LossPayload: out_index = rng.range(1, MaxPktFlits - 2);
          LossPayloadCut: out_index = rng.range(1, MaxPktFlits - 3);
          default: out_index = MaxPktFlits - 1;
        endcase
        if (in_cases[round] inside {LossMiddleCut, LossInHeaderCut})
          gap = rng.below(MaxPktFlits - 2 - in_index < 4 ? MaxPktFlits - 2 - in_index : 4);
        else if (out_cut) gap = rng.below(MaxPktFlits - 1 - out_index < 4 ? MaxPktFlits - 1 - out_index : 4);
        else gap = rng.below(4);
        arrived = 0;
        left = 0;

        // A middle flit or a header toward the port. The upstream holds the flit after it, so
        // the packet is still open at the link-down.
        if (in_cases[round] inside {LossMiddle, LossInHeaderHeld}) begin
          rx_agents[port].hold_position[from_port.in_vc] = in_index + 1;
          rx_agents[port].hold_cycles[from_port.in_vc] = 1_000_000;
          lose_rx_data[port] = from_port.payload(in_index);
          lose_rx_armed[port] = 1'b1;
          send(from_port);
          wait_loss(port, 1'b0, lose_rx_hits[port], what);
        end

        // A header toward the port, the rest of its packet sent whole. In the timeout case a
        // packet of the same VC loses its tail first and is left open past OPEN_TIMEOUT, so the
        // rx discards the headerless rest up to its last flit.
        timed_out = null;
        if (in_cases[round] == LossInHeaderTimeout) begin
          timed_out = vc_packet(port, from_port.in_vc, other_port(port), MaxPktFlits);
          lose_rx_data[port] = timed_out.payload(MaxPktFlits - 1);
          lose_rx_armed[port] = 1'b1;
          send(timed_out);
          wait_loss(port, 1'b0, lose_rx_hits[port], what);
          while (cycle < lose_cycle[port] + OpenTimeoutWait) @(negedge clk);
          sb.rx_open_timeout(timed_out);
          rx_agents[port].tail_missing[timed_out.in_vc] = null;
        end
        if (in_cases[round] inside {LossInHeaderWhole, LossInHeaderTimeout}) begin
          lose_rx_data[port] = from_port.payload(0);
          lose_rx_armed[port] = 1'b1;
          send(from_port);
          wait_loss(port, 1'b0, lose_rx_hits[port], what);
          waited = 0;
          while (!from_port.sent && waited < 1000) begin
            @(negedge clk);
            waited++;
          end
          if (!from_port.sent)
            dv_error($sformatf("testbench: %s, the rest of the packet that lost its header was not sent", what));
          wait_cycles(4);
        end

        // A flit from the port with the link up until its packet has left
        if (out_whole) begin
          lose_tx_data[port] = to_port.payload(out_index);
          lose_tx_armed[port] = 1'b1;
          send(to_port);
          wait_loss(port, 1'b1, lose_tx_hits[port], what);
          wait_delivered(to_port, 3000, $sformatf("%s: packet that lost flit %0d", what, out_index));
        end

        // The tail lost last goes just before the link-down. Otherwise the link goes down
        // within the open-packet timeout.
        if (in_cases[round] == LossTailAtDown) begin
          lose_rx_data[port] = from_port.payload(in_index);
          lose_rx_armed[port] = 1'b1;
          send(from_port);
          wait_loss(port, 1'b0, lose_rx_hits[port], what);
          cut_link_after(port, gap);
        end else if (in_cases[round] inside {LossMiddleCut, LossInHeaderCut}) begin
          lose_rx_data[port] = from_port.payload(in_index);
          lose_rx_armed[port] = 1'b1;
          send(from_port);
          wait_loss(port, 1'b0, lose_rx_hits[port], what);
          drop_link_after(port, from_port.id, gap, arrived);
          if (from_port.sent)
            dv_error($sformatf("testbench: %s, the tail of the packet that lost flit %0d toward the port was sent before the link-down",
                               what, in_index));
        end else if (out_cases[round] == LossTailAtDown) begin
          lose_tx_data[port] = to_port.payload(out_index);
          lose_tx_armed[port] = 1'b1;
          send(to_port);
          wait_loss(port, 1'b1, lose_tx_hits[port], what);
          cut_link_after(port, gap);
        end else if (out_cut) begin
          lose_tx_data[port] = to_port.payload(out_index);
          lose_tx_armed[port] = 1'b1;
          send(to_port);
          wait_loss(port, 1'b1, lose_tx_hits[port], what);
          cut_packet_after(port, to_port.id, gap, left);
        end else begin
          wait_cycles(rng.range(2, 60));
          rx_agents[port].want_up = 1'b0;
        end
        waited = 0;
        while (link_up[port] && waited < 100) begin
          @(posedge clk);
          waited++;
        end
        wait_cycles(4);
        rx_agents[port].hold_position[from_port.in_vc] = 0;
        $display("tb_router: cycle %0d link down at port %0d, flit %0d lost toward it (%s) and flit %0d from it (%s)",
                 cycle, port, in_index, in_cases[round].name(), out_index, out_cases[round].name());
        if (in_cases[round] inside {LossMiddleCut, LossInHeaderCut} || out_cut)
          metrics.push_back($sformatf("METRIC %s link_loss_cut round=%0d port=%0d case=%s flit=%0d gap=%0d flits_after_loss=%0d",
                                      cfg.name(), round, port,
                                      out_cut ? out_cases[round].name() : in_cases[round].name(),
                                      out_cut ? out_index : in_index, gap, out_cut ? left : arrived));

        // The model's fate of both packets: the one cut at the rx counts once as link down at
        // the port with the flits that arrived. The rest of a packet without its header counts
        // once as framing if a flit of it arrived on a closed VC, and not at all on a VC that
        // discards after an open-packet timeout, which counts its own packet as truncation. The
        // one that left whole counts in TX_PKTS and is never delivered, and the one cut at the
        // pins counts once as tx link down.
        case (in_cases[round])
          LossInHeaderHeld, LossInHeaderWhole, LossInHeaderCut, LossInHeaderTimeout: begin
            int unsigned expect_flits;
            cause_e expect_cause;
            case (in_cases[round])
              LossInHeaderHeld: expect_flits = 0;
              LossInHeaderCut: expect_flits = arrived;
              default: expect_flits = MaxPktFlits - 1;
            endcase
            expect_cause = (expect_flits == 0 || in_cases[round] == LossInHeaderTimeout) ?
                CauseNone : CauseFraming;
            if (from_port.pred.fate != FateDrop || from_port.pred.cause != expect_cause ||
                from_port.rx_flits() != expect_flits)
              dv_error($sformatf("%s: packet that lost its header toward the port not settled as %s with %0d flits: %s (%0d flits)",
                                 what, expect_cause.name(), expect_flits, from_port.describe(),
                                 from_port.rx_flits()));
            metrics.push_back($sformatf("METRIC %s link_loss_header round=%0d port=%0d vc=%0d case=%s flits_arrived=%0d cause=%s",
                                        cfg.name(), round, port, from_port.in_vc, in_cases[round].name(),
                                        from_port.rx_flits(), from_port.pred.cause.name()));
            if (timed_out != null && (timed_out.pred.fate != FateDrop ||
                timed_out.pred.cause != CauseTruncation || timed_out.rx_flits() != MaxPktFlits - 1))
              dv_error($sformatf("%s: packet cut by the open-packet timeout not settled as truncation with %0d flits: %s",
                                 what, MaxPktFlits - 1, timed_out.describe()));
          end
          default: begin
            if (from_port.pred.fate != FateDrop || from_port.pred.cause != CauseLinkDown ||
                from_port.nflits != in_index + arrived)
              dv_error($sformatf("%s: packet that lost flit %0d toward the port not cut with %0d flits: %s",
                                 what, in_index, in_index + arrived, from_port.describe()));
          end
        endcase
        if (!to_port.tx_lost || !to_port.done || to_port.cut != out_cut)
          dv_error($sformatf("%s: packet that lost flit %0d from the port not settled as lost in the link%s: %s",
                             what, out_index, out_cut ? " and cut at the pins" : "", to_port.describe()));

        // Back up, then full load on every port, through the port as well
        wait_cycles(rng.range(5, 100));
        rx_agents[port].want_up = 1'b1;
        wait_link(port, 100);
        traffic_stop = 1'b1;
        wait_cycles(2);
        traffic_stop = 1'b0;
        fork
          full_load_traffic();
        join_none
        wait_cycles(1000);
        traffic_stop = 1'b1;
        wait_cycles(2);
        wait_all_sent(50000, what);
        wait_quiet();
        check_idle(what);
      end

      // Back-to-back packets through the port, in and out, as before the outages
      line_rate(port, out_port, source, vc, rx_after, tx_after);
      metrics.push_back($sformatf(
          "METRIC %s link_loss port=%0d vc=%0d flits=%0d rx_span_before=%0d rx_span_after=%0d tx_span_before=%0d tx_span_after=%0d lost_in_link_from_port=%0d",
          cfg.name(), port, vc, flits, rx_before, rx_after, tx_before, tx_after, sb.link_lost[port]));
      if (sb.link_lost[port] != left_whole)
        dv_error($sformatf("port %0d: %0d packets lost a flit in the link after leaving it whole, expected %0d",
                           port, sb.link_lost[port], left_whole));
      if (rx_before != flits || rx_after != flits)
        dv_error($sformatf("port %0d: %0d back-to-back flits took %0d cycles at rx_flit_i before the outages and %0d after",
                           port, flits, rx_before, rx_after));
      if (tx_after > tx_before)
        dv_error($sformatf("port %0d: %0d back-to-back flits took %0d cycles at tx_flit_o after the outages, %0d before",
                           port, flits, tx_after, tx_before));
      drain_and_check();
    endtask
