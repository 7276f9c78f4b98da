// Link-layer agents that the per-port bus-functional models step every cycle.
package okr_bfm_pkg;

  import okr_pkg::*;
  import okr_tlm_pkg::*;
  import okr_sb_pkg::*;

  typedef enum int {
    CreditImmediate,
    CreditDelay,
    CreditRate,
    CreditStop,
    CreditNeighbor  // as this router returns them, see the tx agent
  } credit_policy_e;

  // How a sink pays back the 256 credits it owes the router at session start
  typedef enum int {
    AdvertiseSpecOrder,  // the rx's order: VC 0's reserve, VCs 1 to 7, VC 0's shared pool
    AdvertiseRandom,     // random VC and count, with gaps
    AdvertiseTrickle,    // every VC in turn, 1 to 4 at a time
    AdvertiseLate        // spec order after a delay
  } advertise_e;

  // Place of a tx flit in its packet
  typedef enum int {
    PositionFirst,
    PositionMiddle,
    PositionLast,
    PositionSingle
  } position_e;

  localparam int unsigned NumPositions = 4;

  function automatic position_e flit_position(link_flit_t flit);
    if (flit.first) return flit.last ? PositionSingle : PositionFirst;
    return flit.last ? PositionLast : PositionMiddle;
  endfunction

  // At a session end ready_o falls two cycles after link_up_i and stays low for at least one
  // cycle, so it can be high again 3 cycles after link_up_i fell. We allow 8. The specification
  // states no upper figure, so this is a testbench bound.
  localparam int unsigned ReadyBackCycles = 8;

  // RX AGENT
  // Plays the upstream transmitter. It starts a packet only when its credits cover every flit,
  // with a reserve per VC used first and one shared pool beyond it, as the router's input
  // buffer accounts them. Each session starts with every credit held by the router.
  class okr_rx_agent;
    int unsigned     port;
    okr_rng          rng;
    okr_scoreboard   sb;
    okr_packet       queue         [NumVcs] [$];
    okr_packet       active        [NumVcs];
    okr_packet       tail_missing  [NumVcs];  // sent without its tail, still open at the router
    longint unsigned tail_cycle    [NumVcs];
    int unsigned     position      [NumVcs];
    int              outstanding   [NumVcs];
    int unsigned     reserve;
    int unsigned     shared;
    int unsigned     num_active;
    int unsigned     max_active;
    int unsigned     gap_percent;
    int unsigned     settle_cycles;
    bit              want_up;
    bit              paused;  // no packet starts
    int unsigned     hold_position [NumVcs];  // flit of the next packet held back, 0 for none
    int unsigned     hold_cycles   [NumVcs];  // from its header to the held flit
    bit              ready_may_fall;  // the test sets port reset, which ends the session
    bit              link_up;
    longint unsigned up_cycle;
    longint unsigned down_cycle;
    int unsigned     start_pointer;
    int unsigned     send_pointer;
    longint unsigned sent_flits;
    longint unsigned credits_back;
    int unsigned     sessions;
    int              taken       [NumVcs];  // credits used in this session
    int              returned    [NumVcs];  // credits returned in this session
    bit              order_reported;
    bit              ready_low_seen;  // ready_o was low after the last session end
    bit              ready_watch;
    longint unsigned ready_back_worst;

    function new(int unsigned port_index, okr_scoreboard scoreboard, bit [63:0] seed);
      port = port_index;
      sb = scoreboard;
      rng = new(seed ^ (64'(port_index) << 32) ^ 64'h52580000);
      sessions = 0;
      ready_low_seen = 1'b1;
      ready_watch = 1'b0;
      ready_back_worst = 0;
      reserve = VcReserve;
      shared = SharedSlots;
      num_active = 0;
      max_active = 1;
      gap_percent = 0;
      settle_cycles = 4;
      want_up = 1'b0;
      paused = 1'b0;
      ready_may_fall = 1'b0;
      link_up = 1'b0;
      up_cycle = 0;
      down_cycle = 0;
      start_pointer = 0;
      send_pointer = 0;
      sent_flits = 0;
      credits_back = 0;
      for (int v = 0; v < NumVcs; v++) begin
        active[v] = null;
        tail_missing[v] = null;
        position[v] = 0;
        outstanding[v] = 0;
        hold_position[v] = 0;
        hold_cycles[v] = 0;
      end
    endfunction

    function void push(okr_packet pkt);
      queue[pkt.in_vc].push_back(pkt);
    endfunction

    function int unsigned queued();
      int unsigned total;
      total = num_active;
      for (int v = 0; v < NumVcs; v++) total += queue[v].size();
      return total;
    endfunction

    function int unsigned queued_vc(int unsigned vc);
      return queue[vc].size() + (active[vc] != null ? 1 : 0);
    endfunction

    function bit idle();
      return queued() == 0;
    endfunction

    function bit credits_home();
      for (int v = 0; v < NumVcs; v++) if (outstanding[v] != 0) return 1'b0;
      return 1'b1;
    endfunction

    function int held_total();
      int total;
      total = 0;
      for (int v = 0; v < NumVcs; v++) total += outstanding[v];
      return total;
    endfunction

    // The router's advertisement at session start: every reserve, and the shared pool on VC 0
    function int advertised(int unsigned vc);
      return int'(reserve) + (vc == 0 ? int'(shared) : 0);
    endfunction

    function int shared_in_use();
      int total;
      total = 0;
      for (int v = 0; v < NumVcs; v++) begin
        if (outstanding[v] > int'(reserve)) total += outstanding[v] - int'(reserve);
      end
      return total;
    endfunction

    function bit can_start(int unsigned vc, int unsigned flits);
      int shared_before;
      int shared_after;
      shared_before = outstanding[vc] > int'(reserve) ? outstanding[vc] - int'(reserve) : 0;
      shared_after = (outstanding[vc] + int'(flits)) > int'(reserve) ?
          outstanding[vc] + int'(flits) - int'(reserve) : 0;
      return shared_in_use() + (shared_after - shared_before) <= int'(shared);
    endfunction

    // Owed credits are paid in a fixed order: VC 0's reserve, the reserves of VCs 1 to 7, then
    // VC 0's shared pool. Returns are coalesced with the credits of the session's own flits,
    // so only a bound is checked: returns beyond the credits taken on a VC are owed credits,
    // and none may be paid before every reserve ahead of it in the order.
    function void check_pay_order();
      int paid_at_least;
      for (int v = 0; v < NumVcs; v++) begin
        paid_at_least = returned[v] - taken[v];
        if (v == 0) paid_at_least -= int'(reserve);
        if (paid_at_least <= 0) continue;
        for (int ahead = 0; ahead < (v == 0 ? NumVcs : v); ahead++) begin
          if (ahead != v && returned[ahead] < int'(reserve) && !order_reported) begin
            order_reported = 1'b1;
            dv_error($sformatf("rx %0d: owed credits paid on vc %0d before the reserve of vc %0d (%0d returned there)",
                               port, v, ahead, returned[ahead]));
          end
        end
      end
    endfunction

    // A packet without its tail is near its open-packet timeout, where a link-down would race it
    function bit open_near_timeout(longint unsigned cycle);
      for (int v = 0; v < NumVcs; v++) begin
        if (tail_missing[v] != null && cycle + 10 > tail_cycle[v] + 200 && cycle <= tail_cycle[v] + 300)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Packets cut by the link-down are lost. Packets not begun go back to the head of their
    // queue for the next session.
    function void take_down(longint unsigned cycle);
      down_cycle = cycle;
      sb.link_downs[port]++;
      sb.rx_session_end(port);
      ready_low_seen = 1'b0;
      ready_watch = !ready_may_fall;
      for (int v = 0; v < NumVcs; v++) begin
        if (active[v] != null) begin
          if (position[v] == 0) queue[v].push_front(active[v]);
          else sb.rx_cut(active[v], position[v]);
          active[v] = null;
        end

        // A packet that lost its tail is open until the next header on its VC, or until the
        // open-packet timeout (256 cycles) counts it as truncation. Near the timeout the
        // outcome depends on pipeline delays, so the testbench must not go down there.
        if (tail_missing[v] != null) begin
          if (cycle > tail_cycle[v] + 200 && cycle <= tail_cycle[v] + 300) begin
            dv_error($sformatf("rx %0d vc %0d: testbench took the link down too close to the open-packet timeout",
                               port, v));
          end
          if (cycle <= tail_cycle[v] + 300) sb.rx_cut(tail_missing[v], tail_missing[v].nflits);
          tail_missing[v] = null;
        end
      end
      num_active = 0;
    endfunction

    function void tick(longint unsigned cycle, bit ready, link_credit_t credit,
                       output link_flit_t flit, output bit link_up_out);
      int unsigned vc;
      flit = '0;

      // Credit return
      if (credit.valid && !link_up && cycle > down_cycle + 4) begin
        dv_error($sformatf("rx %0d: credit on vc %0d outside a link session", port, credit.vc));
      end
      if (credit.valid && link_up) begin
        if (credit.count == 0) begin
          dv_error($sformatf("rx %0d: credit return with count 0 on vc %0d", port, credit.vc));
        end else if (int'(credit.count) > outstanding[credit.vc]) begin
          dv_error($sformatf(
                   "rx %0d: %0d credits returned on vc %0d with %0d outstanding",
                   port,
                   credit.count,
                   credit.vc,
                   outstanding[credit.vc]
                   ));
          outstanding[credit.vc] = 0;
        end else begin
          outstanding[credit.vc] -= int'(credit.count);
        end
        credits_back += credit.count;
        returned[credit.vc] += int'(credit.count);
        check_pay_order();
      end

      // Ready after a session end
      // link_up_i fell just after the tick that dropped it, and this tick sees the ready_o of
      // the cycle before.
      if (!ready) ready_low_seen = 1'b1;
      if (ready_may_fall) ready_watch = 1'b0;
      if (ready_watch) begin
        longint elapsed;
        elapsed = longint'(cycle) - longint'(down_cycle) - 1;
        if (ready && ready_low_seen) begin
          ready_watch = 1'b0;
          if (elapsed > longint'(ready_back_worst)) ready_back_worst = elapsed;
        end else if (elapsed > longint'(ReadyBackCycles)) begin
          ready_watch = 1'b0;
          dv_error($sformatf("rx %0d: ready_o %s %0d cycles after the session ended", port,
                             choose(ready_low_seen, "not back", "did not fall"), ReadyBackCycles));
        end
      end

      // Link session
      // The router samples link_up with the ready_o of the cycle before, which this tick sees
      // now. If ready_o fell as the link came up, no session started and the link goes down
      // again. A fall later in the session breaks the interface. After a session end the link
      // layer waits to see ready_o low, because it stays high for two cycles after link_up_i.
      if (!link_up && want_up && ready && ready_low_seen) begin
        link_up  = 1'b1;
        up_cycle = cycle;
        sessions++;
        for (int v = 0; v < NumVcs; v++) begin
          outstanding[v] = advertised(v);
          taken[v] = 0;
          returned[v] = 0;
        end
        order_reported = 1'b0;
      end else if (link_up && !want_up) begin
        link_up = 1'b0;
        take_down(cycle);
      end else if (link_up && !ready) begin
        link_up = 1'b0;
        take_down(cycle);
        ready_watch = 1'b0;
        if (cycle <= up_cycle + 1) begin
          sb.link_downs[port]--;  // no session was made
          sessions--;
        end else if (!ready_may_fall) dv_error($sformatf("rx %0d: ready_o fell during a session", port));
      end
      link_up_out = link_up;
      if (!link_up || cycle < up_cycle + settle_cycles) return;

      // Packet starts
      for (int i = 0; i < NumVcs; i++) begin
        vc = (start_pointer + i) % NumVcs;
        if (active[vc] == null && queue[vc].size() != 0 && num_active < max_active && !paused &&
            (queue[vc][0].ignore_credits || can_start(vc, queue[vc][0].nflits))) begin
          active[vc]   = queue[vc].pop_front();
          position[vc] = 0;
          outstanding[vc] += int'(active[vc].nflits - active[vc].uncredited);
          taken[vc] += int'(active[vc].nflits - active[vc].uncredited);
          num_active++;
        end
      end
      start_pointer = (start_pointer + 1) % NumVcs;

      // One flit, with an optional gap
      if (num_active == 0) return;
      if (gap_percent != 0 && rng.chance(gap_percent)) return;
      begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < NumVcs && !found; i++) begin
          vc = (send_pointer + i) % NumVcs;
          found = active[vc] != null && !(hold_position[vc] != 0 && position[vc] == hold_position[vc] &&
                                           cycle + 1 < active[vc].hdr_cycle + hold_cycles[vc]);
        end
        if (!found) return;
      end
      flit = active[vc].wire_flit(position[vc]);
      if (position[vc] == 0) active[vc].hdr_cycle = cycle + 1;
      if (flit.first) tail_missing[vc] = null;
      position[vc]++;
      sent_flits++;
      sb.count_rx_flit();
      if (position[vc] == active[vc].nflits) begin
        if (active[vc].fault == FaultTruncation) begin
          tail_missing[vc] = active[vc];
          tail_cycle[vc]   = cycle;
        end
        active[vc].sent = 1'b1;
        active[vc].tail_cycle = cycle + 1;
        hold_position[vc] = 0;
        active[vc] = null;
        num_active--;
        send_pointer = (vc + 1) % NumVcs;
      end else if (rng.chance(50)) begin
        send_pointer = (vc + 1) % NumVcs;
      end
    endfunction
  endclass

  // TX AGENT
  // Plays the downstream receiver. It holds one credit per flit received until its policy
  // returns it, and checks framing per VC, poison and the router's use of the credits. At
  // each session start it owes the router the reserve of every VC and the shared pool on
  // VC 0, and pays them back in the order of its advertise mode. It takes a flit only in a
  // cycle with link_up_i high, as the link layer does.
  class okr_tx_agent;
    int unsigned     port;
    okr_rng          rng;
    okr_scoreboard   sb;
    credit_policy_e  policy;
    int unsigned     delay_min;
    int unsigned     delay_max;
    int unsigned     rate_period;
    int unsigned     reserve;
    int unsigned     shared;
    int              held        [NumVcs];
    longint unsigned due         [NumVcs] [$];
    longint unsigned last_due    [NumVcs];
    bit              open        [NumVcs];
    int unsigned     current_id  [NumVcs];
    int unsigned     index       [NumVcs];
    bit              link_q;
    bit              cut_pending;
    longint unsigned down_cycle;
    longint unsigned next_rate;
    int unsigned     return_pointer;
    int              excess_vc;
    int unsigned     excess_count;  // credits beyond those held, in the excess return
    int              excess_sent_vc;  // the excess return of the last cycle
    int unsigned     excess_events;
    longint unsigned flits_seen;
    longint unsigned pkts_seen;
    longint unsigned last_credit    [NumVcs];
    int              unpaid_after_credit[NumVcs];  // flits still held after the last return
    longint unsigned flit_after_credit  [NumVcs];  // first flit taken after it, 0 for none
    advertise_e      advertise;
    int              owed        [NumVcs];  // advertisement not yet paid, part of held
    int unsigned     owed_pointer;
    longint unsigned owed_next;  // earliest cycle of the next payment
    int unsigned     hold_back;  // owed credits kept back as a residue, in the rx's pay order
    longint unsigned up_cycle;
    longint unsigned shown_down_flits;  // shown in the first cycle with link_up_i low, not taken
    int unsigned     shown_down[NumPositions];
    link_flit_t      last_shown_down;
    longint unsigned last_shown_down_cycle;
    bit              kept_valid;  // a first flit shown at the link-down, whose packet is kept
    int unsigned     kept_id;
    int unsigned     kept_vc;
    longint unsigned kept_cycle;
    int              kept_overtaken_by;  // the header that left before the kept packet, or -1
    bit              kept_strict;  // no drain can take the kept packet, so it must come first
    int unsigned     kept_delivered;
    bit              lost_ids      [int unsigned];  // packets that lost a flit in the link

    // Neighbor policy
    // A packet is released a fixed time after its header or after its tail, whichever is
    // later, and released packets are read one flit a cycle in the order of their tails. A
    // flit's credit is due when it is read, and leaves through the round-robin return below.
    int unsigned     release_after_header;
    int unsigned     release_after_tail;
    longint unsigned header_cycle  [NumVcs];
    longint unsigned release_at    [$];
    int unsigned     release_vc    [$];
    int unsigned     release_flits [$];
    int unsigned     read_vc;
    int unsigned     read_left;

    // One return of a single held credit in a chosen cycle, whatever the policy
    longint unsigned single_at;  // 0 for none
    int unsigned     single_vc;

    function new(int unsigned port_index, okr_scoreboard scoreboard, bit [63:0] seed);
      port = port_index;
      sb   = scoreboard;
      rng  = new(seed ^ (64'(port_index) << 32) ^ 64'h54580000);
      foreach (last_credit[v]) begin
        last_credit[v] = 0;
        unpaid_after_credit[v] = 0;
        flit_after_credit[v] = 0;
      end
      policy = CreditImmediate;
      delay_min = 0;
      delay_max = 0;
      rate_period = 1;
      reserve = VcReserve;
      shared = SharedSlots;
      link_q = 1'b0;
      cut_pending = 1'b0;
      down_cycle = 0;
      next_rate = 0;
      return_pointer = 0;
      excess_vc = -1;
      excess_sent_vc = -1;
      excess_count = 1;
      excess_events = 0;
      flits_seen = 0;
      pkts_seen = 0;
      advertise = advertise_e'(int'((64'(port_index) + seed) % 64'd4));
      hold_back = 0;
      up_cycle = 0;
      shown_down_flits = 0;
      foreach (shown_down[i]) shown_down[i] = 0;
      last_shown_down = '0;
      last_shown_down_cycle = 0;
      kept_valid = 1'b0;
      kept_id = 0;
      kept_vc = 0;
      kept_cycle = 0;
      kept_overtaken_by = -1;
      kept_strict = 1'b0;
      kept_delivered = 0;
      release_after_header = 0;
      release_after_tail = 0;
      single_at = 0;
      single_vc = 0;
      reset_session(1'b0, 0);
    endfunction

    function void reset_session(bit session, longint unsigned cycle);
      for (int v = 0; v < NumVcs; v++) begin
        owed[v] = session ? int'(reserve) + (v == 0 ? int'(shared) : 0) : 0;
        held[v] = owed[v];
        due[v].delete();
        last_due[v] = 0;
        open[v] = 1'b0;
        current_id[v] = 0;
        index[v] = 0;
      end
      release_at.delete();
      release_vc.delete();
      release_flits.delete();
      read_left = 0;
      owed_pointer = 0;
      owed_next = cycle + (advertise == AdvertiseLate ? rng.range(1, 60) : 0);
      up_cycle = cycle;
    endfunction

    function bit advertisement_paid();
      for (int v = 0; v < NumVcs; v++) if (owed[v] != 0) return 1'b0;
      return 1'b1;
    endfunction

    // Picks the VC and count of the next payment of the advertisement, or returns 0 when the
    // mode waits this cycle.
    function int owed_total();
      int total;
      total = 0;
      for (int v = 0; v < NumVcs; v++) total += owed[v];
      return total;
    endfunction

    function bit next_payment(longint unsigned cycle, output int unsigned vc,
                              output int unsigned count);
      int unsigned choices[$];
      vc = 0;
      count = 0;
      if (advertisement_paid() || cycle < owed_next) return 1'b0;
      if (hold_back != 0 && owed_total() <= int'(hold_back)) return 1'b0;
      case (hold_back != 0 ? AdvertiseSpecOrder : advertise)
        AdvertiseRandom: begin
          for (int v = 0; v < NumVcs; v++) if (owed[v] != 0) choices.push_back(v);
          vc = choices[rng.below(choices.size())];
          count = rng.range(1, owed[vc] < 15 ? owed[vc] : 15);
          owed_next = cycle + 1 + rng.below(3);
        end
        AdvertiseTrickle: begin
          for (int i = 0; i < NumVcs; i++) begin
            vc = (owed_pointer + i) % NumVcs;
            if (owed[vc] != 0) break;
          end
          count = rng.range(1, owed[vc] < 4 ? owed[vc] : 4);
          owed_pointer = (vc + 1) % NumVcs;
        end
        default: begin
          vc = 0;
          if (owed[0] <= int'(shared)) begin
            for (int v = 1; v < NumVcs; v++) begin
              if (owed[v] != 0) begin
                vc = v;
                break;
              end
            end
          end
          count = owed[vc] < 15 ? owed[vc] : 15;
          if (vc == 0 && owed[0] > int'(shared) && owed[0] - int'(shared) < int'(count))
            count = owed[0] - int'(shared);
        end
      endcase
      if (hold_back != 0 && owed_total() - int'(count) < int'(hold_back))
        count = owed_total() - int'(hold_back);
      return 1'b1;
    endfunction

    function void note_return(int unsigned vc, longint unsigned cycle);
      last_credit[vc] = cycle;
      unpaid_after_credit[vc] = held[vc] - owed[vc];
      flit_after_credit[vc] = 0;
    endfunction

    function bit credits_home();
      for (int v = 0; v < NumVcs; v++) if (held[v] != 0) return 1'b0;
      return 1'b1;
    endfunction

    function bit any_open();
      for (int v = 0; v < NumVcs; v++) if (open[v]) return 1'b1;
      return 1'b0;
    endfunction

    // A flit lost inside the link never reaches this sink, so it is never credited. The rest
    // of its packet still arrives and is credited as a receiver credits what it drops: a
    // payload without its header, or a packet with a hole, which is never delivered. The
    // packet stays open at the router until its tail leaves, even with its header lost, so
    // a link-down before then cuts it.
    function void link_lost(link_flit_t flit);
      int unsigned vc;
      int unsigned id;
      vc = flit.vc;
      id = flit.first ? flit.data[63:32] : flit.data[31:0];
      lost_ids[id] = 1'b1;
      if (flit.last && open[vc] && current_id[vc] == id) open[vc] = 1'b0;
      if (!flit.last) begin
        open[vc] = 1'b1;
        current_id[vc] = id;
      end
      sb.tx_link_loss(port, id, flit.last);
    endfunction

    function bit lost_flit(link_flit_t flit);
      if (flit.first) return 1'b0;
      if (open[flit.vc]) return lost_ids.exists(current_id[flit.vc]);
      return lost_ids.exists(flit.data[31:0]);
    endfunction

    function void receive(longint unsigned cycle, link_flit_t flit);
      int unsigned vc;
      vc = flit.vc;
      if (flit_after_credit[vc] == 0) flit_after_credit[vc] = cycle;
      if (flit.poison) dv_error($sformatf("tx %0d vc %0d: poison set on a tx flit", port, vc));

      // Rest of a packet that lost a flit in the link
      if (lost_flit(flit)) begin
        if (flit.last) begin
          open[vc] = 1'b0;
          sb.tx_lost_tail(port, flit.data[31:0]);
          pkts_seen++;
        end
        flits_seen++;
        sb.count_tx_flit(port);
        take_credit(cycle, flit);
        return;
      end

      // A packet kept at the link-down starts again whole, before any other packet
      if (flit.first && kept_valid) begin
        if (flit.data[63:32] == kept_id) begin
          if (kept_overtaken_by >= 0) begin
            dv_error($sformatf(
                     "tx %0d vc %0d: packet %0d, kept at the link-down of cycle %0d, started after packet %0d",
                     port, vc, kept_id, kept_cycle, kept_overtaken_by));
          end
          kept_valid = 1'b0;
          kept_delivered++;
        end else if (kept_overtaken_by < 0) begin
          kept_overtaken_by = int'(flit.data[63:32]);
          if (kept_strict) begin
            dv_error($sformatf(
                     "tx %0d vc %0d: packet %0d started before packet %0d, kept at the link-down of cycle %0d",
                     port, vc, kept_overtaken_by, kept_id, kept_cycle));
          end
        end
      end
      if (!flit.first && !open[vc] && kept_valid && kept_vc == vc && flit.data[31:0] == kept_id) begin
        dv_error($sformatf(
                 "tx %0d vc %0d: packet %0d continues without its first flit, which was shown at the link-down of cycle %0d",
                 port, vc, kept_id, kept_cycle));
      end

      // Framing within the VC
      if (flit.first) begin
        if (open[vc]) begin
          dv_error($sformatf(
                   "tx %0d vc %0d: header while packet %0d is open (interleaved)",
                   port,
                   vc,
                   current_id[vc]
                   ));
        end
        sb.on_header(port, vc, flit.data, cycle, current_id[vc]);
        sb.on_flit(port, current_id[vc], 0, flit.data, flit.last);
        index[vc] = 1;
        open[vc]  = !flit.last;
      end else if (!open[vc]) begin
        dv_error($sformatf(
                 "tx %0d vc %0d: flit without header on a closed VC (data %h)", port, vc, flit.data
                 ));
      end else begin
        sb.on_flit(port, current_id[vc], index[vc], flit.data, flit.last);
        index[vc]++;
        if (flit.last) open[vc] = 1'b0;
      end
      if (flit.last) pkts_seen++;
      flits_seen++;
      sb.count_tx_flit(port);
      take_credit(cycle, flit);
    endfunction

    function void take_credit(longint unsigned cycle, link_flit_t flit);
      int unsigned vc;
      int shared_used;
      longint unsigned when;
      vc = flit.vc;

      // Downstream buffer space
      held[vc]++;
      shared_used = 0;
      for (int v = 0; v < NumVcs; v++) begin
        if (held[v] > int'(reserve)) shared_used += held[v] - int'(reserve);
      end
      if (shared_used > int'(shared)) begin
        dv_error($sformatf(
                 "tx %0d vc %0d: router overran the downstream buffer (%0d shared used)",
                 port,
                 vc,
                 shared_used
                 ));
      end

      // Credit due time
      if (policy == CreditNeighbor) begin
        if (flit.first) header_cycle[vc] = cycle;
        if (flit.last) begin
          when = cycle + release_after_tail;
          if (header_cycle[vc] + release_after_header > when)
            when = header_cycle[vc] + release_after_header;
          release_at.push_back(when);
          release_vc.push_back(vc);
          release_flits.push_back(index[vc]);
        end
        return;
      end
      case (policy)
        CreditDelay: when = cycle + rng.range(delay_min, delay_max);
        default: when = cycle;
      endcase
      if (when < last_due[vc]) when = last_due[vc];
      last_due[vc] = when;
      due[vc].push_back(when);
    endfunction

    // The output register can still show a flit in the first cycle with link_up_i low. It has
    // not left, so a first flit there keeps its packet for the next session, and any other
    // flit leaves its packet open to be cut below.
    function void shown_at_down(longint unsigned cycle, link_flit_t flit);
      shown_down_flits++;
      shown_down[flit_position(flit)]++;
      last_shown_down = flit;
      last_shown_down_cycle = cycle;
      if (flit.first) begin
        kept_valid = 1'b1;
        kept_id = flit.data[63:32];
        kept_vc = flit.vc;
        kept_cycle = cycle;
        kept_overtaken_by = -1;
      end
    endfunction

    function void read_released(longint unsigned cycle);
      if (read_left == 0 && release_at.size() != 0 && release_at[0] <= cycle) begin
        void'(release_at.pop_front());
        read_vc = release_vc.pop_front();
        read_left = release_flits.pop_front();
      end
      if (read_left != 0) begin
        due[read_vc].push_back(cycle);
        read_left--;
      end
    endfunction

    function void tick(longint unsigned cycle, link_flit_t flit, bit link_up,
                       output link_credit_t credit);
      int unsigned vc;
      int unsigned count;
      bit session_start;
      bit session_end;
      credit = '0;
      session_start = link_up && !link_q;
      session_end = !link_up && link_q;
      if (session_start) reset_session(1'b1, cycle);
      if (session_end) begin
        down_cycle  = cycle;
        cut_pending = 1'b1;
      end
      link_q = link_up;

      // Flit at the pins
      if (flit.valid) begin
        if (session_start) begin
          dv_error($sformatf("tx %0d vc %0d: flit shown in the first cycle of a session", port,
                             flit.vc));
        end
        if (link_up) receive(cycle, flit);
        else if (session_end) shown_at_down(cycle, flit);
        else begin
          dv_error($sformatf("tx %0d vc %0d: flit shown in cycle %0d with link_up_i low, where only the first may show one",
                             port, flit.vc, cycle - down_cycle + 1));
        end
      end
      if (link_up) read_released(cycle);

      // A return in the last cycle of a session reaches the router after the link-down and is
      // ignored, so an excess return sent then is made again in the next session.
      if (excess_sent_vc >= 0 && !link_up) begin
        excess_vc = excess_sent_vc;
        excess_events--;
      end
      excess_sent_vc = -1;

      // Packets open at the link-down are cut
      if (cut_pending) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (open[v]) sb.tx_cut(port, current_id[v]);
          open[v] = 1'b0;
        end
        cut_pending = 1'b0;
      end
      if (!link_up) return;

      // Single return, made in cycle single_at
      if (single_at != 0 && cycle + 1 == single_at) begin
        single_at = 0;
        vc = single_vc;
        if (due[vc].size() == 0) begin
          dv_error($sformatf("tx %0d vc %0d: single return asked with no credit held", port, vc));
        end else begin
          void'(due[vc].pop_front());
          held[vc]--;
          credit.valid = 1'b1;
          credit.vc = 3'(vc);
          credit.count = 4'd1;
          note_return(vc, cycle);
          return;
        end
      end

      // An excess return gives back every credit held on the VC and excess_count more. It waits
      // for the advertisement on that VC, so that the count fits.
      if (excess_vc >= 0 && owed[excess_vc] == 0 && held[excess_vc] + int'(excess_count) <= 15) begin
        vc = excess_vc;
        credit.valid = 1'b1;
        credit.vc = 3'(vc);
        credit.count = 4'(held[vc] + int'(excess_count));
        held[vc] = 0;
        due[vc].delete();
        note_return(vc, cycle);
        excess_sent_vc = excess_vc;
        excess_vc = -1;
        excess_events++;
        return;
      end
      if (policy == CreditStop) return;

      // Advertisement, coalesced with credits due on its VC
      if (next_payment(cycle, vc, count)) begin
        owed[vc] -= int'(count);
        while (count < 15 && due[vc].size() != 0 && due[vc][0] <= cycle) begin
          void'(due[vc].pop_front());
          count++;
        end
        held[vc] -= int'(count);
        credit.valid = 1'b1;
        credit.vc = 3'(vc);
        credit.count = 4'(count);
        note_return(vc, cycle);
        return;
      end

      if (policy == CreditRate && cycle < next_rate) return;
      for (int i = 0; i < NumVcs; i++) begin
        vc = (return_pointer + i) % NumVcs;
        count = 0;
        while (count < due[vc].size() && due[vc][count] <= cycle && count < 15) count++;
        if (policy == CreditRate && count > 1) count = 1;
        if (count != 0) begin
          for (int n = 0; n < int'(count); n++) void'(due[vc].pop_front());
          held[vc] -= int'(count);
          credit.valid = 1'b1;
          credit.vc = 3'(vc);
          credit.count = 4'(count);
          note_return(vc, cycle);
          return_pointer = (vc + 1) % NumVcs;
          if (policy == CreditRate) next_rate = cycle + rate_period;
          break;
        end
      end
    endfunction
  endclass

  // AGENT HANDLES
  // Created by the testbench before the first clock edge, stepped by the port modules.
  okr_rx_agent rx_agents[MaxPorts];
  okr_tx_agent tx_agents[MaxPorts];

endpackage
