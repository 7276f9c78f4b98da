// Transaction-level reference model of the router for the testbench.
package okr_tlm_pkg;

  import okr_pkg::*;

  // REPORTING
  int unsigned dv_errors = 0;
  string dv_first_error = "";

  function automatic void dv_error(string msg);
    if (dv_errors == 0) dv_first_error = msg;
    dv_errors++;
    if (dv_errors <= 25) $display("[%0t] ERROR %s", $time, msg);
  endfunction

  // String literals in a conditional operator are padded to one width, so pick them here.
  function automatic string choose(bit condition, string when_true, string when_false);
    if (condition) return when_true;
    return when_false;
  endfunction

  // RANDOM NUMBERS
  // Splitmix64 keeps every stream reproducible from the seed alone and off randomize().
  function automatic bit [63:0] mix64(bit [63:0] value);
    bit [63:0] x;
    x = value;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    x = x ^ (x >> 31);
    return x;
  endfunction

  class okr_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = mix64(seed ^ 64'h6A09E667F3BCC908);
    endfunction

    function bit [63:0] next64();
      state += 64'h9E3779B97F4A7C15;
      return mix64(state);
    endfunction

    function int unsigned below(int unsigned limit);
      bit [63:0] value;
      if (limit == 0) return 0;
      value = next64() % 64'(limit);
      return int'(value[31:0]);
    endfunction

    function int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // HEADER CHECK
  // Byte-at-a-time CRC-8 (0x07, init 0, MSB first, no reflection), kept apart from the design's
  // bit-serial function so that a shared mistake cannot hide.
  function automatic bit [7:0] crc8_step(bit [7:0] index);
    bit [7:0] remainder;
    remainder = index;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      remainder = remainder[7] ? ((remainder << 1) ^ 8'h07) : (remainder << 1);
    end
    return remainder;
  endfunction

  function automatic bit [7:0] crc8_bytes(bit [7:0] bytes[$]);
    bit [7:0] crc;
    crc = 8'h00;
    foreach (bytes[i]) crc = crc8_step(crc ^ bytes[i]);
    return crc;
  endfunction

  function automatic bit [7:0] header_check(bit [23:0] fields);
    bit [7:0] bytes[$];
    bytes = '{fields[23:16], fields[15:8], fields[7:0]};
    return crc8_bytes(bytes);
  endfunction

  // Catalogue value of CRC-8 over "123456789" with this polynomial is 0xF4.
  function automatic bit crc8_self_test();
    bit [7:0] bytes[$];
    bytes = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    return crc8_bytes(bytes) == 8'hF4;
  endfunction

  function automatic pkt_hdr_t make_header(bit [DestW-1:0] dest, bit mclass, bit [1:0] tclass,
                                           bit ordered);
    pkt_hdr_t hdr;
    hdr.dest = dest;
    hdr.mclass = mclass;
    hdr.tclass = tclass;
    hdr.ordered = ordered;
    hdr.check = header_check(hdr[HdrFieldsW-1:0]);
    return hdr;
  endfunction

  // PREDICTION TYPES
  typedef enum int {
    FateDeliver,
    FateDrop,
    FateUnknown   // the model cannot name one fate (unwritten entry, mixed candidates)
  } fate_e;

  typedef enum int {
    FaultNone,
    FaultHdrCheck,
    FaultPoison,
    FaultOverlength,
    FaultTruncation,
    FaultBadVc,
    FaultDestRange,
    FaultFraming,
    FaultUnknownDest,
    FaultBadTurn,
    FaultRouteVc,
    FaultOverrun
  } fault_e;

  typedef struct {
    fate_e                    fate;
    cause_e                   cause;
    bit [MaxPorts*NumVcs-1:0] legal;  // bit port * NumVcs + vc
  } okr_pred_t;

  function automatic okr_pred_t pred_drop(cause_e cause);
    okr_pred_t pred;
    pred.fate  = FateDrop;
    pred.cause = cause;
    pred.legal = '0;
    return pred;
  endfunction

  function automatic okr_pred_t pred_unknown();
    okr_pred_t pred;
    pred.fate  = FateUnknown;
    pred.cause = CauseNone;
    pred.legal = '0;
    return pred;
  endfunction

  function automatic string fate_name(okr_pred_t pred);
    if (pred.fate == FateDeliver) return "deliver";
    if (pred.fate == FateDrop) return $sformatf("drop(%s)", pred.cause.name());
    return "unknown";
  endfunction

  function automatic bit [EntryW-1:0] table_entry(bit valid, bit second, int unsigned cand1,
                                                  int unsigned cand0);
    return {valid, second, 6'(cand1), 6'(cand0)};
  endfunction

  // ROUTER CONFIGURATION
  class okr_router_cfg;
    build_e build;
    int unsigned rows;
    int unsigned cols;
    int unsigned ports;
    port_role_e role[MaxPorts];
    bit [NumVcs-1:0] legal_vcs[MaxPorts];
    bit [DestW-1:0] dest_limit[MaxPorts];
    int unsigned ds_reserve[MaxPorts];
    int unsigned ds_shared[MaxPorts];
    int unsigned wdog_timeout[MaxPorts];
    bit adaptive_en;
    int unsigned term_bits;
    int unsigned switch_bits;
    int unsigned clos_level;
    bit [9:0] my_group;
    bit [5:0] my_switch;
    bit [EntryW-1:0] group_table[GroupEntries];
    bit group_written[GroupEntries];
    bit [EntryW-1:0] switch_table[SwitchEntries];
    bit switch_written[SwitchEntries];
    bit [EntryW-1:0] term_table[TermEntries];
    bit term_written[TermEntries];
    bit [DestW-1:0] dest_pool[$];  // destinations whose entries are written

    function new(build_e build_value, int unsigned num_rows, int unsigned num_cols);
      build = build_value;
      rows  = num_rows;
      cols  = num_cols;
      ports = num_rows * num_cols;
      for (int p = 0; p < MaxPorts; p++) begin
        role[p] = RoleTerminal;
        legal_vcs[p] = 8'hFF;
        dest_limit[p] = 20'hFFFFF;
        ds_reserve[p] = VcReserve;
        ds_shared[p] = SharedSlots;
        wdog_timeout[p] = 16'h0400;
      end
      adaptive_en = 1'b1;
      term_bits = 0;
      switch_bits = 0;
      clos_level = 0;
      my_group = '0;
      my_switch = '0;
      foreach (group_written[i]) group_written[i] = 1'b0;
      foreach (switch_written[i]) switch_written[i] = 1'b0;
      foreach (term_written[i]) term_written[i] = 1'b0;
    endfunction

    function string name();
      return $sformatf("%s%0dx%0d", choose(build == BuildClos, "clos", "df"), rows, cols);
    endfunction

    function bit [DestW-1:0] make_dest(int unsigned group, int unsigned switch_index,
                                       int unsigned terminal);
      bit [31:0] value;
      value = (32'(group) << (term_bits + switch_bits)) | (32'(switch_index) << term_bits)
              | 32'(terminal);
      return value[DestW-1:0];
    endfunction

    function int unsigned dest_group(bit [DestW-1:0] dest);
      return (int'(dest) >> (term_bits + switch_bits)) & 32'h3FF;
    endfunction

    function int unsigned dest_switch(bit [DestW-1:0] dest);
      return (int'(dest) >> term_bits) & ((1 << switch_bits) - 1);
    endfunction

    function int unsigned dest_term(bit [DestW-1:0] dest);
      return int'(dest) & ((1 << term_bits) - 1);
    endfunction

    // Uniform setup: every port a terminal (down) port, terminal index t reaches port t.
    function void setup_uniform(okr_rng rng);
      term_bits = 6;
      switch_bits = 4;
      my_group = 10'(rng.below(1024));
      my_switch = 6'(rng.below(16));
      clos_level = 0;
      adaptive_en = 1'b1;
      for (int p = 0; p < MaxPorts; p++) role[p] = RoleTerminal;
      for (int t = 0; t < TermEntries; t++) begin
        term_table[t]   = table_entry(1'b1, 1'b0, 0, t % ports);
        term_written[t] = 1'b1;
      end
      dest_pool.delete();
      for (int p = 0; p < ports; p++) dest_pool.push_back(dest_for_port(p));
    endfunction

    function bit [DestW-1:0] dest_for_port(int unsigned port);
      return make_dest(my_group, my_switch, port);
    endfunction

    // Random setup: mixed roles, all three tables, two-candidate entries and invalid entries.
    function void setup_random(okr_rng rng);
      int unsigned groups_written;
      int unsigned count_role[4];
      term_bits = rng.range(4, 7);
      switch_bits = rng.range(2, (10 - term_bits) > 4 ? 4 : (10 - term_bits));
      my_group = 10'(rng.below(1024));
      my_switch = 6'(rng.below(1 << switch_bits));
      clos_level = rng.below(3);
      adaptive_en = rng.chance(50);

      // Roles
      do begin
        foreach (count_role[i]) count_role[i] = 0;
        for (int p = 0; p < MaxPorts; p++) begin
          if (p >= ports) role[p] = RoleTerminal;
          else if (build == BuildClos) role[p] = rng.chance(35) ? RoleUp : RoleDown;
          else begin
            int unsigned pick;
            pick = rng.below(4);
            case (pick)
              0, 1: role[p] = RoleTerminal;
              2: role[p] = RoleLocal;
              default: role[p] = RoleGlobal;
            endcase
          end
          if (p < ports) count_role[role[p]]++;
        end
      end while ((build == BuildClos && (count_role[RoleUp] == 0 || count_role[RoleDown] == 0)) ||
                 (build == BuildDragonfly && ports >= 4 &&
                  (count_role[RoleTerminal] == 0 || count_role[RoleLocal] == 0 ||
                   count_role[RoleGlobal] == 0)));

      // Tables
      for (int i = 0; i < TermEntries; i++) begin
        term_table[i]   = random_entry(rng);
        term_written[i] = 1'b1;
      end
      for (int i = 0; i < SwitchEntries; i++) begin
        switch_table[i]   = random_entry(rng);
        switch_written[i] = 1'b1;
      end
      group_table[my_group] = random_entry(rng);
      group_written[my_group] = 1'b1;
      groups_written = 0;
      while (groups_written < 16) begin
        int unsigned group;
        group = rng.below(
            1 << ((20 - term_bits - switch_bits) > 10 ? 10 : (20 - term_bits - switch_bits)));
        if (!group_written[group]) begin
          group_table[group]   = random_entry(rng);
          group_written[group] = 1'b1;
          groups_written++;
        end
      end

      // Destination pool
      dest_pool.delete();
      for (int t = 0; t < (1 << term_bits); t++) begin
        dest_pool.push_back(make_dest(my_group, my_switch, t));
      end
      for (int s = 0; s < (1 << switch_bits); s++) begin
        if (s != my_switch) dest_pool.push_back(make_dest(my_group, s, rng.below(1 << term_bits)));
      end
      for (int g = 0; g < GroupEntries; g++) begin
        if (group_written[g] && g != my_group) begin
          dest_pool.push_back(make_dest(g, rng.below(1 << switch_bits), rng.below(1 << term_bits)));
        end
      end
    endfunction

    // Terminal entries that make every route fault reachable: an invalid entry, and single
    // candidates that a local (Clos: up) input cannot turn to or a global input cannot climb to.
    function void force_fault_entries(okr_rng rng);
      int unsigned picks [$];
      int unsigned index;
      if (build == BuildClos) clos_level = 0;
      index = rng.below(8);
      term_table[index] = table_entry(1'b0, 1'b0, 0, 0);
      for (int p = 0; p < ports; p++) begin
        if (role[p] == (build == BuildClos ? RoleUp : RoleLocal)) picks.push_back(p);
      end
      if (picks.size() != 0) begin
        term_table[8+rng.below(4)] = table_entry(1'b1, 1'b0, 0, picks[rng.below(picks.size())]);
      end
      picks.delete();
      for (int p = 0; p < ports; p++) if (role[p] == RoleGlobal) picks.push_back(p);
      if (build == BuildDragonfly && picks.size() != 0) begin
        term_table[12+rng.below(4)] = table_entry(1'b1, 1'b0, 0, picks[rng.below(picks.size())]);
      end
      for (int p = 0; p < ports; p++) legal_vcs[p] = 8'h7F;
      dest_limit_all();
    endfunction

    // New tables for a commit: every candidate moves to a port of the same role, so every
    // packet keeps its fate and only its output may change.
    function void remap_tables(okr_rng rng);
      for (int i = 0; i < GroupEntries; i++) begin
        if (group_written[i]) group_table[i] = remap_entry(group_table[i], rng);
      end
      for (int i = 0; i < SwitchEntries; i++) begin
        if (switch_written[i]) switch_table[i] = remap_entry(switch_table[i], rng);
      end
      for (int i = 0; i < TermEntries; i++) begin
        if (term_written[i]) term_table[i] = remap_entry(term_table[i], rng);
      end
    endfunction

    function void take_tables(okr_router_cfg source);
      group_table = source.group_table;
      switch_table = source.switch_table;
      term_table = source.term_table;
    endfunction

    function bit [EntryW-1:0] remap_entry(bit [EntryW-1:0] entry, okr_rng rng);
      int unsigned cand0;
      int unsigned cand1;
      cand0 = entry[5:0];
      cand1 = entry[11:6];
      if (cand0 < ports) cand0 = same_role_port(cand0, rng);
      if (cand1 < ports) cand1 = same_role_port(cand1, rng);
      return table_entry(entry[13], entry[12], cand1, cand0);
    endfunction

    function int unsigned same_role_port(int unsigned port, okr_rng rng);
      int unsigned peers[$];
      for (int p = 0; p < ports; p++) if (role[p] == role[port]) peers.push_back(p);
      return peers[rng.below(peers.size())];
    endfunction

    // Every pool destination stays in range, so anything above the limit is a range fault.
    function void dest_limit_all();
      bit [DestW-1:0] highest;
      highest = '0;
      foreach (dest_pool[i]) if (dest_pool[i] > highest) highest = dest_pool[i];
      for (int p = 0; p < ports; p++) dest_limit[p] = highest;
    endfunction

    function bit [EntryW-1:0] random_entry(okr_rng rng);
      bit valid;
      bit second;
      valid  = !rng.chance(10);
      second = rng.chance(30);
      return table_entry(valid, second, rng.below(ports), rng.below(ports));
    endfunction

    // INGRESS CHECKS
    function bit in_vc_legal(int unsigned in_port, int unsigned vc);
      int unsigned level;
      if (!legal_vcs[in_port][vc]) return 1'b0;
      if (build == BuildClos) return 1'b1;
      level = vc & 3;
      case (role[in_port])
        RoleTerminal: return level == 0;
        RoleLocal: return level <= 2;
        RoleGlobal: return level <= 1;
        default: return 1'b0;
      endcase
    endfunction

    function okr_pred_t predict(int unsigned in_port, int unsigned in_vc, pkt_hdr_t hdr);
      if (hdr.check != header_check(hdr[HdrFieldsW-1:0])) return pred_drop(CauseHdrCheck);
      if (!in_vc_legal(in_port, in_vc)) return pred_drop(CauseBadVc);
      if (hdr.dest > dest_limit[in_port]) return pred_drop(CauseDestRange);
      return predict_route(in_port, in_vc, hdr);
    endfunction

    // ROUTE
    // Returns 0 when the entry was never written, so its contents are unknown.
    function bit table_candidates(table_e table_sel, int unsigned index, ref int cands[$],
                                  ref bit valid);
      bit [EntryW-1:0] entry;
      case (table_sel)
        TableGroup: begin
          if (!group_written[index]) return 1'b0;
          entry = group_table[index];
        end
        TableSwitch: begin
          if (!switch_written[index&63]) return 1'b0;
          entry = switch_table[index&63];
        end
        default: begin
          if (!term_written[index&63]) return 1'b0;
          entry = term_table[index&63];
        end
      endcase
      valid = entry[13];
      if (valid) begin
        cands.push_back(int'(entry[5:0]));
        if (entry[12]) cands.push_back(int'(entry[11:6]));
      end
      return 1'b1;
    endfunction

    function okr_pred_t candidate_outcome(int unsigned in_port, int unsigned in_vc, pkt_hdr_t hdr,
                                          int unsigned out_port);
      okr_pred_t   pred;
      int unsigned level;
      int unsigned out_vc;
      if (out_port >= ports) return pred_drop(CauseUnknownDest);
      if (build == BuildClos) begin
        if (role[in_port] inside {RoleLocal, RoleGlobal} || role[out_port] inside {RoleLocal, RoleGlobal})
          return pred_unknown();
        if (role[in_port] == RoleUp && role[out_port] == RoleUp) return pred_drop(CauseBadTurn);
        out_vc = {hdr.tclass, hdr.mclass};
      end else begin
        if (role[in_port] == RoleUp || role[out_port] == RoleUp) return pred_unknown();
        if (role[in_port] == RoleLocal && role[out_port] == RoleLocal)
          return pred_drop(CauseBadTurn);
        level = (in_vc & 3) + (role[in_port] == RoleGlobal ? 1 : 0);
        case (role[out_port])
          RoleLocal: if (level > 2) return pred_drop(CauseBadVc);
          RoleGlobal: if (level > 1) return pred_drop(CauseBadVc);
          default: level = 0;
        endcase
        out_vc = {hdr.mclass, 2'(level)};
      end
      pred.fate = FateDeliver;
      pred.cause = CauseNone;
      pred.legal = '0;
      pred.legal[out_port*NumVcs+out_vc] = 1'b1;
      return pred;
    endfunction

    function okr_pred_t predict_route(int unsigned in_port, int unsigned in_vc, pkt_hdr_t hdr);
      int unsigned group;
      int unsigned switch_index;
      int unsigned terminal;
      int cands[$];
      bit valid;
      bit known;
      okr_pred_t result;
      group = dest_group(hdr.dest);
      switch_index = dest_switch(hdr.dest);
      terminal = dest_term(hdr.dest);
      valid = 1'b1;

      if (build == BuildDragonfly) begin
        if (group != my_group) known = table_candidates(TableGroup, group, cands, valid);
        else if (switch_index != my_switch)
          known = table_candidates(TableSwitch, switch_index, cands, valid);
        else known = table_candidates(TableTerm, terminal, cands, valid);
        if (!known) return pred_unknown();
        if (!valid) return pred_drop(CauseUnknownDest);
        // Valiant candidates, for adaptive packets from a terminal port to another group. The
        // minimal port may be either table candidate, and one beyond the array is a discard.
        if (!hdr.ordered && adaptive_en && role[in_port] == RoleTerminal && group != my_group) begin
          int minimal[$];
          minimal = cands;
          foreach (minimal[i]) begin
            if (minimal[i] >= int'(ports)) continue;
            for (int p = 0; p < ports; p++) begin
              if (role[p] == RoleGlobal && p != minimal[i]) cands.push_back(p);
            end
          end
        end
      end else begin
        bit below;
        case (clos_level)
          0: below = (group == my_group) && (switch_index == my_switch);
          1: below = (group == my_group);
          2: below = 1'b1;
          default: return pred_unknown();
        endcase
        if (below) begin
          case (clos_level)
            0: known = table_candidates(TableTerm, terminal, cands, valid);
            1: known = table_candidates(TableSwitch, switch_index, cands, valid);
            default: known = table_candidates(TableGroup, group, cands, valid);
          endcase
          if (!known) return pred_unknown();
          if (!valid) return pred_drop(CauseUnknownDest);
        end else begin
          for (int p = 0; p < ports; p++) if (role[p] == RoleUp) cands.push_back(p);
          if (cands.size() == 0) return pred_drop(CauseUnknownDest);
        end
      end

      // Every candidate must agree on the fate, or the model cannot tell
      foreach (cands[i]) begin
        okr_pred_t outcome;
        outcome = candidate_outcome(in_port, in_vc, hdr, cands[i]);
        if (outcome.fate == FateUnknown) return pred_unknown();
        if (i == 0) result = outcome;
        else if (outcome.fate != result.fate) return pred_unknown();
        else if (outcome.fate == FateDrop && outcome.cause != result.cause) return pred_unknown();
        else result.legal |= outcome.legal;
      end
      return result;
    endfunction
  endclass

  // PACKET
  bit [31:0] dv_salt = 32'h0;

  class okr_packet;
    int unsigned           id;
    int unsigned           in_port;
    int unsigned           in_vc;
    pkt_hdr_t              hdr;
    int unsigned           len;  // flits of the packet as built
    int unsigned           nflits;  // flits put on the link, which faults change
    fault_e                fault;
    int unsigned           fault_pos;
    bit              [7:0] check_flip;
    okr_pred_t             pred;
    int unsigned           seq;  // order within (input port, input VC)
    longint unsigned       hdr_cycle;
    longint unsigned       tail_cycle;  // tail seen by the router's rx
    longint unsigned       out_cycle;  // header at the tx pins
    bit                    sent;
    bit                    may_drain;  // its only output is stuck, so the watchdog may discard it
    bit                    started;
    bit                    done;
    bit                    cut;  // cut at the tx by a link-down
    int unsigned           out_port;
    int unsigned           out_vc;
    bit                    ignore_credits;  // sent whatever the credit state, as a bad neighbor
    int unsigned           uncredited;  // flits that find no slot and are never credited
    int unsigned           rx_lost;  // flits lost inside the link before the rx
    int                    rx_seen;  // flits that reached the rx, once settled while still sent
    bit                    hdr_lost;  // its header was lost inside the link before the rx
    bit                    hdr_lost_discard;  // and the rx was discarding on its VC then
    bit                    tx_lost;  // a flit lost inside the link after the tx sent it

    function new(int unsigned id_value);
      id = id_value;
      fault = FaultNone;
      fault_pos = 0;
      check_flip = '0;
      sent = 1'b0;
      may_drain = 1'b0;
      started = 1'b0;
      done = 1'b0;
      cut = 1'b0;
      ignore_credits = 1'b0;
      uncredited = 0;
      rx_lost = 0;
      rx_seen = -1;
      hdr_lost = 1'b0;
      hdr_lost_discard = 1'b0;
      tx_lost = 1'b0;
      tail_cycle = 0;
      out_cycle = 0;
    endfunction

    // Flits counted in RX_FLITS. nflits drives the link model, so a packet settled while its
    // upstream still sends it keeps the count apart.
    function int unsigned rx_flits();
      return (rx_seen >= 0) ? rx_seen : nflits;
    endfunction

    function pkt_hdr_t wire_header();
      pkt_hdr_t value;
      value = hdr;
      if (fault == FaultHdrCheck) value.check ^= check_flip;
      return value;
    endfunction

    function bit [FlitW-1:0] payload(int unsigned index);
      bit [FlitW-1:0] data;
      for (int w = 0; w < FlitW / 64; w++) begin
        data[64*w+:64] = mix64({id, 8'(index), 8'(w), dv_salt[15:0]});
      end
      if (index == 0) begin
        data[31:0]  = wire_header();
        data[63:32] = id;
      end else begin
        data[31:0]  = id;
        data[39:32] = 8'(index);
      end
      return data;
    endfunction

    function link_flit_t wire_flit(int unsigned index);
      link_flit_t flit;
      flit.valid = 1'b1;
      flit.vc = 3'(in_vc);
      flit.first = (index == 0) && (fault != FaultFraming);
      flit.last = (index == nflits - 1) && (fault != FaultTruncation);
      flit.poison = (fault == FaultPoison) && (index == fault_pos);
      flit.data = payload(index);
      return flit;
    endfunction

    function string describe();
      return $sformatf(
          "pkt %0d in %0d vc %0d dest 0x%05h mc %0d tc %0d ord %0d len %0d fault %s pred %s",
          id,
          in_port,
          in_vc,
          hdr.dest,
          hdr.mclass,
          hdr.tclass,
          hdr.ordered,
          len,
          fault.name(),
          fate_name(
              pred
          )
      );
    endfunction
  endclass

  // OWED CREDITS
  // A session starts with the rx owing every credit of its buffer. It pays them in this order
  // of steps: VC 0's reserve, the reserves of VCs 1 to 7, then VC 0's shared pool.
  function automatic void owed_order(output int unsigned vcs[$], output int unsigned amounts[$]);
    vcs.delete();
    amounts.delete();
    for (int v = 0; v < NumVcs; v++) begin
      vcs.push_back(v);
      amounts.push_back(VcReserve);
    end
    vcs.push_back(0);
    amounts.push_back(SharedSlots);
  endfunction

  // Credits still owed on each VC while a residue holds back the last of the order
  function automatic void owed_held_back(int residue, output int held[NumVcs]);
    int unsigned vcs[$];
    int unsigned amounts[$];
    int paid;
    owed_order(vcs, amounts);
    foreach (held[v]) held[v] = 0;
    paid = int'(IbufSlots) - residue;
    foreach (vcs[i]) begin
      int pay;
      pay = paid < int'(amounts[i]) ? paid : int'(amounts[i]);
      if (pay < 0) pay = 0;
      held[vcs[i]] += int'(amounts[i]) - pay;
      paid -= pay;
    end
  endfunction

  // EXPECTED COUNTERS
  class okr_expect;
    int unsigned cause[MaxPorts][NumCauses];
    int unsigned rx_pkts[MaxPorts];
    int unsigned rx_flits[MaxPorts];
    int unsigned tx_pkts_min[MaxPorts];
    int unsigned tx_pkts_max[MaxPorts];
    int unsigned tx_flits_min[MaxPorts];
    int unsigned tx_flits_max[MaxPorts];
    int unsigned deliver_pkts;
    int unsigned deliver_flits;

    function new();
      clear();
    endfunction

    function void clear();
      for (int p = 0; p < MaxPorts; p++) begin
        for (int c = 0; c < NumCauses; c++) cause[p][c] = 0;
        rx_pkts[p] = 0;
        rx_flits[p] = 0;
        tx_pkts_min[p] = 0;
        tx_pkts_max[p] = 0;
        tx_flits_min[p] = 0;
        tx_flits_max[p] = 0;
      end
      deliver_pkts  = 0;
      deliver_flits = 0;
    endfunction

    // Called once a packet has been put on the link in session.
    function void account(okr_packet pkt, int unsigned ports);
      int unsigned targets[$];
      rx_flits[pkt.in_port] += pkt.rx_flits();
      if (pkt.pred.fate == FateDeliver) begin
        rx_pkts[pkt.in_port]++;
        deliver_pkts++;
        deliver_flits += pkt.len;
        for (int p = 0; p < ports; p++) begin
          if (pkt.pred.legal[p*NumVcs+:NumVcs] != '0) targets.push_back(p);
        end
        foreach (targets[i]) begin
          tx_pkts_max[targets[i]]++;
          tx_flits_max[targets[i]] += pkt.len;
          if (targets.size() == 1) begin
            tx_pkts_min[targets[i]]++;
            tx_flits_min[targets[i]] += pkt.len;
          end
        end
      end else if (pkt.pred.fate == FateDrop) begin
        cause[pkt.in_port][pkt.pred.cause]++;
      end
    endfunction

    // Takes back what account() added, before a packet's fate changes at a link-down.
    function void unaccount(okr_packet pkt, int unsigned ports);
      int unsigned targets[$];
      rx_flits[pkt.in_port] -= pkt.rx_flits();
      if (pkt.pred.fate == FateDeliver) begin
        rx_pkts[pkt.in_port]--;
        deliver_pkts--;
        deliver_flits -= pkt.len;
        for (int p = 0; p < ports; p++) begin
          if (pkt.pred.legal[p*NumVcs+:NumVcs] != '0) targets.push_back(p);
        end
        foreach (targets[i]) begin
          tx_pkts_max[targets[i]]--;
          tx_flits_max[targets[i]] -= pkt.len;
          if (targets.size() == 1) begin
            tx_pkts_min[targets[i]]--;
            tx_flits_min[targets[i]] -= pkt.len;
          end
        end
      end else if (pkt.pred.fate == FateDrop) begin
        cause[pkt.in_port][pkt.pred.cause]--;
      end
    endfunction

    function void add_cause(int unsigned port, cause_e which);
      cause[port][which]++;
    endfunction

    function bit [31:0] irq_bits();
      bit [31:0] bits;
      bits = '0;
      for (int p = 0; p < MaxPorts; p++) begin
        for (int c = 1; c < NumCauses; c++) if (cause[p][c] != 0) bits[c] = 1'b1;
      end
      return bits;
    endfunction
  endclass

endpackage
