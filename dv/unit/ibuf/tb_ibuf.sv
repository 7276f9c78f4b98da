// Unit testbench of one port's ingress checker and input buffer against the reference model.

module tb_ibuf #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 2,
    parameter int unsigned NumCols = 2
);

  import okr_pkg::*;
  import okr_ibuf_model_pkg::*;

  localparam int unsigned QuietCycles = 24;

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk;
  logic   rst_n;
  longint cyc = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  link_flit_t                 rx_flit;
  logic                       link_up;
  logic                       ready;
  link_credit_t               rx_credit;
  port_cfg_t                  cfg;
  logic         [  TimeW-1:0] now;
  route_req_t                 route_req;
  route_rsp_t                 route_rsp;
  ibuf_wr_t                   wr;
  ibuf_rel_t                  rel;
  ibuf_disc_t                 disc;
  vc_credit_t   [        1:0] free;
  logic         [        1:0] free_residue;
  logic         [   OccW-1:0] residue_count;
  logic                       session_start;
  logic                       ibuf_empty;
  logic                       tx_busy;
  logic                       rx_session;
  port_events_t               ev_ingress;
  port_events_t               ev_inbuf;
  err_rec_t                   err_ingress;
  err_rec_t                   err_inbuf;
  logic         [   OccW-1:0] occupancy;
  logic         [   OccW-1:0] free_count;
  int_flit_t                  row;
  vc_credit_t   [MaxCols-1:0] row_credit;

  okr_ingress #(
      .Build(Build)
  ) u_ingress (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rx_flit_i        (rx_flit),
      .link_up_i        (link_up),
      .ready_o          (ready),
      .rx_credit_o      (rx_credit),
      .cfg_i            (cfg),
      .now_i            (now),
      .route_req_o      (route_req),
      .route_rsp_i      (route_rsp),
      .wr_o             (wr),
      .rel_o            (rel),
      .disc_o           (disc),
      .free_i           (free),
      .free_residue_i   (free_residue),
      .residue_count_i  (residue_count),
      .ibuf_empty_i     (ibuf_empty),
      .tx_discard_busy_i(tx_busy),
      .rx_session_o     (rx_session),
      .session_start_o  (session_start),
      .events_o         (ev_ingress),
      .err_o            (err_ingress)
  );

  okr_inbuf #(
      .NumCols(NumCols)
  ) u_inbuf (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_i           (wr),
      .rel_i          (rel),
      .disc_i         (disc),
      .now_i          (now),
      .session_start_i(session_start),
      .free_o         (free),
      .free_residue_o (free_residue),
      .residue_count_o(residue_count),
      .empty_o        (ibuf_empty),
      .occupancy_o    (occupancy),
      .free_count_o   (free_count),
      .row_o          (row),
      .row_credit_i   (row_credit),
      .cfg_i          (cfg),
      .events_o       (ev_inbuf),
      .err_o          (err_inbuf)
  );

  // TEST STATE
  string       test_name;
  int unsigned seed;
  longint      max_cycles;
  bit          test_done = 1'b0;
  bit          running = 1'b0;
  ibuf_model   model;
  int unsigned rng_state;
  string       metrics          [$];

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int below(int n);
    return int'(rnd() % n);
  endfunction

  function automatic logic [FlitW-1:0] random_flit();
    logic [FlitW-1:0] data;
    for (int i = 0; i < FlitW / 32; i++) data[32*i+:32] = rnd();
    return data;
  endfunction

  // UPSTREAM LINK MODEL
  // Each VC keeps its flits in order. A header takes credits for every flit of its packet that
  // will be sent, so a packet never waits for credits in the middle.
  typedef struct {
    link_flit_t flit;
    longint     not_before;
    int         spacing;         // cycles after the previous flit of the VC
    int         group;           // credits taken when this flit is sent
    bit         rogue;           // sent without credit
    bit         link_down;       // link_up falls in the cycle of this flit
    bit         link_down_next;  // link_up falls in the cycle after this flit
    longint     seq;
  } tx_entry_t;

  tx_entry_t  txq                 [NumVcs] [$];
  longint     tx_seq = 0;
  longint     last_sent           [NumVcs];
  int         up_used             [NumVcs];
  bit         strict_order = 1'b0;
  int         idle_pct = 0;
  int         rr_vc = 0;
  bit         cur_rogue = 1'b0;
  bit         link_drv = 1'b0;
  port_cfg_t  cfg_drv;
  bit         tx_busy_drv = 1'b0;
  link_flit_t flit_drv;
  bit         tx_hold = 1'b0;
  longint     link_drop_at = -1;
  longint     sent_flits = 0;

  function automatic int up_shared();
    int total;
    total = 0;
    for (int v = 0; v < NumVcs; v++) if (up_used[v] > Reserve) total += up_used[v] - Reserve;
    return total;
  endfunction

  function automatic bit can_take(int vc, int count);
    int reserve_left;
    int shared_need;
    reserve_left = (up_used[vc] < Reserve) ? Reserve - up_used[vc] : 0;
    shared_need  = (count > reserve_left) ? count - reserve_left : 0;
    return up_shared() + shared_need <= Shared;
  endfunction

  function automatic int queued_flits();
    int total;
    total = 0;
    for (int v = 0; v < NumVcs; v++) total += txq[v].size();
    return total;
  endfunction

  function automatic bit eligible(int vc);
    tx_entry_t e;
    if (txq[vc].size() == 0) return 1'b0;
    e = txq[vc][0];
    if (cyc < e.not_before || cyc < last_sent[vc] + e.spacing) return 1'b0;
    return e.rogue || e.group == 0 || can_take(vc, e.group);
  endfunction

  function automatic void pick_flit();
    int        vc;
    tx_entry_t e;
    longint    best;
    flit_drv = '0;
    cur_rogue = 1'b0;
    vc = -1;
    if (cyc == link_drop_at) link_drv = 1'b0;
    if (!link_drv || tx_hold) return;
    if (strict_order) begin
      best = -1;
      for (int v = 0; v < NumVcs; v++) begin
        if (txq[v].size() != 0 && (best < 0 || txq[v][0].seq < best)) begin
          best = txq[v][0].seq;
          vc   = v;
        end
      end
      if (vc >= 0 && !eligible(vc)) vc = -1;
    end else begin
      if (idle_pct != 0 && below(100) < idle_pct) return;
      for (int k = 0; k < NumVcs; k++) begin
        if (eligible((rr_vc + k) % NumVcs)) begin
          vc = (rr_vc + k) % NumVcs;
          break;
        end
      end
      if (vc >= 0) rr_vc = (vc + 1 + below(2)) % NumVcs;
    end
    if (vc < 0) return;
    e = txq[vc].pop_front();
    if (!e.rogue && e.group != 0) up_used[vc] += e.group;
    flit_drv = e.flit;
    cur_rogue = e.rogue;
    last_sent[vc] = cyc;
    sent_flits++;
    if (e.link_down) link_drv = 1'b0;
    if (e.link_down_next) link_drop_at = cyc + 1;
  endfunction

  function automatic void take_credit(link_credit_t credit);
    if (!credit.valid || !model.session) return;
    for (int i = 0; i < int'(credit.count); i++) begin
      if (up_used[credit.vc] == 0) begin
        model.error($sformatf("upstream: credit on VC %0d with nothing outstanding", credit.vc));
        return;
      end
      up_used[credit.vc]--;
    end
  endfunction

  // Packet description for the link model
  typedef struct {
    int vc;
    logic [19:0] dest;
    int len;  // flits up to and including the one with last
    int sent;  // flits actually sent, fewer when the tail is lost
    int poison_at;
    bit bad_check;
    bit rogue;
    int delay;  // header not before this many cycles from now
    int spacing;
    bit link_down_at_end;
    bit link_down_after_end;
    bit mclass;
    logic [1:0] tclass;
    bit ordered;
    longint seq_base;  // link order in strict mode: flit i at seq_base + 2 i, else appended
  } pkt_spec_t;

  function automatic pkt_spec_t spec(int vc, logic [19:0] dest, int len);
    pkt_spec_t p;
    p.vc = vc;
    p.dest = dest;
    p.len = len;
    p.sent = len;
    p.poison_at = -1;
    p.bad_check = 1'b0;
    p.rogue = 1'b0;
    p.delay = 0;
    p.spacing = 0;
    p.link_down_at_end = 1'b0;
    p.link_down_after_end = 1'b0;
    p.mclass = rnd() % 2;
    p.tclass = 2'(rnd());
    p.ordered = rnd() % 2;
    p.seq_base = -1;
    return p;
  endfunction

  function automatic void enqueue(pkt_spec_t p);
    tx_entry_t e;
    logic [31:0] hdr;
    hdr = make_header(p.dest, p.mclass, p.tclass, p.ordered);
    if (p.bad_check) hdr[31:24] = hdr[31:24] ^ 8'h5A;
    for (int i = 0; i < p.sent; i++) begin
      e.flit = '0;
      e.flit.valid = 1'b1;
      e.flit.first = (i == 0);
      e.flit.last = (i == p.len - 1);
      e.flit.vc = VcW'(p.vc);
      e.flit.poison = (i == p.poison_at);
      e.flit.data = random_flit();
      if (i == 0) e.flit.data[31:0] = hdr;
      e.not_before = (i == 0) ? cyc + p.delay : 0;
      e.spacing = (i == 0) ? 0 : p.spacing;
      e.group = (i == 0) ? p.sent : 0;
      e.rogue = p.rogue;
      e.link_down = p.link_down_at_end && (i == p.sent - 1);
      e.link_down_next = p.link_down_after_end && (i == p.sent - 1);
      if (p.seq_base < 0) begin
        e.seq = tx_seq++;
      end else begin
        e.seq = p.seq_base + 2 * i;
        if (e.seq >= tx_seq) tx_seq = e.seq + 1;
      end
      txq[p.vc].push_back(e);
    end
  endfunction

  // A packet sent without credit. A negative sent count sends every flit.
  function automatic void enqueue_rogue(int vc, logic [19:0] dest, int len, int sent = -1,
                                        int poison_at = -1, bit bad_check = 1'b0);
    pkt_spec_t p;
    p = spec(vc, dest, len);
    if (sent >= 0) p.sent = sent;
    p.poison_at = poison_at;
    p.bad_check = bad_check;
    p.rogue = 1'b1;
    enqueue(p);
  endfunction

  // Flits without first on a VC, one credit each
  function automatic void stray(int vc, int count, bit last_on_final, bit rogue);
    tx_entry_t e;
    for (int i = 0; i < count; i++) begin
      e.flit = '0;
      e.flit.valid = 1'b1;
      e.flit.last = last_on_final && (i == count - 1);
      e.flit.vc = VcW'(vc);
      e.flit.data = random_flit();
      e.not_before = 0;
      e.spacing = 0;
      e.group = 1;
      e.rogue = rogue;
      e.link_down = 1'b0;
      e.link_down_next = 1'b0;
      e.seq = tx_seq++;
      txq[vc].push_back(e);
    end
  endfunction

  // ROUTE UNIT MODEL
  typedef struct {
    longint     due;
    route_rsp_t rsp;
  } route_slot_t;
  route_slot_t route_q [$];
  route_rsp_t  rsp_drv;

  function automatic route_rsp_t route_answer(route_req_t req);
    route_rsp_t rsp;
    route_res_t res;
    res = model.route_of(int'(req.hdr.dest));
    rsp = '0;
    rsp.valid = 1'b1;
    rsp.in_vc = req.in_vc;
    rsp.ok = res.ok;
    rsp.out_row = RowW'(res.row);
    rsp.out_col = ColW'(res.col);
    rsp.out_vc = VcW'(res.vc);
    rsp.cause = res.ok ? CauseNone : res.cause;
    return rsp;
  endfunction

  function automatic void set_route(logic [19:0] dest, bit ok, int row_index, int col_index, int vc,
                                    cause_e cause);
    route_res_t res;
    res.ok = ok;
    res.row = row_index;
    res.col = col_index;
    res.vc = vc;
    res.cause = cause;
    model.set_route(int'(dest), res);
  endfunction

  // ROW BUFFER CREDIT MODEL
  typedef struct {
    longint due;
    int     vc;
  } row_slot_t;
  row_slot_t row_q[MaxCols][$];
  bit [MaxCols-1:0] row_block = '0;
  bit row_hold = 1'b0;  // every column stalled, beside row_block
  int row_slow[MaxCols] = '{default: 0};  // extra return delay of a contested column
  int row_delay_min = 1;
  int row_delay_max = 1;
  vc_credit_t [MaxCols-1:0] row_credit_drv;

  // DRIVERS
  route_slot_t route_slot;
  row_slot_t row_slot;

  always @(posedge clk) begin
    #1;
    cyc <= cyc + 1;
  end

  always @(posedge clk) begin
    #2;
    now <= TimeW'(cyc);
    rsp_drv = '0;
    row_credit_drv = '0;
    flit_drv = '0;
    cur_rogue = 1'b0;
    if (rst_n && running) begin
      if (route_q.size() != 0 && route_q[0].due < cyc)
        model.error("testbench: route result missed its cycle");
      if (route_q.size() != 0 && route_q[0].due == cyc) begin
        route_slot = route_q.pop_front();
        rsp_drv = route_slot.rsp;
      end
      for (int c = 0; c < int'(NumCols); c++) begin
        if (!row_block[c] && !row_hold && row_q[c].size() != 0 && row_q[c][0].due <= cyc) begin
          row_slot = row_q[c].pop_front();
          row_credit_drv[c].valid = 1'b1;
          row_credit_drv[c].vc = VcW'(row_slot.vc);
        end
      end
      pick_flit();
    end
    rx_flit <= flit_drv;
    route_rsp <= rsp_drv;
    row_credit <= row_credit_drv;
    link_up <= link_drv;
    cfg <= cfg_drv;
    tx_busy <= tx_busy_drv;
  end

  // MONITOR
  sample_t sample;
  bit      trace = 1'b0;
  longint  pin_credits[NumVcs];  // credits seen at rx_credit_o since reset

  function automatic void print_trace();
    string line;
    line = $sformatf("%0d:", cyc);
    if (rx_flit.valid)
      line = {
        line,
        $sformatf(
            " pin[v%0d f%0d l%0d p%0d %h]",
            rx_flit.vc,
            rx_flit.first,
            rx_flit.last,
            rx_flit.poison,
            rx_flit.data[31:0]
        )
      };
    if (!link_up) line = {line, " down"};
    if (wr.valid) line = {line, $sformatf(" wr[v%0d f%0d l%0d]", wr.vc, wr.first, wr.last)};
    if (route_req.valid)
      line = {line, $sformatf(" req[v%0d %h]", route_req.in_vc, route_req.hdr.dest)};
    if (route_rsp.valid)
      line = {
        line, $sformatf(" rsp[v%0d ok%0d c%0d]", route_rsp.in_vc, route_rsp.ok, route_rsp.cause)
      };
    if (rel.valid) line = {line, $sformatf(" rel[v%0d len%0d]", rel.vc, rel.desc.len)};
    if (disc.valid) line = {line, $sformatf(" disc[v%0d o%0d]", disc.vc, disc.open)};
    if (free[0].valid) line = {line, $sformatf(" fr[v%0d]", free[0].vc)};
    if (free[1].valid) line = {line, $sformatf(" fw[v%0d]", free[1].vc)};
    if (row.valid)
      line = {
        line,
        $sformatf(
            " row[c%0d v%0d f%0d l%0d]",
            row.side.out_col,
            row.side.out_vc,
            row.side.first,
            row.side.last
        )
      };
    if (rx_credit.valid) line = {line, $sformatf(" cr[v%0d n%0d]", rx_credit.vc, rx_credit.count)};
    for (int n = 1; n < NumCauses; n++) begin
      if (ev_ingress.cause[n] != 0 || ev_inbuf.cause[n] != 0) line = {line, $sformatf(" ev%0d", n)};
    end
    $display("%s occ=%0d ready=%0d", line, occupancy, ready);
  endfunction

  always @(negedge clk) begin
    if (rst_n && running) begin
      sample.cyc = cyc;
      sample.flit = rx_flit;
      sample.rogue = cur_rogue;
      sample.link_up = link_up;
      sample.cfg = cfg;
      sample.tx_busy = tx_busy;
      sample.ready = ready;
      sample.rx_session = rx_session;
      sample.credit = rx_credit;
      sample.req = route_req;
      sample.wr = wr;
      sample.rel = rel;
      sample.disc = disc;
      sample.free_read = free[0];
      sample.free_walk = free[1];
      sample.free_residue = free_residue;
      sample.residue_count = int'(residue_count);
      sample.empty = ibuf_empty;
      sample.occupancy = int'(occupancy);
      sample.free_count = int'(free_count);
      sample.row = row;
      sample.row_credit = row_credit;
      sample.ev_ingress = ev_ingress;
      sample.ev_inbuf = ev_inbuf;
      sample.err_ingress = err_ingress;
      sample.err_inbuf = err_inbuf;
      if ($isunknown(
              ready
          ) || $isunknown(
              rx_credit.valid
          ) || $isunknown(
              wr.valid
          ) || $isunknown(
              rel.valid
          ) || $isunknown(
              disc.valid
          ) || $isunknown(
              row.valid
          ) || $isunknown(
              route_req.valid
          ) || $isunknown(
              free[0].valid
          ) || $isunknown(
              free[1].valid
          ))
        model.error("control output unknown");
      if (trace) print_trace();
      if (rx_credit.valid) pin_credits[rx_credit.vc] += longint'(rx_credit.count);
      model.step(sample);

      // Route requests are answered exactly five cycles later
      if (route_req.valid)
        route_q.push_back(route_slot_t'{due: cyc + RouteDelay, rsp: route_answer(route_req)});

      // Row buffers hand a credit back for every flit after a delay
      if (row.valid && int'(row.side.out_col) < int'(NumCols)) begin
        row_q[row.side.out_col].push_back(row_slot_t
'{
                                              due:
                                              cyc
                                              +
                                              row_delay_min
                                              +
                                              row_slow[row.side.out_col]
                                              +
                                              below
                                              (
                                                  row_delay_max - row_delay_min + 1
                                              ),
                                              vc: int'(row.side.out_vc)
                                          });
      end

      // A session starts with every credit held by the rx
      if (model.session && model.session_start == cyc) begin
        for (int v = 0; v < NumVcs; v++) up_used[v] = model.owed[v];
      end
      take_credit(rx_credit);
      while (model.rogue_credits.size() != 0) up_used[model.rogue_credits.pop_front()]++;
      if (model.errors != 0) finish_test();
    end
  end

  // INPUT SCHEDULER WATCH
  // Row credits per queue as seen at the pins. A queue counts as having a credit when it has one
  // even without the returns of the last RowDepth cycles, because the row credit loop is no
  // longer than the per-VC depth. A read can only yield to a write when the three other banks
  // are full.
  localparam int YieldOccupancy = 3 * Slots / 4;

  bit     bus_watch = 1'b0;
  longint bus_sent       [MaxCols] [NumVcs];
  longint bus_back_old   [MaxCols] [NumVcs];
  longint bus_back_recent[MaxCols] [NumVcs] [$];
  int     bus_pending    [MaxCols] [NumVcs];  // released flits not yet on the row bus
  bit     bus_open       [MaxCols] [NumVcs];
  int     bus_col;
  int     bus_vc;
  int     bus_overlap;  // cycles with released flits in two or more queues
  int     bus_left_dry;  // packets left while their queue had no row credit
  int     bus_gaps_dry;  // cycles without a flit of an open packet whose queue had no credit
  int     bus_flits;

  function automatic void bus_clear();
    for (int c = 0; c < MaxCols; c++) begin
      for (int v = 0; v < NumVcs; v++) begin
        bus_sent[c][v] = 0;
        bus_back_old[c][v] = 0;
        bus_back_recent[c][v].delete();
        bus_pending[c][v] = 0;
        bus_open[c][v] = 1'b0;
      end
    end
    bus_col = -1;
    bus_vc = 0;
    bus_overlap = 0;
    bus_left_dry = 0;
    bus_gaps_dry = 0;
    bus_flits = 0;
  endfunction

  function automatic bit bus_credit(int col, int vc);
    return bus_sent[col][vc] - bus_back_old[col][vc] < RowDepth;
  endfunction

  always @(negedge clk) begin
    if (rst_n && running && bus_watch) begin
      int busy_queues;

      // Row credit returns, aged by the loop budget
      for (int c = 0; c < int'(NumCols); c++) begin
        if (row_credit[c].valid) bus_back_recent[c][row_credit[c].vc].push_back(cyc);
        for (int v = 0; v < NumVcs; v++) begin
          while (bus_back_recent[c][v].size() != 0 &&
                 bus_back_recent[c][v][0] <= cyc - RowDepth) begin
            void'(bus_back_recent[c][v].pop_front());
            bus_back_old[c][v]++;
          end
        end
      end

      // Row flit against the packet in progress
      if (row.valid) begin
        int col;
        int vc;
        col = int'(row.side.out_col);
        vc  = int'(row.side.out_vc);
        if (bus_col >= 0 && bus_open[bus_col][bus_vc] &&
            (col != bus_col || vc != bus_vc)) begin
          if (bus_credit(bus_col, bus_vc))
            model.error($sformatf(
                        "row bus left an open packet of queue vc %0d col %0d for queue vc %0d col %0d while it had a row credit",
                        bus_vc, bus_col, vc, col));
          else bus_left_dry++;
        end
        if (row.side.first && bus_open[col][vc])
          model.error($sformatf("row bus: header on queue vc %0d col %0d with a packet open", vc, col));
        bus_sent[col][vc]++;
        bus_pending[col][vc]--;
        bus_open[col][vc] = !row.side.last;
        bus_col = col;
        bus_vc = vc;
        bus_flits++;
      end else if (bus_col >= 0 && bus_open[bus_col][bus_vc]) begin
        if (bus_credit(bus_col, bus_vc) && int'(occupancy) < YieldOccupancy)
          model.error($sformatf(
                      "row bus idle in an open packet of queue vc %0d col %0d that had a row credit",
                      bus_vc, bus_col));
        else bus_gaps_dry++;
      end

      // Released packets by queue
      if (rel.valid) bus_pending[rel.desc.out_col][rel.desc.out_vc] += int'(rel.desc.len);
      busy_queues = 0;
      for (int c = 0; c < int'(NumCols); c++)
        for (int v = 0; v < NumVcs; v++) if (bus_pending[c][v] > 0) busy_queues++;
      if (busy_queues >= 2) bus_overlap++;
    end
  end

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (running && max_cycles != 0 && cyc >= max_cycles) begin
      model.error($sformatf("cycle watchdog: test still running after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // REPORT
  final begin
    if (!test_done)
      $display(
          "TEST FAILED %s: simulation stopped at cycle %0d before the test ended", test_name, cyc
      );
  end

  function automatic void finish_test();
    if (test_done) return;
    test_done = 1'b1;
    foreach (metrics[i]) $display("%s", metrics[i]);
    if (model.errors == 0) begin
      $display(
          "tb_ibuf: %0d packets, %0d released (%0d flits, %0d with an old stamp), %0d flits sent, %0d cycles",
          model.all_pkts.size(), model.released_pkts, model.released_flits, model.old_flits,
          sent_flits, cyc);
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, model.first_error, model.errors);
      $fatal(1, "test failed");
    end
  endfunction

  // TEST HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic port_cfg_t default_cfg();
    port_cfg_t c;
    c = '0;
    c.port_reset = 1'b1;
    c.role = (Build == BuildClos) ? RoleDown : RoleLocal;
    c.legal_vcs = '1;
    c.dest_limit = '1;
    c.ds_reserve = 8'(Reserve);
    c.ds_shared = OccW'(Shared);
    c.wdog_timeout = 16'h0400;
    c.open_timeout = 16'h0100;
    c.leak_timeout = '0;
    return c;
  endfunction

  function automatic int legal_vc(int index);
    int found;
    found = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (vc_legal(Build, cfg_drv, v)) begin
        if (found == index) return v;
        found++;
      end
    end
    model.error("testbench: not enough legal VCs");
    return 0;
  endfunction

  function automatic int illegal_vc();
    for (int v = NumVcs - 1; v >= 0; v--) if (!vc_legal(Build, cfg_drv, v)) return v;
    model.error("testbench: no illegal VC");
    return 0;
  endfunction

  task automatic do_reset();
    running = 1'b0;
    rst_n = 1'b0;
    link_drv = 1'b0;
    tx_busy_drv = 1'b0;
    cfg_drv = default_cfg();
    for (int v = 0; v < NumVcs; v++) begin
      txq[v].delete();
      up_used[v]   = 0;
      last_sent[v] = -100;
    end
    route_q.delete();
    for (int c = 0; c < MaxCols; c++) row_q[c].delete();
    for (int v = 0; v < NumVcs; v++) pin_credits[v] = 0;
    wait_cycles(6);
    @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    running = 1'b1;
  endtask

  task automatic wait_until_ready(int limit);
    int waited;
    waited = 0;
    while (!ready) begin
      if (waited++ > limit) begin
        model.error("ready_o did not rise");
        finish_test();
      end
      @(posedge clk);
    end
  endtask

  // Clears port reset if needed, raises the link and waits for the session.
  task automatic link_on();
    cfg_drv.port_reset = 1'b0;
    wait_until_ready(200);
    link_drv = 1'b1;
    while (!model.session) @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic wait_quiet(int limit, string where, bit [MaxCols-1:0] blocked = '0);
    int    quiet;
    int    waited;
    string reason;
    quiet  = 0;
    waited = 0;
    while (quiet < int'(QuietCycles)) begin
      @(posedge clk);
      reason = "";
      if (queued_flits() != 0) reason = $sformatf("%0d flits not yet sent", queued_flits());
      else if (model.any_open()) reason = "a VC still has an open packet";
      else reason = model.busy_reason(blocked);
      if (reason == "") quiet++;
      else quiet = 0;
      if (waited++ > limit) begin
        model.error($sformatf("%s: not quiet after %0d cycles: %s", where, limit, reason));
        finish_test();
      end
    end
  endtask

  // Compares the model's prediction with what the test intends, then the design with the model.
  task automatic expect_cause(cause_e cause, int count);
    if (model.count_of(cause) != count)
      model.error($sformatf(
                  "testbench: model predicts %0d of cause %0d, test expects %0d",
                  model.count_of(
                      cause
                  ),
                  cause,
                  count
                  ));
  endtask

  task automatic expect_released(longint count);
    if (model.released_pkts != count)
      model.error($sformatf("released %0d packets, test expects %0d", model.released_pkts, count));
  endtask

  task automatic expect_only(cause_e a = CauseNone, int na = 0, cause_e b = CauseNone, int nb = 0,
                             cause_e c = CauseNone, int nc = 0, cause_e d = CauseNone, int nd = 0,
                             cause_e e = CauseNone, int ne = 0);
    int want;
    for (int n = 1; n < NumCauses; n++) begin
      want = 0;
      if (n == int'(a)) want += na;
      if (n == int'(b)) want += nb;
      if (n == int'(c)) want += nc;
      if (n == int'(d)) want += nd;
      if (n == int'(e)) want += ne;
      if (n == int'(CauseLeak) && model.leak_allowed) continue;
      expect_cause(cause_e'(n), want);
    end
  endtask

  task automatic final_checks(string where);
    model.check_counts(where);
    model.check_drained(where);
    check_upstream(where);
  endtask

  task automatic check_upstream(string where);
    for (int v = 0; v < NumVcs; v++) begin
      if (model.session && model.owed_known && up_used[v] != model.view_of(v))
        model.error($sformatf(
                    "%s: upstream holds %0d credits of VC %0d, the rx's view %0d",
                    where,
                    up_used[v],
                    v,
                    model.view_of(
                        v
                    )
                    ));
    end
  endtask

  task automatic start_test(port_cfg_t c);
    do_reset();
    cfg_drv = c;
    wait_cycles(4);
    link_on();
  endtask

  // DIRECTED TESTS
  localparam logic [19:0] DestBase = 20'h00100;

  task automatic test_hdr_check();
    pkt_spec_t p;
    int        a;
    int        b;
    start_test(default_cfg());
    a = legal_vc(0);
    b = legal_vc(1);

    // Bad header with its payload, then a 1-flit bad header
    p = spec(a, DestBase, 3);
    p.bad_check = 1'b1;
    enqueue(p);
    p = spec(b, DestBase + 1, 1);
    p.bad_check = 1'b1;
    enqueue(p);

    // Good packets behind them on the same VCs
    enqueue(spec(a, DestBase + 2, 4));
    enqueue(spec(b, DestBase + 3, 1));
    wait_quiet(500, "hdr_check");
    expect_only(CauseHdrCheck, 2);
    expect_released(2);
    final_checks("hdr_check");
  endtask

  task automatic test_poison();
    pkt_spec_t p;
    start_test(default_cfg());

    // Header, early payload and last flit of a 9-flit packet
    p = spec(legal_vc(0), DestBase, 4);
    p.poison_at = 0;
    enqueue(p);
    p = spec(legal_vc(1), DestBase + 1, 5);
    p.poison_at = 2;
    enqueue(p);
    p = spec(legal_vc(2), DestBase + 2, 9);
    p.poison_at = 8;
    enqueue(p);
    p = spec(legal_vc(3), DestBase + 3, 1);
    p.poison_at = 0;
    enqueue(p);
    enqueue(spec(legal_vc(0), DestBase + 4, 9));
    enqueue(spec(legal_vc(2), DestBase + 5, 2));
    wait_quiet(500, "poison");
    expect_only(CausePoison, 4);
    expect_released(2);
    final_checks("poison");
  endtask

  task automatic test_overlength();
    pkt_spec_t p;
    int        a;
    int        b;
    int        c;
    start_test(default_cfg());
    a = legal_vc(0);
    b = legal_vc(1);
    c = legal_vc(2);

    // A tenth flit carrying last, then a good packet at once
    enqueue(spec(a, DestBase, 10));
    enqueue(spec(a, DestBase + 1, 3));

    // Tenth and eleventh flits, last on the eleventh
    enqueue(spec(b, DestBase + 2, 11));
    enqueue(spec(b, DestBase + 3, 9));

    // A poisoned tenth flit still counts as overlength
    p = spec(c, DestBase + 4, 10);
    p.poison_at = 9;
    enqueue(p);
    enqueue(spec(c, DestBase + 5, 9));
    wait_quiet(800, "overlength");
    expect_only(CauseOverlength, 3);
    expect_released(3);
    final_checks("overlength");
  endtask

  task automatic test_truncation();
    pkt_spec_t p;
    int        a;
    int        b;
    int        c;
    start_test(default_cfg());
    a = legal_vc(0);
    b = legal_vc(1);
    c = legal_vc(2);

    // Three of five flits, then a new packet
    p = spec(a, DestBase, 5);
    p.sent = 3;
    enqueue(p);
    enqueue(spec(a, DestBase + 1, 2));

    // The truncating header is itself bad
    p = spec(b, DestBase + 2, 4);
    p.sent = 2;
    enqueue(p);
    p = spec(b, DestBase + 3, 3);
    p.bad_check = 1'b1;
    enqueue(p);
    enqueue(spec(b, DestBase + 4, 2));

    // Only the header of the truncated packet was written
    p = spec(c, DestBase + 5, 5);
    p.sent = 1;
    enqueue(p);
    enqueue(spec(c, DestBase + 6, 9));
    wait_quiet(800, "truncation");
    expect_only(CauseTruncation, 3, CauseHdrCheck, 1);
    expect_released(3);
    final_checks("truncation");
  endtask

  task automatic test_open_timeout();
    port_cfg_t c;
    pkt_spec_t p;
    int        a;
    int        b;
    int        d;
    int        e;
    c = default_cfg();
    c.open_timeout = 16'd40;
    start_test(c);
    a = legal_vc(0);
    b = legal_vc(1);
    d = legal_vc(2);
    e = legal_vc(3);

    // The last packet of VC a loses its tail while VC b keeps the link busy
    p = spec(a, DestBase, 5);
    p.sent = 4;
    enqueue(p);
    for (int i = 0; i < 6; i++) begin
      p = spec(b, DestBase + 1 + i, 3);
      p.delay = 12 * i;
      enqueue(p);
    end
    wait_cycles(120);
    model.check_counts("open_timeout after the deadline");
    expect_only(CauseTruncation, 1);

    // The late tail is dropped without a count, and the next packet goes through
    stray(a, 1, 1'b1, 1'b0);
    enqueue(spec(a, DestBase + 8, 3));

    // A timed-out VC takes the next header directly
    p = spec(d, DestBase + 9, 3);
    p.sent = 2;
    enqueue(p);
    wait_cycles(100);
    enqueue(spec(d, DestBase + 10, 2));

    // A slow packet inside the timeout is kept
    p = spec(e, DestBase + 11, 4);
    p.spacing = 20;
    enqueue(p);
    wait_quiet(800, "open_timeout");
    expect_only(CauseTruncation, 2);
    expect_released(6 + 3);
    final_checks("open_timeout");
  endtask

  task automatic test_bad_vc();
    pkt_spec_t p;
    port_cfg_t c;
    int        masked;
    int        bad;
    c = default_cfg();
    start_test(c);
    masked = legal_vc(2);
    bad = (Build == BuildDragonfly) ? illegal_vc() : 0;

    // An illegal VC with payload, credited on the VC received
    if (Build == BuildDragonfly) begin
      enqueue(spec(bad, DestBase, 4));
      enqueue(spec(bad, DestBase + 1, 1));
      wait_quiet(300, "bad_vc by role");
    end

    // A VC removed from the mask
    cfg_drv.legal_vcs[masked] = 1'b0;
    wait_cycles(4);
    enqueue(spec(masked, DestBase + 2, 3));
    enqueue(spec(masked, DestBase + 3, 1));
    wait_quiet(300, "bad_vc by mask");
    cfg_drv.legal_vcs[masked] = 1'b1;
    wait_cycles(4);
    enqueue(spec(masked, DestBase + 4, 3));
    wait_quiet(300, "bad_vc unmasked");

    // A terminal port takes level 0 only
    if (Build == BuildDragonfly) begin
      cfg_drv.role = RoleTerminal;
      wait_cycles(4);
      enqueue(spec(1, DestBase + 5, 2));
      enqueue(spec(4, DestBase + 6, 2));
      wait_quiet(300, "bad_vc on a terminal port");
      cfg_drv.role = RoleLocal;
      wait_cycles(4);
    end
    enqueue(spec(legal_vc(0), DestBase + 7, 5));
    wait_quiet(500, "bad_vc");
    if (Build == BuildDragonfly) begin
      expect_only(CauseBadVc, 5);
      expect_released(3);
    end else begin
      expect_only(CauseBadVc, 2);
      expect_released(2);
    end
    final_checks("bad_vc");
  endtask

  task automatic test_dest_range();
    port_cfg_t c;
    c = default_cfg();
    c.dest_limit = 20'h01000;
    start_test(c);
    enqueue(spec(legal_vc(0), 20'h01001, 1));
    enqueue(spec(legal_vc(0), 20'h01000, 2));
    enqueue(spec(legal_vc(1), 20'hFFFFF, 6));
    enqueue(spec(legal_vc(1), 20'h00FFF, 1));
    wait_quiet(500, "dest_range");
    expect_only(CauseDestRange, 2);
    expect_released(2);
    final_checks("dest_range");
  endtask

  task automatic test_framing();
    int a;
    int b;
    start_test(default_cfg());
    a = legal_vc(0);
    b = legal_vc(1);

    // A run of three is one count
    stray(a, 3, 1'b0, 1'b0);
    enqueue(spec(a, DestBase, 2));

    // A run that ends with last and interleaves with another VC
    stray(a, 2, 1'b1, 1'b0);
    enqueue(spec(b, DestBase + 1, 9));
    wait_quiet(300, "framing runs");

    // A stray flit straight after a good packet
    enqueue(spec(b, DestBase + 2, 3));
    stray(b, 1, 1'b0, 1'b0);
    enqueue(spec(b, DestBase + 3, 1));
    wait_quiet(500, "framing");
    expect_only(CauseFraming, 3);
    expect_released(4);
    final_checks("framing");
  endtask

  task automatic test_route_faults();
    pkt_spec_t        p;
    logic      [19:0] dest  [4];
    cause_e           causes[4];
    start_test(default_cfg());
    causes = '{CauseUnknownDest, CauseTableUncorr, CauseBadVc, CauseBadTurn};
    for (int i = 0; i < 4; i++) begin
      dest[i] = 20'h00200 + 20'(i);
      set_route(dest[i], 1'b0, 0, 0, 0, causes[i]);
    end

    // Closed before the result, open when it comes, and the boundary length
    for (int i = 0; i < 4; i++) begin
      enqueue(spec(legal_vc(i % 3), dest[i], 1));
      enqueue(spec(legal_vc(i % 3), dest[i], 9));
      enqueue(spec(legal_vc(i % 3), dest[i], 6));
      enqueue(spec(legal_vc(i % 3), DestBase + i, 3));
      wait_quiet(600, "route_faults");
    end

    // A poisoned payload flit found before the route result keeps its own cause
    p = spec(legal_vc(0), dest[0], 5);
    p.poison_at = 1;
    enqueue(p);
    wait_quiet(500, "route_faults");
    expect_only(CauseUnknownDest, 3, CauseTableUncorr, 3, CauseBadVc, 3, CauseBadTurn, 3,
                CausePoison, 1);
    expect_released(4);
    final_checks("route_faults");
  endtask

  task automatic test_priority();
    pkt_spec_t p;
    port_cfg_t c;
    int        masked;
    c = default_cfg();
    c.dest_limit = 20'h01000;
    start_test(c);

    // Poison before header check
    p = spec(legal_vc(0), DestBase, 2);
    p.poison_at = 0;
    p.bad_check = 1'b1;
    enqueue(p);

    // Header check before bad VC
    masked = legal_vc(1);
    cfg_drv.legal_vcs[masked] = 1'b0;
    wait_cycles(4);
    p = spec(masked, DestBase, 1);
    p.bad_check = 1'b1;
    enqueue(p);

    // Bad VC before destination range
    p.bad_check = 1'b0;
    p.dest = 20'h02000;
    p.len = 3;
    p.sent = 3;
    enqueue(p);

    // Destination range before the route result
    set_route(20'h03000, 1'b0, 0, 0, 0, CauseUnknownDest);
    p = spec(legal_vc(0), 20'h03000, 2);
    enqueue(p);
    wait_quiet(500, "priority");
    expect_only(CausePoison, 1, CauseHdrCheck, 1, CauseBadVc, 1, CauseDestRange, 1);
    expect_released(0);
    final_checks("priority");
  endtask

  // A failed route result counts only for a packet that reaches its tail intact, so a later
  // poisoned flit, truncation, open-packet timeout or link-down of the same packet takes its
  // own cause instead.
  task automatic test_route_precedence();
    pkt_spec_t p;
    port_cfg_t c;
    c = default_cfg();
    c.open_timeout = 16'd40;
    start_test(c);
    set_route(20'h00200, 1'b0, 0, 0, 0, CauseUnknownDest);
    p = spec(legal_vc(0), 20'h00200, 9);
    p.poison_at = 8;
    enqueue(p);
    p = spec(legal_vc(1), 20'h00200, 9);
    p.sent = 8;
    enqueue(p);
    p = spec(legal_vc(1), DestBase, 2);
    p.delay = 30;
    enqueue(p);
    p = spec(legal_vc(2), 20'h00200, 9);
    p.sent = 8;
    enqueue(p);
    wait_cycles(120);
    p = spec(legal_vc(3), 20'h00200, 9);
    p.sent = 8;
    enqueue(p);
    while (queued_flits() != 0) @(posedge clk);
    wait_cycles(15);
    link_drv = 1'b0;
    wait_quiet(500, "route_precedence");
    wait_until_ready(100);
    expect_only(CausePoison, 1, CauseTruncation, 2, CauseLinkDown, 1);
    expect_released(1);
    model.check_counts("route_precedence");
    model.check_drained("route_precedence");
  endtask

  // LINK SESSIONS
  // Released packets stay behind a stalled column across link-down, so they are the residue of
  // the next session. ready_o rises without waiting for them, and the next session is paid only
  // the slots that are free.
  task automatic test_link_down();
    pkt_spec_t p;
    int        a;
    int        b;
    int        c;
    int        held;
    start_test(default_cfg());
    a = legal_vc(0);
    b = legal_vc(1);
    c = legal_vc(2);

    // Released packets wait behind a column without row credits
    row_block[0] = 1'b1;
    set_route(20'h00300, 1'b1, 1, 0, 2, CauseNone);
    for (int i = 0; i < 4; i++) enqueue(spec(c, 20'h00300, 9));
    wait_quiet(600, "link_down fill", 2'b01);
    held = model.total_used();

    // VC a open mid-packet, VC b loses its tail just before link-down, and a flit in the
    // link-down cycle itself
    strict_order = 1'b1;
    p = spec(a, DestBase, 9);
    p.sent = 5;
    enqueue(p);
    p = spec(b, DestBase + 1, 5);
    p.sent = 4;
    enqueue(p);
    p = spec(c, DestBase + 2, 1);
    p.link_down_at_end = 1'b1;
    enqueue(p);
    while (link_drv) @(posedge clk);
    strict_order = 1'b0;
    wait_cycles(60);
    if (!ready) model.error("ready_o low 60 cycles after link-down with only the residue held");
    if (model.total_used() != held)
      model.error($sformatf(
                  "buffer holds %0d slots after link-down, expected %0d", model.total_used(), held
                  ));
    expect_only(CauseLinkDown, 2);

    // A session with the residue still held carries traffic with exact credits
    link_on();
    for (int i = 0; i < 12; i++) enqueue(spec(legal_vc(i % 4), DestBase + 16 + i, 1 + i % 9));
    enqueue(spec(a, DestBase + 40, 3));
    enqueue(spec(b, DestBase + 41, 3));
    wait_quiet(1000, "link_down second session", 2'b01);
    model.check_counts("link_down second session");
    check_upstream("link_down second session");

    // A tx discard in progress holds ready low
    tx_busy_drv = 1'b1;
    link_drv = 1'b0;
    wait_cycles(40);
    if (ready) model.error("ready_o high during a tx discard");
    tx_busy_drv = 1'b0;
    wait_until_ready(20);

    // The residue drains in a third session
    link_on();
    row_block[0] = 1'b0;
    for (int i = 0; i < 6; i++) enqueue(spec(legal_vc(i % 3), DestBase + 48 + i, 2 + i));
    wait_quiet(2000, "link_down third session");
    expect_only(CauseLinkDown, 2);
    expect_released(4 + 14 + 6);
    final_checks("link_down");
  endtask

  // A packet whose tail arrives in the last cycle of the session is closed, not open, so it
  // is decided by its route result and drains without credit.
  task automatic test_link_down_closed();
    pkt_spec_t p;
    start_test(default_cfg());
    strict_order = 1'b1;
    enqueue(spec(legal_vc(1), DestBase, 2));
    p = spec(legal_vc(0), DestBase + 1, 3);
    p.link_down_after_end = 1'b1;
    enqueue(p);
    while (link_drv) @(posedge clk);
    strict_order = 1'b0;
    wait_quiet(300, "link_down_closed drain");
    wait_until_ready(50);
    expect_only();
    expect_released(2);
    model.check_counts("link_down_closed");
    model.check_drained("link_down_closed");
    link_on();
    enqueue(spec(legal_vc(0), DestBase + 2, 4));
    wait_quiet(300, "link_down_closed second session");
    expect_released(3);
    final_checks("link_down_closed");
  endtask

  task automatic test_port_reset();
    pkt_spec_t p;
    int        a;
    start_test(default_cfg());
    a = legal_vc(0);
    enqueue(spec(legal_vc(1), DestBase, 4));
    p = spec(a, DestBase + 1, 6);
    p.sent = 3;
    enqueue(p);
    wait_cycles(40);

    // Port reset ends the session while the link layer still has the link up
    cfg_drv.port_reset = 1'b1;
    wait_cycles(6);
    enqueue(spec(legal_vc(2), DestBase + 2, 2));
    wait_cycles(20);
    if (ready) model.error("ready_o high during port reset");
    link_drv = 1'b0;
    wait_cycles(20);
    expect_only(CauseLinkDown, 1);
    model.check_counts("port_reset");
    model.check_drained("port_reset");

    // Release, new session, traffic
    link_on();
    for (int i = 0; i < 8; i++) enqueue(spec(legal_vc(i % 3), DestBase + 8 + i, 2 + i));
    wait_quiet(800, "port_reset second session");
    expect_only(CauseLinkDown, 1);
    expect_released(1 + 8);
    final_checks("port_reset");
  endtask

  // CREDIT ADVERTISEMENT
  // The upstream starts each session with every credit held. The first session leaves 200 slots
  // behind a stalled column, so the second is paid only the 56 free slots: VC 0's reserve, the
  // reserves of VCs 1 to 5 and two credits of VC 6. Once VC 0 has used what it was paid, a packet
  // it sends before its next credit is an overrun. As the residue drains, the reserves of VCs 6
  // and 7 are paid and then VC 0's pool. After port reset, ready_o rises with slots still held,
  // and the session that follows is paid the free slots only.
  task automatic wait_settled(string where);
    int waited;
    waited = 0;
    while (queued_flits() != 0 || !model.owed_known || !model.settled()) begin
      @(posedge clk);
      if (waited++ > 1000) begin
        model.error($sformatf("%s: the rx's credits did not settle", where));
        finish_test();
      end
    end
    wait_cycles(4);
  endtask

  task automatic test_advertise();
    port_cfg_t c;
    int        a;
    int        b;
    int        z;
    int        held;
    c = default_cfg();
    c.dest_limit = 20'h01000;
    start_test(c);
    a = legal_vc(0);
    b = legal_vc(1);
    z = legal_vc(2);
    set_route(20'h00400, 1'b1, 0, 0, 0, CauseNone);
    for (int i = 0; i < 16; i++)
      set_route(DestBase + 20'h40 + 20'(i), 1'b1, 1, 1, i % NumVcs, CauseNone);
    row_block[0] = 1'b1;

    // Session 1 leaves 200 slots behind the stalled column
    use_row_credits();
    fill_held(a, Reserve + Shared);
    fill_held(b, 7);
    wait_quiet(3000, "advertise fill", 2'b01);
    held = model.total_used();
    if (held != 200) model.error($sformatf("advertise fill holds %0d slots, 200 expected", held));
    link_drv = 1'b0;
    wait_cycles(3);
    wait_until_ready(ReadyBound + 4);

    // Session 2 is paid the free slots only
    link_on();
    wait_settled("advertise second session");
    metrics.push_back($sformatf(
                      "METRIC advertise residue=%0d payable=%0d vc0_paid=%0d vc1_paid=%0d vc7_paid=%0d",
                      model.residue_start,
                      model.payable,
                      model.owed_paid[0],
                      model.owed_paid[1],
                      model.owed_paid[7]
                      ));
    if (model.residue_start != held || model.payable != Slots - held)
      model.error($sformatf(
                  "session started with residue %0d and %0d payable, expected %0d and %0d",
                  model.residue_start,
                  model.payable,
                  held,
                  Slots - held
                  ));

    // VC 0 uses up what it was paid, and a packet sent before its next credit finds no slot
    enqueue(spec(a, 20'h00400, Reserve));
    wait_settled("advertise VC 0 credits used");
    if (txq[a].size() != 0) model.error("testbench: VC 0 could not use the credits it was paid");
    enqueue_rogue(a, DestBase, 2);
    wait_settled("advertise overrun");
    expect_only(CauseOverrun, 1);

    // Traffic within the credits paid. VC a waits for its credits.
    for (int i = 0; i < 6; i++) enqueue(spec((i % 2) ? z : b, DestBase + 20'h40 + 20'(i), 1 + i));
    for (int i = 0; i < 3; i++) enqueue(spec(a, DestBase + 20'h48 + 20'(i), 9 - i));
    wait_cycles(300);
    if (txq[a].size() == 0) model.error("testbench: VC 0 sent with no credit returned");

    // The residue drains and pays VCs 1 to 7, then VC 0
    row_block[0] = 1'b0;
    wait_quiet(5000, "advertise drain");
    final_checks("advertise drain");

    // After port reset ready_o does not wait for the held slots
    row_block[0] = 1'b1;
    fill_held(b, 20);
    wait_quiet(2000, "advertise port reset fill", 2'b01);
    held = model.total_used();
    cfg_drv.port_reset = 1'b1;
    wait_cycles(6);
    link_drv = 1'b0;
    wait_cycles(10);
    cfg_drv.port_reset = 1'b0;
    wait_until_ready(ReadyBound);
    if (model.total_used() != held)
      model.error($sformatf(
                  "buffer holds %0d slots when ready_o rises after port reset, expected %0d",
                  model.total_used(),
                  held
                  ));

    // The session after port reset is paid the free slots, and the residue drains in it
    link_on();
    wait_settled("advertise after port reset");
    if (model.residue_start != held || model.payable != Slots - held)
      model.error($sformatf(
                  "session after port reset started with residue %0d and %0d payable, expected %0d and %0d",
                  model.residue_start,
                  model.payable,
                  held,
                  Slots - held
                  ));
    check_upstream("advertise after port reset");
    for (int i = 0; i < 2; i++) enqueue(spec(legal_vc(i), DestBase + 20'h50 + 20'(i), 5));
    row_block[0] = 1'b0;
    wait_quiet(2000, "advertise");
    expect_only(CauseOverrun, 1);
    expect_released(24 + 1 + 9 + 3 + 2);
    final_checks("advertise");
  endtask

  // FREES AT SESSION START
  // The link comes up while a backlog drains one slot per cycle, swept so that a free meets the
  // cycle the session starts. Such a slot is free at the start, and every owed credit is paid
  // once the backlog is gone.
  task automatic test_start_free();
    start_test(default_cfg());
    set_route(20'h00400, 1'b1, 0, 0, 0, CauseNone);
    for (int d = 0; d < 12; d++) begin
      row_block[0] = 1'b1;
      fill_held(legal_vc(d % 3), 30);
      wait_quiet(2000, "start_free fill", 2'b01);
      link_drv = 1'b0;
      wait_cycles(3);
      wait_until_ready(ReadyBound + 4);
      row_block[0] = 1'b0;
      wait_cycles(d);
      link_drv = 1'b1;
      while (!model.session) @(posedge clk);
      wait_quiet(2000, "start_free");
      check_upstream("start_free");
      metrics.push_back($sformatf("METRIC start_free offset=%0d residue=%0d", d, model.residue_start
                        ));
    end
    expect_only();
    final_checks("start_free");
  endtask

  // HEADER FAULTS BY VC STATE
  // Header faults on a VC that discards the rest of a poisoned packet, on a VC with an open
  // packet (which they truncate), and a bad VC by mask on an open and on a discarding VC.
  task automatic test_discard_faults();
    pkt_spec_t p;
    port_cfg_t c;
    int        a;
    int        b;
    int        d;
    c = default_cfg();
    c.dest_limit = 20'h01000;
    start_test(c);
    a = legal_vc(0);
    b = legal_vc(1);
    d = legal_vc(2);
    for (int open = 0; open < 2; open++) begin
      for (int k = 0; k < 3; k++) begin
        p = spec(open ? b : a, DestBase + 20'(8 * open + k), 6);
        if (!open) p.poison_at = 1;
        p.sent = 3;
        enqueue(p);
        p = spec(open ? b : a, DestBase + 20'h20 + 20'(8 * open + k), 2);
        case (k)
          0:       p.bad_check = 1'b1;
          1:       p.dest = 20'h02000 + 20'(k);
          default: p.poison_at = 0;
        endcase
        enqueue(p);
        enqueue(spec(open ? b : a, DestBase + 20'h40 + 20'(8 * open + k), 3));
        wait_quiet(500, "discard_faults");
      end
    end

    // Bad VC by mask on an open VC, then on a discarding VC
    for (int open = 0; open < 2; open++) begin
      p = spec(d, DestBase + 20'h60 + 20'(open), 6);
      if (!open) p.poison_at = 1;
      p.sent = 3;
      enqueue(p);
      while (queued_flits() != 0) @(posedge clk);
      cfg_drv.legal_vcs[d] = 1'b0;
      wait_cycles(6);
      enqueue(spec(d, DestBase + 20'h64 + 20'(open), 2));
      while (queued_flits() != 0) @(posedge clk);
      wait_cycles(6);
      cfg_drv.legal_vcs[d] = 1'b1;
      wait_cycles(6);
      enqueue(spec(d, DestBase + 20'h68 + 20'(open), 4));
      wait_quiet(500, "discard_faults bad VC");
    end
    expect_only(CausePoison, 6, CauseHdrCheck, 2, CauseDestRange, 2, CauseTruncation, 4, CauseBadVc,
                2);
    expect_released(8);
    final_checks("discard_faults");
  endtask

  // OVERRUN ON AN OPEN VC
  // VC a's last slots go to an open packet, with the shared pool held by VC b. A header sent
  // without credit then truncates the open packet and is an overrun, and later a payload flit
  // sent without credit is an overrun of its own packet.
  task automatic test_overrun_open();
    pkt_spec_t p;
    port_cfg_t c;
    int        a;
    int        b;
    c = default_cfg();
    c.dest_limit = 20'h01000;
    start_test(c);
    a = legal_vc(0);
    b = legal_vc(1);
    set_route(20'h00400, 1'b1, 0, 0, 0, CauseNone);
    hold_in_column(a, Reserve - 3, b, Reserve + Shared, 3000, "overrun_open fill");

    // Header overrun on an open VC
    p = spec(a, DestBase, 6);
    p.sent = 3;
    enqueue(p);
    wait_settled("overrun_open open packet");
    enqueue_rogue(a, DestBase + 1, 1);
    wait_quiet(500, "overrun_open header", 2'b01);
    expect_only(CauseTruncation, 1, CauseOverrun, 1);

    // Payload overrun
    p = spec(a, DestBase + 2, 6);
    p.sent = 3;
    enqueue(p);
    wait_settled("overrun_open second packet");
    stray(a, 1, 1'b0, 1'b1);
    wait_settled("overrun_open payload");
    stray(a, 1, 1'b1, 1'b0);
    wait_quiet(500, "overrun_open payload", 2'b01);
    row_block[0] = 1'b0;
    enqueue(spec(a, DestBase + 3, 4));
    wait_quiet(3000, "overrun_open");
    expect_only(CauseTruncation, 1, CauseOverrun, 2);
    expect_released(24 + 1);
    final_checks("overrun_open");
  endtask

  // OVERRUN ON A DISCARDING VC
  // VC a holds exactly its reserve and VC b the whole shared pool, behind the stalled column.
  // Headers found bad at that boundary leave VC a discarding to the last flit, and a header
  // sent without credit then ends the discard and is an overrun. Every flit of this phase finds
  // no slot, so none is written or credited, and each overrun packet counts once. VC z keeps
  // its own reserve and goes on through the other column meanwhile.
  task automatic test_overrun_discard();
    port_cfg_t c;
    int        a;
    int        b;
    int        z;
    int        held;
    longint    credits_before[NumVcs];
    c = default_cfg();
    c.dest_limit = 20'h01000;
    start_test(c);
    a = legal_vc(0);
    b = legal_vc(1);
    z = legal_vc(2);
    set_route(20'h00400, 1'b1, 0, 0, 0, CauseNone);
    for (int i = 0; i < 4; i++) set_route(DestBase + 20'h10 + 20'(i), 1'b1, 1, 1, i, CauseNone);
    hold_in_column(a, Reserve, b, Reserve + Shared, 3000, "overrun_discard fill");
    held = model.total_used();
    if (held != 2 * Reserve + Shared)
      model.error($sformatf("overrun_discard fill holds %0d slots", held));
    credits_before = pin_credits;

    // A bad header check and its first payload flit, then an overrun header of three flits
    strict_order = 1'b1;
    enqueue_rogue(a, DestBase, 6, .sent(2), .bad_check(1'b1));
    enqueue_rogue(a, DestBase + 1, 3);

    // A poisoned header alone, then a 1-flit overrun
    enqueue_rogue(a, DestBase + 2, 4, .sent(1), .poison_at(0));
    enqueue_rogue(a, DestBase + 3, 1);
    wait_quiet(500, "overrun_discard overruns", 2'b01);
    strict_order = 1'b0;
    expect_only(CauseHdrCheck, 1, CausePoison, 1, CauseOverrun, 2);
    model.check_counts("overrun_discard overruns");
    if (model.total_used() != held)
      model.error($sformatf(
                  "overrun_discard: %0d slots held after the overruns, %0d before",
                  model.total_used(),
                  held
                  ));
    for (int v = 0; v < NumVcs; v++) begin
      if (pin_credits[v] != credits_before[v])
        model.error($sformatf(
                    "overrun_discard: %0d credits returned on VC %0d for flits that found no slot",
                    pin_credits[v] - credits_before[v],
                    v
                    ));
    end
    if (up_used[a] != Reserve)
      model.error($sformatf("overrun_discard: upstream holds %0d credits of VC %0d", up_used[a], a));
    check_upstream("overrun_discard overruns");

    // The other VC goes on through column 1 while column 0 stays stalled
    credits_before = pin_credits;
    for (int i = 0; i < 4; i++) enqueue(spec(z, DestBase + 20'h10 + 20'(i), 5));
    wait_quiet(1000, "overrun_discard other VC", 2'b01);
    expect_released(1 + 22 + 1 + 4);
    if (pin_credits[z] - credits_before[z] != 20)
      model.error($sformatf(
                  "overrun_discard: VC %0d got %0d credits back for 20 flits",
                  z,
                  pin_credits[z] - credits_before[z]
                  ));

    // After the drain VC a carries a packet again
    row_block[0] = 1'b0;
    wait_quiet(3000, "overrun_discard drain");
    enqueue(spec(a, DestBase + 20'h10, 4));
    wait_quiet(500, "overrun_discard");
    expect_only(CauseHdrCheck, 1, CausePoison, 1, CauseOverrun, 2);
    expect_released(1 + 22 + 1 + 4 + 1);
    final_checks("overrun_discard");
  endtask

  // RESERVATION BOUNDARY
  // Queue {vc 0, col 0} is held without row credits after it has used its eight, so every
  // packet routed there stays in the buffer.
  task automatic fill_held(int vc, int flits);
    int left;
    left = flits;
    while (left > 0) begin
      enqueue(spec(vc, 20'h00400, left > 9 ? 9 : left));
      left -= 9;
    end
  endtask

  task automatic use_row_credits();
    enqueue(spec(legal_vc(1), 20'h00400, RowDepth));
    wait_quiet(400, "reservation row credits", 2'b01);
  endtask

  // Column 0 stalled, with VC b filled first and then VC a
  task automatic hold_in_column(int a, int a_flits, int b, int b_flits, int limit, string where);
    row_block[0] = 1'b1;
    use_row_credits();
    fill_held(b, b_flits);
    fill_held(a, a_flits);
    wait_quiet(limit, where, 2'b01);
  endtask

  task automatic test_reservation();
    port_cfg_t c;
    int        a;
    int        b;
    c = default_cfg();
    c.dest_limit = 20'h01000;
    start_test(c);
    a = legal_vc(0);
    b = legal_vc(1);
    set_route(20'h00400, 1'b1, 0, 0, 0, CauseNone);

    // VC b holds its reserve and the whole shared pool, VC a exactly its reserve
    hold_in_column(a, Reserve, b, Reserve + Shared, 2000, "reservation fill");
    if (model.total_used() != 2 * Reserve + Shared)
      model.error($sformatf("reservation fill holds %0d slots", model.total_used()));

    // Bad packets at the boundary, sent without credit
    enqueue_rogue(a, DestBase, 3, .bad_check(1'b1));
    enqueue_rogue(a, DestBase + 1, 3);
    enqueue_rogue(a, DestBase + 2, 1);
    enqueue_rogue(a, 20'h02000, 2);
    enqueue_rogue(a, DestBase + 3, 2, .poison_at(0));
    stray(a, 2, 1'b0, 1'b1);
    wait_quiet(400, "reservation overruns", 2'b01);
    expect_only(CauseHdrCheck, 1, CauseOverrun, 2, CauseDestRange, 1, CausePoison, 1, CauseFraming,
                1);
    model.check_counts("reservation overruns");

    // Drain everything with exact counts
    row_block[0] = 1'b0;
    wait_quiet(3000, "reservation drain");
    final_checks("reservation drain");

    // One shared slot left: the header takes it and the poisoned payload finds none
    hold_in_column(a, Reserve, b, Reserve + Shared - 1, 2000, "reservation refill");
    enqueue_rogue(a, DestBase + 4, 3, .poison_at(1));
    wait_quiet(400, "reservation last slot", 2'b01);

    // The header's slot comes back through the walker and carries the next packet
    enqueue(spec(a, DestBase + 5, 1));
    wait_quiet(400, "reservation reuse", 2'b01);
    row_block[0] = 1'b0;
    wait_quiet(3000, "reservation");
    expect_only(CauseHdrCheck, 1, CauseOverrun, 2, CauseDestRange, 1, CausePoison, 2, CauseFraming,
                1);
    final_checks("reservation");
  endtask

  // Released packets that wait for row credits keep the buffer busy by the definition of idle,
  // so a stalled column must never count a leak, however long it lasts. A true leak (a slot
  // owned by no packet) cannot be made from the unit's ports, so only this negative check runs.
  task automatic test_leak();
    port_cfg_t c;
    c = default_cfg();
    c.leak_timeout = 16'd64;
    start_test(c);
    set_route(20'h00400, 1'b1, 0, 0, 0, CauseNone);
    row_block[0] = 1'b1;
    use_row_credits();
    fill_held(legal_vc(0), 20);
    fill_held(legal_vc(1), 9);
    wait_quiet(400, "leak fill", 2'b01);
    if (model.total_used() == 0) model.error("leak: nothing held behind the stalled column");
    wait_cycles(64 * 40);
    if (model.obs_count[CauseLeak] != 0 || model.inbuf_leak_records != 0)
      model.error($sformatf(
                  "leak counted %0d times (%0d records) while released packets waited for row credits",
                  model.obs_count[CauseLeak],
                  model.inbuf_leak_records
                  ));
    model.check_counts("leak while the column is stalled");

    // Empty and idle is no leak either
    row_block[0] = 1'b0;
    wait_quiet(400, "leak drain");
    wait_cycles(64 * 6);
    final_checks("leak");
  endtask

  // An open packet that waits for its next flit leaves the buffer idle by the definition of the
  // leak cause (nothing written, read, released, discarded or walked, and no released packet
  // queued), so with the open-packet timeout off each such idle period counts one leak.
  task automatic test_leak_open();
    port_cfg_t c;
    pkt_spec_t p;
    c = default_cfg();
    c.leak_timeout = 16'd64;
    c.open_timeout = '0;
    start_test(c);
    model.leak_allowed = 1'b1;
    for (int period = 0; period < 2; period++) begin
      p = spec(legal_vc(period), DestBase + period, 6);
      p.sent = 3;
      enqueue(p);
      while (queued_flits() != 0) @(posedge clk);
      wait_cycles(64 * 6);
      if (model.obs_count[CauseLeak] != period + 1 || model.inbuf_leak_records != period + 1)
        model.error($sformatf(
                    "idle period %0d with an open packet: %0d leak counts and %0d records, expected %0d",
                    period,
                    model.obs_count[CauseLeak],
                    model.inbuf_leak_records,
                    period + 1
                    ));

      // The rest of the packet ends the idle period
      stray(legal_vc(period), 3, 1'b1, 1'b0);
      wait_quiet(400, "leak_open tail");
      wait_cycles(64 * 4);
    end
    if (model.obs_count[CauseLeak] != 2)
      model.error($sformatf("leak counted %0d times, expected 2", model.obs_count[CauseLeak]));
    expect_only();
    expect_released(2);
    final_checks("leak_open");
  endtask

  // TRUNCATION BESIDE A RELEASE
  // A closed packet waits for its route result while the next packet of its VC is open, and a
  // first flit truncates the open one. The first flit is swept over the cycles around the closed
  // packet's route result, so that the truncation meets the cycle the result comes in and the
  // first cycle the packet may be released. The design may move that release by a cycle, so a
  // truncation on rel_o's own cycle is reported but not required.
  task automatic test_trunc_release();
    pkt_spec_t p;
    int        a;
    int        runs;
    int        failed;
    start_test(default_cfg());
    a = legal_vc(0);
    set_route(20'h00600, 1'b0, 0, 0, 0, CauseUnknownDest);
    runs   = 0;
    failed = 0;
    for (int fail = 0; fail < 2; fail++) begin
      for (int closed_len = 1; closed_len <= 3; closed_len += 2) begin
        for (int open_sent = 1; open_sent <= 2; open_sent++) begin
          for (int d = 2; d <= 12; d++) begin
            p = spec(a, fail ? 20'h00600 : DestBase + 20'(d), closed_len);
            enqueue(p);
            p = spec(a, DestBase + 20'h20 + 20'(d), 6);
            p.sent = open_sent;
            enqueue(p);
            p = spec(a, DestBase + 20'h40 + 20'(d), 1 + d % 3);
            p.delay = d;
            enqueue(p);
            wait_quiet(400, "trunc_release");
            runs++;
            if (fail) failed++;
          end
        end
      end
    end
    expect_only(CauseTruncation, runs, CauseUnknownDest, failed);
    expect_released(2 * runs - failed);
    metrics.push_back($sformatf(
                      "METRIC trunc_release runs=%0d trunc_at_route_result=%0d trunc_after_route_result=%0d trunc_at_release=%0d",
                      runs,
                      model.hit_trunc_route,
                      model.hit_trunc_route_next,
                      model.hit_trunc_rel
                      ));
    if (model.hit_trunc_route == 0)
      model.error("no truncation in the cycle a closed packet's route result came in");
    if (model.hit_trunc_route_next == 0)
      model.error("no truncation in the cycle after a closed packet's route result came in");
    final_checks("trunc_release");
  endtask

  // ERROR RECORDS
  // Every fault the ingress counts presents one record on err_o with its cause and, as detail,
  // the VC and the low 13 bits of the counted packet's destination (zero for framing). Faults
  // come in bursts on several VCs so that two counts meet in one cycle.
  task automatic test_err_records();
    port_cfg_t        c;
    pkt_spec_t        p;
    int               vcs  [4];
    int               bad;
    int               vc;
    int               kind;
    logic      [19:0] dest;
    c = default_cfg();
    c.dest_limit = 20'h01000;
    c.open_timeout = 16'd60;
    if (Build == BuildClos) c.legal_vcs = 8'h7F;
    start_test(c);
    model.check_records = 1'b1;
    for (int i = 0; i < 4; i++) vcs[i] = legal_vc(i);
    bad = illegal_vc();
    set_route(20'h00A00, 1'b0, 0, 0, 0, CauseUnknownDest);
    set_route(20'h00A01, 1'b0, 0, 0, 0, CauseTableUncorr);
    set_route(20'h00A02, 1'b0, 0, 0, 0, CauseBadVc);
    set_route(20'h00A03, 1'b0, 0, 0, 0, CauseBadTurn);

    // Bursts of mixed faults
    for (int round = 0; round < 24; round++) begin
      for (int n = 0; n < 10; n++) begin
        vc   = vcs[below(4)];
        dest = 20'h00100 + 20'(below(20'h0E00));
        kind = below(9);
        p    = spec(vc, dest, 1 + below(3));
        case (kind)
          0: p.bad_check = 1'b1;
          1: p.poison_at = below(p.len);
          2: p.vc = bad;
          3: p.dest = 20'h01001 + 20'(below(20'h7FFF));
          4: p.dest = 20'h00A00 + 20'(below(4));
          5: begin
            p.len  = 10;
            p.sent = 10;
          end
          default: ;
        endcase
        if (kind == 6) begin
          stray(vc, 1 + below(2), 1'b0, 1'b0);
        end else if (kind == 7) begin
          // A truncating header that is bad itself counts twice in one cycle
          p.len  = 5;
          p.sent = 2;
          enqueue(p);
          p = spec(vc, 20'h00100 + 20'(below(20'h0E00)), 2);
          p.bad_check = below(2);
          enqueue(p);
        end else begin
          enqueue(p);
        end
      end
      wait_quiet(800, "err_records burst");
    end

    // Open-packet timeout
    p = spec(vcs[3], 20'h00777, 6);
    p.sent = 2;
    enqueue(p);
    wait_cycles(120);

    // Several open packets at a link-down
    for (int i = 0; i < 3; i++) begin
      p = spec(vcs[i], 20'h00300 + 20'(i * 20'h111), 6);
      p.sent = 3;
      enqueue(p);
    end
    while (queued_flits() != 0) @(posedge clk);
    wait_cycles(4);
    link_drv = 1'b0;
    wait_quiet(800, "err_records link-down");
    wait_until_ready(200);
    model.check_counts("err_records after link-down");
    if (model.count_of(CauseLinkDown) != 3) model.error("link-down did not cut three packets");

    // A clean session afterwards
    link_on();
    for (int i = 0; i < 6; i++) enqueue(spec(vcs[i%4], DestBase + 20'(i), 1 + i));
    wait_quiet(800, "err_records second session");
    metrics.push_back($sformatf(
                      "METRIC err_records records=%0d multi_count_cycles=%0d",
                      model.records_seen,
                      model.hit_multi_count
                      ));
    if (model.hit_multi_count == 0) model.error("no two counts met in one cycle");
    final_checks("err_records");
  endtask

  // SAME-CYCLE HAZARDS
  task automatic test_hazards();
    pkt_spec_t p;
    int        a;
    int        b;
    int        z;
    start_test(default_cfg());
    a = legal_vc(0);
    b = legal_vc(1);
    z = legal_vc(2);
    set_route(20'h00500, 1'b1, 0, 1, 3, CauseNone);
    set_route(20'h00501, 1'b1, 1, 1, 3, CauseNone);
    set_route(20'h00502, 1'b0, 0, 0, 0, CauseUnknownDest);
    set_route(20'h00503, 1'b1, 0, 0, 5, CauseNone);

    // Appends to a queue around the read of its last slot, at two read rates
    for (int slow = 0; slow < 2; slow++) begin
      row_delay_min = slow ? 6 : 1;
      row_delay_max = slow ? 12 : 1;
      for (int len = 1; len <= 2; len++) begin
        for (int d = 0; d < 26; d++) begin
          enqueue(spec(a, 20'h00500, 9));
          p = spec(b, 20'h00501, len);
          p.delay = d;
          enqueue(p);
          wait_quiet(400, "hazards append");
        end
      end
    end

    // Discards on one VC in the cycles releases happen on another: a failed packet of VC b is
    // slotted into every position of a good packet of VC a on the link
    row_delay_min = 1;
    row_delay_max = 3;
    strict_order  = 1'b1;
    for (int len_a = 1; len_a <= 9; len_a++) begin
      for (int fail_len = 1; fail_len <= 9; fail_len += 8) begin
        for (int j = 0; j <= len_a; j++) begin
          p = spec(a, 20'h00503, len_a);
          p.seq_base = tx_seq;
          enqueue(p);
          p = spec(b, 20'h00502, fail_len);
          p.seq_base = tx_seq - 2 * len_a + 2 * j - 1;
          enqueue(p);
          wait_quiet(400, "hazards release and discard");
        end
      end
    end
    strict_order = 1'b0;

    // Walker frees beside reads
    for (int d = 0; d < 12; d++) begin
      enqueue(spec(a, 20'h00503, 1));
      enqueue(spec(a, 20'h00503, 9));
      p = spec(b, 20'h00502, 1);
      p.delay = d;
      enqueue(p);
      p = spec(z, 20'h00502, 9);
      p.delay = d;
      enqueue(p);
      p = spec(b, 20'h00503, 4);
      p.delay = d + 3;
      p.poison_at = 2;
      enqueue(p);
      wait_quiet(400, "hazards discard");
    end
    expect_only(CauseUnknownDest, 24 + 2 * 54, CausePoison, 12);
    expect_released(2 * 2 * 26 * 2 + 2 * 54 + 12 * 2);
    if (model.hit_free_alloc == 0) model.error("no free in the cycle of an allocation was reached");
    if (model.hit_rel_disc == 0) model.error("no discard in the cycle of a release was reached");
    if (model.hit_two_frees == 0) model.error("no walker free beside a read free was reached");
    if (model.hit_rel_busy_queue == 0)
      model.error("no append to a queue whose last slot was being read was reached");
    metrics.push_back($sformatf(
                      "METRIC hazards free_alloc=%0d rel_disc=%0d two_frees=%0d append_at_tail=%0d",
                      model.hit_free_alloc,
                      model.hit_rel_disc,
                      model.hit_two_frees,
                      model.hit_rel_busy_queue
                      ));
    final_checks("hazards");
  endtask

  // PACKETS HELD OPEN PAST THE STAMP'S WRAP
  // With the open-packet timeout off, each round holds five packets open for exactly the gaps
  // below, at header times of different phases, and sends a 1-flit packet behind each of them.
  // Background 1-flit packets on another VC keep clear of those flit times, so every gap is
  // exact. A header whose true age is 512 or more must leave with a stamp in the old range,
  // and any other header with its true age.
  task automatic test_open_long();
    port_cfg_t        c;
    pkt_spec_t        p;
    int               gaps       [5];
    int               lens       [5];
    int               delays     [5];
    int               busy       [int];
    int               last_time;
    int               background;
    int               true_age;
    int               held;
    logic      [19:0] dest;
    c = default_cfg();
    c.open_timeout = '0;
    start_test(c);
    gaps = '{1023, 1024, 1500, 2100, 700};
    lens = '{2, 2, 4, 3, 2};
    background = legal_vc(5);

    for (int round = 0; round < 2; round++) begin
      busy.delete();
      last_time = 0;
      for (int i = 0; i < 5; i++) begin
        delays[i] = 20 + 61 * i + 131 * round;
        p = spec(legal_vc(i), DestBase + 20'(16 * round + i), lens[i]);
        p.delay = delays[i];
        p.spacing = gaps[i] / (lens[i] - 1);
        enqueue(p);
        enqueue(spec(legal_vc(i), DestBase + 20'(16 * round + 8 + i), 1));
        for (int k = 0; k < lens[i]; k++) busy[delays[i]+k*p.spacing] = 1;
        busy[delays[i]+gaps[i]+1] = 1;
        if (delays[i] + gaps[i] + 1 > last_time) last_time = delays[i] + gaps[i] + 1;
      end
      for (int t = 5; t < last_time; t += 23) begin
        if (busy.exists(t) || busy.exists(t - 1) || busy.exists(t + 1)) continue;
        p = spec(background, DestBase + 20'h40 + 20'(t % 64), 1);
        p.delay = t;
        enqueue(p);
      end
      wait_quiet(last_time + 2000, $sformatf("open_long round %0d", round));
    end

    // Gaps and row-bus ages, with the true age from the model's header cycle
    held = 0;
    foreach (model.all_pkts[n]) begin
      pkt_c pkt;
      pkt  = model.all_pkts[n];
      dest = pkt.hdr[19:0];
      if (!pkt.released || pkt.row_cycle < 0) begin
        model.error($sformatf("open_long: packet %0d never reached the row bus", pkt.id));
        continue;
      end
      true_age = int'(pkt.row_cycle - pkt.hdr_cycle);
      if (dest >= DestBase && dest < DestBase + 32 && dest[3] == 1'b0) begin
        if (int'(pkt.last_write_cycle - pkt.hdr_cycle) != gaps[dest[2:0]])
          model.error($sformatf(
                      "testbench: packet %0d held open %0d cycles, not %0d",
                      pkt.id,
                      pkt.last_write_cycle - pkt.hdr_cycle,
                      gaps[dest[2:0]]
                      ));
        metrics.push_back($sformatf(
                          "METRIC open_long gap=%0d release_age=%0d true_age=%0d stamp_age=%0d",
                          pkt.last_write_cycle - pkt.hdr_cycle,
                          pkt.rel_cycle - pkt.hdr_cycle,
                          true_age,
                          pkt.stamp_age
                          ));
        held++;
      end
      if (true_age >= OldAge ? pkt.stamp_age < OldAge : pkt.stamp_age < true_age)
        model.error($sformatf(
                    "open_long: packet %0d, %0d cycles after its header, leaves with a stamp %0d cycles old",
                    pkt.id,
                    true_age,
                    pkt.stamp_age
                    ));
    end
    if (held != 10) model.error($sformatf("open_long: %0d packets held open, 10 expected", held));
    expect_only();
    final_checks("open_long");
  endtask

  // PACKET-GRANULAR INPUT SCHEDULER
  // Two flows of one input to two columns on one output VC, so the row bus could interleave
  // them flit by flit. First both queues fill behind held row credits and drain with credits
  // to spare. Then column 0 is contested, as if another input of its row held its column
  // channel, and returns each row credit late, so its queue runs dry and the scheduler must
  // move to column 1 and come back.
  localparam logic [19:0] FlowDest = 20'h00200;
  localparam int FlowVc = 3;

  task automatic two_flows(int a, int b, int count);
    for (int n = 0; n < count; n++) begin
      enqueue(spec(a, FlowDest, 9));
      enqueue(spec(b, FlowDest + 1, (n % 3 == 2) ? 5 : 9));
    end
  endtask

  task automatic test_packet_sched();
    int a;
    int b;
    int waited;
    int overlap_ample;
    int flits_ample;
    start_test(default_cfg());
    a = legal_vc(0);
    b = legal_vc(1);
    set_route(FlowDest, 1'b1, 0, 0, FlowVc, CauseNone);
    set_route(FlowDest + 1, 1'b1, 1, 1, FlowVc, CauseNone);
    bus_clear();
    bus_watch = 1'b1;

    // Backlog in both queues, then row credits to spare
    row_hold = 1'b1;
    two_flows(a, b, 8);
    waited = 0;
    while ((queued_flits() != 0 || model.released_pkts < 16) && waited++ < 2000) @(posedge clk);
    row_hold = 1'b0;
    wait_quiet(3000, "packet_sched ample");
    overlap_ample = bus_overlap;
    flits_ample = bus_flits;
    if (bus_overlap < 100)
      model.error($sformatf("packet_sched ample: only %0d cycles with two queues released",
                            bus_overlap));

    // Column 0 contested. Ten pairs kept both queues released for as few as 96 cycles on some
    // seeds, below the floor of 100, so fourteen are sent.
    row_slow[0] = 24;
    two_flows(a, b, 14);
    wait_quiet(6000, "packet_sched contested");
    row_slow[0] = 0;
    if (bus_left_dry == 0)
      model.error("packet_sched contested: the scheduler never left a queue without row credit");
    if (bus_overlap - overlap_ample < 100)
      model.error($sformatf("packet_sched contested: only %0d cycles with two queues released",
                            bus_overlap - overlap_ample));
    metrics.push_back($sformatf(
                      "METRIC packet_sched flits=%0d ample_flits=%0d ample_overlap=%0d contested_overlap=%0d left_dry=%0d gaps_dry=%0d",
                      bus_flits, flits_ample, overlap_ample, bus_overlap - overlap_ample, bus_left_dry,
                      bus_gaps_dry));
    bus_watch = 1'b0;
    expect_released(44);
    expect_only();
    final_checks("packet_sched");
  endtask

  // ZERO-LOAD TIMING
  task automatic test_latency();
    longint t0;
    longint t_rel;
    longint t_row;
    int     lens  [3];
    start_test(default_cfg());
    lens = '{1, 5, 9};
    foreach (lens[i]) begin
      strict_order = 1'b1;
      enqueue(spec(legal_vc(0), DestBase + i, lens[i]));
      @(negedge clk);
      while (!rx_flit.valid) @(negedge clk);
      t0 = cyc;
      while (!rel.valid) @(negedge clk);
      t_rel = cyc;
      while (!row.valid) @(negedge clk);
      t_row = cyc;
      metrics.push_back(
          $sformatf(
          "METRIC latency len=%0d release=%0d row_header=%0d", lens[i], t_rel - t0, t_row - t0));
      wait_quiet(200, "latency");
    end
    expect_released(3);
    final_checks("latency");
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid();
    start_test(default_cfg());
    row_delay_max = 8;
    for (int i = 0; i < 30; i++) enqueue(spec(legal_vc(i % 4), DestBase + i, 1 + i % 9));
    wait_cycles(60);
    do_reset();

    // First cycle after reset: a flit at the pins is ignored
    strict_order = 1'b1;
    link_drv = 1'b1;
    enqueue(spec(legal_vc(0), DestBase, 1));
    wait_cycles(3);
    link_drv = 1'b0;
    wait_cycles(3);
    if (occupancy != 0 || free_count != OccW'(Slots) || !ibuf_empty)
      model.error($sformatf(
                  "after reset occupancy %0d free %0d empty %0d", occupancy, free_count, ibuf_empty
                  ));
    strict_order = 1'b0;
    link_on();
    for (int i = 0; i < 30; i++) enqueue(spec(legal_vc(i % 4), DestBase + i, 1 + i % 9));
    wait_quiet(2000, "reset_mid");
    expect_only();
    expect_released(30);
    final_checks("reset_mid");
  endtask

  // RANDOM TRAFFIC WITH FAULTS AND BACKPRESSURE
  typedef enum int {
    FaultNone,
    FaultHdrCheck,
    FaultPoisonHeader,
    FaultPoisonPayload,
    FaultOverlength,
    FaultLostTail,
    FaultBadVc,
    FaultDestRange,
    FaultFraming,
    FaultRoute
  } fault_e;

  bit random_done = 1'b0;

  // Link sessions: the link goes down with packets open, sometimes after a pause in which
  // every route result comes in, the rest of the upstream queues is lost, and the link comes
  // back once the buffer has drained.
  // Every other session end, the output side stalls a while before link-down and stays stalled
  // into the next session, so released packets are left as its residue. A long stall fills the
  // buffer, and the next session then starts with part of the reserves held back.
  int residue_max = 0;

  task automatic cycle_sessions();
    bit hold;
    while (!random_done) begin
      wait_cycles(1500 + below(1500));
      if (random_done) break;
      hold = below(2);

      // A held row side fills the buffer and the upstream then stops between packets, so a
      // run could end every session with nothing open. Until one link-down is counted, the
      // session ends without the hold and once a packet is open.
      if (model.count_of(CauseLinkDown) == 0) begin
        hold = 1'b0;
        for (int n = 0; n < 3000 && !model.any_open(); n++) @(posedge clk);
      end
      if (hold) begin
        row_hold = 1'b1;
        wait_cycles(below(2) ? below(150) : 300 + below(700));
      end
      tx_hold = 1'b1;
      wait_cycles(below(2) * 10);
      link_drv = 1'b0;
      for (int v = 0; v < NumVcs; v++) txq[v].delete();
      wait_cycles(3);
      wait_until_ready(ReadyBound + 8);
      link_drv = 1'b1;
      while (!model.session) @(posedge clk);
      if (model.residue_start > residue_max) residue_max = model.residue_start;
      wait_cycles(4);
      tx_hold = 1'b0;
      if (hold) begin
        wait_cycles(100 + below(400));
        row_hold = 1'b0;
      end
    end
  endtask

  task automatic test_random(bit sessions, bit records = 1'b0);
    port_cfg_t        c;
    pkt_spec_t        p;
    int               legal      [     $];
    int               vc;
    fault_e           fault;
    logic      [19:0] good_dest;
    bit               after_lost [NumVcs];
    int               packets;
    int               route_turn;
    c = default_cfg();
    c.dest_limit = 20'h7FFFF;
    c.open_timeout = 16'd400;
    c.leak_timeout = 16'h1000;
    if (Build == BuildClos) c.legal_vcs = 8'h7F;
    start_test(c);
    model.check_records = records;
    for (int v = 0; v < NumVcs; v++) begin
      if (vc_legal(Build, cfg_drv, v)) legal.push_back(v);
      after_lost[v] = 1'b0;
    end
    for (int i = 0; i < 32; i++) begin
      set_route(20'h00100 + 20'(i), 1'b1, below(NumRows), below(NumCols), below(NumVcs), CauseNone);
    end
    set_route(20'h00200, 1'b0, 0, 0, 0, CauseUnknownDest);
    set_route(20'h00201, 1'b0, 0, 0, 0, CauseTableUncorr);
    set_route(20'h00202, 1'b0, 0, 0, 0, CauseBadVc);
    set_route(20'h00203, 1'b0, 0, 0, 0, CauseBadTurn);
    idle_pct = 10;
    row_delay_min = 1;
    row_delay_max = 12;

    // Backpressure: columns lose their row credits for a while
    fork
      begin
        while (!random_done) begin
          wait_cycles(200 + below(400));
          row_block[below(NumCols)] = 1'b1;
          wait_cycles(50 + below(250));
          row_block = '0;
        end
      end
      if (sessions) cycle_sessions();
    join_none

    // Route faults take the four causes in turn, so that one run cannot miss the unknown
    // destination by chance.
    route_turn = 0;
    packets = sessions ? 1600 : 700;
    for (int n = 0; n < packets; n++) begin
      while (queued_flits() > 48) @(posedge clk);
      vc = legal[below(legal.size())];
      good_dest = 20'h00100 + 20'(below(32));
      p = spec(vc, good_dest, 1 + below(9));
      fault = FaultNone;
      if (below(100) < 18) fault = fault_e'(1 + below(9));
      if (fault == FaultFraming && after_lost[vc]) fault = FaultNone;
      case (fault)
        FaultHdrCheck:     p.bad_check = 1'b1;
        FaultPoisonHeader: p.poison_at = 0;
        FaultPoisonPayload: begin
          if (p.len == 1) p.len = 2 + below(8);
          p.sent = p.len;
          p.poison_at = 1 + below(p.len - 1);
        end
        FaultOverlength: begin
          p.len  = 10 + below(2);
          p.sent = p.len;
        end
        FaultLostTail: begin
          if (p.len == 1) p.len = 2 + below(8);
          p.sent = 1 + below(p.len - 1);
        end
        FaultBadVc: begin
          for (int v = 0; v < NumVcs; v++) if (!vc_legal(Build, cfg_drv, v)) p.vc = v;
        end
        FaultDestRange:    p.dest = 20'h80000 + 20'(below(1000));
        FaultRoute: begin
          p.dest = 20'h00200 + 20'(route_turn);
          route_turn = (route_turn + 1) % 4;
        end
        default:           ;
      endcase
      enqueue(p);
      if (fault == FaultFraming) stray(vc, 1 + below(3), below(2), 1'b0);
      after_lost[p.vc] = (fault == FaultLostTail);
      if (below(50) == 0) wait_cycles(below(40));
    end
    random_done = 1'b1;
    row_block   = '0;
    wait (!row_hold);
    wait_quiet(20000, "random drain");
    final_checks("random");
    metrics.push_back($sformatf(
                      "METRIC random packets=%0d released=%0d hdr=%0d poison=%0d overlength=%0d trunc=%0d badvc=%0d dest=%0d framing=%0d unknown=%0d uncorr=%0d turn=%0d",
                      model.all_pkts.size(),
                      model.released_pkts,
                      model.count_of(
                          CauseHdrCheck
                      ),
                      model.count_of(
                          CausePoison
                      ),
                      model.count_of(
                          CauseOverlength
                      ),
                      model.count_of(
                          CauseTruncation
                      ),
                      model.count_of(
                          CauseBadVc
                      ),
                      model.count_of(
                          CauseDestRange
                      ),
                      model.count_of(
                          CauseFraming
                      ),
                      model.count_of(
                          CauseUnknownDest
                      ),
                      model.count_of(
                          CauseTableUncorr
                      ),
                      model.count_of(
                          CauseBadTurn
                      )
                      ));
    if (model.count_of(
            CauseTruncation
        ) == 0 || model.count_of(
            CauseFraming
        ) == 0 || model.count_of(
            CauseUnknownDest
        ) == 0 || model.count_of(
            CauseOverlength
        ) == 0 || (sessions && (model.count_of(
            CauseLinkDown
        ) == 0 || model.sessions < 3)))
      model.error("random traffic missed a fault class");
    if (sessions) begin
      metrics.push_back($sformatf(
                        "METRIC random_sessions sessions=%0d linkdown=%0d residue_max=%0d residue_frees=%0d",
                        model.sessions,
                        model.count_of(
                            CauseLinkDown
                        ),
                        residue_max,
                        model.residue_frees
                        ));
      if (residue_max == 0 || model.residue_frees == 0)
        model.error("no session started with a residue");
    end
  endtask

  // READY AFTER A TX DISCARD
  // The ingress half of the rule for ready_o after port reset. With port reset clear and no
  // session, ready_o is low in the first cycle in which tx_discard_busy_i is low again and high
  // in the cycle after it. The output's half drops tx_discard_busy_o in the cycle after the
  // column credit of the last tail, so the two halves give the two cycles of the interface
  // notes. The discard flag falls 1 to 12 cycles after port reset is cleared, and once more in
  // a round with packets held in the buffer.
  typedef struct {
    longint cyc;
    bit     busy;
    bit     ready;
    bit     port_reset;
  } ready_sample_t;

  bit            ready_watch_on = 1'b0;
  ready_sample_t ready_samples  [$];

  always @(negedge clk) begin
    if (rst_n && running && ready_watch_on)
      ready_samples.push_back(ready_sample_t'{cyc: cyc, busy: tx_busy, ready: ready,
                                              port_reset: cfg.port_reset});
  end

  task automatic test_ready_after_discard();
    int     released;
    int     held;
    longint clear_at;
    longint fall_at;
    longint rise_at;
    bit     busy_seen;
    start_test(default_cfg());
    released = 0;
    for (int round = 0; round < 13; round++) begin
      int lag;
      lag = (round < 12) ? round + 1 : 2 + below(8);

      // Some traffic in the session, and in the last round packets held behind a column
      if (round == 12) begin
        row_block[0] = 1'b1;
        set_route(20'h00300, 1'b1, 1, 0, 2, CauseNone);
        for (int i = 0; i < 4; i++) enqueue(spec(legal_vc(2), 20'h00300, 9));
        released += 4;
      end
      for (int i = 0; i < 3; i++) enqueue(spec(legal_vc(i), DestBase + 20'(round * 4 + i), 2 + i));
      released += 3;
      wait_quiet(800, "ready_after_discard traffic", (round == 12) ? 2'b01 : 2'b00);
      held = model.total_used();

      // Port reset with a tx discard begun in it, the link dropped by the link layer, and the
      // discard flag falling lag cycles after the clear
      ready_samples.delete();
      ready_watch_on = 1'b1;
      cfg_drv.port_reset = 1'b1;
      wait_cycles(1);
      tx_busy_drv = 1'b1;
      wait_cycles(2);
      link_drv = 1'b0;
      wait_cycles(4 + below(6));
      cfg_drv.port_reset = 1'b0;
      wait_cycles(lag);
      tx_busy_drv = 1'b0;
      wait_cycles(8);
      ready_watch_on = 1'b0;

      // The cycles at the unit's pins
      clear_at  = -1;
      fall_at   = -1;
      rise_at   = -1;
      busy_seen = 1'b0;
      foreach (ready_samples[i]) begin
        ready_sample_t s;
        s = ready_samples[i];
        if (s.busy) busy_seen = 1'b1;
        if (busy_seen && !s.port_reset && clear_at < 0) clear_at = s.cyc;
        if (busy_seen && !s.busy && fall_at < 0) fall_at = s.cyc;
        if (fall_at >= 0 && s.cyc > fall_at && s.ready && rise_at < 0) rise_at = s.cyc;
      end
      if (clear_at < 0 || fall_at < 0 || fall_at <= clear_at) begin
        model.error($sformatf("testbench: round %0d, port reset clear in cycle %0d and discard flag fall in cycle %0d",
                              round, clear_at, fall_at));
        continue;
      end
      foreach (ready_samples[i]) begin
        ready_sample_t s;
        s = ready_samples[i];
        if (s.cyc <= ready_samples[0].cyc + 1) continue;
        if (s.cyc <= fall_at && s.ready)
          model.error($sformatf("round %0d: ready_o high in cycle %0d, before the cycle after the tx discard flag fell in cycle %0d",
                                round, s.cyc, fall_at));
        if (s.cyc > fall_at && !s.ready)
          model.error($sformatf("round %0d: ready_o low in cycle %0d, %0d cycles after the tx discard flag fell in cycle %0d",
                                round, s.cyc, s.cyc - fall_at, fall_at));
      end
      if (round == 12 && held == 0) model.error("testbench: no packet held behind the column");
      if (model.total_used() != held)
        model.error($sformatf("round %0d: buffer holds %0d slots when ready_o rises, expected %0d",
                              round, model.total_used(), held));
      metrics.push_back($sformatf(
                        "METRIC ready_after_discard round=%0d clear_to_fall=%0d fall_to_rise=%0d held=%0d",
                        round, fall_at - clear_at, rise_at - fall_at, held));

      // A session follows
      row_block[0] = 1'b0;
      link_on();
    end
    wait_quiet(2000, "ready_after_discard");
    expect_only();
    expect_released(released);
    final_checks("ready_after_discard");
  endtask


  // MAIN
  initial begin
    rst_n = 1'b0;
    rx_flit = '0;
    link_up = 1'b0;
    route_rsp = '0;
    row_credit = '0;
    tx_busy = 1'b0;
    now = '0;
    cfg_drv = default_cfg();
    cfg = cfg_drv;
    if (!$value$plusargs("test=%s", test_name)) test_name = "hdr_check";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 32'h9E3779B9 ^ (seed * 32'h85EBCA6B);
    if (rng_state == 0) rng_state = 1;
    max_cycles = 200000;
    model = new(Build, NumRows, NumCols);
    if (crc8({56'h0, 72'h313233343536373839}, 72) != 8'hF4)
      model.error("testbench: CRC-8 check value of 123456789 is not 0xF4");
    case (test_name)
      "hdr_check":        test_hdr_check();
      "poison":           test_poison();
      "overlength":       test_overlength();
      "truncation":       test_truncation();
      "open_timeout":     test_open_timeout();
      "bad_vc":           test_bad_vc();
      "dest_range":       test_dest_range();
      "framing":          test_framing();
      "route_faults":     test_route_faults();
      "priority":         test_priority();
      "route_precedence": test_route_precedence();
      "link_down":        test_link_down();
      "port_reset":       test_port_reset();
      "link_down_closed": test_link_down_closed();
      "random_sessions":  test_random(1'b1);
      "reservation":      test_reservation();
      "leak":             test_leak();
      "leak_open":        test_leak_open();
      "trunc_release":    test_trunc_release();
      "err_records":      test_err_records();
      "random_records":   test_random(1'b0, 1'b1);
      "hazards":          test_hazards();
      "latency":          test_latency();
      "reset_mid":        test_reset_mid();
      "advertise":        test_advertise();
      "start_free":       test_start_free();
      "discard_faults":   test_discard_faults();
      "overrun_open":     test_overrun_open();
      "overrun_discard":  test_overrun_discard();
      "random":           test_random(1'b0);
      "open_long":        test_open_long();
      "packet_sched":     test_packet_sched();
      "ready_after_discard": test_ready_after_discard();
      default:            model.error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
