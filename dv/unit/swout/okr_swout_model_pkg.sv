// Reference model of one column of subswitches and output ports.
package okr_swout_model_pkg;

  import okr_pkg::*;
  import okr_unit_pkg::*;

  localparam int unsigned MaxInputs = MaxRows * MaxCols;
  localparam int unsigned NumStreams = MaxInputs * MaxRows * NumVcs;
  localparam logic [15:0] TagMark = 16'hC0DE;

  // Packets are found again from a tag in the top bits of every flit
  function automatic logic [FlitW-1:0] tag_flit(logic [FlitW-1:0] data, int id, int index);
    data[FlitW-1-:16]  = TagMark;
    data[FlitW-17-:32] = 32'(id);
    data[FlitW-49-:8]  = 8'(index);
    return data;
  endfunction

  function automatic bit tag_valid(logic [FlitW-1:0] data);
    return data[FlitW-1-:16] == TagMark;
  endfunction

  function automatic int tag_id(logic [FlitW-1:0] data);
    return int'(data[FlitW-17-:32]);
  endfunction

  function automatic int tag_index(logic [FlitW-1:0] data);
    return int'(data[FlitW-49-:8]);
  endfunction

  class swout_pkt;
    int                 id;
    int                 source;  // row * NumCols + column of the input
    int                 out_row;
    int                 vc;
    int                 len;
    logic   [TimeW-1:0] arrival;
    logic   [FlitW-1:0] data                                                    [MaxPktFlits];
    longint             gen_cycle;
    longint             row_cycle;
    longint             col_cycle;
    longint             col_tail_cycle;
    longint             tx_cycle;
    longint             tail_cycle;
    int                 tx_flits;
    int                 row_prev;  // packet ahead of it in its row-buffer VC
    int                 col_prev;  // packet ahead of it in its column-buffer VC
    bit                 missing;
    bit                 partial;
  endclass

  // Downstream neighbor of one output, as its credits see it
  typedef struct {
    bit     session;
    int     reserve;
    int     shared;
    int     outstanding[NumVcs];
    int     remaining[NumVcs];    // flits of the started packet still to come
    longint last_return[NumVcs];
    int     peak_shared;
  } sink_view_t;

  class swout_model;
    int num_rows;
    int num_cols;
    int my_col;
    int unsigned rng;
    int errors;
    string first_error;
    longint cyc;

    swout_pkt pkts[$];
    int streams[NumStreams][$];
    int col_ptr[NumStreams];
    int col_flit[NumStreams];
    int tx_ptr[NumStreams];

    int row_outstanding[MaxInputs][NumVcs];
    int col_inflight[MaxRows][MaxRows][NumVcs];
    int col_open[MaxRows][MaxRows][NumVcs];
    int tx_open[MaxRows][NumVcs];
    int tx_next[MaxRows][NumVcs];

    int last_row_pkt[MaxInputs][NumVcs];
    int last_col_pkt[MaxRows][MaxRows][NumVcs];
    sink_view_t sink[MaxRows];
    bit allow_missing[MaxRows];
    bit port_reset_cuts[MaxRows];  // cuts come from port reset and count as such
    longint events[MaxRows][NumCauses];
    longint err_records[MaxRows][NumCauses];
    longint ev_tx_flits[MaxRows];
    longint ev_tx_pkts[MaxRows];
    longint tx_flits[MaxRows];
    longint tx_headers[MaxRows];
    longint tx_whole[MaxRows];
    longint partial[MaxRows];
    longint missing[MaxRows];
    longint excess_expected[MaxRows];
    longint tx_vc_flits[MaxRows][NumVcs];
    longint first_drain_event[MaxRows];
    longint last_drain_event[MaxRows];

    function new(int rows, int cols, int column, int unsigned seed);
      num_rows = rows;
      num_cols = cols;
      my_col = column;
      rng = seed ^ 32'h2545F491;
      if (rng == 0) rng = 1;
      errors = 0;
      first_error = "";
      cyc = 0;
      foreach (col_ptr[k]) begin
        col_ptr[k]  = 0;
        col_flit[k] = 0;
        tx_ptr[k]   = 0;
      end
      foreach (row_outstanding[i, v]) begin
        row_outstanding[i][v] = 0;
        last_row_pkt[i][v] = -1;
      end
      foreach (col_inflight[r, o, v]) begin
        col_inflight[r][o][v] = 0;
        col_open[r][o][v] = -1;
        last_col_pkt[r][o][v] = -1;
      end
      for (int o = 0; o < MaxRows; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          tx_open[o][v] = -1;
          tx_next[o][v] = 0;
          tx_vc_flits[o][v] = 0;
          sink[o].outstanding[v] = 0;
          sink[o].remaining[v] = 0;
          sink[o].last_return[v] = -1;
        end
        for (int n = 0; n < NumCauses; n++) begin
          events[o][n] = 0;
          err_records[o][n] = 0;
        end
        sink[o].session = 1'b0;
        sink[o].reserve = VcReserve;
        sink[o].shared = SharedSlots;
        sink[o].peak_shared = 0;
        allow_missing[o] = 1'b0;
        port_reset_cuts[o] = 1'b0;
        ev_tx_flits[o] = 0;
        ev_tx_pkts[o] = 0;
        tx_flits[o] = 0;
        tx_headers[o] = 0;
        tx_whole[o] = 0;
        partial[o] = 0;
        missing[o] = 0;
        excess_expected[o] = 0;
        first_drain_event[o] = -1;
        last_drain_event[o] = -1;
      end
    endfunction

    function void error(string text);
      errors++;
      if (errors == 1) first_error = $sformatf("cycle %0d: %s", cyc, text);
      if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, text);
    endfunction

    function int unsigned rnd();
      return xorshift(rng);
    endfunction

    function int stream_key(int source, int out_row, int vc);
      return (source * MaxRows + out_row) * NumVcs + vc;
    endfunction

    // PACKETS
    function int new_packet(int source, int out_row, int vc, int len, logic [TimeW-1:0] arrival,
                            longint gen_cycle);
      swout_pkt p;
      p = new();
      p.id = pkts.size();
      p.source = source;
      p.out_row = out_row;
      p.vc = vc;
      p.len = len;
      p.arrival = arrival;
      p.gen_cycle = gen_cycle;
      p.row_cycle = -1;
      p.col_cycle = -1;
      p.col_tail_cycle = -1;
      p.tx_cycle = -1;
      p.tail_cycle = -1;
      p.tx_flits = 0;
      p.row_prev = -1;
      p.col_prev = -1;
      p.missing = 1'b0;
      p.partial = 1'b0;
      for (int i = 0; i < MaxPktFlits; i++) begin
        for (int w = 0; w < FlitW / 32; w++) p.data[i][32*w+:32] = rnd();
        p.data[i] = tag_flit(p.data[i], p.id, i);
      end
      pkts.push_back(p);
      streams[stream_key(source, out_row, vc)].push_back(p.id);
      return p.id;
    endfunction

    function flit_side_t side_of(swout_pkt p, int index);
      flit_side_t s;
      s.out_row = RowW'(p.out_row);
      s.out_col = ColW'(my_col);
      s.out_vc = VcW'(p.vc);
      s.first = (index == 0);
      s.last = (index == p.len - 1);
      s.len = LenW'(p.len);
      s.arrival = p.arrival;
      return s;
    endfunction

    function int_flit_t row_flit(int id, int index);
      int_flit_t f;
      f.valid = 1'b1;
      f.side  = side_of(pkts[id], index);
      f.data  = pkts[id].data[index];
      return f;
    endfunction

    // ROW BUS AND ROW CREDITS
    function void on_row_flit(int source, int_flit_t f);
      int id;
      if (int'(f.side.out_col) != my_col) return;
      id = tag_id(f.data);
      row_outstanding[source][f.side.out_vc]++;
      if (row_outstanding[source][f.side.out_vc] > VcDepth)
        error($sformatf("testbench: input %0d overran row buffer VC %0d", source, f.side.out_vc));
      if (f.side.first) begin
        pkts[id].row_cycle = cyc;
        pkts[id].row_prev = last_row_pkt[source][f.side.out_vc];
        last_row_pkt[source][f.side.out_vc] = id;
      end
    endfunction

    function void on_row_credit(int source, int vc);
      row_outstanding[source][vc]--;
      if (row_outstanding[source][vc] < 0)
        error($sformatf("row credit to input %0d VC %0d with no flit in its row buffer", source, vc
              ));
    endfunction

    // COLUMN CHANNEL
    function void on_col_flit(int row, int out_row, int_flit_t f);
      int id;
      int index;
      int key;
      int vc;
      swout_pkt p;
      vc = int'(f.side.out_vc);
      if (!tag_valid(f.data) || tag_id(f.data) >= pkts.size()) begin
        error($sformatf(
              "column channel %0d->%0d: flit with an unknown tag %h",
              row,
              out_row,
              f.data[FlitW-1-:64]
              ));
        return;
      end
      id = tag_id(f.data);
      index = tag_index(f.data);
      p = pkts[id];
      if (p.source / num_cols != row)
        error($sformatf(
              "packet %0d of input %0d came out of the subswitch at row %0d", id, p.source, row));
      if (p.out_row != out_row)
        error($sformatf(
              "packet %0d for output row %0d went to column channel %0d", id, p.out_row, out_row));
      if (f.side != side_of(p, index) || f.data != p.data[index])
        error($sformatf("packet %0d flit %0d modified on the column channel", id, index));

      // Order and no loss per input, output and VC
      key = stream_key(p.source, p.out_row, p.vc);
      if (col_ptr[key] >= streams[key].size() || streams[key][col_ptr[key]] != id ||
          col_flit[key] != index) begin
        error($sformatf(
              "column channel %0d->%0d VC %0d: packet %0d flit %0d out of order",
              row,
              out_row,
              vc,
              id,
              index
              ));
      end else begin
        col_flit[key]++;
        if (col_flit[key] == p.len) begin
          col_flit[key] = 0;
          col_ptr[key]++;
        end
      end

      // No interleaving within a column-buffer VC
      if (index == 0) begin
        if (col_open[row][out_row][vc] >= 0)
          error($sformatf(
                "column channel %0d->%0d VC %0d: packet %0d starts inside packet %0d",
                row,
                out_row,
                vc,
                id,
                col_open[row][out_row][vc]
                ));
        col_open[row][out_row][vc] = id;
        p.col_cycle = cyc;
        p.col_prev = last_col_pkt[row][out_row][vc];
        last_col_pkt[row][out_row][vc] = id;
      end else if (col_open[row][out_row][vc] != id) begin
        error($sformatf(
              "column channel %0d->%0d VC %0d: flit %0d of packet %0d inside packet %0d",
              row,
              out_row,
              vc,
              index,
              id,
              col_open[row][out_row][vc]
              ));
      end
      if (index == p.len - 1) begin
        col_open[row][out_row][vc] = -1;
        p.col_tail_cycle = cyc;
      end

      // Column credits
      col_inflight[row][out_row][vc]++;
      if (col_inflight[row][out_row][vc] > VcDepth)
        error($sformatf(
              "column buffer %0d at output row %0d VC %0d overrun (%0d flits)",
              row,
              out_row,
              vc,
              col_inflight[row][out_row][vc]
              ));
    endfunction

    function void on_col_credit(int row, int out_row, int vc);
      col_inflight[row][out_row][vc]--;
      if (col_inflight[row][out_row][vc] < 0)
        error($sformatf(
              "column credit from output row %0d to row %0d VC %0d beyond flits sent",
              out_row,
              row,
              vc
              ));
    endfunction

    // TX SIDE
    function void skip_to(int out_row, swout_pkt p);
      int key;
      int id;
      key = stream_key(p.source, p.out_row, p.vc);
      while (tx_ptr[key] < streams[key].size() && streams[key][tx_ptr[key]] != p.id) begin
        id = streams[key][tx_ptr[key]];
        if (!pkts[id].partial) begin
          pkts[id].missing = 1'b1;
          missing[out_row]++;
          if (!allow_missing[out_row])
            error($sformatf(
                  "output row %0d: packet %0d of input %0d VC %0d lost (packet %0d sent)",
                  out_row,
                  id,
                  p.source,
                  p.vc,
                  p.id
                  ));
        end
        tx_ptr[key]++;
      end
      if (tx_ptr[key] >= streams[key].size())
        error($sformatf("output row %0d: packet %0d sent again or out of order", out_row, p.id));
      else tx_ptr[key]++;
    endfunction

    function void on_tx_flit(int out_row, link_flit_t f);
      int id;
      int index;
      int vc;
      swout_pkt p;
      vc = int'(f.vc);
      if (!sink[out_row].session) begin
        error($sformatf("output row %0d sent a flit with the link down", out_row));
        return;
      end
      if (!tag_valid(f.data) || tag_id(f.data) >= pkts.size()) begin
        error($sformatf("output row %0d: flit with an unknown tag %h", out_row, f.data[FlitW-1-:64]
              ));
        return;
      end
      id = tag_id(f.data);
      index = tag_index(f.data);
      p = pkts[id];
      tx_flits[out_row]++;
      tx_vc_flits[out_row][vc]++;
      if (p.out_row != out_row)
        error($sformatf(
              "packet %0d for output row %0d left at output row %0d", id, p.out_row, out_row));
      if (p.vc != vc) error($sformatf("packet %0d of VC %0d left on VC %0d", id, p.vc, vc));
      if (f.poison) error($sformatf("output row %0d: poison set on packet %0d", out_row, id));
      if (f.first != (index == 0) || f.last != (index == p.len - 1) || f.data != p.data[index])
        error($sformatf("output row %0d: packet %0d flit %0d modified", out_row, id, index));

      // Whole packets, no interleaving within an output VC
      if (index == 0) begin
        if (tx_open[out_row][vc] >= 0)
          error($sformatf(
                "output row %0d VC %0d: packet %0d starts inside packet %0d",
                out_row,
                vc,
                id,
                tx_open[out_row][vc]
                ));
        skip_to(out_row, p);
        tx_open[out_row][vc] = id;
        tx_next[out_row][vc] = 1;
        p.tx_cycle = cyc;
        tx_headers[out_row]++;
        sink_header(out_row, vc, p.len);
      end else if (tx_open[out_row][vc] != id || tx_next[out_row][vc] != index) begin
        error($sformatf(
              "output row %0d VC %0d: flit %0d of packet %0d without its header (open %0d)",
              out_row,
              vc,
              index,
              id,
              tx_open[out_row][vc]
              ));
      end else begin
        tx_next[out_row][vc]++;
      end
      p.tx_flits++;
      sink_flit(out_row, vc);
      if (f.last && tx_open[out_row][vc] == id) begin
        tx_open[out_row][vc] = -1;
        p.tail_cycle = cyc;
        tx_whole[out_row]++;
      end
    endfunction

    // LINK SESSIONS
    function void on_link(int out_row, bit up, int reserve, int shared);
      // A new session starts with every credit held by the neighbor, VC 0 holding the pool.
      if (up) begin
        sink[out_row].session = 1'b1;
        sink[out_row].reserve = reserve;
        sink[out_row].shared  = shared;
        for (int v = 0; v < NumVcs; v++) begin
          sink[out_row].outstanding[v] = reserve + ((v == 0) ? shared : 0);
          sink[out_row].remaining[v]   = 0;
          sink[out_row].last_return[v] = cyc;
        end
      end else begin
        sink[out_row].session = 1'b0;
        for (int v = 0; v < NumVcs; v++) begin
          if (tx_open[out_row][v] >= 0) begin
            pkts[tx_open[out_row][v]].partial = 1'b1;
            partial[out_row]++;
            tx_open[out_row][v] = -1;
          end
          sink[out_row].outstanding[v] = 0;
          sink[out_row].remaining[v]   = 0;
        end
      end
    endfunction

    // DOWNSTREAM CREDITS
    function int shared_in_use(int out_row, bit committed);
      int total;
      int used;
      total = 0;
      for (int v = 0; v < NumVcs; v++) begin
        used = sink[out_row].outstanding[v] + (committed ? sink[out_row].remaining[v] : 0);
        if (used > sink[out_row].reserve) total += used - sink[out_row].reserve;
      end
      return total;
    endfunction

    // A packet may start only when the neighbor has room for all of it, counting the flits
    // still owed by packets already started on other VCs.
    function void sink_header(int out_row, int vc, int len);
      int total;
      sink[out_row].remaining[vc] = len;
      total = shared_in_use(out_row, 1'b1);
      if (total > sink[out_row].shared)
        error($sformatf(
              "output row %0d VC %0d: %0d-flit packet started without credits (shared %0d > %0d)",
              out_row,
              vc,
              len,
              total,
              sink[out_row].shared
              ));
    endfunction

    function void sink_flit(int out_row, int vc);
      int total;
      sink[out_row].outstanding[vc]++;
      if (sink[out_row].remaining[vc] > 0) sink[out_row].remaining[vc]--;
      total = shared_in_use(out_row, 1'b0);
      if (total > sink[out_row].peak_shared) sink[out_row].peak_shared = total;
      if (total > sink[out_row].shared)
        error($sformatf(
              "output row %0d: shared credits in use %0d above the shared size %0d",
              out_row,
              total,
              sink[out_row].shared
              ));
      if (sink[out_row].outstanding[vc] > sink[out_row].reserve + sink[out_row].shared)
        error($sformatf(
              "output row %0d VC %0d: %0d flits outstanding",
              out_row,
              vc,
              sink[out_row].outstanding[vc]
              ));
    endfunction

    function void on_return(int out_row, int vc, int count);
      if (!sink[out_row].session) error("testbench: credit returned outside a session");
      if (count > sink[out_row].outstanding[vc]) begin
        if (count > 0) excess_expected[out_row]++;
        sink[out_row].outstanding[vc] = 0;
      end else begin
        sink[out_row].outstanding[vc] -= count;
      end
      sink[out_row].last_return[vc] = cyc;
    endfunction

    // EVENTS
    function void on_events(int out_row, port_events_t ev, err_rec_t err);
      for (int n = 0; n < NumCauses; n++) events[out_row][n] += longint'(ev.cause[n]);
      if (ev.cause[CauseDrain] != 0) begin
        if (first_drain_event[out_row] < 0) first_drain_event[out_row] = cyc;
        last_drain_event[out_row] = cyc;
      end
      if (ev.tx_flit) ev_tx_flits[out_row]++;
      if (ev.tx_pkt) ev_tx_pkts[out_row]++;
      if (err.valid) err_records[out_row][err.cause]++;
      for (int n = 1; n < NumCauses; n++) begin
        if (ev.cause[n] != 0 && !(n inside {CauseExcessCredit, CauseDrain, CauseTxLinkDown,
                                            CauseTxPortReset}))
          error($sformatf("output row %0d counted cause %0d, which it does not own", out_row, n));
      end
    endfunction

    function longint count_of(int out_row, cause_e cause);
      return events[out_row][cause];
    endfunction

    // END OF TEST
    // Packets never seen at tx are lost; the output must have counted every loss once.
    function void final_check();
      int key;
      int id;
      for (int s = 0; s < NumStreams; s++) begin
        if (col_ptr[s] != streams[s].size() || col_flit[s] != 0)
          error(
              $sformatf(
              "stream %0d: %0d of %0d packets left the subswitch", s, col_ptr[s], streams[s].size()
              ));
        while (tx_ptr[s] < streams[s].size()) begin
          id = streams[s][tx_ptr[s]];
          if (!pkts[id].partial) begin
            pkts[id].missing = 1'b1;
            missing[pkts[id].out_row]++;
            if (!allow_missing[pkts[id].out_row])
              error($sformatf(
                    "packet %0d of input %0d to output row %0d VC %0d never sent",
                    id,
                    pkts[id].source,
                    pkts[id].out_row,
                    pkts[id].vc
                    ));
          end
          tx_ptr[s]++;
        end
      end
      for (int i = 0; i < MaxInputs; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (row_outstanding[i][v] != 0)
            error($sformatf(
                  "input %0d VC %0d: %0d row credits never returned", i, v, row_outstanding[i][v]));
        end
      end
      for (int r = 0; r < num_rows; r++) begin
        for (int o = 0; o < num_rows; o++) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (col_inflight[r][o][v] != 0)
              error($sformatf(
                    "column buffer %0d at output row %0d VC %0d: %0d credits missing",
                    r,
                    o,
                    v,
                    col_inflight[r][o][v]
                    ));
          end
        end
      end
      for (int o = 0; o < num_rows; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (tx_open[o][v] >= 0)
            error($sformatf("output row %0d VC %0d: packet %0d never finished", o, v, tx_open[o][v]
                  ));
        end
        if (port_reset_cuts[o]) begin
          if (events[o][CauseTxLinkDown] != 0 ||
              events[o][CauseDrain] + events[o][CauseTxPortReset] != partial[o] + missing[o])
            error($sformatf(
                  "output row %0d: %0d packets cut by port reset and %0d discarded whole, counted %0d tx link down, %0d drain and %0d port reset",
                  o,
                  partial[o],
                  missing[o],
                  events[o][CauseTxLinkDown],
                  events[o][CauseDrain],
                  events[o][CauseTxPortReset]
                  ));
        end else if (events[o][CauseTxLinkDown] != partial[o]) begin
          error($sformatf(
                "output row %0d: %0d packets cut short, %0d tx link-down counts",
                o,
                partial[o],
                events[o][CauseTxLinkDown]
                ));
        end
        if (!port_reset_cuts[o] && events[o][CauseDrain] + events[o][CauseTxPortReset] != missing[o])
          error($sformatf(
                "output row %0d: %0d packets discarded whole, %0d drain and %0d port reset counts",
                o,
                missing[o],
                events[o][CauseDrain],
                events[o][CauseTxPortReset]
                ));
        if (events[o][CauseExcessCredit] != excess_expected[o])
          error($sformatf(
                "output row %0d: %0d excess credit returns, %0d counted",
                o,
                excess_expected[o],
                events[o][CauseExcessCredit]
                ));
        if (ev_tx_flits[o] != tx_flits[o])
          error($sformatf(
                "output row %0d: %0d flits sent, %0d tx flit events", o, tx_flits[o], ev_tx_flits[o]
                ));
        if (ev_tx_pkts[o] < tx_whole[o] || ev_tx_pkts[o] > tx_headers[o])
          error($sformatf(
                "output row %0d: %0d tx packet events for %0d whole and %0d started",
                o,
                ev_tx_pkts[o],
                tx_whole[o],
                tx_headers[o]
                ));
      end
    endfunction

  endclass

endpackage
