// Reference model of the route unit and the congestion level, written from the specification.
package okr_route_model_pkg;

  import okr_pkg::*;

  // SPECIFICATION CONSTANTS
  localparam int Latency = 5;
  localparam int ReadLatency = 2;
  localparam int CommitHold = 16;
  localparam int CongMaxAge = 4;
  localparam int EventWindow = 6;  // events and log records within this many cycles of the request

  // Hamming positions of data bits d0 to d13
  localparam int DataPos[EntryW] = '{3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17, 18, 19};

  // CRC, MSB first, initial value zero
  function automatic logic [7:0] crc8(input logic [127:0] bits, input int count,
                                      input logic [7:0] poly);
    logic [7:0] crc;
    crc = '0;
    for (int i = count - 1; i >= 0; i--) begin
      if (crc[7] ^ bits[i]) crc = {crc[6:0], 1'b0} ^ poly;
      else crc = {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [7:0] flow_hash(input int port, input logic [1:0] tclass,
                                           input logic [DestW-1:0] dest);
    logic [27:0] bits;
    bits = {port[PortW-1:0], tclass, dest};
    return crc8({100'h0, bits}, 28, 8'h1D);
  endfunction

  // SECDED
  function automatic logic [4:0] hamming_checks(input logic [EntryW-1:0] data);
    logic [4:0] check;
    check = '0;
    for (int i = 0; i < EntryW; i++) begin
      for (int j = 0; j < 5; j++) begin
        if (((DataPos[i] >> j) & 1) != 0) check[j] = check[j] ^ data[i];
      end
    end
    return check;
  endfunction

  function automatic logic [CodeW-1:0] secded_encode(input logic [EntryW-1:0] data);
    logic [4:0] check;
    check = hamming_checks(data);
    return {^{check, data}, check, data};
  endfunction

  typedef struct {
    bit                corrected;
    bit                uncorrectable;
    logic [EntryW-1:0] data;
  } decoded_t;

  function automatic decoded_t secded_decode(input logic [CodeW-1:0] word);
    decoded_t result;
    int       syndrome;
    bit       parity;
    result.data = word[EntryW-1:0];
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    syndrome = int'(word[EntryW+4:EntryW] ^ hamming_checks(word[EntryW-1:0]));
    parity = ^word;
    if (!parity && syndrome == 0) return result;
    if (parity && syndrome <= 19) begin
      result.corrected = 1'b1;
      for (int i = 0; i < EntryW; i++) begin
        if (DataPos[i] == syndrome) result.data[i] = ~result.data[i];
      end
    end else begin
      result.uncorrectable = 1'b1;
    end
    return result;
  endfunction

  function automatic logic [EntryW-1:0] make_entry(input bit valid, input bit second_valid,
                                                   input int cand1, input int cand0);
    return {valid, second_valid, cand1[5:0], cand0[5:0]};
  endfunction

  // CONGESTION LEVEL
  function automatic int cong_level(input glob_cfg_t gcfg, input int credits_used,
                                    input int occupancy);
    int level;
    level = 0;
    for (int i = 0; i < NumCongThresh; i++) begin
      if (credits_used + occupancy > int'(gcfg.cong_thresh[i])) level++;
    end
    return level;
  endfunction

  // ROUTE RESULT
  typedef struct packed {
    bit     ok;
    int     port;
    int     vc;
    cause_e cause;
  } outcome_t;

  function automatic string outcome_str(input outcome_t o);
    if (o.ok) return $sformatf("port %0d vc %0d", o.port, o.vc);
    return $sformatf("discard %s", o.cause.name());
  endfunction

  class route_prediction;
    outcome_t options      [$];
    int       table_sel         = -1;  // -1 when the packet goes up
    int       index             = 0;
    bit       corrected         = 1'b0;
    bit       uncorrectable     = 1'b0;
    bit       hash_used         = 1'b0;

    function void add(outcome_t o);
      foreach (options[i]) begin
        if (options[i] == o) return;
      end
      options.push_back(o);
    endfunction

    function bit allows(outcome_t o);
      foreach (options[i]) begin
        if (options[i].ok != o.ok) continue;
        if (o.ok && options[i].port == o.port && options[i].vc == o.vc) return 1'b1;
        if (!o.ok && options[i].cause == o.cause) return 1'b1;
      end
      return 1'b0;
    endfunction

    function string str();
      string text;
      text = "";
      foreach (options[i]) text = {text, (i == 0) ? "" : " | ", outcome_str(options[i])};
      return text;
    endfunction
  endclass

  // One lookup from request to result
  class lookup_record;
    longint          start;
    route_req_t      req;
    int              in_port;
    port_role_e      in_role;
    bit              bank;
    route_prediction pred;
    outcome_t        observed;
  endclass

  class route_model;
    build_e             build;
    int                 rows;
    int                 cols;
    int                 ports;
    logic   [CodeW-1:0] mem   [2][3][GroupEntries];

    function new(build_e build_in, int rows_in, int cols_in);
      build = build_in;
      rows  = rows_in;
      cols  = cols_in;
      ports = rows_in * cols_in;
      foreach (mem[b, t, i]) mem[b][t][i] = '0;
    endfunction

    function int cong_index(int port);
      return (port / cols) * MaxCols + (port % cols);
    endfunction

    function port_role_e role_of(glob_cfg_t gcfg, int port);
      return port_role_e'(gcfg.roles[port]);
    endfunction

    function void write(bit bank, int table_sel, int index, logic [EntryW-1:0] data,
                        logic [CodeW-1:0] mask);
      mem[bank][table_sel][index] = secded_encode(data) ^ mask;
    endfunction

    function logic [CodeW-1:0] read(bit bank, int table_sel, int index);
      return mem[bank][table_sel][index];
    endfunction

    // Table and index of a destination, or -1 for a packet that goes up (Clos).
    function void select_table(glob_cfg_t gcfg, logic [DestW-1:0] dest, output int table_sel,
                               output int index);
      int term_bits;
      int switch_bits;
      int term;
      int sw;
      int group;
      int level;
      bit below;
      term_bits = int'(gcfg.term_bits);
      switch_bits = int'(gcfg.switch_bits);
      term = int'(dest) & ((1 << term_bits) - 1);
      sw = (int'(dest) >> term_bits) & ((1 << switch_bits) - 1);
      group = (int'(dest) >> (term_bits + switch_bits)) & 10'h3FF;
      if (build == BuildDragonfly) begin
        if (group != int'(gcfg.my_group)) begin
          table_sel = TableGroup;
          index = group;
        end else if (sw != int'(gcfg.my_switch)) begin
          table_sel = TableSwitch;
          index = sw & 63;
        end else begin
          table_sel = TableTerm;
          index = term & 63;
        end
        return;
      end
      level = (gcfg.clos_level == 2'd3) ? 2 : int'(gcfg.clos_level);
      case (level)
        0: below = group == int'(gcfg.my_group) && sw == int'(gcfg.my_switch);
        1: below = group == int'(gcfg.my_group);
        default: below = 1'b1;
      endcase
      if (!below) begin
        table_sel = -1;
        index = 0;
      end else if (level == 0) begin
        table_sel = TableTerm;
        index = term & 63;
      end else if (level == 1) begin
        table_sel = TableSwitch;
        index = sw & 63;
      end else begin
        table_sel = TableGroup;
        index = group;
      end
    endfunction

    function bit is_other_group(glob_cfg_t gcfg, logic [DestW-1:0] dest);
      int shift;
      shift = int'(gcfg.term_bits) + int'(gcfg.switch_bits);
      return ((int'(dest) >> shift) & 10'h3FF) != int'(gcfg.my_group);
    endfunction

    // VC and turn checks for one chosen output port
    function outcome_t finish(glob_cfg_t gcfg, port_role_e in_role, route_req_t req, int port);
      outcome_t   o;
      port_role_e out_role;
      int         level;
      int         limit;
      o = '{ok: 1'b0, port: port, vc: 0, cause: CauseNone};
      if (port >= ports) begin
        o.cause = CauseUnknownDest;
        return o;
      end
      out_role = role_of(gcfg, port);
      if (build == BuildDragonfly) begin
        if (out_role == RoleUp) out_role = RoleTerminal;
        if (in_role == RoleLocal && out_role == RoleLocal) begin
          o.cause = CauseBadTurn;
          return o;
        end
        level = int'(req.in_vc[1:0]) + ((in_role == RoleGlobal) ? 1 : 0);
        case (out_role)
          RoleLocal:  limit = 2;
          RoleGlobal: limit = 1;
          default: begin
            level = 0;
            limit = 0;
          end
        endcase
        if (level > limit) begin
          o.cause = CauseBadVc;
          return o;
        end
        o.vc = (int'(req.hdr.mclass) << 2) | level;
      end else begin
        if (in_role == RoleUp && out_role == RoleUp) begin
          o.cause = CauseBadTurn;
          return o;
        end
        o.vc = (int'(req.hdr.tclass) << 1) | int'(req.hdr.mclass);
      end
      o.ok = 1'b1;
      return o;
    endfunction

    function route_prediction predict(glob_cfg_t gcfg, port_role_e in_role, int in_port,
                                      logic [MaxPorts-1:0][CongW-1:0] cong, route_req_t req,
                                      bit bank);
      route_prediction       p;
      outcome_t              unknown;
      logic            [7:0] hash;
      bit                    adaptive;
      int                    table_sel;
      int                    index;
      int                    ups          [$];
      int                    minimal      [$];
      int                    globals      [$];
      decoded_t              entry;
      int                    cand0;
      int                    cand1;
      int                    level0;
      int                    level1;
      bit                    keep_minimal;
      int                    pick;

      p = new();
      unknown = '{ok: 1'b0, port: 0, vc: 0, cause: CauseUnknownDest};
      hash = flow_hash(in_port, req.hdr.tclass, req.hdr.dest);
      adaptive = gcfg.adaptive_en && !req.hdr.ordered;
      select_table(gcfg, req.hdr.dest, table_sel, index);
      p.table_sel = table_sel;
      p.index = index;

      // Up ports
      if (table_sel < 0) begin
        for (int q = 0; q < ports; q++) if (role_of(gcfg, q) == RoleUp) ups.push_back(q);
        if (ups.size() == 0) begin
          p.add(unknown);
        end else if (!adaptive) begin
          p.hash_used = 1'b1;
          pick = (int'(hash) * ups.size()) >> 8;
          p.add(finish(gcfg, in_role, req, ups[pick]));
        end else begin
          foreach (ups[i]) p.add(finish(gcfg, in_role, req, ups[i]));
        end
        return p;
      end

      // Table entry
      entry = secded_decode(mem[bank][table_sel][index]);
      p.corrected = entry.corrected;
      p.uncorrectable = entry.uncorrectable;
      if (entry.uncorrectable) begin
        p.add('{ok: 1'b0, port: 0, vc: 0, cause: CauseTableUncorr});
        return p;
      end
      if (!entry.data[13]) begin
        p.add(unknown);
        return p;
      end
      cand0 = int'(entry.data[5:0]);
      cand1 = int'(entry.data[11:6]);

      // Minimal choice
      if (!entry.data[12]) begin
        minimal.push_back(cand0);
      end else if (!adaptive) begin
        p.hash_used = 1'b1;
        minimal.push_back(hash[7] ? cand1 : cand0);
      end else if (cand0 >= ports || cand1 >= ports) begin
        // The congestion of a port that does not exist is not specified.
        minimal.push_back(cand0);
        minimal.push_back(cand1);
      end else begin
        level0 = int'(cong[cong_index(cand0)]);
        level1 = int'(cong[cong_index(cand1)]);
        if (level0 < level1) minimal.push_back(cand0);
        else if (level1 < level0) minimal.push_back(cand1);
        else begin
          p.hash_used = 1'b1;
          minimal.push_back(hash[7] ? cand1 : cand0);
        end
      end

      // Non-minimal global port
      foreach (minimal[i]) begin
        if (minimal[i] >= ports) begin
          p.add(unknown);
          continue;
        end
        if (build == BuildDragonfly && adaptive && in_role == RoleTerminal && is_other_group(
                gcfg, req.hdr.dest
            )) begin
          globals.delete();
          for (int q = 0; q < ports; q++) begin
            if (role_of(gcfg, q) == RoleGlobal && q != minimal[i]) globals.push_back(q);
          end
          if (globals.size() != 0) begin
            keep_minimal = 1'b0;
            foreach (globals[k]) begin
              if (int'(cong[cong_index(
                      minimal[i]
                  )]) > 2 * int'(cong[cong_index(
                      globals[k]
                  )]) + int'(gcfg.df_bias)) begin
                p.add(finish(gcfg, in_role, req, globals[k]));
              end else begin
                keep_minimal = 1'b1;
              end
            end
            if (keep_minimal) p.add(finish(gcfg, in_role, req, minimal[i]));
            continue;
          end
        end
        p.add(finish(gcfg, in_role, req, minimal[i]));
      end
      return p;
    endfunction
  endclass

endpackage
