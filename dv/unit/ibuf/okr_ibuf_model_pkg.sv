// Reference model of one port's ingress checker and input buffer, driven from the pins.
package okr_ibuf_model_pkg;

  import okr_pkg::*;

  // LIMITS OF THE SPECIFICATION
  localparam int Reserve = 9;
  localparam int Shared = 184;
  localparam int Slots = 256;
  localparam int MaxLen = 9;
  localparam int CreditMax = 15;
  localparam int RowDepth = 8;
  localparam int RouteDelay = 5;

  // A discard may reach the buffer a few cycles before the model closes the packet, because the
  // open-packet timeout is only specified to the cycle count and not to the pipeline stage.
  localparam int DiscardSlack = 4;

  // A credit may still leave in the two cycles the session end takes to pass the rx registers.
  localparam int SessionSlack = 2;

  // A flit this close to an open-packet deadline has no specified outcome.
  localparam int TimeoutGuard = 2;

  // Owed credits of a session are paid in a fixed order: the reserves of VCs 0 to 7, then the
  // shared pool on VC 0.
  localparam int OwedReserves = NumVcs * Reserve;

  // A free reaches free_o within this many cycles of its flit on the row bus or of its discard.
  localparam int FreeSlack = 8;

  // ready_o rises within this many cycles once nothing holds it low.
  localparam int ReadyBound = 8;

  // A released packet that waits past half the arrival stamp's range leaves on the row bus as
  // old, with a stamp 512 cycles before the current time. The cycles of that time against the
  // testbench's are not specified, so the stamp and the marking are allowed this slack.
  localparam int OldAge = 512;
  localparam int OldSlack = 4;

  // An error record may be presented a few cycles away from the count it belongs to.
  localparam int RecordSlack = 8;

  typedef enum int {
    VcClosed,
    VcOpen,
    VcDiscard
  } vc_state_e;

  typedef struct {
    bit          ok;
    int unsigned row;
    int unsigned col;
    int unsigned vc;
    cause_e      cause;
  } route_res_t;

  // Everything the testbench sees at the pins and at the unit boundaries in one cycle
  typedef struct {
    longint                   cyc;
    link_flit_t               flit;
    bit                       rogue;
    bit                       link_up;
    port_cfg_t                cfg;
    bit                       tx_busy;
    bit                       ready;
    bit                       rx_session;
    link_credit_t             credit;
    route_req_t               req;
    ibuf_wr_t                 wr;
    ibuf_rel_t                rel;
    ibuf_disc_t               disc;
    vc_credit_t               free_read;
    vc_credit_t               free_walk;
    logic [1:0]               free_residue;
    int                       residue_count;
    bit                       empty;
    int                       occupancy;
    int                       free_count;
    int_flit_t                row;
    vc_credit_t [MaxCols-1:0] row_credit;
    port_events_t             ev_ingress;
    port_events_t             ev_inbuf;
    err_rec_t                 err_ingress;
    err_rec_t                 err_inbuf;
  } sample_t;

  // HEADER CHECK
  // CRC-8 with polynomial 0x07, bits shifted in from the most significant one.
  function automatic logic [7:0] crc8(input logic [127:0] bits, input int count);
    logic [7:0] crc;
    logic       feedback;
    crc = '0;
    for (int i = count - 1; i >= 0; i--) begin
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  function automatic logic [31:0] make_header(input logic [19:0] dest, input bit mclass,
                                              input logic [1:0] tclass, input bit ordered);
    logic [23:0] fields;
    fields = {ordered, tclass, mclass, dest};
    return {crc8(128'(fields), 24), fields};
  endfunction

  function automatic bit header_ok(input logic [31:0] hdr);
    return crc8(128'(hdr[23:0]), 24) == hdr[31:24];
  endfunction

  // Legal input VCs by build, role and mask
  function automatic bit vc_legal(input build_e build, input port_cfg_t cfg, input int vc);
    bit by_role;
    int level;
    level = vc & 3;
    if (build == BuildClos) begin
      by_role = 1'b1;
    end else begin
      case (cfg.role)
        RoleTerminal: by_role = (level == 0);
        RoleLocal:    by_role = (level <= 2);
        RoleGlobal:   by_role = (level <= 1);
        default:      by_role = 1'b0;
      endcase
    end
    return by_role && cfg.legal_vcs[vc];
  endfunction

  // PACKET RECORD
  class pkt_c;
    int unsigned id;
    int sess;  // session the packet was received in
    int vc;
    logic [31:0] hdr;
    longint hdr_cycle;  // cycle the header was checked
    longint rel_cycle;  // cycle of the release
    longint row_cycle;  // cycle of the header on the row bus
    int stamp_age;  // age that the header's row-bus stamp gives at row_cycle
    logic [FlitW-1:0] flits[$];  // flits written, in order
    int received;
    bit last_written;
    longint last_write_cycle;
    bit bad;
    cause_e cause;
    route_res_t route;
    longint route_due;
    bit route_in;
    bit decided;
    bit released;

    function new(int unsigned id, int vc, logic [31:0] hdr, longint cycle);
      this.id = id;
      this.vc = vc;
      this.hdr = hdr;
      this.hdr_cycle = cycle;
      received = 0;
      last_written = 1'b0;
      bad = 1'b0;
      cause = CauseNone;
      route_in = 1'b0;
      decided = 1'b0;
      released = 1'b0;
      row_cycle = -1;
      stamp_age = -1;
    endfunction
  endclass

  typedef struct {
    int     vc;
    bit     open;
    longint cyc;
  } disc_obs_t;

  // A slot leaving the buffer: the flit read or walked, and the free seen at free_o
  typedef struct {
    int vc;
    int sess;
  } slot_out_t;

  typedef struct {
    int     vc;
    longint cyc;
    bit     residue;  // as reported by the design
    int     sess;     // session of the free, -1 outside a session
  } free_obs_t;

  typedef struct {
    cause_e             cause;
    logic [DetailW-1:0] detail;
    longint             cyc;
  } rec_obs_t;

  // MODEL
  class ibuf_model;
    build_e build;
    int unsigned num_rows;
    int unsigned num_cols;

    // Errors
    int errors;
    string first_error;
    longint cyc;

    // Route table programmed by the test
    route_res_t route_table[int unsigned];

    // Pins of the previous cycle, which the rx registers hold now
    link_flit_t flit_prev;
    bit rogue_prev;
    bit link_prev;
    port_cfg_t cfg_prev;
    port_cfg_t cfg_prev2;
    bit tx_busy_prev;
    bit tx_busy_prev2;
    bit ready_prev;

    // Per-VC receive state
    vc_state_e vstate[NumVcs];
    pkt_c open_pkt[NumVcs];
    bit framing_run[NumVcs];
    longint last_flit[NumVcs];
    longint timed_out_at[NumVcs];
    pkt_c pending[NumVcs][$];  // packets with writes, not yet released or discarded
    pkt_c route_q[$];
    pkt_c all_pkts[$];
    disc_obs_t disc_wait[$];
    int unsigned next_id;

    // Slots held by input VC
    int used[NumVcs];

    // The upstream's view of the buffer by VC, as the rx keeps it. Owed credits are paid from
    // the free slots at session start and from each residue slot freed. What a coalesced return
    // paid is only known once every credit due has come back.
    int owed[NumVcs];
    int written_sess[NumVcs];
    int freed_sess[NumVcs];
    int residue_start;
    longint residue_freed;
    longint payable;
    bit owed_known;
    longint owed_paid[NumVcs];
    slot_out_t read_out[$];
    slot_out_t walk_out[$];
    free_obs_t read_frees[$];
    free_obs_t walk_frees[$];
    longint residue_frees;
    longint residue_reported_wrong;
    int ready_wait;
    longint ready_fall_by;  // a session ended by link-down takes ready_o low by this cycle

    // Session and credits
    bit session;
    bit seen_low;
    longint session_start;
    longint session_end;
    int sessions;
    longint cred_exp[NumVcs];
    longint cred_ret[NumVcs];
    int rogue_credits[$];  // VCs of flits sent without credit that are credited anyway

    // Counters
    longint exp_count[NumCauses];
    longint obs_count[NumCauses];
    longint exp_rx_pkt;
    longint obs_rx_pkt;
    longint exp_rx_flit;
    longint obs_rx_flit;
    bit leak_allowed;

    // Expected row bus by queue_index {out_vc, out_col}
    int_flit_t exp_row[NumQueues][$];
    int exp_row_vc[NumQueues][$];
    int exp_row_sess[NumQueues][$];
    pkt_c exp_row_pkt[NumQueues][$];
    longint old_flits;
    longint row_sent[MaxCols][NumVcs];
    longint row_back[MaxCols][NumVcs];

    // Frees against what was read and walked
    longint frees_read[NumVcs];
    longint frees_walk[NumVcs];
    longint read_flits[NumVcs];
    longint walk_exp[NumVcs];

    // Same-cycle events the hazard test must reach
    longint hit_free_alloc;
    longint hit_rel_disc;
    longint hit_two_frees;
    longint hit_rel_busy_queue;
    longint hit_trunc_rel;  // truncation on a VC in the cycle a closed packet of it is released
    longint hit_trunc_route;  // truncation on a VC in the cycle a closed packet's route comes in
    longint hit_trunc_route_next;  // truncation on a VC in the cycle after that
    longint hit_multi_count;  // two or more ingress counts in one cycle

    // Error records of the ingress: one per count, detail {vc, dest[12:0]}
    bit check_records;
    rec_obs_t rec_exp[$];
    rec_obs_t rec_wait[$];
    longint records_seen;
    longint inbuf_leak_records;
    int trunc_vc;  // VC truncated in this cycle, or -1
    longint route_in_cyc[NumVcs];  // last cycle a closed packet's route result came in, by VC

    // Last sample, for the checks the tests call
    sample_t last;
    longint released_pkts;
    longint released_flits;

    function new(build_e build, int unsigned num_rows, int unsigned num_cols);
      this.build = build;
      this.num_rows = num_rows;
      this.num_cols = num_cols;
      errors = 0;
      first_error = "";
      reset();
    endfunction

    function void reset();
      cyc = 0;
      flit_prev = '0;
      rogue_prev = 1'b0;
      link_prev = 1'b0;
      cfg_prev = '0;
      cfg_prev.port_reset = 1'b1;
      cfg_prev2 = cfg_prev;
      tx_busy_prev = 1'b0;
      tx_busy_prev2 = 1'b0;
      ready_prev = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        vstate[v] = VcClosed;
        open_pkt[v] = null;
        framing_run[v] = 1'b0;
        last_flit[v] = 0;
        timed_out_at[v] = -100;
        route_in_cyc[v] = -100;
        pending[v].delete();
        used[v] = 0;
        cred_exp[v] = 0;
        cred_ret[v] = 0;
        frees_read[v] = 0;
        frees_walk[v] = 0;
        read_flits[v] = 0;
        walk_exp[v] = 0;
      end
      route_q.delete();
      all_pkts.delete();
      next_id = 0;
      released_pkts = 0;
      old_flits = 0;
      released_flits = 0;
      disc_wait.delete();
      rogue_credits.delete();
      for (int q = 0; q < NumQueues; q++) begin
        exp_row[q].delete();
        exp_row_vc[q].delete();
        exp_row_sess[q].delete();
        exp_row_pkt[q].delete();
      end
      for (int c = 0; c < MaxCols; c++) begin
        for (int v = 0; v < NumVcs; v++) begin
          row_sent[c][v] = 0;
          row_back[c][v] = 0;
        end
      end
      for (int v = 0; v < NumVcs; v++) begin
        owed[v] = 0;
        written_sess[v] = 0;
        freed_sess[v] = 0;
        owed_paid[v] = 0;
      end
      residue_start = 0;
      residue_freed = 0;
      payable = 0;
      owed_known = 1'b1;
      read_out.delete();
      walk_out.delete();
      read_frees.delete();
      walk_frees.delete();
      residue_frees = 0;
      residue_reported_wrong = 0;
      ready_wait = 0;
      ready_fall_by = -1;
      session = 1'b0;
      seen_low = 1'b1;
      session_start = 0;
      session_end = -100;
      sessions = 0;
      for (int n = 0; n < NumCauses; n++) begin
        exp_count[n] = 0;
        obs_count[n] = 0;
      end
      exp_rx_pkt  = 0;
      obs_rx_pkt  = 0;
      exp_rx_flit = 0;
      rec_exp.delete();
      rec_wait.delete();
      records_seen = 0;
      inbuf_leak_records = 0;
      obs_rx_flit = 0;
    endfunction

    function void error(string msg);
      errors++;
      if (errors == 1) first_error = $sformatf("cycle %0d: %s", cyc, msg);
      if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
    endfunction

    // ROUTE RESULTS
    function void set_route(int unsigned dest, route_res_t res);
      route_table[dest] = res;
    endfunction

    function route_res_t route_of(int unsigned dest);
      route_res_t res;
      if (route_table.exists(dest)) return route_table[dest];
      res.ok = 1'b1;
      res.row = dest % num_rows;
      res.col = (dest / num_rows) % num_cols;
      res.vc = (dest >> 3) % NumVcs;
      res.cause = CauseNone;
      return res;
    endfunction

    // ACCOUNTING
    function int shared_used();
      int total;
      total = 0;
      for (int v = 0; v < NumVcs; v++) if (used[v] > Reserve) total += used[v] - Reserve;
      return total;
    endfunction

    function bit slot_free(int vc);
      return used[vc] < Reserve || shared_used() < Shared;
    endfunction

    function int view_of(int vc);
      return owed[vc] - int'(owed_paid[vc]) + written_sess[vc] - freed_sess[vc];
    endfunction

    // A flit finds a slot by the counts of the upstream's view
    function bit view_free(int vc);
      int total;
      total = 0;
      for (int v = 0; v < NumVcs; v++) if (view_of(v) > Reserve) total += view_of(v) - Reserve;
      return view_of(vc) < Reserve || total < Shared;
    endfunction

    function int frees_unmatched(int vc);
      int total;
      total = 0;
      foreach (read_frees[i]) if (read_frees[i].vc == vc && read_frees[i].sess == sessions) total++;
      foreach (walk_frees[i]) if (walk_frees[i].vc == vc && walk_frees[i].sess == sessions) total++;
      return total;
    endfunction

    // Every credit due has come back and every owed credit that the buffer allows is paid.
    function bit settled();
      longint returned;
      longint due;
      if (read_frees.size() != 0 || walk_frees.size() != 0) return 1'b0;
      returned = 0;
      due = payable;
      for (int v = 0; v < NumVcs; v++) begin
        returned += cred_ret[v];
        due += cred_exp[v];
      end
      return returned == due;
    endfunction

    // Owed credits paid on a VC once all that the buffer allows is paid
    function longint owed_due(int vc);
      longint paid;
      paid = payable - longint'(vc * Reserve);
      if (paid < 0) paid = 0;
      if (paid > Reserve) paid = Reserve;
      if (vc == 0 && payable > OwedReserves) paid += payable - OwedReserves;
      return paid;
    endfunction

    function int residue_left();
      return residue_start - int'(residue_freed);
    endfunction

    function int total_used();
      int total;
      total = 0;
      for (int v = 0; v < NumVcs; v++) total += used[v];
      return total;
    endfunction

    function bit any_open();
      for (int v = 0; v < NumVcs; v++) if (vstate[v] == VcOpen) return 1'b1;
      return 1'b0;
    endfunction

    // FATES
    function void expect_record(cause_e cause, int vc, logic [12:0] dest);
      rec_exp.push_back(rec_obs_t'{cause: cause, detail: {VcW'(vc), dest}, cyc: cyc});
    endfunction

    function void mark_bad(pkt_c pkt, cause_e cause);
      pkt.bad   = 1'b1;
      pkt.cause = cause;
      exp_count[cause]++;
      expect_record(cause, pkt.vc, pkt.hdr[12:0]);
      if (pkt.flits.size() == 0) pkt.decided = 1'b1;
    endfunction

    function void drop_pending(pkt_c pkt);
      for (int i = 0; i < pending[pkt.vc].size(); i++) begin
        if (pending[pkt.vc][i] == pkt) begin
          pending[pkt.vc].delete(i);
          return;
        end
      end
    endfunction

    function void credit(int vc);
      if (session) cred_exp[vc]++;
    endfunction

    // SESSION
    function void end_session();
      for (int v = 0; v < NumVcs; v++) begin
        if (vstate[v] == VcOpen) mark_bad(open_pkt[v], CauseLinkDown);
        vstate[v] = VcClosed;
        open_pkt[v] = null;
        framing_run[v] = 1'b0;
      end
      session = 1'b0;
      session_end = cyc;
    endfunction

    function void start_session();
      session = 1'b1;
      seen_low = 1'b0;
      session_start = cyc;
      sessions++;
      residue_start = total_used();
      residue_freed = 0;
      payable = Slots - residue_start;
      owed_known = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        owed[v] = Reserve + ((v == 0) ? Shared : 0);
        owed_paid[v] = 0;
        written_sess[v] = 0;
        freed_sess[v] = 0;
        cred_exp[v] = 0;
        cred_ret[v] = 0;
        vstate[v] = VcClosed;
        framing_run[v] = 1'b0;
      end
    endfunction

    // FLIT CHECKS
    // Returns whether the flit must be written; sets the expected route request, and marks a
    // flit that may be written because its packet's route failure is still in the window.
    function bit check_flit(link_flit_t f, bit rogue, output bit req);
      int     vc;
      bit     avail;
      bit     write;
      bit     credited;
      cause_e cause;
      pkt_c   pkt;
      longint gap;
      vc = int'(f.vc);
      req = 1'b0;
      write = 1'b0;
      credited = 1'b0;
      cause = CauseNone;
      exp_rx_flit++;

      // A flit sent with credit must find a slot. Where a flit sent without credit lands is
      // only known while the rx's counts are settled.
      if (owed_known && read_frees.size() == 0 && walk_frees.size() == 0) begin
        avail = view_free(vc);
        if (!rogue && !avail)
          error($sformatf("the rx's counts leave no slot for a flit sent with credit on VC %0d", vc
                ));
      end else begin
        avail = 1'b1;
        if (rogue)
          error($sformatf(
                "testbench: flit on VC %0d sent without credit while the rx's counts are unsettled",
                vc
                ));
      end
      if (!rogue) avail = 1'b1;

      // Open-packet deadline
      gap = cyc - last_flit[vc];
      if (!f.first && cfg_prev.open_timeout != 0 &&
          ((vstate[vc] == VcOpen && gap >= longint'(cfg_prev.open_timeout) - TimeoutGuard) ||
           (cyc - timed_out_at[vc] <= TimeoutGuard)))
        error($sformatf("testbench: flit on VC %0d too close to the open-packet deadline", vc));

      if (f.first) begin
        framing_run[vc] = 1'b0;
        if (vstate[vc] == VcOpen) begin
          mark_bad(open_pkt[vc], CauseTruncation);
          trunc_vc = vc;
          if (route_in_cyc[vc] == cyc) hit_trunc_route++;
          if (route_in_cyc[vc] == cyc - 1) hit_trunc_route_next++;
        end
        open_pkt[vc] = null;
        pkt = new(next_id++, vc, f.data[31:0], cyc);
        pkt.sess = sessions;
        all_pkts.push_back(pkt);
        pkt.received = 1;
        pkt.route = route_of(int'(f.data[19:0]));

        // Header faults by priority
        if (f.poison) cause = CausePoison;
        else if (!header_ok(f.data[31:0])) cause = CauseHdrCheck;
        else if (!vc_legal(build, cfg_prev, vc)) cause = CauseBadVc;
        else if (f.data[19:0] > cfg_prev.dest_limit) cause = CauseDestRange;
        else if (!avail) cause = CauseOverrun;
        else cause = CauseNone;

        if (cause != CauseNone) begin
          mark_bad(pkt, cause);
          credited   = (cause != CauseOverrun) && avail;
          vstate[vc] = f.last ? VcClosed : VcDiscard;
        end else begin
          write = 1'b1;
          req   = 1'b1;
          pkt.flits.push_back(f.data);
          used[vc]++;
          written_sess[vc]++;
          pending[vc].push_back(pkt);
          pkt.route_due = cyc + RouteDelay;
          route_q.push_back(pkt);
          if (f.last) begin
            pkt.last_written = 1'b1;
            pkt.last_write_cycle = cyc;
            vstate[vc] = VcClosed;
          end else begin
            vstate[vc]   = VcOpen;
            open_pkt[vc] = pkt;
          end
        end
      end else begin
        case (vstate[vc])
          VcClosed: begin
            if (!framing_run[vc]) begin
              exp_count[CauseFraming]++;
              expect_record(CauseFraming, vc, 13'h0);
            end
            framing_run[vc] = 1'b1;
            credited = avail;
          end
          VcDiscard: begin
            credited = avail;
            if (f.last) vstate[vc] = VcClosed;
          end
          default: begin
            pkt = open_pkt[vc];
            pkt.received++;
            if (pkt.received > MaxLen) cause = CauseOverlength;
            else if (f.poison) cause = CausePoison;
            else if (!avail) cause = CauseOverrun;
            else cause = CauseNone;
            if (cause != CauseNone) begin
              mark_bad(pkt, cause);
              credited = (cause != CauseOverrun) && avail;
              vstate[vc] = f.last ? VcClosed : VcDiscard;
              open_pkt[vc] = null;
            end else begin
              write = 1'b1;
              pkt.flits.push_back(f.data);
              used[vc]++;
              written_sess[vc]++;
              if (f.last) begin
                pkt.last_written = 1'b1;
                pkt.last_write_cycle = cyc;
                vstate[vc] = VcClosed;
                open_pkt[vc] = null;

                // A failed route counts only for a packet that reached its tail intact
                if (pkt.route_in && !pkt.route.ok) mark_bad(pkt, route_cause(pkt.route.cause));
              end
            end
          end
        endcase
      end
      last_flit[vc] = cyc;
      if (credited) credit(vc);

      // The upstream owes a credit for a flit it sent without one once the flit is credited
      if (rogue && (write || credited)) rogue_credits.push_back(vc);
      if (!rogue && cause == CauseOverrun)
        error($sformatf("testbench: a flit sent with credit on VC %0d finds no slot", vc));
      return write;
    endfunction

    function cause_e route_cause(cause_e cause);
      case (cause)
        CauseUnknownDest, CauseTableUncorr, CauseBadVc, CauseBadTurn: return cause;
        default: return CauseUnknownDest;
      endcase
    endfunction

    function void route_results();
      pkt_c pkt;
      while (route_q.size() != 0 && route_q[0].route_due <= cyc) begin
        pkt = route_q.pop_front();
        pkt.route_in = 1'b1;
        if (pkt.last_written && !pkt.decided) route_in_cyc[pkt.vc] = cyc;
        if (pkt.bad || pkt.decided) continue;
        if (!pkt.route.ok && pkt.last_written) mark_bad(pkt, route_cause(pkt.route.cause));
      end
    endfunction

    function void timeouts();
      for (int v = 0; v < NumVcs; v++) begin
        if (vstate[v] == VcOpen && cfg_prev.open_timeout != 0 &&
            cyc - last_flit[v] >= longint'(cfg_prev.open_timeout)) begin
          mark_bad(open_pkt[v], CauseTruncation);
          vstate[v] = VcDiscard;
          open_pkt[v] = null;
          timed_out_at[v] = cyc;
        end
      end
    endfunction

    // RELEASE AND DISCARD
    function void release_pkt(ibuf_rel_t rel);
      pkt_c      pkt;
      int        vc;
      int        queue_index;
      int_flit_t flit;
      vc  = int'(rel.vc);
      pkt = null;
      for (int i = 0; i < pending[vc].size(); i++) begin
        if (pending[vc][i].last_written && !pending[vc][i].decided) begin
          pkt = pending[vc][i];
          break;
        end
      end
      if (pkt == null) begin
        error($sformatf("release on VC %0d with no closed packet", vc));
        return;
      end
      if (pkt.bad) begin
        error(
            $sformatf(
            "release of packet %0d on VC %0d, which is bad (cause %0d)", pkt.id, vc, int'(pkt.cause)
            ));
        return;
      end
      if (!pkt.route_in) begin
        error($sformatf("release of packet %0d on VC %0d before its route result", pkt.id, vc));
        return;
      end
      if (pkt.last_write_cycle >= cyc) begin
        error($sformatf("release of packet %0d in the cycle of its last write", pkt.id));
      end
      if (rel.desc.out_row != pkt.route.row || rel.desc.out_col != pkt.route.col ||
          rel.desc.out_vc != pkt.route.vc || int'(rel.desc.len) != pkt.flits.size() ||
          rel.desc.arrival != TimeW'(pkt.hdr_cycle)) begin
        error($sformatf(
              "release of packet %0d: descriptor row %0d col %0d vc %0d len %0d arrival %0d, expected %0d %0d %0d %0d %0d",
              pkt.id,
              rel.desc.out_row,
              rel.desc.out_col,
              rel.desc.out_vc,
              rel.desc.len,
              rel.desc.arrival,
              pkt.route.row,
              pkt.route.col,
              pkt.route.vc,
              pkt.flits.size(),
              TimeW'(pkt.hdr_cycle)
              ));
      end
      pkt.decided   = 1'b1;
      pkt.released  = 1'b1;
      pkt.rel_cycle = cyc;
      drop_pending(pkt);
      exp_rx_pkt++;
      released_pkts++;
      released_flits += pkt.flits.size();
      queue_index = int'(pkt.route.vc) * MaxCols + int'(pkt.route.col);
      if (exp_row[queue_index].size() >= 1 && exp_row[queue_index].size() <= 2)
        hit_rel_busy_queue++;
      foreach (pkt.flits[i]) begin
        flit.valid = 1'b1;
        flit.side.out_row = RowW'(pkt.route.row);
        flit.side.out_col = ColW'(pkt.route.col);
        flit.side.out_vc = VcW'(pkt.route.vc);
        flit.side.first = (i == 0);
        flit.side.last = (i == pkt.flits.size() - 1);
        flit.side.len = LenW'(pkt.flits.size());
        flit.side.arrival = TimeW'(pkt.hdr_cycle);
        flit.data = pkt.flits[i];
        exp_row[queue_index].push_back(flit);
        exp_row_vc[queue_index].push_back(vc);
        exp_row_sess[queue_index].push_back(pkt.sess);
        exp_row_pkt[queue_index].push_back(pkt);
      end
    endfunction

    function void match_discards();
      disc_obs_t obs;
      pkt_c      pkt;
      int        keep;
      keep = 0;
      while (disc_wait.size() > keep) begin
        obs = disc_wait[keep];
        pkt = null;
        for (int i = 0; i < pending[obs.vc].size(); i++) begin
          if (pending[obs.vc][i].decided) continue;
          if (obs.open && !pending[obs.vc][i].last_written && pending[obs.vc][i].bad) begin
            pkt = pending[obs.vc][i];
            break;
          end
          if (!obs.open && pending[obs.vc][i].last_written) begin
            if (pending[obs.vc][i].bad) pkt = pending[obs.vc][i];
            break;
          end
        end
        if (pkt != null) begin
          pkt.decided = 1'b1;
          drop_pending(pkt);
          for (int i = 0; i < pkt.flits.size(); i++)
          walk_out.push_back(slot_out_t'{vc: pkt.vc, sess: pkt.sess});
          disc_wait.delete(keep);
        end else if (cyc - obs.cyc > DiscardSlack) begin
          error($sformatf("discard on VC %0d (open %0d) matches no bad packet", obs.vc, obs.open));
          disc_wait.delete(keep);
        end else begin
          keep++;
        end
      end
    endfunction

    // ERROR RECORDS
    function void match_records();
      int keep;
      bit found;
      keep = 0;
      while (rec_wait.size() > keep) begin
        found = 1'b0;
        for (int i = 0; i < rec_exp.size(); i++) begin
          if (rec_exp[i].cause == rec_wait[keep].cause &&
              rec_exp[i].detail == rec_wait[keep].detail) begin
            rec_exp.delete(i);
            found = 1'b1;
            break;
          end
        end
        if (found) begin
          rec_wait.delete(keep);
        end else if (cyc - rec_wait[keep].cyc > RecordSlack) begin
          error($sformatf(
                "ingress error record cause %0d detail 0x%04h (vc %0d dest 0x%04h) matches no counted fault",
                rec_wait[keep].cause,
                rec_wait[keep].detail,
                rec_wait[keep].detail[15:13],
                rec_wait[keep].detail[12:0]
                ));
          rec_wait.delete(keep);
        end else begin
          keep++;
        end
      end
    endfunction

    // ROW BUS
    // A packet is old once the top two bits of the current time are three ahead of those of its
    // stamp at some time between its release and the cycle given, or when it is released
    // already 512 cycles old.
    function bit old_between(pkt_c pkt, int release_age, longint from_cycle, longint to_cycle);
      longint mark;
      if (pkt.rel_cycle - pkt.hdr_cycle >= release_age) return 1'b1;
      mark = (pkt.hdr_cycle >> 8) + 3;
      for (longint k = from_cycle >> 8; k <= (to_cycle >> 8); k++) begin
        if (((k - mark) & 3) == 0 && k >= mark) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void check_row(int_flit_t row);
      int                    queue_index;
      int                    col;
      int                    vc;
      int_flit_t             exp;
      pkt_c                  pkt;
      bit                    old_sure;
      bit                    old_maybe;
      bit                    stamped_old;
      int                    offset;
      logic      [TimeW-1:0] stamp_age;
      col = int'(row.side.out_col);
      vc  = int'(row.side.out_vc);
      if (col >= int'(num_cols)) begin
        error($sformatf("row flit for column %0d", col));
        return;
      end
      queue_index = vc * MaxCols + col;
      if (exp_row[queue_index].size() == 0) begin
        error($sformatf(
              "row flit on queue_index vc %0d col %0d with nothing released there", vc, col));
        return;
      end
      exp = exp_row[queue_index].pop_front();
      pkt = exp_row_pkt[queue_index].pop_front();
      if (row.side.first) begin
        stamp_age     = TimeW'(cyc - longint'(row.side.arrival));
        pkt.row_cycle = cyc;
        pkt.stamp_age = int'(stamp_age);
      end

      // Stamp of an old packet
      old_sure = old_between(pkt, OldAge + OldSlack, pkt.rel_cycle + OldSlack, cyc - OldSlack);
      old_maybe = old_between(pkt, OldAge - OldSlack, pkt.rel_cycle - OldSlack, cyc + OldSlack);
      stamped_old = 1'b0;
      for (offset = OldAge; offset <= OldAge + OldSlack; offset++) begin
        if (row.side.arrival == TimeW'(cyc - offset)) stamped_old = 1'b1;
      end
      if (old_sure && !stamped_old)
        error($sformatf(
              "row flit of packet %0d, %0d cycles after its header, has stamp %0d, expected one 512 to %0d cycles before %0d",
              pkt.id,
              cyc - pkt.hdr_cycle,
              row.side.arrival,
              OldAge + OldSlack,
              TimeW'(cyc)
              ));
      if (stamped_old && row.side.arrival != exp.side.arrival) begin
        if (!old_maybe)
          error($sformatf(
                "row flit of packet %0d has an old stamp %0d after only %0d cycles",
                pkt.id,
                row.side.arrival,
                cyc - pkt.hdr_cycle
                ));
        old_flits++;
        exp.side.arrival = row.side.arrival;
      end
      read_out.push_back(slot_out_t
'{vc: exp_row_vc[queue_index][0], sess: exp_row_sess[queue_index].pop_front()});
      read_flits[exp_row_vc[queue_index].pop_front()]++;
      if (row !== exp) begin
        error($sformatf(
              "row flit vc %0d col %0d: side %p data %h, expected side %p data %h",
              vc,
              col,
              row.side,
              row.data[63:0],
              exp.side,
              exp.data[63:0]
              ));
      end
      row_sent[col][vc]++;
      if (row_sent[col][vc] - row_back[col][vc] > RowDepth)
        error($sformatf("row credit overrun on column %0d VC %0d", col, vc));
    endfunction

    // FREES AND OWED CREDITS
    // A free is matched with the oldest flit of its VC read or walked out. Its slot is residue
    // when it was written before the session of the free.
    function void observe_free(int vc, bit residue, ref free_obs_t frees[$]);
      if (used[vc] == 0) error($sformatf("free on VC %0d with no slot", vc));
      else used[vc]--;
      frees.push_back(free_obs_t'{vc: vc, cyc: cyc, residue: residue,
                                  sess: session ? sessions : -1});
    endfunction

    function void match_frees(ref free_obs_t frees[$], ref slot_out_t outs[$], input string what);
      int keep;
      int found;
      bit residue;
      keep = 0;
      while (frees.size() > keep) begin
        found = -1;
        for (int i = 0; i < outs.size(); i++) begin
          if (outs[i].vc == frees[keep].vc) begin
            found = i;
            break;
          end
        end
        if (found >= 0) begin
          residue = outs[found].sess < frees[keep].sess;
          if (frees[keep].sess >= 0 && frees[keep].sess == sessions) begin
            if (residue) begin
              residue_freed++;
              residue_frees++;
              payable++;
              owed_known = 1'b0;
            end else begin
              freed_sess[frees[keep].vc]++;
              cred_exp[frees[keep].vc]++;
            end
          end
          if (frees[keep].sess >= 0 && frees[keep].residue != residue) begin
            residue_reported_wrong++;
            error($sformatf(
                  "%s free on VC %0d reported residue %0d, expected %0d",
                  what,
                  frees[keep].vc,
                  frees[keep].residue,
                  residue
                  ));
          end
          outs.delete(found);
          frees.delete(keep);
        end else if (cyc - frees[keep].cyc > FreeSlack) begin
          error($sformatf(
                "%s free on VC %0d matches no flit that left the buffer", what, frees[keep].vc));
          frees.delete(keep);
        end else begin
          keep++;
        end
      end
    endfunction

    // Bounds that hold in every cycle, whatever the coalesced returns paid
    function void check_returns(int vc);
      longint due_hi;
      longint owed_lo;
      longint excess;
      due_hi = cred_exp[vc] + frees_unmatched(vc);
      if (cred_ret[vc] > due_hi + owed_due(vc))
        error($sformatf(
              "VC %0d credited %0d, at most %0d due and %0d owed credits payable",
              vc,
              cred_ret[vc],
              due_hi,
              owed_due(
                  vc
              )
              ));
      owed_lo = 0;
      for (int v = 0; v < NumVcs; v++) begin
        excess = cred_ret[v] - cred_exp[v] - frees_unmatched(v);
        if (excess > 0) owed_lo += excess;
      end
      if (owed_lo > payable)
        error($sformatf(
              "%0d owed credits returned, but only %0d slots were free at session start or freed from the residue of %0d",
              owed_lo,
              payable,
              residue_start
              ));
      // An owed credit surely paid on a VC needs every reserve before it in the order paid
      excess = cred_ret[vc] - cred_exp[vc] - frees_unmatched(vc);
      if (vc == 0) excess -= Reserve;
      if (excess > 0) begin
        for (int v = 0; v < ((vc == 0) ? NumVcs : vc); v++) begin
          if (cred_ret[v] < Reserve)
            error($sformatf(
                  "VC %0d was paid an owed credit while VC %0d had %0d returned, short of its reserve",
                  vc,
                  v,
                  cred_ret[v]
                  ));
        end
      end
    endfunction

    function void check_owed_order();
      for (int v = 0; v < NumVcs; v++) begin
        if (owed_paid[v] != owed_due(v))
          error($sformatf(
                "VC %0d was paid %0d owed credits, %0d expected from %0d payable",
                v,
                owed_paid[v],
                owed_due(
                    v
                ),
                payable
                ));
      end
    endfunction

    // ONE CYCLE
    function void step(sample_t s);
      bit                    write;
      bit                    req;
      bit                    avail;
      link_flit_t            f;
      logic       [HdrW-1:0] hdr;
      cyc = s.cyc;

      // Session
      if (!link_prev) seen_low = 1'b1;
      if (session && (!link_prev || cfg_prev.port_reset)) begin
        if (!cfg_prev.port_reset) ready_fall_by = cyc + 2;
        end_session();
      end
      if (!s.ready) ready_fall_by = -1;
      if (ready_fall_by >= 0 && cyc >= ready_fall_by) begin
        error("ready_o still high two cycles after the session ended");
        ready_fall_by = -1;
      end

      // Frees
      if (s.free_read.valid) begin
        frees_read[s.free_read.vc]++;
        observe_free(int'(s.free_read.vc), s.free_residue[0], read_frees);
      end
      if (s.free_walk.valid) begin
        frees_walk[s.free_walk.vc]++;
        observe_free(int'(s.free_walk.vc), s.free_residue[1], walk_frees);
      end
      if (s.free_read.valid && s.free_walk.valid) hit_two_frees++;
      if ((s.free_read.valid || s.free_walk.valid) && s.wr.valid) hit_free_alloc++;

      // Flit in the rx register
      write = 1'b0;
      req = 1'b0;
      avail = 1'b0;
      f = flit_prev;

      // A route result is taken before the flit checked in the same cycle
      trunc_vc = -1;
      route_results();
      if (f.valid && session) begin
        if (cyc - session_start <= 2) error("testbench: flit too close to the session start");
        write = check_flit(f, rogue_prev, req);
      end
      timeouts();

      // Write to the buffer
      if (s.wr.valid) begin
        if (!write) begin
          error($sformatf("unexpected write on VC %0d", s.wr.vc));
        end else if (s.wr.vc != f.vc || s.wr.first != f.first || s.wr.last != f.last ||
                     s.wr.data != f.data) begin
          error($sformatf(
                "write vc %0d first %0d last %0d data %h, expected vc %0d %0d %0d %h",
                s.wr.vc,
                s.wr.first,
                s.wr.last,
                s.wr.data[63:0],
                f.vc,
                f.first,
                f.last,
                f.data[63:0]
                ));
        end
      end else if (write) begin
        error($sformatf("missing write on VC %0d (first %0d last %0d)", f.vc, f.first, f.last));
      end

      // Route request
      hdr = f.data[HdrW-1:0];
      if (s.req.valid != req) begin
        error($sformatf("route request %0d, expected %0d", s.req.valid, req));
      end else if (req && (s.req.in_vc != f.vc || s.req.hdr != hdr)) begin
        error(
            $sformatf(
            "route request vc %0d hdr %h, expected vc %0d hdr %h", s.req.in_vc, s.req.hdr, f.vc, hdr
            ));
      end

      // Decisions
      if (s.rel.valid && s.disc.valid) hit_rel_disc++;
      if (s.rel.valid && int'(s.rel.vc) == trunc_vc) hit_trunc_rel++;
      if (s.rel.valid) release_pkt(s.rel);
      if (s.disc.valid)
        disc_wait.push_back(disc_obs_t'{vc: int'(s.disc.vc), open: s.disc.open, cyc: cyc});
      match_discards();

      // Row bus and row credits
      if (s.row.valid) check_row(s.row);
      match_frees(read_frees, read_out, "read");
      match_frees(walk_frees, walk_out, "walker");
      for (int c = 0; c < MaxCols; c++) begin
        if (s.row_credit[c].valid) row_back[c][s.row_credit[c].vc]++;
      end

      // Credits to the upstream
      if (s.credit.valid) begin
        if (s.credit.count == 0) error("credit return with count 0");
        if (session || cyc <= session_end + SessionSlack) begin
          cred_ret[s.credit.vc] += s.credit.count;
          check_returns(int'(s.credit.vc));
        end else begin
          error($sformatf("credit on VC %0d outside a session", s.credit.vc));
        end
      end

      // Events
      for (int n = 1; n < NumCauses; n++) begin
        obs_count[n] += longint'(s.ev_ingress.cause[n]) + longint'(s.ev_inbuf.cause[n]);
        if (s.ev_ingress.cause[n] != 0 && n > int'(CauseBadTurn))
          error($sformatf("ingress drives cause %0d", n));
        if (s.ev_inbuf.cause[n] != 0 && n < int'(CauseDoubleAlloc))
          error($sformatf("input buffer drives cause %0d", n));
      end
      if (s.ev_ingress.cause[0] != 0 || s.ev_inbuf.cause[0] != 0) error("event on cause 0");
      obs_rx_pkt += s.ev_ingress.rx_pkt + s.ev_inbuf.rx_pkt;
      obs_rx_flit += s.ev_ingress.rx_flit + s.ev_inbuf.rx_flit;
      if (s.err_ingress.valid &&
          (s.err_ingress.cause == CauseNone || s.err_ingress.cause > CauseBadTurn))
        error($sformatf("ingress error record with cause %0d", s.err_ingress.cause));
      begin
        int counted;
        counted = 0;
        for (int n = 1; n <= int'(CauseBadTurn); n++) counted += int'(s.ev_ingress.cause[n]);
        if (counted >= 2) hit_multi_count++;
      end
      if (s.err_ingress.valid) begin
        records_seen++;
        if (check_records)
          rec_wait.push_back(rec_obs_t
'{cause: s.err_ingress.cause, detail: s.err_ingress.detail, cyc: cyc});
      end
      if (check_records) match_records();
      if (s.err_inbuf.valid && s.err_inbuf.cause == CauseLeak) inbuf_leak_records++;
      if (s.err_inbuf.valid && !(leak_allowed && s.err_inbuf.cause == CauseLeak))
        error(
            $sformatf(
            "input buffer error record cause %0d detail %0d", s.err_inbuf.cause, s.err_inbuf.detail
            ));

      // Ready and session. Neither the slots held nor the packets awaiting a decision hold
      // ready_o low, after a link-down or a port reset alike.
      if (s.ready && !ready_prev && !session) begin
        if (!((!cfg_prev.port_reset && !tx_busy_prev) || (!cfg_prev2.port_reset && !tx_busy_prev2)))
          error("ready rose with port reset or a tx discard");
      end
      if (!session && !s.ready && !cfg_prev.port_reset && !tx_busy_prev) ready_wait++;
      else ready_wait = 0;
      if (ready_wait == ReadyBound + 1)
        error($sformatf(
              "ready_o still low %0d cycles after nothing held it low (%0d slots held)",
              ReadyBound,
              total_used()
              ));
      if (session && !s.ready && !cfg_prev.port_reset && link_prev && cyc > session_start + 2)
        error("ready fell during a session");
      if (cyc > session_start + 2 && cyc > session_end + 2 && s.rx_session != session)
        error($sformatf("rx_session %0d, expected %0d", s.rx_session, session));

      // Session start seen this cycle takes effect for the next flit
      if (!session && link_prev && s.ready && seen_low && !cfg_prev.port_reset) start_session();

      // Owed credits paid, known once everything due has come back
      if (session && !owed_known && settled()) begin
        owed_known = 1'b1;
        for (int v = 0; v < NumVcs; v++) owed_paid[v] = cred_ret[v] - cred_exp[v];
        check_owed_order();
      end

      // Shift
      flit_prev = s.flit;
      rogue_prev = s.rogue;
      link_prev = s.link_up;
      cfg_prev2 = cfg_prev;
      cfg_prev = s.cfg;
      tx_busy_prev2 = tx_busy_prev;
      tx_busy_prev = s.tx_busy;
      ready_prev = s.ready;
      last = s;
    endfunction

    // CHECKS CALLED BY THE TESTS
    // Nothing of the model is waiting for the design. Columns whose row credits the testbench
    // holds back may keep flits in the buffer once their eight credits are used.
    function string busy_reason(bit [MaxCols-1:0] blocked);
      int col;
      int vc;
      for (int v = 0; v < NumVcs; v++) begin
        for (int i = 0; i < pending[v].size(); i++) begin
          if (pending[v][i].last_written || pending[v][i].bad)
            return $sformatf("packet %0d on VC %0d undecided", pending[v][i].id, v);
        end
      end
      if (route_q.size() != 0) return "route result outstanding";
      if (disc_wait.size() != 0) return "discard unmatched";
      for (int q = 0; q < NumQueues; q++) begin
        col = q % MaxCols;
        vc  = q / MaxCols;
        if (exp_row[q].size() != 0 &&
            (!blocked[col] || row_sent[col][vc] - row_back[col][vc] < RowDepth))
          return $sformatf(
              "%0d flits not yet on the row bus for vc %0d col %0d", exp_row[q].size(), vc, col
          );
      end
      if (last.occupancy != total_used())
        return $sformatf("occupancy %0d, model %0d", last.occupancy, total_used());
      if (last.free_count != Slots - total_used())
        return $sformatf("free count %0d, model %0d", last.free_count, Slots - total_used());
      if (read_frees.size() != 0 || walk_frees.size() != 0) return "frees not yet matched";
      if (session) begin
        if (!settled()) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (cred_ret[v] < cred_exp[v])
              return $sformatf("VC %0d credited %0d of %0d", v, cred_ret[v], cred_exp[v]);
          end
          return $sformatf(
              "owed credits not all paid (%0d payable of %0d owed, residue %0d)",
              payable,
              Slots,
              residue_left()
          );
        end
        if (last.residue_count != residue_left())
          return $sformatf("residue count %0d, model %0d", last.residue_count, residue_left());
      end
      return "";
    endfunction

    function void check_counts(string where);
      for (int n = 1; n < NumCauses; n++) begin
        if (n == int'(CauseLeak) && leak_allowed) continue;
        if (obs_count[n] != exp_count[n])
          error($sformatf(
                "%s: cause %0d counted %0d, expected %0d", where, n, obs_count[n], exp_count[n]));
      end
      if (obs_rx_pkt != exp_rx_pkt)
        error($sformatf("%s: rx_pkt %0d, expected %0d", where, obs_rx_pkt, exp_rx_pkt));
      if (obs_rx_flit != exp_rx_flit)
        error($sformatf("%s: rx_flit %0d, expected %0d", where, obs_rx_flit, exp_rx_flit));
      if (check_records && rec_wait.size() != 0)
        error($sformatf("%s: %0d error records match no counted fault", where, rec_wait.size()));
      if (check_records && rec_exp.size() != 0)
        error($sformatf(
              "%s: %0d counted faults without an error record, the first cause %0d detail 0x%04h",
              where,
              rec_exp.size(),
              rec_exp[0].cause,
              rec_exp[0].detail
              ));
    endfunction

    function void check_drained(string where);
      if (total_used() != 0) error($sformatf("%s: model holds %0d slots", where, total_used()));
      if (last.occupancy != 0) error($sformatf("%s: occupancy %0d", where, last.occupancy));
      if (last.free_count != Slots) error($sformatf("%s: free count %0d", where, last.free_count));
      if (!last.empty) error($sformatf("%s: buffer not empty", where));
      for (int v = 0; v < NumVcs; v++) walk_exp[v] = 0;
      foreach (all_pkts[i]) begin
        if (all_pkts[i].decided && !all_pkts[i].released)
          walk_exp[all_pkts[i].vc] += all_pkts[i].flits.size();
      end
      for (int v = 0; v < NumVcs; v++) begin
        if (frees_read[v] != read_flits[v])
          error($sformatf(
                "%s: VC %0d read frees %0d, flits read %0d", where, v, frees_read[v], read_flits[v]
                ));
        if (frees_walk[v] != walk_exp[v])
          error($sformatf(
                "%s: VC %0d walker frees %0d, discarded slots %0d",
                where,
                v,
                frees_walk[v],
                walk_exp[v]
                ));
        if (session && !settled())
          error($sformatf("%s: VC %0d credited %0d, %0d due", where, v, cred_ret[v], cred_exp[v]));
      end
      foreach (all_pkts[i]) begin
        if (!all_pkts[i].decided && (all_pkts[i].last_written || all_pkts[i].bad))
          error($sformatf(
                "%s: packet %0d on VC %0d never decided", where, all_pkts[i].id, all_pkts[i].vc));
      end
    endfunction

    function int count_of(cause_e cause);
      return int'(exp_count[cause]);
    endfunction
  endclass

endpackage
