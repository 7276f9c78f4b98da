// End-to-end scoreboard of the router testbench.
package okr_sb_pkg;

  import okr_pkg::*;
  import okr_tlm_pkg::*;

  class okr_scoreboard;
    okr_router_cfg cfg;
    okr_router_cfg old_cfg;  // tables before a commit, while packets may still use them
    okr_expect expect_counts;
    okr_packet pkts[int unsigned];
    int unsigned next_id;
    int unsigned stream_count[MaxPorts][NumVcs];
    int unsigned stream_last[int unsigned];
    int unsigned ordered_port[longint unsigned];
    int unsigned pending;  // packets predicted delivered and not yet complete
    int unsigned delivered_pkts;
    int unsigned delivered_flits;
    int unsigned obs_tx_pkts[MaxPorts];
    int unsigned obs_tx_flits[MaxPorts];
    int unsigned tx_cut_count[MaxPorts];
    int unsigned link_downs[MaxPorts];
    int unsigned lost[MaxPorts];
    int unsigned lost_total;
    bit stuck_port[MaxPorts];
    int unsigned drained[MaxPorts];
    int unsigned link_lost[MaxPorts];  // left the port whole, then lost a flit in the link
    bit vc_discard[MaxPorts][NumVcs];  // the rx discards to a last flit after an open-packet timeout

    // Latency by packet length, header at rx pins to header at tx pins
    int unsigned lat_count[MaxPktFlits+1];
    longint lat_sum[MaxPktFlits+1];
    int lat_max[MaxPktFlits+1];
    int lat_min[MaxPktFlits+1];

    // Measurement window for throughput
    bit window_on;
    longint unsigned window_tx_flits;
    longint unsigned window_rx_flits;
    longint unsigned window_in_flits[MaxPorts];
    longint unsigned window_out_flits[MaxPorts];
    longint unsigned window_last_header[MaxPorts];  // by input port
    longint unsigned window_gap_max[MaxPorts];
    int unsigned window_out_pkts[MaxPorts];
    int unsigned window_in_pkts[MaxPorts];

    function new(okr_router_cfg cfg_handle);
      cfg = cfg_handle;
      old_cfg = null;
      expect_counts = new();
      next_id = 1;
      pending = 0;
      lost_total = 0;
      delivered_pkts = 0;
      delivered_flits = 0;
      window_on = 1'b0;
      window_tx_flits = 0;
      window_rx_flits = 0;
      for (int p = 0; p < MaxPorts; p++) begin
        obs_tx_pkts[p] = 0;
        obs_tx_flits[p] = 0;
        window_in_flits[p] = 0;
        window_out_flits[p] = 0;
        window_last_header[p] = 0;
        window_gap_max[p] = 0;
        window_out_pkts[p] = 0;
        window_in_pkts[p] = 0;
        tx_cut_count[p] = 0;
        link_downs[p] = 0;
        lost[p] = 0;
        stuck_port[p] = 1'b0;
        drained[p] = 0;
        link_lost[p] = 0;
        for (int v = 0; v < NumVcs; v++) begin
          stream_count[p][v] = 0;
          vc_discard[p][v] = 1'b0;
        end
      end
      for (int l = 0; l <= MaxPktFlits; l++) begin
        lat_count[l] = 0;
        lat_sum[l]   = 0;
        lat_max[l]   = 0;
        lat_min[l]   = 32'h7FFFFFFF;
      end
    endfunction

    // PACKET CREATION
    // The prediction is taken here, from the header and VC that go on the link.
    function okr_packet create(int unsigned in_port, int unsigned in_vc, pkt_hdr_t hdr,
                               int unsigned len);
      okr_packet pkt;
      pkt = new(next_id);
      next_id++;
      pkt.in_port = in_port;
      pkt.in_vc = in_vc;
      pkt.hdr = hdr;
      pkt.len = len;
      pkt.nflits = len;
      pkt.pred = predict(in_port, in_vc, hdr);
      return pkt;
    endfunction

    // While a commit is in progress a packet may take the old or the new tables. Both must give
    // the same fate, and either output is legal.
    function okr_pred_t predict(int unsigned in_port, int unsigned in_vc, pkt_hdr_t hdr);
      okr_pred_t pred;
      okr_pred_t other;
      pred = cfg.predict(in_port, in_vc, hdr);
      if (old_cfg == null) return pred;
      other = old_cfg.predict(in_port, in_vc, hdr);
      if (other.fate != pred.fate || other.cause != pred.cause) return pred_unknown();
      pred.legal |= other.legal;
      return pred;
    endfunction

    // Called when the model's tables change: every packet not yet at its output may go either way.
    function void widen_pending();
      foreach (pkts[id]) begin
        okr_pred_t other;
        if (pkts[id].started || pkts[id].pred.fate != FateDeliver) continue;
        other = cfg.predict(pkts[id].in_port, pkts[id].in_vc, pkts[id].wire_header());
        if (other.fate != FateDeliver) begin
          dv_error($sformatf("new tables change the fate of %s", pkts[id].describe()));
        end
        pkts[id].pred.legal |= other.legal;
      end
    endfunction

    function bit older_pending(int unsigned last_id);
      foreach (pkts[id]) begin
        if (id <= last_id && pkts[id].pred.fate == FateDeliver && !pkts[id].done) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Registers a packet that will be sent, with its fault already set.
    function void commit(okr_packet pkt);
      case (pkt.fault)
        FaultPoison: pkt.pred = pred_drop(CausePoison);
        FaultOverlength: pkt.pred = pred_drop(CauseOverlength);
        FaultTruncation: pkt.pred = pred_drop(CauseTruncation);
        FaultFraming: pkt.pred = pred_drop(CauseFraming);
        FaultOverrun: pkt.pred = pred_drop(CauseOverrun);
        FaultHdrCheck, FaultBadVc, FaultDestRange, FaultUnknownDest, FaultBadTurn, FaultRouteVc:
        pkt.pred = predict(pkt.in_port, pkt.in_vc, pkt.wire_header());
        default: ;
      endcase
      if (pkt.pred.fate == FateUnknown) begin
        dv_error($sformatf("testbench built a packet of unknown fate: %s", pkt.describe()));
      end
      if (pkt.pred.fate == FateDeliver) begin
        pkt.may_drain = 1'b1;
        for (int p = 0; p < cfg.ports; p++) begin
          if (pkt.pred.legal[p*NumVcs+:NumVcs] != '0 && !stuck_port[p]) pkt.may_drain = 1'b0;
        end
      end
      pkt.seq = stream_count[pkt.in_port][pkt.in_vc];
      stream_count[pkt.in_port][pkt.in_vc]++;
      pkts[pkt.id] = pkt;
      if (pkt.pred.fate == FateDeliver) pending++;
      expect_counts.account(pkt, cfg.ports);
    endfunction

    // LINK-DOWN
    // A packet open at the rx when the link falls is discarded and counted at its input, as
    // link down unless a fault of its own was already found in the flits that arrived.
    function void rx_cut(okr_packet pkt, int unsigned flits_sent);
      bit found;
      if (pkt.hdr_lost) begin
        expect_counts.unaccount(pkt, cfg.ports);
        pkt.nflits = flits_sent - pkt.rx_lost;
        pkt.rx_seen = -1;
        pkt.pred = headerless(pkt, pkt.nflits);
        expect_counts.account(pkt, cfg.ports);
        return;
      end
      case (pkt.fault)
        FaultHdrCheck, FaultBadVc, FaultDestRange, FaultFraming, FaultOverrun: found = 1'b1;
        FaultPoison: found = pkt.fault_pos < flits_sent;
        FaultOverlength: found = flits_sent > MaxPktFlits;
        default: found = 1'b0;
      endcase
      expect_counts.unaccount(pkt, cfg.ports);
      if (pkt.pred.fate == FateDeliver) pending--;
      pkt.nflits = flits_sent - pkt.rx_lost;
      pkt.rx_seen = -1;
      if (!found) pkt.pred = pred_drop(CauseLinkDown);
      expect_counts.account(pkt, cfg.ports);
    endfunction

    // LOSS INSIDE THE LINK
    // A flit lost between the upstream and the rx never reaches the router, which counts one
    // flit fewer when the packet is cut at the link-down.
    function void rx_link_loss(okr_packet pkt, bit first);
      pkt.rx_lost++;
      if (first) rx_header_loss(pkt);
    endfunction

    // The rest of a packet whose header was lost reaches the rx without a first flit. On a closed
    // VC it is one framing run, counted once if a flit of it arrives. On a VC that discards
    // after an open-packet timeout it is dropped uncounted up to its last flit. The packet is
    // settled at the loss as if the rest arrives whole, and again by rx_cut if the session ends
    // first.
    function okr_pred_t headerless(okr_packet pkt, int unsigned arrived);
      if (arrived == 0 || pkt.hdr_lost_discard) return pred_drop(CauseNone);
      return pred_drop(CauseFraming);
    endfunction

    function void rx_header_loss(okr_packet pkt);
      if (pkt.fault != FaultNone)
        dv_error($sformatf("testbench: header lost from a packet with a fault of its own, which the model does not predict: %s",
                           pkt.describe()));
      expect_counts.unaccount(pkt, cfg.ports);
      if (pkt.pred.fate == FateDeliver) pending--;
      pkt.hdr_lost = 1'b1;
      pkt.hdr_lost_discard = vc_discard[pkt.in_port][pkt.in_vc];
      pkt.rx_seen = pkt.nflits - 1;
      pkt.pred = headerless(pkt, pkt.nflits - 1);
      expect_counts.account(pkt, cfg.ports);

      // Its last flit ends a discard, and a cut before it ends the session, which ends it too
      if (pkt.nflits > 1) vc_discard[pkt.in_port][pkt.in_vc] = 1'b0;
    endfunction

    // A packet whose tail was lost in the link stays open until its VC has been idle for
    // OPEN_TIMEOUT cycles. It then counts as truncation with the flits that arrived, and its VC
    // discards up to the next last flit or first flit.
    function void rx_open_timeout(okr_packet pkt);
      if (pkt.fault != FaultNone)
        dv_error($sformatf("testbench: open-packet timeout of a packet with a fault of its own, which the model does not predict: %s",
                           pkt.describe()));
      expect_counts.unaccount(pkt, cfg.ports);
      if (pkt.pred.fate == FateDeliver) pending--;
      pkt.rx_seen = pkt.nflits - pkt.rx_lost;
      pkt.pred = pred_drop(CauseTruncation);
      expect_counts.account(pkt, cfg.ports);
      vc_discard[pkt.in_port][pkt.in_vc] = 1'b1;
    endfunction

    // The end of a session closes every VC of the port's rx
    function void rx_session_end(int unsigned port);
      for (int v = 0; v < NumVcs; v++) vc_discard[port][v] = 1'b0;
    endfunction

    // A flit lost between the tx and the sink has left the router, so it counts in TX_FLITS,
    // and the packet counts in TX_PKTS once its last flit has left. The router sees no fault,
    // so no cause is counted, and the sink never delivers the packet.
    function void tx_link_loss(int unsigned port, int unsigned id, bit last);
      okr_packet pkt;
      if (!pkts.exists(id) || pkts[id].pred.fate != FateDeliver || pkts[id].done) begin
        dv_error($sformatf("tx %0d: flit of packet %0d lost in the link, which is not a packet in flight",
                           port, id));
        return;
      end
      pkt = pkts[id];
      pkt.tx_lost = 1'b1;
      obs_tx_flits[port]++;
      if (last) tx_lost_tail(port, id);
    endfunction

    // The last flit of a packet that lost a flit in the link has left the tx
    function void tx_lost_tail(int unsigned port, int unsigned id);
      okr_packet pkt;
      if (!pkts.exists(id) || !pkts[id].tx_lost) return;
      pkt = pkts[id];
      obs_tx_pkts[port]++;
      expect_counts.deliver_pkts--;
      expect_counts.deliver_flits -= pkt.len;
      pending--;
      pkt.done = 1'b1;
      link_lost[port]++;
      pkts.delete(id);
    endfunction

    // A packet open at the tx when the link falls loses its rest and is counted at its output.
    // It never counts in TX_PKTS, which counts a packet at its last flit.
    function void tx_cut(int unsigned port, int unsigned id);
      okr_packet pkt;
      if (!pkts.exists(id)) return;
      pkt = pkts[id];
      if (pkt.pred.fate != FateDeliver || pkt.done) return;
      expect_counts.unaccount(pkt, cfg.ports);
      expect_counts.rx_flits[pkt.in_port] += pkt.nflits;
      expect_counts.rx_pkts[pkt.in_port]++;
      expect_counts.add_cause(port, CauseTxLinkDown);
      pending--;
      pkt.done = 1'b1;
      pkt.cut = 1'b1;
      tx_cut_count[port]++;
      pkts.delete(id);
    endfunction

    // STUCK OUTPUT
    // A packet whose only output was stuck and that never arrived was discarded by the
    // watchdog, and is counted at that output. One cut at its input by a link-down is counted
    // there instead.
    function void mark_stuck(int unsigned port);
      stuck_port[port] = 1'b1;
      foreach (pkts[id]) begin
        bit only;
        if (pkts[id].pred.fate != FateDeliver || pkts[id].started) continue;
        only = 1'b1;
        for (int p = 0; p < cfg.ports; p++) begin
          if (pkts[id].pred.legal[p*NumVcs+:NumVcs] != '0 && !stuck_port[p]) only = 1'b0;
        end
        pkts[id].may_drain = only;
      end
    endfunction

    function void settle_drained();
      foreach (pkts[id]) begin
        okr_packet pkt;
        pkt = pkts[id];
        if (pkt.pred.fate != FateDeliver || !pkt.may_drain || pkt.started || pkt.done) continue;
        for (int p = 0; p < cfg.ports; p++) begin
          if (pkt.pred.legal[p*NumVcs+:NumVcs] != '0) begin
            drained[p]++;
            expect_counts.add_cause(p, CauseDrain);
            break;
          end
        end
        expect_counts.unaccount(pkt, cfg.ports);
        expect_counts.rx_flits[pkt.in_port] += pkt.nflits;
        expect_counts.rx_pkts[pkt.in_port]++;
        pending--;
        pkt.done = 1'b1;
        pkts.delete(id);
      end
    endfunction

    // A packet whose only output is in port reset is discarded whole there and counted as tx
    // port reset. Returns how many packets were settled this way.
    function int unsigned settle_port_reset(int unsigned port);
      int unsigned settled;
      settled = 0;
      foreach (pkts[id]) begin
        okr_packet pkt;
        bit only;
        pkt = pkts[id];
        if (pkt.pred.fate != FateDeliver || pkt.started || pkt.done || !pkt.sent) continue;
        only = pkt.pred.legal[port*NumVcs+:NumVcs] != '0;
        for (int p = 0; p < cfg.ports; p++) begin
          if (p != port && pkt.pred.legal[p*NumVcs+:NumVcs] != '0) only = 1'b0;
        end
        if (!only) continue;
        expect_counts.unaccount(pkt, cfg.ports);
        expect_counts.rx_flits[pkt.in_port] += pkt.nflits;
        expect_counts.rx_pkts[pkt.in_port]++;
        expect_counts.add_cause(port, CauseTxPortReset);
        pending--;
        pkt.done = 1'b1;
        pkts.delete(id);
        settled++;
      end
      return settled;
    endfunction

    // A packet bound for a port whose link went down may be lost there in two ways the
    // specification allows: discarded whole at the link-down if the output had started it, or
    // drained by the watchdog while the link stayed down. Such packets are counted here, and
    // the port's two counters are checked for their sum.
    function void settle_lost();
      foreach (pkts[id]) begin
        okr_packet pkt;
        int target;
        pkt = pkts[id];
        if (pkt.pred.fate != FateDeliver || pkt.started || pkt.done || !pkt.sent) continue;
        target = -1;
        for (int p = 0; p < cfg.ports; p++) begin
          if (pkt.pred.legal[p*NumVcs+:NumVcs] != '0 && link_downs[p] != 0) begin
            target = p;
            break;
          end
        end
        if (target < 0) continue;
        lost[target]++;
        lost_total++;
        expect_counts.unaccount(pkt, cfg.ports);
        expect_counts.rx_flits[pkt.in_port] += pkt.nflits;
        expect_counts.rx_pkts[pkt.in_port]++;
        pending--;
        pkt.done = 1'b1;
        pkts.delete(id);
      end
    endfunction

    // DELIVERY
    function void on_header(int unsigned port, int unsigned vc, bit [FlitW-1:0] data,
                            longint unsigned cycle, output int unsigned id);
      okr_packet pkt;
      int unsigned stream_key;
      longint unsigned order_key;
      int latency;
      id = data[63:32];
      if (!pkts.exists(id)) begin
        dv_error($sformatf(
                 "tx %0d vc %0d: header of unknown packet id %0d (data %h)", port, vc, id, data));
        return;
      end
      pkt = pkts[id];
      if (pkt.started) begin
        dv_error($sformatf("tx %0d vc %0d: duplicate delivery of %s", port, vc, pkt.describe()));
        return;
      end
      pkt.started  = 1'b1;
      pkt.out_cycle = cycle;
      pkt.out_port = port;
      pkt.out_vc   = vc;
      if (pkt.pred.fate != FateDeliver) begin
        dv_error($sformatf(
                 "tx %0d vc %0d: delivered a packet predicted %s: %s",
                 port,
                 vc,
                 fate_name(
                     pkt.pred
                 ),
                 pkt.describe()
                 ));
        return;
      end
      if (!pkt.pred.legal[port*NumVcs+vc]) begin
        dv_error($sformatf("tx %0d vc %0d: illegal output for %s", port, vc, pkt.describe()));
      end

      // Order within (input, input VC, output, output VC)
      stream_key = ((pkt.in_port * NumVcs + pkt.in_vc) * MaxPorts + port) * NumVcs + vc;
      if (stream_last.exists(stream_key) && stream_last[stream_key] >= pkt.seq) begin
        dv_error($sformatf(
                 "tx %0d vc %0d: packet %0d (seq %0d) after seq %0d of the same stream",
                 port,
                 vc,
                 id,
                 pkt.seq,
                 stream_last[stream_key]
                 ));
      end
      stream_last[stream_key] = pkt.seq;

      // Ordered flows keep one path
      if (pkt.hdr.ordered) begin
        order_key = {32'(pkt.in_port), 12'(pkt.hdr.tclass), 20'(pkt.hdr.dest)};
        if (ordered_port.exists(order_key) && ordered_port[order_key] != port) begin
          dv_error($sformatf(
                   "tx %0d: ordered flow (in %0d dest 0x%05h tc %0d) moved from port %0d",
                   port,
                   pkt.in_port,
                   pkt.hdr.dest,
                   pkt.hdr.tclass,
                   ordered_port[order_key]
                   ));
        end
        ordered_port[order_key] = port;
      end

      // Service gaps by input, from the window's first header of that input
      if (window_on) begin
        if (window_last_header[pkt.in_port] != 0 &&
            cycle - window_last_header[pkt.in_port] > window_gap_max[pkt.in_port]) begin
          window_gap_max[pkt.in_port] = cycle - window_last_header[pkt.in_port];
        end
        window_last_header[pkt.in_port] = cycle;
        window_out_pkts[port]++;
        window_in_pkts[pkt.in_port]++;
      end

      latency = int'(cycle - pkt.hdr_cycle);
      lat_count[pkt.len]++;
      lat_sum[pkt.len] += latency;
      if (latency > lat_max[pkt.len]) lat_max[pkt.len] = latency;
      if (latency < lat_min[pkt.len]) lat_min[pkt.len] = latency;
    endfunction

    function void on_flit(int unsigned port, int unsigned id, int unsigned index,
                          bit [FlitW-1:0] data, bit last);
      okr_packet pkt;
      if (!pkts.exists(id)) return;  // reported at its header
      pkt = pkts[id];
      if (pkt.pred.fate != FateDeliver) return;
      if (index >= pkt.len) begin
        dv_error($sformatf("tx %0d: packet %0d has more than %0d flits", port, id, pkt.len));
        return;
      end
      if (window_on) window_in_flits[pkt.in_port]++;
      if (data != pkt.payload(index)) begin
        dv_error($sformatf(
                 "tx %0d: flit %0d of packet %0d corrupted: got %h expected %h",
                 port,
                 index,
                 id,
                 data,
                 pkt.payload(
                     index
                 )
                 ));
      end
      if (last != (index == pkt.len - 1)) begin
        dv_error(
            $sformatf(
            "tx %0d: packet %0d flit %0d last=%0d, length is %0d", port, id, index, last, pkt.len));
      end
      if (last) begin
        pkt.done = 1'b1;
        pending--;
        delivered_pkts++;
        delivered_flits += pkt.len;
        obs_tx_pkts[port]++;
        pkts.delete(id);
      end
    endfunction

    function void count_tx_flit(int unsigned port);
      obs_tx_flits[port]++;
      if (window_on) begin
        window_tx_flits++;
        window_out_flits[port]++;
      end
    endfunction

    function void count_rx_flit();
      if (window_on) window_rx_flits++;
    endfunction

    // END OF TEST
    function void final_check();
      int unsigned missing;
      missing = 0;
      foreach (pkts[id]) begin
        if (pkts[id].pred.fate == FateDeliver && !pkts[id].done) begin
          missing++;
          if (missing <= 10) begin
            dv_error($sformatf(
                     "never delivered (%s): %s",
                     choose(
                         pkts[id].started, "started", "not started"
                     ),
                     pkts[id].describe()
                     ));
          end
        end
      end
      if (missing != 0) dv_error($sformatf("%0d packets never delivered", missing));
      if (delivered_pkts != expect_counts.deliver_pkts) begin
        dv_error(
            $sformatf(
            "delivered %0d packets, model predicts %0d", delivered_pkts, expect_counts.deliver_pkts
            ));
      end
    endfunction
  endclass

endpackage
