// Unit testbench of one column of subswitches and output ports against the reference model.

module tb_swout #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 4,
    parameter int unsigned NumCols = 4
);

  import okr_pkg::*;
  import okr_swout_model_pkg::*;

  localparam int unsigned NumInputs = NumRows * NumCols;
  localparam int unsigned MyCol = NumCols - 1;  // a nonzero column exercises the row-bus filter
  localparam int unsigned RowCreditLag = 2;  // register and scheduler cycle of the input buffer
  localparam int unsigned GrantBound = 31 * NumCols;
  localparam int unsigned ZeroLoadBudget = 8;  // row bus at the target tile to header at tx

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk;
  logic   rst_n;
  longint cyc = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic         [  TimeW-1:0] now;
  int_flit_t    [MaxCols-1:0] row_bus       [NumRows];
  vc_credit_t   [MaxCols-1:0] row_credit    [NumRows];
  int_flit_t    [MaxRows-1:0] col_out       [NumRows];
  vc_credit_t   [MaxRows-1:0] col_credit_in [NumRows];
  int_flit_t    [MaxRows-1:0] col_in        [NumRows];
  vc_credit_t   [MaxRows-1:0] col_credit_out[NumRows];
  link_flit_t                 tx_flit       [NumRows];
  link_credit_t               tx_credit     [NumRows];
  logic                       link_up       [NumRows];
  port_cfg_t                  cfg           [NumRows];
  glob_cfg_t                  gcfg;
  logic         [   OccW-1:0] credits_used  [NumRows];
  logic         [        9:0] col_occupancy [NumRows];
  logic                       tx_session    [NumRows];
  logic                       tx_busy       [NumRows];
  logic         [ NumVcs-1:0] drain         [NumRows];
  port_events_t               events        [NumRows];
  err_rec_t                   err           [NumRows];

  for (genvar r = 0; r < NumRows; r++) begin : g_switch
    okr_switch #(
        .NumRows(NumRows),
        .NumCols(NumCols)
    ) u_switch (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .my_col_i    (ColW'(MyCol)),
        .now_i       (now),
        .row_i       (row_bus[r]),
        .row_credit_o(row_credit[r]),
        .col_o       (col_out[r]),
        .col_credit_i(col_credit_in[r])
    );
  end

  for (genvar o = 0; o < NumRows; o++) begin : g_output
    okr_output #(
        .Build  (Build),
        .NumRows(NumRows)
    ) u_output (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .col_i            (col_in[o]),
        .col_credit_o     (col_credit_out[o]),
        .tx_flit_o        (tx_flit[o]),
        .tx_credit_i      (tx_credit[o]),
        .link_up_i        (link_up[o]),
        .cfg_i            (cfg[o]),
        .gcfg_i           (gcfg),
        .credits_used_o   (credits_used[o]),
        .col_occupancy_o  (col_occupancy[o]),
        .tx_session_o     (tx_session[o]),
        .tx_discard_busy_o(tx_busy[o]),
        .drain_o          (drain[o]),
        .events_o         (events[o]),
        .err_o            (err[o])
    );
  end

  // COLUMN WIRING
  // The output at row o takes channel o of the switch at every row r, as in one column of tiles.
  for (genvar o = 0; o < NumRows; o++) begin : g_wire_out
    for (genvar r = 0; r < MaxRows; r++) begin : g_wire_row
      if (r < NumRows) begin : g_used
        assign col_in[o][r] = col_out[r][o];
        assign col_credit_in[r][o] = col_credit_out[o][r];
      end else begin : g_unused
        assign col_in[o][r] = '0;
      end
    end
  end
  for (genvar r = 0; r < NumRows; r++) begin : g_wire_spare
    for (genvar o = NumRows; o < MaxRows; o++) begin : g_spare
      assign col_credit_in[r][o] = '0;
    end
  end

  // TEST STATE
  string       test_name;
  int unsigned seed;
  longint      max_cycles;
  bit          test_done = 1'b0;
  bit          running = 1'b0;
  swout_model  model;
  int unsigned rng_state;
  string       metrics          [$];
  bit          trace = 1'b0;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int below(int n);
    return (n <= 1) ? 0 : int'(rnd() % n);
  endfunction

  function automatic int input_at(int row, int col);
    return (row % NumRows) * NumCols + (col % NumCols);
  endfunction

  typedef struct {
    longint due;
    int     vc;
  } due_t;

  // TRAFFIC SOURCES
  // A source makes packets just in time, so their arrival stamps track their real age unless a
  // test backdates them.
  bit                     src_on           [NumInputs];
  int                     src_left         [NumInputs];  // -1 runs until stopped
  int                     src_rows         [NumInputs]                           [     $];
  int                     src_vcs          [NumInputs]                           [     $];
  int                     src_ptr          [NumInputs];
  bit                     src_random       [NumInputs];
  bit     [MaxPktFlits:1] src_lens         [NumInputs];
  int                     src_depth        [NumInputs];
  int                     src_gap          [NumInputs];
  longint                 src_next         [NumInputs];
  int                     src_age          [NumInputs];

  // ROW-BUS DRIVERS
  // Each driver behaves like the input scheduler: it stays on a packet to its tail and moves
  // to another VC only while the current one has no row credit. A held driver finishes the
  // packets it has started and starts no new one.
  int                     drv_q            [NumInputs]                           [NumVcs] [$];
  int                     drv_flit         [NumInputs]                           [NumVcs];
  int                     drv_credit       [NumInputs]                           [NumVcs];
  int                     drv_cur          [NumInputs];
  int                     drv_rr           [NumInputs];
  bit                     drv_hold         [NumInputs];
  int                     drv_idle_pct     [NumInputs];
  due_t                   cred_pipe        [NumInputs]                           [     $];
  int                     phantom_pct = 0;
  longint                 phantom_sent = 0;

  // LINK SINKS
  // At link-up the sink owes the tx every credit of its buffer and pays them back in the order
  // and at the pace of its mode. A hold keeps some credits of one VC back until the test
  // releases them, like a residue that stays in the neighbor's buffer. A residue count instead
  // holds back what the neighbor's receiver would: the last credits of its pay order, which is
  // VC 0's reserve, the reserves of VCs 1 to 7 and then VC 0's shared pool. In order, the sink
  // pays that order as the receiver does, one return of at most 15 credits a cycle from the
  // delay on.
  typedef enum int {
    OweNow,
    OweSpread,
    OweVc0Last,
    OweVc0First,
    OweLate,
    OweInOrder
  } owe_mode_e;

  due_t                   sink_q            [NumRows] [     $];
  int                     sink_ready        [NumRows] [NumVcs];
  bit                     link_drv          [NumRows];
  bit                     sink_stuck        [NumRows];
  int                     sink_delay_min    [NumRows];
  int                     sink_delay_max    [NumRows];
  int                     sink_gap          [NumRows];
  int                     sink_max          [NumRows];
  longint                 sink_next         [NumRows];
  int                     sink_rr           [NumRows];
  int                     sink_held         [NumRows] [NumVcs];
  bit                     sink_keep         [NumRows] [NumVcs];  // flits never credited
  owe_mode_e              owe_mode          [NumRows];
  int                     owe_delay         [NumRows];
  int                     owe_hold          [NumRows];
  int                     owe_hold_vc       [NumRows];
  int                     owe_residue       [NumRows];
  bit                     owe_random        [NumRows];
  longint                 link_up_at        [NumRows];
  bit                     force_valid       [NumRows];
  int                     force_vc          [NumRows];
  int                     force_count       [NumRows];
  port_cfg_t              cfg_drv           [NumRows];

  // MONITOR STATE
  longint                 last_activity = 0;
  longint                 last_tx           [NumRows];
  longint                 drain_rise        [NumRows] [NumVcs];
  longint                 drain_fall        [NumRows] [NumVcs];
  logic      [NumVcs-1:0] drain_prev        [NumRows];

  // Flits shown with link_up low, which the link layer ignores
  longint                 tx_ignored        [NumRows];
  int                     ignored_id        [NumRows];
  int                     ignored_index     [NumRows];
  bit                     link_seen         [NumRows];
  bit                     reset_seen        [NumRows];

  // COLUMN BUFFER CONTENTS
  // Tags of the flits in each column buffer VC, oldest first, so that a column credit names the
  // flit that left. While an output is watched, each of its column credits and its discard flag
  // are logged by cycle.
  typedef struct {
    longint cyc;
    int     id;
    int     index;
  } col_exit_t;

  typedef struct {
    longint cyc;
    bit     busy;
    bit     port_reset;
    bit     link_up;
  } busy_sample_t;

  int                     col_tag_id        [NumRows] [NumRows] [NumVcs] [$];
  int                     col_tag_index     [NumRows] [NumRows] [NumVcs] [$];
  int                     exit_watch = -1;
  col_exit_t              exit_log          [$];
  busy_sample_t           busy_log          [$];

  // COLUMN BUFFER RESIDENCE
  // Flits of one column buffer VC are timed from the column channel to their column credit.
  // Flits already held at the start are skipped, because the buffer is first in, first out.
  bit                     watch_on = 1'b0;
  int                     watch_row;
  int                     watch_out;
  int                     watch_vc;
  int                     watch_skip;
  int                     watch_count;
  longint                 watch_worst;
  longint                 watch_q           [      $];

  function automatic void watch_start(int row, int out_row, int vc);
    watch_row = row;
    watch_out = out_row;
    watch_vc = vc;
    watch_skip = model.col_inflight[row][out_row][vc];
    watch_count = 0;
    watch_worst = 0;
    watch_q.delete();
    watch_on = 1'b1;
  endfunction

  // Flits still held at the end count with their age so far.
  function automatic void watch_stop();
    watch_on = 1'b0;
    if (watch_q.size() != 0 && cyc - watch_q[0] > watch_worst) watch_worst = cyc - watch_q[0];
  endfunction

  always @(negedge clk) begin
    if (watch_on && rst_n) begin
      if (col_credit_out[watch_out][watch_row].valid &&
          int'(col_credit_out[watch_out][watch_row].vc) == watch_vc) begin
        if (watch_skip > 0) begin
          watch_skip--;
        end else if (watch_q.size() != 0) begin
          if (cyc - watch_q[0] > watch_worst) watch_worst = cyc - watch_q[0];
          void'(watch_q.pop_front());
          watch_count++;
        end
      end
      if (col_out[watch_row][watch_out].valid &&
          int'(col_out[watch_row][watch_out].side.out_vc) == watch_vc)
        watch_q.push_back(cyc);
    end
  end

  // SOURCES AND DRIVERS
  function automatic int queued_pkts(int source);
    int total;
    total = 0;
    for (int v = 0; v < NumVcs; v++) total += drv_q[source][v].size();
    return total;
  endfunction

  function automatic int pick_len(bit [MaxPktFlits:1] lens);
    int choices[$];
    for (int l = 1; l <= MaxPktFlits; l++) if (lens[l]) choices.push_back(l);
    return choices[below(choices.size())];
  endfunction

  function automatic int inject(int source, int out_row, int vc, int len, int age);
    int id;
    id = model.new_packet(source, out_row, vc, len, TimeW'(cyc - age), cyc);
    drv_q[source][vc].push_back(id);
    return id;
  endfunction

  function automatic void source_step(int source);
    int k;
    int id;
    if (!src_on[source] || src_left[source] == 0 || cyc < src_next[source]) return;
    if (queued_pkts(source) >= src_depth[source] || src_rows[source].size() == 0) return;
    if (src_random[source]) begin
      k = below(src_rows[source].size());
    end else begin
      k = src_ptr[source] % src_rows[source].size();
      src_ptr[source]++;
    end
    id = inject(source, src_rows[source][k], src_vcs[source][k], pick_len(src_lens[source]),
                src_age[source]);
    if (src_left[source] > 0) src_left[source]--;
    src_next[source] = cyc + src_gap[source];
  endfunction

  function automatic int_flit_t phantom_flit();
    int_flit_t f;
    f = '0;
    f.valid = 1'b1;
    f.side.out_row = RowW'(below(NumRows));
    f.side.out_col = ColW'((MyCol + 1 + below(NumCols - 1)) % NumCols);
    f.side.out_vc = VcW'(below(NumVcs));
    f.side.first = below(2);
    f.side.last = below(2);
    f.side.len = LenW'(1 + below(MaxPktFlits));
    f.side.arrival = TimeW'(rnd());
    for (int w = 0; w < FlitW / 32; w++) f.data[32*w+:32] = rnd();
    phantom_sent++;
    return f;
  endfunction

  function automatic int_flit_t driver_pick(int source);
    int_flit_t f;
    int        vc;
    int        cur;
    int        id;
    int        v;
    f = '0;
    while (cred_pipe[source].size() != 0 && cred_pipe[source][0].due <= cyc) begin
      drv_credit[source][cred_pipe[source][0].vc]++;
      void'(cred_pipe[source].pop_front());
    end
    if (drv_idle_pct[source] != 0 && below(100) < drv_idle_pct[source]) return f;
    vc  = -1;
    cur = drv_cur[source];
    if (cur >= 0 && drv_credit[source][cur] > 0 && drv_q[source][cur].size() != 0) begin
      vc = cur;
    end else begin
      for (int k = 0; k < NumVcs; k++) begin
        v = (drv_rr[source] + k) % NumVcs;
        if (drv_hold[source] && drv_flit[source][v] == 0) continue;
        if (drv_q[source][v].size() != 0 && drv_credit[source][v] > 0) begin
          vc = v;
          drv_rr[source] = (v + 1) % NumVcs;
          break;
        end
      end
    end
    if (vc < 0) begin
      if (phantom_pct != 0 && NumCols > 1 && below(100) < phantom_pct) f = phantom_flit();
      return f;
    end
    id = drv_q[source][vc][0];
    f  = model.row_flit(id, drv_flit[source][vc]);
    drv_credit[source][vc]--;
    drv_flit[source][vc]++;
    if (drv_flit[source][vc] == model.pkts[id].len) begin
      drv_flit[source][vc] = 0;
      void'(drv_q[source][vc].pop_front());
      drv_cur[source] = -1;
    end else begin
      drv_cur[source] = vc;
    end
    return f;
  endfunction

  // SINKS
  function automatic void sink_reset(int out_row);
    sink_q[out_row].delete();
    for (int v = 0; v < NumVcs; v++) begin
      sink_ready[out_row][v] = 0;
      sink_held[out_row][v]  = 0;
    end
  endfunction

  function automatic void sink_advertise(int out_row);
    int        owed;
    int        held;
    int        delay;
    int        payable;
    int        part;
    int        chunk;
    longint    pay_at;
    int        paid    [NumVcs];
    owe_mode_e mode;
    mode  = owe_mode[out_row];
    delay = owe_delay[out_row];
    if (owe_random[out_row]) begin
      mode  = owe_mode_e'(below(5));
      delay = 1 + below(300);
    end
    link_up_at[out_row] = cyc;

    // Credits a residue holds back
    payable = NumVcs * int'(cfg_drv[out_row].ds_reserve) + int'(cfg_drv[out_row].ds_shared) -
        owe_residue[out_row];
    for (int v = 0; v < NumVcs; v++) paid[v] = 0;
    pay_at = cyc + delay;
    for (int k = 0; k <= NumVcs; k++) begin
      part = (k < NumVcs) ? int'(cfg_drv[out_row].ds_reserve) : int'(cfg_drv[out_row].ds_shared);
      if (part > payable) part = payable;
      paid[k%NumVcs] += part;
      payable -= part;
      if (mode == OweInOrder) begin
        for (int left = part; left > 0; left -= chunk) begin
          chunk = (left < 15) ? left : 15;
          repeat (chunk) sink_q[out_row].push_back(due_t'{due: pay_at, vc: k % NumVcs});
          pay_at++;
        end
      end
    end

    for (int v = 0; v < NumVcs; v++) begin
      owed = int'(cfg_drv[out_row].ds_reserve) + ((v == 0) ? int'(cfg_drv[out_row].ds_shared) : 0);
      held = (v == owe_hold_vc[out_row]) ? owe_hold[out_row] : 0;
      if (owe_residue[out_row] != 0 || mode == OweInOrder) held = owed - paid[v];
      if (held > owed) held = owed;
      sink_held[out_row][v] = held;
      if (mode == OweInOrder) continue;
      for (int k = 0; k < owed - held; k++) begin
        case (mode)
          OweSpread:   sink_q[out_row].push_back(due_t'{due: cyc + 1 + below(delay), vc: v});
          OweVc0Last:  sink_q[out_row].push_back(due_t'{due: cyc + ((v == 0) ? delay : 1), vc: v});
          OweVc0First: sink_q[out_row].push_back(due_t'{due: cyc + ((v == 0) ? 1 : delay), vc: v});
          OweLate:     sink_q[out_row].push_back(due_t'{due: cyc + delay, vc: v});
          default:     sink_q[out_row].push_back(due_t'{due: cyc + 1, vc: v});
        endcase
      end
    end
  endfunction

  // Pays the held credits back from the next cycle.
  function automatic void release_hold(int out_row);
    for (int v = 0; v < NumVcs; v++) begin
      for (int k = 0; k < sink_held[out_row][v]; k++)
      sink_q[out_row].push_back(due_t'{due: cyc + 1, vc: v});
      sink_held[out_row][v] = 0;
    end
  endfunction

  // A forced return also takes back up to its count of the credits the sink still owes.
  function automatic void force_return(int out_row, int vc, int count);
    int left;
    force_valid[out_row] = 1'b1;
    force_vc[out_row] = vc;
    force_count[out_row] = count;
    left = count;
    while (left > 0 && sink_ready[out_row][vc] > 0) begin
      sink_ready[out_row][vc]--;
      left--;
    end
    for (int k = sink_q[out_row].size() - 1; k >= 0 && left > 0; k--) begin
      if (sink_q[out_row][k].vc == vc) begin
        sink_q[out_row].delete(k);
        left--;
      end
    end
  endfunction

  function automatic link_credit_t sink_pick(int out_row);
    link_credit_t c;
    int           v;
    int           n;
    c = '0;
    if (!link_up[out_row]) return c;
    for (int k = sink_q[out_row].size() - 1; k >= 0; k--) begin
      if (sink_q[out_row][k].due <= cyc) begin
        sink_ready[out_row][sink_q[out_row][k].vc]++;
        sink_q[out_row].delete(k);
      end
    end
    if (force_valid[out_row]) begin
      force_valid[out_row] = 1'b0;
      c.valid = 1'b1;
      c.vc = VcW'(force_vc[out_row]);
      c.count = CreditCntW'(force_count[out_row]);
      model.on_return(out_row, force_vc[out_row], force_count[out_row]);
      return c;
    end
    if (sink_stuck[out_row] || cyc < sink_next[out_row]) return c;
    for (int k = 0; k < NumVcs; k++) begin
      v = (sink_rr[out_row] + k) % NumVcs;
      if (sink_ready[out_row][v] > 0) begin
        n = (sink_ready[out_row][v] < sink_max[out_row]) ? sink_ready[out_row][v] : sink_max[out_row];
        sink_ready[out_row][v] -= n;
        c.valid = 1'b1;
        c.vc = VcW'(v);
        c.count = CreditCntW'(n);
        sink_rr[out_row] = (v + 1) % NumVcs;
        sink_next[out_row] = cyc + sink_gap[out_row];
        model.on_return(out_row, v, n);
        break;
      end
    end
    return c;
  endfunction

  // DRIVE
  function automatic void drive_cycle();
    int_flit_t f;
    int        source;
    for (int o = 0; o < NumRows; o++) begin
      if (link_drv[o] != link_up[o]) begin
        model.on_link(o, link_drv[o], int'(cfg_drv[o].ds_reserve), int'(cfg_drv[o].ds_shared));
        sink_reset(o);
        if (link_drv[o]) sink_advertise(o);
      end
      link_up[o] = link_drv[o];
      cfg[o] = cfg_drv[o];
      cfg_drv[o].drain_clear = '0;
    end
    for (int i = 0; i < NumInputs; i++) source_step(i);
    for (int r = 0; r < NumRows; r++) begin
      row_bus[r] = '0;
      for (int c = 0; c < NumCols; c++) begin
        source = r * NumCols + c;
        f = driver_pick(source);
        row_bus[r][c] = f;
        if (f.valid) model.on_row_flit(source, f);
        if (f.valid && int'(f.side.out_col) == MyCol) last_activity = cyc;
      end
    end
    for (int o = 0; o < NumRows; o++) tx_credit[o] = sink_pick(o);
  endfunction

  always @(posedge clk) begin
    #1;
    cyc = cyc + 1;
    now = TimeW'(cyc);
    if (model != null) model.cyc = cyc;
    if (running && rst_n) begin
      drive_cycle();
    end else begin
      for (int r = 0; r < NumRows; r++) row_bus[r] = '0;
      for (int o = 0; o < NumRows; o++) begin
        tx_credit[o] = '0;
        link_up[o] = 1'b0;
        cfg[o] = cfg_drv[o];
      end
    end
  end

  // MONITOR
  function automatic void print_trace();
    string line;
    line = $sformatf("%0d:", cyc);
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < NumCols; c++) begin
        if (row_bus[r][c].valid && int'(row_bus[r][c].side.out_col) == MyCol)
          line = {
            line,
            $sformatf(
                " rb%0d.%0d[o%0d v%0d %0d/%0d]",
                r,
                c,
                row_bus[r][c].side.out_row,
                row_bus[r][c].side.out_vc,
                tag_id(
                    row_bus[r][c].data
                ),
                tag_index(
                    row_bus[r][c].data
                )
            )
          };
        if (row_credit[r][c].valid)
          line = {line, $sformatf(" rc%0d.%0d[v%0d]", r, c, row_credit[r][c].vc)};
      end
      for (int o = 0; o < NumRows; o++) begin
        if (col_out[r][o].valid)
          line = {
            line,
            $sformatf(
                " col%0d>%0d[v%0d %0d/%0d]",
                r,
                o,
                col_out[r][o].side.out_vc,
                tag_id(
                    col_out[r][o].data
                ),
                tag_index(
                    col_out[r][o].data
                )
            )
          };
      end
    end
    for (int o = 0; o < NumRows; o++) begin
      if (tx_flit[o].valid)
        line = {
          line,
          $sformatf(
              " tx%0d[v%0d %0d/%0d]",
              o,
              tx_flit[o].vc,
              tag_id(
                  tx_flit[o].data
              ),
              tag_index(
                  tx_flit[o].data
              )
          )
        };
      if (tx_credit[o].valid)
        line = {line, $sformatf(" cr%0d[v%0d n%0d]", o, tx_credit[o].vc, tx_credit[o].count)};
      if (!link_up[o]) line = {line, $sformatf(" down%0d", o)};
      if (drain[o] != 0) line = {line, $sformatf(" drain%0d=%h", o, drain[o])};
      for (int n = 1; n < NumCauses; n++)
      if (events[o].cause[n] != 0) line = {line, $sformatf(" ev%0d.%0d", o, n)};
    end
    $display("%s", line);
  endfunction

  function automatic void monitor_cycle();
    int     source;
    longint due;
    model.cyc = cyc;
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < MaxCols; c++) begin
        if ($isunknown(row_credit[r][c].valid)) model.error("row credit valid unknown");
        if (row_credit[r][c].valid) begin
          if (c >= NumCols) begin
            model.error($sformatf("switch %0d: row credit to column %0d outside the row", r, c));
          end else begin
            source = r * NumCols + c;
            model.on_row_credit(source, int'(row_credit[r][c].vc));
            cred_pipe[source].push_back(due_t
'{due: cyc + RowCreditLag, vc: int'(row_credit[r][c].vc)});
          end
        end
      end
      for (int o = 0; o < MaxRows; o++) begin
        if ($isunknown(col_out[r][o].valid)) model.error("column channel valid unknown");
        if (col_out[r][o].valid) begin
          if (o >= NumRows) begin
            model.error($sformatf("switch %0d: flit on column channel %0d", r, o));
          end else begin
            model.on_col_flit(r, o, col_out[r][o]);
            col_tag_id[r][o][col_out[r][o].side.out_vc].push_back(tag_id(col_out[r][o].data));
            col_tag_index[r][o][col_out[r][o].side.out_vc].push_back(tag_index(col_out[r][o].data));
          end
          last_activity = cyc;
        end
      end
    end
    for (int o = 0; o < NumRows; o++) begin
      for (int r = 0; r < MaxRows; r++) begin
        if ($isunknown(col_credit_out[o][r].valid)) model.error("column credit valid unknown");
        if (col_credit_out[o][r].valid) begin
          if (r >= NumRows) begin
            model.error($sformatf("output %0d: column credit to row %0d", o, r));
          end else begin
            model.on_col_credit(r, o, int'(col_credit_out[o][r].vc));
            if (col_tag_id[r][o][col_credit_out[o][r].vc].size() != 0) begin
              if (o == exit_watch)
                exit_log.push_back(col_exit_t'{
                    cyc: cyc,
                    id: col_tag_id[r][o][col_credit_out[o][r].vc][0],
                    index: col_tag_index[r][o][col_credit_out[o][r].vc][0]
                });
              void'(col_tag_id[r][o][col_credit_out[o][r].vc].pop_front());
              void'(col_tag_index[r][o][col_credit_out[o][r].vc].pop_front());
            end
          end
        end
      end
      if ($isunknown(
              tx_flit[o].valid
          ) || $isunknown(
              drain[o]
          ) || $isunknown(
              tx_session[o]
          ) || $isunknown(
              tx_busy[o]
          ) || $isunknown(
              events[o]
          ) || $isunknown(
              err[o].valid
          ) || $isunknown(
              credits_used[o]
          ) || $isunknown(
              col_occupancy[o]
          ))
        model.error($sformatf("output %0d: control output unknown", o));
      // The link layer takes a flit only with link_up high. A flit shown in the first cycle of
      // link-down is ignored, and none may be shown later or in the first cycle of a session.
      if (tx_flit[o].valid) begin
        last_activity = cyc;
        if (!link_seen[o])
          model.error($sformatf("output %0d: tx flit with link_up low in the previous cycle", o));
        if (reset_seen[o])
          model.error($sformatf("output %0d: tx flit in the second cycle of port reset", o));
        if (!link_up[o]) begin
          tx_ignored[o]++;
          ignored_id[o] = tag_id(tx_flit[o].data);
          ignored_index[o] = tag_index(tx_flit[o].data);
        end else begin
          last_tx[o] = cyc;
          model.on_tx_flit(o, tx_flit[o]);
          due = cyc + sink_delay_min[o] + below(sink_delay_max[o] - sink_delay_min[o] + 1);
          if (sink_keep[o][tx_flit[o].vc]) sink_held[o][tx_flit[o].vc]++;
          else sink_q[o].push_back(due_t'{due: due, vc: int'(tx_flit[o].vc)});
        end
      end
      link_seen[o]  = link_up[o];
      reset_seen[o] = cfg[o].port_reset;
      model.on_events(o, events[o], err[o]);
      for (int v = 0; v < NumVcs; v++) begin
        if (drain[o][v] && !drain_prev[o][v]) drain_rise[o][v] = cyc;
        if (!drain[o][v] && drain_prev[o][v]) drain_fall[o][v] = cyc;
      end
      drain_prev[o] = drain[o];
    end
    if (exit_watch >= 0)
      busy_log.push_back(busy_sample_t'{
          cyc: cyc,
          busy: tx_busy[exit_watch],
          port_reset: cfg[exit_watch].port_reset,
          link_up: link_up[exit_watch]
      });
    if (trace) print_trace();
  endfunction

  always @(negedge clk) begin
    if (rst_n && running && !test_done) begin
      monitor_cycle();
      if (model.errors != 0) finish_test();
    end
  end

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (running && !test_done && max_cycles != 0 && cyc >= max_cycles) begin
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
      $display("tb_swout: %0d packets, %0d phantom flits, %0d cycles", model.pkts.size(),
               phantom_sent, cyc);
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
    c.role = (Build == BuildClos) ? RoleDown : RoleLocal;
    c.legal_vcs = '1;
    c.dest_limit = '1;
    c.ds_reserve = 8'(VcReserve);
    c.ds_shared = OccW'(SharedSlots);
    c.wdog_timeout = 16'h0400;
    c.open_timeout = 16'h0100;
    c.leak_timeout = 16'h1000;
    return c;
  endfunction

  function automatic void clear_state();
    for (int i = 0; i < NumInputs; i++) begin
      src_on[i]   = 1'b0;
      src_left[i] = 0;
      src_rows[i].delete();
      src_vcs[i].delete();
      src_ptr[i] = 0;
      src_random[i] = 1'b1;
      src_lens[i] = '1;
      src_depth[i] = 2;
      src_gap[i] = 0;
      src_next[i] = 0;
      src_age[i] = 0;
      drv_cur[i] = -1;
      drv_rr[i] = 0;
      drv_hold[i] = 1'b0;
      drv_idle_pct[i] = 0;
      cred_pipe[i].delete();
      for (int v = 0; v < NumVcs; v++) begin
        drv_q[i][v].delete();
        drv_flit[i][v]   = 0;
        drv_credit[i][v] = VcDepth;
      end
    end
    for (int o = 0; o < NumRows; o++) begin
      sink_reset(o);
      link_drv[o] = 1'b0;
      sink_stuck[o] = 1'b0;
      sink_delay_min[o] = 2;
      sink_delay_max[o] = 2;
      sink_gap[o] = 0;
      sink_max[o] = 15;
      sink_next[o] = 0;
      sink_rr[o] = 0;
      owe_mode[o] = OweNow;
      owe_delay[o] = 1;
      owe_hold[o] = 0;
      owe_hold_vc[o] = 0;
      owe_residue[o] = 0;
      owe_random[o] = 1'b0;
      link_up_at[o] = -1;
      force_valid[o] = 1'b0;
      cfg_drv[o] = default_cfg();
      drain_prev[o] = '0;
      last_tx[o] = 0;
      tx_ignored[o] = 0;
      ignored_id[o] = -1;
      ignored_index[o] = -1;
      link_seen[o] = 1'b0;
      reset_seen[o] = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        drain_rise[o][v] = -1;
        drain_fall[o][v] = -1;
        sink_keep[o][v]  = 1'b0;
      end
    end
    foreach (col_tag_id[r, o, v]) begin
      col_tag_id[r][o][v].delete();
      col_tag_index[r][o][v].delete();
    end
    exit_watch = -1;
    exit_log.delete();
    busy_log.delete();
    gcfg = '0;
    for (int t = 0; t < NumTrafficClasses; t++) gcfg.clos_weight[t] = 8'd1;
  endfunction

  task automatic do_reset();
    running = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(3);
    running = 1'b1;
  endtask

  task automatic start_test();
    clear_state();
    do_reset();
    wait_cycles(2);
  endtask

  function automatic bit advertised(int out_row);
    if (sink_q[out_row].size() != 0) return 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      if (sink_held[out_row][v] != 0 || sink_ready[out_row][v] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Raises every link and waits until the sinks have paid what they owe, unless a test holds
  // credits back or stalls a sink.
  task automatic links_up();
    longint start;
    bit     paid;
    for (int o = 0; o < NumRows; o++) link_drv[o] = 1'b1;
    wait_cycles(4);
    start = cyc;
    do begin
      paid = 1'b1;
      for (int o = 0; o < NumRows; o++) begin
        if (!sink_stuck[o] && owe_hold[o] == 0 && !owe_random[o] && !advertised(o)) paid = 1'b0;
      end
      if (paid) break;
      @(posedge clk);
    end while (cyc - start < 2000);
    if (!paid) model.error("sinks did not pay their advertisement within 2000 cycles");
  endtask

  function automatic void add_flow(int source, int out_row, int vc);
    src_rows[source].push_back(out_row % NumRows);
    src_vcs[source].push_back(vc);
  endfunction

  function automatic void set_source(int source, bit [MaxPktFlits:1] lens, int count, int depth,
                                     int age = 0);
    src_on[source] = 1'b1;
    src_lens[source] = lens;
    src_left[source] = count;
    src_depth[source] = depth;
    src_age[source] = age;
    src_next[source] = cyc;
  endfunction

  function automatic void stop_sources();
    for (int i = 0; i < NumInputs; i++) src_left[i] = 0;
  endfunction

  function automatic bit [MaxPktFlits:1] len_mask(int len);
    bit [MaxPktFlits:1] m;
    m = '0;
    m[len] = 1'b1;
    return m;
  endfunction

  function automatic void set_sink(int out_row, int delay_min, int delay_max, int gap,
                                   int max_count);
    sink_delay_min[out_row] = delay_min;
    sink_delay_max[out_row] = delay_max;
    sink_gap[out_row] = gap;
    sink_max[out_row] = max_count;
  endfunction

  function automatic bit quiet();
    for (int i = 0; i < NumInputs; i++) begin
      if (src_on[i] && src_left[i] != 0) return 1'b0;
      if (queued_pkts(i) != 0) return 1'b0;
      for (int v = 0; v < NumVcs; v++) if (model.row_outstanding[i][v] != 0) return 1'b0;
    end
    for (int o = 0; o < NumRows; o++) begin
      if (sink_q[o].size() != 0) return 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        if (sink_ready[o][v] != 0 || model.sink[o].outstanding[v] != sink_held[o][v]) return 1'b0;
        for (int r = 0; r < NumRows; r++) if (model.col_inflight[r][o][v] != 0) return 1'b0;
      end
    end
    return cyc - last_activity >= 40;
  endfunction

  function automatic void describe_pending();
    for (int i = 0; i < NumInputs; i++) begin
      if (src_on[i] && src_left[i] != 0)
        $display("  input %0d: source has %0d packets left", i, src_left[i]);
      for (int v = 0; v < NumVcs; v++) begin
        if (drv_q[i][v].size() != 0)
          $display(
              "  input %0d VC %0d: %0d packets queued, head %0d at flit %0d, %0d credits",
              i,
              v,
              drv_q[i][v].size(),
              drv_q[i][v][0],
              drv_flit[i][v],
              drv_credit[i][v]
          );
        if (model.row_outstanding[i][v] != 0)
          $display(
              "  input %0d VC %0d: %0d flits in the row buffer", i, v, model.row_outstanding[i][v]
          );
      end
    end
    for (int o = 0; o < NumRows; o++) begin
      $display("  output %0d: link %0d stuck %0d drain %b busy %0d occupancy %0d credits used %0d",
               o, link_up[o], sink_stuck[o], drain[o], tx_busy[o], col_occupancy[o],
               credits_used[o]);
      for (int v = 0; v < NumVcs; v++) begin
        if (sink_ready[o][v] != 0 || model.sink[o].outstanding[v] != 0 || model.tx_open[o][v] >= 0)
          $display(
              "  output %0d VC %0d: sink ready %0d outstanding %0d open packet %0d",
              o,
              v,
              sink_ready[o][v],
              model.sink[o].outstanding[v],
              model.tx_open[o][v]
          );
        for (int r = 0; r < NumRows; r++) begin
          if (model.col_inflight[r][o][v] != 0)
            $display(
                "  column buffer %0d at output %0d VC %0d: %0d flits, open packet %0d",
                r,
                o,
                v,
                model.col_inflight[r][o][v],
                model.col_open[r][o][v]
            );
        end
      end
    end
  endfunction

  task automatic wait_quiet(int limit, string where);
    longint start;
    start = cyc;
    while (!quiet()) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        model.error($sformatf("%s: traffic did not drain within %0d cycles", where, limit));
        describe_pending();
        finish_test();
      end
    end
  endtask

  task automatic wait_delivered(int id, int limit, string where);
    longint start;
    start = cyc;
    while (model.pkts[id].tail_cycle < 0) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        model.error($sformatf("%s: packet %0d not delivered within %0d cycles", where, id, limit));
        finish_test();
      end
    end
  endtask

  task automatic wait_in_column(int id, string where);
    longint start;
    start = cyc;
    while (model.pkts[id].col_cycle < 0) begin
      @(posedge clk);
      if (cyc - start > 200) begin
        model.error($sformatf("%s: packet %0d never reached the column buffer", where, id));
        finish_test();
      end
    end
  endtask

  // WATCHDOG TEST HELPERS
  // One output runs with the given timeout, and the model accepts the packets it discards.
  task automatic start_drain_test(int out_row, int timeout);
    start_test();
    cfg_drv[out_row].wdog_timeout = 16'(timeout);
    model.allow_missing[out_row]  = 1'b1;
  endtask

  task automatic wait_drain(int out_row, logic [NumVcs-1:0] vcs, int limit, string where);
    longint start;
    start = cyc;
    while ((drain[out_row] & vcs) != vcs) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        model.error($sformatf(
                    "%s: VCs %b not in drain %0d cycles on (drain %b)",
                    where,
                    vcs,
                    cyc - start,
                    drain[out_row]
                    ));
        finish_test();
      end
    end
  endtask

  // Drain must end within 64 cycles of the event that ends it.
  task automatic wait_drain_end(int out_row, logic [NumVcs-1:0] vcs, longint since, string where,
                                output longint ended);
    while ((drain[out_row] & vcs) != 0) begin
      @(posedge clk);
      if (cyc - since > 200) begin
        model.error($sformatf(
                    "%s: drain %b still set %0d cycles on", where, drain[out_row], cyc - since));
        finish_test();
      end
    end
    ended = cyc;
    if (ended > since + 64)
      model.error($sformatf("%s: drain ended %0d cycles on, limit 64", where, ended - since));
  endtask

  // Latest credit return of the current session, or its link-up
  function automatic longint last_return_at(int out_row);
    longint last;
    last = link_up_at[out_row];
    for (int v = 0; v < NumVcs; v++) begin
      if (model.sink[out_row].last_return[v] > last) last = model.sink[out_row].last_return[v];
    end
    return last;
  endfunction

  function automatic void check_drain_after(int out_row, int vc, longint last_return, int timeout);
    if (drain_rise[out_row][vc] < last_return + timeout ||
        drain_rise[out_row][vc] > last_return + timeout + 64)
      model.error($sformatf(
                  "VC %0d entered drain %0d cycles after the last return, timeout %0d",
                  vc,
                  drain_rise[out_row][vc] - last_return,
                  timeout
                  ));
  endfunction

  task automatic final_checks(string where);
    wait_cycles(8);
    model.final_check();
    for (int o = 0; o < NumRows; o++) begin
      if (col_occupancy[o] != 0)
        model.error(
            $sformatf(
            "%s: output %0d reports %0d flits in its column buffers", where, o, col_occupancy[o]));
      if (link_up[o] && credits_used[o] != 0)
        model.error(
            $sformatf(
            "%s: output %0d reports %0d downstream credits in use", where, o, credits_used[o]));
      if (tx_busy[o]) model.error($sformatf("%s: output %0d still discarding", where, o));
      if (drain[o] != 0)
        model.error($sformatf("%s: output %0d still in drain on VCs %b", where, o, drain[o]));
    end
  endtask

  function automatic int stream_delivered(int source, int out_row, int vc);
    int key;
    int total;
    key   = model.stream_key(source, out_row, vc);
    total = 0;
    for (int k = 0; k < model.streams[key].size(); k++)
    if (model.pkts[model.streams[key][k]].tail_cycle >= 0) total++;
    return total;
  endfunction

  function automatic real ratio(longint a, longint b);
    return (b == 0) ? 0.0 : real'(a) / real'(b);
  endfunction

  // LINE RATE
  // One VC streams back-to-back packets of one length into one output. Every cycle from the
  // first header to the last tail must carry a flit, on the column channel and on the link.
  task automatic test_line_rate(int len);
    int     source;
    int     out_row;
    int     key;
    int     packets;
    int     first_id;
    int     last_id;
    longint tx_span;
    longint col_span;
    longint latency;
    start_test();
    links_up();
    source  = input_at(1, 2);
    out_row = 2 % NumRows;
    packets = (len == 1) ? 400 : 150;
    add_flow(source, out_row, 3);
    set_source(source, len_mask(len), packets, 4);
    set_sink(out_row, 3, 3, 0, 15);
    wait_quiet(20000, "line rate");
    final_checks("line rate");
    key = model.stream_key(source, out_row, 3);
    first_id = model.streams[key][0];
    last_id = model.streams[key][packets-1];
    tx_span = model.pkts[last_id].tail_cycle - model.pkts[first_id].tx_cycle + 1;
    col_span = model.pkts[last_id].col_tail_cycle - model.pkts[first_id].col_cycle + 1;
    latency = model.pkts[first_id].tx_cycle - model.pkts[first_id].row_cycle;
    metrics.push_back($sformatf(
                      "METRIC line_rate_%0d flits=%0d tx_cycles=%0d col_cycles=%0d rate=%0.3f zero_load_row_to_tx=%0d row_to_col=%0d",
                      len,
                      packets * len,
                      tx_span,
                      col_span,
                      ratio(
                          packets * len, tx_span
                      ),
                      latency,
                      model.pkts[first_id].col_cycle - model.pkts[first_id].row_cycle
                      ));
    if (col_span != packets * len)
      model.error($sformatf("column channel took %0d cycles for %0d flits", col_span, packets * len
                  ));
    if (tx_span != packets * len)
      model.error($sformatf("link took %0d cycles for %0d flits", tx_span, packets * len));
    if (latency > ZeroLoadBudget)
      model.error($sformatf(
                  "zero-load row bus to tx took %0d cycles, budget %0d", latency, ZeroLoadBudget));
  endtask

  // TWO FLOWS AND A COMPETITOR
  // Input A alternates packets to output rows 0 and 1, input B of the same row sends to row 0
  // on the same VC. The contested output must stay busy.
  task automatic test_two_flows();
    int     a;
    int     b;
    int     row_b;
    longint start_flits;
    longint start_other;
    longint window;
    int     whole;
    int     contiguous;
    real    busy;
    start_test();
    links_up();
    a = input_at(1, 0);
    b = input_at(1, 1);
    row_b = 1 % NumRows;
    add_flow(a, 0, 0);
    add_flow(a, row_b, 1);
    src_random[a] = 1'b0;
    set_source(a, len_mask(9), 160, 4);
    add_flow(b, 0, 0);
    set_source(b, len_mask(9), 80, 4);
    window = 600;
    wait_cycles(200);
    start_flits = model.tx_flits[0];
    start_other = model.tx_flits[row_b];
    wait_cycles(int'(window));
    busy = ratio(model.tx_flits[0] - start_flits, window);
    metrics.push_back($sformatf(
                      "METRIC two_flows contested_busy=%0.3f other_rate=%0.3f",
                      busy,
                      ratio(
                          model.tx_flits[row_b] - start_other, window
                      )
                      ));
    wait_quiet(20000, "two flows");
    final_checks("two flows");
    whole = 0;
    contiguous = 0;
    for (int k = 0; k < model.pkts.size(); k++) begin
      if (model.pkts[k].source == a && model.pkts[k].out_row == 0) begin
        whole++;
        if (model.pkts[k].col_tail_cycle - model.pkts[k].col_cycle == model.pkts[k].len - 1)
          contiguous++;
      end
    end
    metrics.push_back($sformatf("METRIC two_flows a_contiguous=%0d/%0d", contiguous, whole));
    if (busy < 0.90)
      model.error($sformatf("contested output busy %0.3f of the window, below 0.90", busy));
  endtask

  // SHARED CREDITS
  // Three VCs from three rows share a small pool while the neighbor returns credits in bursts.
  task automatic test_shared_credit();
    int out_row;
    int a;
    int b;
    int c;
    start_test();
    out_row = 1 % NumRows;
    cfg_drv[out_row].ds_reserve = 8'd2;
    cfg_drv[out_row].ds_shared = OccW'(9);
    links_up();
    a = input_at(0, 0);
    b = input_at(2, 1);
    c = input_at(3, 2);
    add_flow(a, out_row, 2);
    add_flow(b, out_row, 5);
    add_flow(c, out_row, 7);
    set_source(a, 9'b100010001, 100, 3);
    set_source(b, 9'b100010001, 100, 3);
    set_source(c, 9'b111111111, 100, 3);
    set_sink(out_row, 20, 20, 10, 15);
    wait_quiet(40000, "shared credits");
    final_checks("shared credits");
    metrics.push_back($sformatf(
                      "METRIC shared_credit peak_shared=%0d of %0d flits=%0d",
                      model.sink[out_row].peak_shared,
                      9,
                      model.tx_flits[out_row]
                      ));
  endtask

  // SLOW CREDITS
  // Every other row sends 1-flit packets and one row sends 9-flit packets to one VC of an output
  // whose neighbor returns one credit every third cycle.
  task automatic test_slow_credit();
    int     out_row;
    int     big;
    int     key;
    int     id;
    int     bound;
    longint head;
    longint wait_max;
    longint start;
    start_test();
    out_row = NumRows - 1;
    cfg_drv[out_row].ds_reserve = 8'd9;
    cfg_drv[out_row].ds_shared = '0;
    links_up();
    for (int r = 0; r < NumRows - 1; r++) begin
      add_flow(input_at(r, 0), out_row, 4);
      set_source(input_at(r, 0), len_mask(1), -1, 2);
    end
    big = input_at(NumRows - 1, 1);
    add_flow(big, out_row, 4);
    set_source(big, len_mask(9), 25, 2);
    set_sink(out_row, 6, 6, 3, 1);
    bound = NumRows * (MaxPktFlits * 3 + 6 + 16);
    start = cyc;
    while (stream_delivered(
        big, out_row, 4
    ) < 25) begin
      wait_cycles(16);
      if (cyc - start > 25 * bound + 2000) begin
        model.error($sformatf(
                    "9-flit packets starved: %0d of 25 delivered", stream_delivered(big, out_row, 4)
                    ));
        finish_test();
      end
    end
    stop_sources();
    wait_quiet(20000, "slow credits");
    final_checks("slow credits");
    key = model.stream_key(big, out_row, 4);
    wait_max = 0;
    for (int k = 0; k < model.streams[key].size(); k++) begin
      id   = model.streams[key][k];
      head = model.pkts[id].col_cycle;
      if (k > 0 && model.pkts[model.streams[key][k-1]].tail_cycle > head)
        head = model.pkts[model.streams[key][k-1]].tail_cycle;
      if (model.pkts[id].tx_cycle - head > wait_max) wait_max = model.pkts[id].tx_cycle - head;
    end
    metrics.push_back($sformatf(
                      "METRIC slow_credit long_packet_wait_max=%0d bound=%0d", wait_max, bound));
    if (wait_max > bound)
      model.error($sformatf(
                  "9-flit packet waited %0d cycles at the head, bound %0d", wait_max, bound));
  endtask

  // GRANT BOUND
  // One row buffer streams VC 2 to output row 0 while its VC 6 sends single packets to an idle
  // row. The stream is then backdated by several amounts, so that age alone would never pick
  // the probe, and at last other row buffers of the switch also stream old packets to the
  // probe's row on other VCs. A line-rate stream leaves its row-buffer VC empty whenever the
  // input sends something else, so output row 0 is stalled briefly before each probe to build
  // a backlog, and the probe follows the restart at a swept offset.
  task automatic test_grant_bound();
    int     x;
    int     probe_row;
    int     id;
    int     competitor;
    int     stream_age [5];
    int     rival_age  [5];
    longint wait_now;
    longint wait_max   [5];
    string  line;
    start_test();
    cfg_drv[0].ds_reserve = 8'd9;
    cfg_drv[0].ds_shared  = '0;
    links_up();
    x = input_at(1, 1);
    probe_row = 2 % NumRows;
    stream_age = '{0, 60, 300, 600, 60};
    rival_age = '{0, 0, 0, 0, 120};
    add_flow(x, 0, 2);
    set_source(x, len_mask(9), -1, 3);
    for (int phase = 0; phase < 5; phase++) begin
      wait_max[phase] = 0;
      src_age[x] = stream_age[phase];
      if (phase == 4) begin
        for (int c = 0; c < NumCols; c++) begin
          competitor = input_at(1, c);
          if (competitor == x) continue;
          add_flow(competitor, probe_row, 3 + c % 3);
          set_source(competitor, 9'b111111111, -1, 3, rival_age[phase]);
        end
      end
      wait_cycles(100);
      for (int n = 0; n < 16; n++) begin
        wait_cycles(40 + below(40));
        sink_stuck[0] = 1'b1;
        wait_cycles(40);
        sink_stuck[0] = 1'b0;
        wait_cycles(n % 8);
        id = inject(x, probe_row, 6, 1 + below(MaxPktFlits), 0);
        wait_delivered(id, 5000, "grant bound");
        wait_now = model.pkts[id].col_cycle - model.pkts[id].row_cycle - 3;
        if (wait_now > wait_max[phase]) wait_max[phase] = wait_now;
        if (wait_now > GrantBound)
          model.error($sformatf(
                      "phase %0d: probe packet %0d waited %0d cycles for its grant, bound %0d",
                      phase,
                      id,
                      wait_now,
                      GrantBound
                      ));
      end
    end
    stop_sources();
    wait_quiet(20000, "grant bound");
    final_checks("grant bound");
    line = $sformatf("METRIC grant_bound bound=%0d", GrantBound);
    for (int phase = 0; phase < 5; phase++)
      line = {
        line,
        $sformatf(" wait_max[age%0d/%0d]=%0d", stream_age[phase], rival_age[phase], wait_max[phase])
      };
    metrics.push_back(line);
  endtask

  // CONVERGENCE
  // Every input sends to one VC of one output. Each must get a fair share, and no packet may
  // wait longer than two rounds of maximum packets from every input plus the subswitch bound.
  task automatic test_converge();
    longint start_count [NumInputs];
    longint end_count   [NumInputs];
    longint window;
    longint start_flits;
    longint total;
    longint wait_max;
    longint head;
    longint wait_now;
    longint t0;
    longint t1;
    int     bound;
    real    fair;
    real    busy;
    real    low;
    real    high;
    start_test();
    links_up();
    for (int i = 0; i < NumInputs; i++) begin
      add_flow(i, 0, 0);
      set_source(i, 9'b111111111, -1, 2);
    end
    set_sink(0, 4, 4, 0, 15);
    window = 5000;
    wait_cycles(1000);
    t0 = cyc;
    start_flits = model.tx_flits[0];
    for (int i = 0; i < NumInputs; i++) start_count[i] = stream_delivered(i, 0, 0);
    wait_cycles(int'(window));
    t1   = cyc;
    busy = ratio(model.tx_flits[0] - start_flits, window);
    for (int i = 0; i < NumInputs; i++) end_count[i] = stream_delivered(i, 0, 0);
    stop_sources();
    wait_quiet(40000, "converge");
    final_checks("converge");
    total = 0;
    for (int i = 0; i < NumInputs; i++) total += end_count[i] - start_count[i];
    fair = real'(total) / real'(NumInputs);
    low  = 1.0e9;
    high = 0.0;
    for (int i = 0; i < NumInputs; i++) begin
      if (real'(end_count[i] - start_count[i]) < low) low = real'(end_count[i] - start_count[i]);
      if (real'(end_count[i] - start_count[i]) > high) high = real'(end_count[i] - start_count[i]);
    end
    bound = 2 * NumInputs * MaxPktFlits + GrantBound;
    wait_max = 0;
    for (int k = 0; k < model.pkts.size(); k++) begin
      if (model.pkts[k].row_cycle < t0 || model.pkts[k].row_cycle > t1) continue;
      head = model.pkts[k].row_cycle;
      if (model.pkts[k].row_prev >= 0 && model.pkts[model.pkts[k].row_prev].col_tail_cycle > head)
        head = model.pkts[model.pkts[k].row_prev].col_tail_cycle;
      wait_now = model.pkts[k].tx_cycle - head;
      if (wait_now > wait_max) wait_max = wait_now;
    end
    metrics.push_back($sformatf(
                      "METRIC converge busy=%0.3f packets=%0d share_min=%0.2f share_max=%0.2f wait_max=%0d bound=%0d",
                      busy,
                      total,
                      low / fair,
                      high / fair,
                      wait_max,
                      bound
                      ));
    if (low < 0.5 * fair || high > 1.5 * fair)
      model.error($sformatf(
                  "unfair shares: %0.1f to %0.1f packets against a fair %0.1f", low, high, fair));
    if (wait_max > bound)
      model.error($sformatf(
                  "a packet waited %0d cycles from the row-buffer head, bound %0d", wait_max, bound
                  ));
    if (busy < 0.95) model.error($sformatf("converged output busy %0.3f, below 0.95", busy));
  endtask

  // LOCK WAIT
  // A probe header of saturated age waits for a column VC lock that the other inputs of its
  // row hand among themselves with 9-flit packets, while its own row buffer streams 9-flit
  // packets on another VC. Each probe may see at most NumCols - 1 headers of other row
  // buffers take the lock ahead of it. Headers granted in the first cycle of its wait are not
  // counted, which keeps the count free of the monitor's sampling phase.
  task automatic test_lock_wait();
    localparam int ProbeVc = 5;
    localparam int StreamVc = 2;
    localparam int Saturated = 600;
    int       x;
    int       id;
    int       source;
    int       ahead;
    int       ahead_max;
    longint   wait_max;
    int       probes    [$];
    swout_pkt probe;
    swout_pkt other;
    start_test();
    links_up();
    x = input_at(1, 1);
    add_flow(x, 2, StreamVc);
    set_source(x, len_mask(9), -1, 3, Saturated);
    for (int c = 0; c < NumCols; c++) begin
      source = input_at(1, c);
      if (source == x) continue;
      add_flow(source, 0, ProbeVc);
      set_source(source, len_mask(9), -1, 3, Saturated);
    end
    wait_cycles(300);
    for (int n = 0; n < 24; n++) begin
      wait_cycles(20 + below(40));
      id = inject(x, 0, ProbeVc, 1 + below(MaxPktFlits), Saturated);
      wait_delivered(id, 20000, "lock wait");
      probes.push_back(id);
    end
    stop_sources();
    wait_quiet(20000, "lock wait");
    final_checks("lock wait");

    ahead_max = 0;
    wait_max  = 0;
    foreach (probes[k]) begin
      probe = model.pkts[probes[k]];
      ahead = 0;
      foreach (model.pkts[j]) begin
        other = model.pkts[j];
        if (other.source / NumCols != 1 || other.source == x) continue;
        if (other.out_row != 0 || other.vc != ProbeVc || other.col_cycle < 0) continue;
        if (other.col_cycle > probe.row_cycle + 3 && other.col_cycle < probe.col_cycle) ahead++;
      end
      if (ahead > ahead_max) ahead_max = ahead;
      if (probe.col_cycle - probe.row_cycle > wait_max)
        wait_max = probe.col_cycle - probe.row_cycle;
      if (ahead > NumCols - 1)
        model.error($sformatf(
                    "probe packet %0d: %0d headers of other row buffers took its lock first, bound %0d",
                    probes[k],
                    ahead,
                    NumCols - 1
                    ));
    end
    metrics.push_back($sformatf(
                      "METRIC lock_wait probes=%0d ahead_max=%0d bound=%0d wait_max=%0d",
                      probes.size(),
                      ahead_max,
                      NumCols - 1,
                      wait_max
                      ));
  endtask

  // EXCESS CREDIT
  task automatic test_excess_credit();
    int out_row;
    int a;
    int id;
    int ids[3];
    start_test();
    out_row = 1 % NumRows;
    cfg_drv[out_row].ds_reserve = 8'd9;
    cfg_drv[out_row].ds_shared = '0;
    cfg_drv[out_row].wdog_timeout = '0;
    links_up();
    a = input_at(0, 0);
    wait_cycles(20);

    // Nothing outstanding anywhere
    force_return(out_row, 3, 5);
    wait_cycles(10);
    if (model.count_of(out_row, CauseExcessCredit) != 1)
      model.error(
          $sformatf(
          "return on an idle VC counted %0d times", model.count_of(out_row, CauseExcessCredit)));
    force_return(out_row, 3, 0);
    wait_cycles(10);
    if (model.count_of(out_row, CauseExcessCredit) != 1)
      model.error("a zero-count return was counted as excess");

    // Beyond what is outstanding
    sink_stuck[out_row] = 1'b1;
    id = inject(a, out_row, 3, 4, 0);
    wait_delivered(id, 200, "excess credit");
    wait_cycles(10);
    force_return(out_row, 3, 6);
    wait_cycles(10);
    if (model.count_of(out_row, CauseExcessCredit) != 2)
      model.error("a return beyond the outstanding count was not counted");

    // The clipped credits must not be usable
    for (int k = 0; k < 3; k++) ids[k] = inject(a, out_row, 3, 5, 0);
    wait_cycles(100);
    force_return(out_row, 6, 1);
    wait_cycles(200);
    if (model.pkts[ids[0]].tail_cycle < 0 || model.pkts[ids[1]].tx_cycle >= 0)
      model.error("excess credits changed how many packets fit");
    if (credits_used[out_row] != 5)
      model.error($sformatf("%0d downstream credits in use, 5 expected", credits_used[out_row]));
    if (model.count_of(out_row, CauseExcessCredit) != 3)
      model.error("a return on an idle VC beside a busy one was not counted");
    sink_stuck[out_row] = 1'b0;
    wait_quiet(5000, "excess credit");
    final_checks("excess credit");
    if (model.err_records[out_row][CauseExcessCredit] != 3)
      model.error($sformatf(
                  "%0d excess credit records logged, 3 expected",
                  model.err_records[out_row][CauseExcessCredit]
                  ));
    metrics.push_back($sformatf(
                      "METRIC excess_credit counted=%0d logged=%0d",
                      model.count_of(
                          out_row, CauseExcessCredit
                      ),
                      model.err_records[out_row][CauseExcessCredit]
                      ));
  endtask

  // LINK DOWN AT TX
  task automatic test_tx_link_down();
    int     out_row;
    int     a;
    int     b;
    int     c;
    longint start;
    start_test();
    out_row = 1 % NumRows;
    links_up();
    a = input_at(0, 0);
    b = input_at(1, 2);
    c = input_at(2, 1);
    add_flow(a, out_row, 1);
    set_source(a, len_mask(9), -1, 3);
    add_flow(b, out_row, 4);
    set_source(b, 9'b111110000, -1, 3);
    add_flow(c, 2, 1);
    set_source(c, 9'b111111111, -1, 3);
    for (int k = 0; k < 5; k++) begin
      wait_cycles(150 + below(100));
      start = cyc;
      if (k == 0 || k == 1) begin
        while (!(model.tx_open[out_row][k == 0 ? 1 : 4] >= 0 &&
                 model.tx_next[out_row][k == 0 ? 1 : 4] >= (k == 0 ? 4 : 2))) begin
          @(posedge clk);
          if (cyc - start > 3000) begin
            model.error("no packet in flight to cut");
            finish_test();
          end
        end
      end
      link_drv[out_row] = 1'b0;
      wait_cycles(5);
      if (tx_session[out_row]) model.error("tx session still up 4 cycles after link-down");
      wait_cycles(30 + below(60));
      link_drv[out_row] = 1'b1;
      wait_cycles(5);
      if (!tx_session[out_row]) model.error("tx session not up 4 cycles after link-up");
    end
    wait_cycles(300);
    stop_sources();
    wait_quiet(20000, "tx link down");
    final_checks("tx link down");
    metrics.push_back($sformatf(
                      "METRIC tx_link_down cut=%0d counted=%0d flits=%0d",
                      model.partial[out_row],
                      model.count_of(
                          out_row, CauseTxLinkDown
                      ),
                      model.tx_flits[out_row]
                      ));
    if (model.partial[out_row] < 2) model.error("fewer than two packets were cut by link-down");
  endtask

  // STUCK OUTPUT
  // The neighbor stops returning credits. Each VC must enter drain within the timeout plus 64
  // cycles of its last credit. The neighbor comes back while 9-flit packets are being drained.
  task automatic test_stuck_output();
    int     out_row;
    int     a;
    int     b;
    int     c;
    int     timeout;
    longint stop_at;
    longint resume_at;
    longint last_credit;
    longint mark;
    longint start;
    longint drains_before;
    out_row = NumRows - 1;
    timeout = 300;
    start_drain_test(out_row, timeout);
    links_up();
    a = input_at(0, 1);
    b = input_at(1, 2);
    c = input_at(2, 0);
    add_flow(a, out_row, 5);
    set_source(a, len_mask(9), -1, 3);
    add_flow(b, out_row, 1);
    set_source(b, 9'b111111111, -1, 3);
    add_flow(c, 0, 5);
    set_source(c, 9'b111111111, -1, 3);
    wait_cycles(500);
    if (model.count_of(out_row, CauseDrain) != 0) model.error("drain while credits flow");

    // Neighbor stops
    sink_stuck[out_row] = 1'b1;
    stop_at = cyc;
    wait_drain(out_row, 8'b0010_0010, 4 * timeout + 2000, "stuck_output");
    last_credit = 0;
    for (int v = 1; v < NumVcs; v += 4) begin
      if (model.sink[out_row].last_return[v] > last_credit)
        last_credit = model.sink[out_row].last_return[v];
      if (drain_rise[out_row][v] > model.sink[out_row].last_return[v] + timeout + 64)
        model.error($sformatf(
                    "VC %0d entered drain %0d cycles after its last credit, limit %0d",
                    v,
                    drain_rise[out_row][v] - model.sink[out_row].last_return[v],
                    timeout + 64
                    ));
    end
    wait_cycles(80);
    if (model.first_drain_event[out_row] < 0 ||
        model.first_drain_event[out_row] > last_credit + timeout + 64)
      model.error($sformatf(
                  "first discard at %0d, last credit at %0d, limit timeout + 64",
                  model.first_drain_event[out_row],
                  last_credit
                  ));
    metrics.push_back($sformatf(
                      "METRIC stuck_output first_discard_after_last_credit=%0d limit=%0d drain_vc1=%0d drain_vc5=%0d",
                      model.first_drain_event[out_row] - last_credit,
                      timeout + 64,
                      drain_rise[out_row][1] - model.sink[out_row].last_return[1],
                      drain_rise[out_row][5] - model.sink[out_row].last_return[5]
                      ));

    // Neighbor resumes just after a discard starts
    wait_cycles(200);
    mark  = model.last_drain_event[out_row];
    start = cyc;
    while (model.last_drain_event[out_row] == mark) begin
      @(posedge clk);
      if (cyc - start > 2000) begin
        model.error("drain made no progress");
        finish_test();
      end
    end
    wait_cycles(3);
    drains_before = model.count_of(out_row, CauseDrain);
    sink_stuck[out_row] = 1'b0;
    resume_at = cyc;
    wait_drain_end(out_row, '1, resume_at, "stuck_output after the neighbor resumed", start);
    wait_cycles(800);
    if (model.last_drain_event[out_row] > resume_at + 64)
      model.error("packets discarded after the neighbor resumed");
    stop_sources();
    wait_quiet(20000, "stuck output");
    final_checks("stuck output");
    metrics.push_back($sformatf(
                      "METRIC stuck_output discarded=%0d before_resume=%0d delivered_after_resume_ok=1",
                      model.count_of(
                          out_row, CauseDrain
                      ),
                      drains_before
                      ));
    if (model.missing[out_row] == 0) model.error("stuck output discarded nothing");
  endtask

  // LONG LINK-DOWN
  // The link stays down past the watchdog timeout. After link-up, traffic must flow again with
  // no software action.
  task automatic test_link_down_long();
    int     out_row;
    int     a;
    int     b;
    int     c;
    int     timeout;
    longint down_at;
    longint up_at;
    longint start;
    longint flits_up;
    out_row = 2 % NumRows;
    timeout = 150;
    start_drain_test(out_row, timeout);
    links_up();
    a = input_at(1, 0);
    b = input_at(3, 2);
    c = input_at(0, 1);
    add_flow(a, out_row, 0);
    set_source(a, 9'b111111111, -1, 3);
    add_flow(b, out_row, 6);
    set_source(b, len_mask(9), -1, 3);
    add_flow(c, out_row + 1, 0);
    set_source(c, 9'b111111111, -1, 3);
    wait_cycles(400);

    // The link goes down with the output idle, because a cut packet is the subject of another test
    drv_hold[a] = 1'b1;
    drv_hold[b] = 1'b1;
    start = cyc;
    while (!(model.tx_open[out_row][0] < 0 && model.tx_open[out_row][6] < 0 &&
             cyc - last_tx[out_row] > 8)) begin
      @(posedge clk);
      if (cyc - start > 2000) begin
        model.error("output did not go idle");
        finish_test();
      end
    end
    link_drv[out_row] = 1'b0;
    down_at = cyc;
    wait_cycles(2);
    drv_hold[a] = 1'b0;
    drv_hold[b] = 1'b0;
    wait_cycles(800);
    for (int v = 0; v < NumVcs; v += 6) begin
      if (drain_rise[out_row][v] < down_at || drain_rise[out_row][v] > down_at + timeout + 64)
        model.error($sformatf(
                    "VC %0d drain began at %0d, link down at %0d, limit timeout + 64",
                    v,
                    drain_rise[out_row][v],
                    down_at
                    ));
    end
    link_drv[out_row] = 1'b1;
    up_at = cyc;
    flits_up = model.tx_flits[out_row];
    wait_drain_end(out_row, '1, up_at, "link_down_long after link-up", start);
    wait_cycles(1000);
    if (model.last_drain_event[out_row] > up_at + 64)
      model.error("packets discarded after link-up");
    if (model.tx_flits[out_row] - flits_up < 500)
      model.error(
          $sformatf(
          "only %0d flits sent in 1000 cycles after link-up", model.tx_flits[out_row] - flits_up));
    metrics.push_back($sformatf(
                      "METRIC link_down_long discarded=%0d drain_end_after_up=%0d flits_after_up=%0d",
                      model.count_of(
                          out_row, CauseDrain
                      ),
                      start - up_at,
                      model.tx_flits[out_row] - flits_up
                      ));
    stop_sources();
    wait_quiet(20000, "long link down");
    final_checks("long link down");
  endtask

  // CREDIT STARVATION ACROSS VCS
  // One VC sends 9-flit packets and three others 1-flit packets into an output with a reserve
  // of one and a small shared pool. The neighbor is healthy but slow, so no packet may wait
  // as long as the watchdog timeout and nothing may be discarded.
  task automatic test_credit_starve();
    int     out_row;
    int     big;
    int     key;
    int     id;
    int     timeout;
    longint head;
    longint wait_max;
    longint start;
    start_test();
    out_row = 0;
    timeout = 1024;
    cfg_drv[out_row].ds_reserve = 8'd1;
    cfg_drv[out_row].ds_shared = OccW'(9);
    cfg_drv[out_row].wdog_timeout = 16'(timeout);
    links_up();
    big = input_at(0, 0);
    add_flow(big, out_row, 0);
    set_source(big, len_mask(9), 25, 2);
    for (int k = 1; k < 4; k++) begin
      add_flow(input_at(k, 1), out_row, k);
      set_source(input_at(k, 1), len_mask(1), -1, 2);
    end
    set_sink(out_row, 6, 6, 3, 1);
    start = cyc;
    while (src_left[big] != 0 || queued_pkts(
        big
    ) != 0 || model.row_outstanding[big][0] != 0) begin
      wait_cycles(16);
      if (cyc - start > 60000) begin
        model.error($sformatf(
                    "9-flit packets starved: %0d of 25 delivered", stream_delivered(big, out_row, 0)
                    ));
        finish_test();
      end
    end
    wait_cycles(500);
    stop_sources();
    wait_quiet(20000, "credit starvation");
    key = model.stream_key(big, out_row, 0);
    wait_max = 0;
    for (int k = 0; k < model.streams[key].size(); k++) begin
      id = model.streams[key][k];
      if (model.pkts[id].tx_cycle < 0) continue;
      head = model.pkts[id].col_cycle;
      if (k > 0 && model.pkts[model.streams[key][k-1]].tail_cycle > head)
        head = model.pkts[model.streams[key][k-1]].tail_cycle;
      if (model.pkts[id].tx_cycle - head > wait_max) wait_max = model.pkts[id].tx_cycle - head;
    end
    metrics.push_back($sformatf(
                      "METRIC credit_starve long_packets_delivered=%0d/25 wait_max=%0d timeout=%0d drained=%0d",
                      stream_delivered(
                          big, out_row, 0
                      ),
                      wait_max,
                      timeout,
                      model.count_of(
                          out_row, CauseDrain
                      )
                      ));
    if (wait_max >= timeout)
      model.error($sformatf(
                  "9-flit packet waited %0d cycles for credits, timeout %0d", wait_max, timeout));
    final_checks("credit starvation");
  endtask

  // DRAIN OF A VC WITH NOTHING OUTSTANDING
  // VC 4 holds the shared pool when the neighbor stops. A VC 6 packet then waits with nothing
  // outstanding on its own VC, and both VCs drain. After the neighbor resumes, both must carry
  // traffic again with no software action, although no credit can ever come back on VC 6.
  task automatic test_drain_idle_vc();
    int     out_row;
    int     a;
    int     b;
    int     timeout;
    int     ids       [$];
    longint resume_at;
    out_row = 2 % NumRows;
    timeout = 200;
    start_drain_test(out_row, timeout);
    cfg_drv[out_row].ds_reserve = 8'd1;
    cfg_drv[out_row].ds_shared  = OccW'(9);
    links_up();
    a = input_at(1, 0);
    b = input_at(2, 1);
    add_flow(a, out_row, 4);
    set_source(a, len_mask(9), -1, 3);
    wait_cycles(300);
    sink_stuck[out_row] = 1'b1;
    wait_cycles(50);
    add_flow(b, out_row, 6);
    set_source(b, len_mask(9), -1, 2);
    wait_drain(out_row, 8'b0101_0000, 4 * timeout + 1000, "drain_idle_vc");
    wait_cycles(100);
    sink_stuck[out_row] = 1'b0;
    resume_at = cyc;
    wait_cycles(200);
    stop_sources();
    for (int k = 0; k < 4; k++) ids.push_back(inject(b, out_row, 6, 1 + below(9), 0));
    for (int k = 0; k < 4; k++) ids.push_back(inject(a, out_row, 4, 1 + below(9), 0));
    wait_cycles(500);
    metrics.push_back($sformatf(
                      "METRIC drain_idle_vc drain_after_resume=%b discarded=%0d",
                      drain[out_row],
                      model.count_of(
                          out_row, CauseDrain
                      )
                      ));
    if (drain[out_row][4] || drain[out_row][6])
      model.error($sformatf(
                  "drain still set %0d cycles after the neighbor resumed (drain %b)",
                  cyc - resume_at,
                  drain[out_row]
                  ));
    foreach (ids[k]) begin
      if (model.pkts[ids[k]].tail_cycle < 0)
        model.error($sformatf(
                    "VC %0d packet %0d sent after the neighbor resumed was not delivered",
                    model.pkts[ids[k]].vc,
                    ids[k]
                    ));
    end
    wait_quiet(20000, "drain of an idle VC");
    final_checks("drain of an idle VC");
  endtask

  // VCS DRAINING TOGETHER
  // Three lower VCs of one column buffer are in drain and keep a packet start at the column
  // head in every cycle. An upper VC that enters drain later, with its column buffer full, must
  // still lose its packets within the timeout plus 64 cycles.
  task automatic test_drain_shared();
    int     out_row;
    int     row;
    int     lows    [3];
    int     high;
    int     timeout;
    bit     all_in;
    longint start;
    out_row = 1 % NumRows;
    row = 2 % NumRows;
    lows = '{1, 2, 3};
    high = 6;
    timeout = 200;
    start_drain_test(out_row, timeout);
    links_up();
    foreach (lows[k]) begin
      add_flow(input_at(row, k == 2 ? 3 : k), out_row, lows[k]);
      set_source(input_at(row, k == 2 ? 3 : k), len_mask(1), -1, 3);
    end
    wait_cycles(300);

    // Neighbor stops
    // The upper VC starts only now, so it enters drain after the lower VCs, and with 1-flit
    // packets no started packet of it is left to reach the link.
    sink_stuck[out_row] = 1'b1;
    wait_cycles(timeout / 2);
    add_flow(input_at(row, 2), out_row, high);
    set_source(input_at(row, 2), len_mask(1), -1, 3);
    start = cyc;
    do begin
      @(posedge clk);
      all_in = drain[out_row][high];
      foreach (lows[k]) all_in &= drain[out_row][lows[k]];
      if (cyc - start > 4 * timeout + 1000) begin
        model.error($sformatf("drain not entered on VCs 1, 2, 3 and 6 (drain %b)", drain[out_row]));
        finish_test();
      end
    end while (!all_in);
    foreach (lows[k]) begin
      if (drain_rise[out_row][high] <= drain_rise[out_row][lows[k]])
        model.error($sformatf("VC %0d entered drain before VC %0d", high, lows[k]));
    end

    // Residence of the upper VC while all drain
    watch_start(row, out_row, high);
    wait_cycles(4 * timeout);
    watch_stop();
    metrics.push_back($sformatf(
                      "METRIC drain_shared flits_drained=%0d worst_residence=%0d limit=%0d",
                      watch_count,
                      watch_worst,
                      timeout + 64
                      ));
    if (watch_worst > timeout + 64)
      model.error($sformatf(
                  "VC %0d flit held %0d cycles in column buffer %0d while in drain, limit %0d",
                  high,
                  watch_worst,
                  row,
                  timeout + 64
                  ));
    if (watch_count == 0)
      model.error($sformatf("VC %0d drained nothing in %0d cycles", high, 4 * timeout));

    // Neighbor resumes
    stop_sources();
    sink_stuck[out_row] = 1'b0;
    wait_quiet(20000, "VCs draining together");
    final_checks("VCs draining together");
  endtask

  // CREDIT ADVERTISEMENT
  // Each session the sink pays the credits it owes in another order and at another pace. A
  // packet may start only against paid credits, so nothing leaves before the first payment, and
  // nothing is lost but the packets cut by link-down.
  task automatic test_advertise();
    int        out_row;
    int        inputs   [3];
    int        vcs      [3];
    int        delay;
    longint    first_tx;
    longint    up_at;
    owe_mode_e modes    [6];
    int        maxes    [6];
    string     line;
    start_test();
    out_row = 1 % NumRows;
    links_up();
    inputs = '{input_at(0, 1), input_at(1, 3), input_at(3, 0)};
    vcs = '{0, 3, 7};
    foreach (inputs[k]) begin
      add_flow(inputs[k], out_row, vcs[k]);
      set_source(inputs[k], 9'b100010001, -1, 3);
    end
    modes = '{OweNow, OweSpread, OweVc0Last, OweVc0First, OweLate, OweNow};
    maxes = '{15, 1, 4, 15, 15, 2};
    line  = "METRIC advertise";
    wait_cycles(300);
    foreach (modes[k]) begin
      link_drv[out_row] = 1'b0;
      wait_cycles(20 + below(40));
      delay = 40 + below(200);
      owe_mode[out_row] = modes[k];
      owe_delay[out_row] = delay;
      set_sink(out_row, 2, 2 + below(20), below(3), maxes[k]);
      first_tx = -1;
      link_drv[out_row] = 1'b1;
      @(posedge clk);
      up_at = link_up_at[out_row];
      while (cyc - up_at < 700) begin
        @(negedge clk);
        if (first_tx < 0 && tx_flit[out_row].valid) first_tx = cyc;
      end
      line = {line, $sformatf(" mode%0d_first_tx=%0d", int'(modes[k]), first_tx - up_at)};
      if (first_tx < 0) model.error($sformatf("nothing sent in the session with owe mode %0d", k));
      if (modes[k] == OweLate && first_tx >= 0 && first_tx < up_at + delay)
        model.error($sformatf(
                    "flit sent %0d cycles after link-up, before the first credit at %0d",
                    first_tx - up_at,
                    delay
                    ));
    end
    metrics.push_back(line);
    stop_sources();
    set_sink(out_row, 2, 2, 0, 15);
    wait_quiet(20000, "advertise");
    final_checks("advertise");
    if (model.partial[out_row] == 0) model.error("no packet was cut by the link-downs");
  endtask

  // CREDITS STILL OWED
  // Owed credits alone never run the watchdog. VC 0 stays owed part of its pool while VCs 0 and
  // 2 carry traffic, and VC 5 stays owed part of its reserve with no traffic, and nothing drains.
  // When every credit of VC 0 is held, a VC 0 packet waits, and with no return on any VC the
  // watchdog drains it. The payment then ends the drain.
  task automatic test_owed_drain();
    int     out_row;
    int     a;
    int     b;
    int     timeout;
    int     ids         [$];
    longint released;
    longint last_return;
    longint ended;
    out_row = 2 % NumRows;
    timeout = 200;
    start_drain_test(out_row, timeout);
    owe_hold_vc[out_row] = 0;
    owe_hold[out_row] = 20;
    links_up();
    a = input_at(1, 0);
    b = input_at(3, 2);

    // Part of VC 0's pool owed, traffic on VCs 0 and 2
    add_flow(a, out_row, 2);
    add_flow(a, out_row, 0);
    set_source(a, 9'b111111111, 60, 3);
    wait_cycles(4 * timeout);
    if (drain[out_row] != 0)
      model.error($sformatf("drain %b with only owed credits outstanding", drain[out_row]));
    wait_quiet(5000, "owed_drain traffic");
    if (drain[out_row] != 0)
      model.error($sformatf("drain %b with only owed credits outstanding", drain[out_row]));

    // Part of VC 5's reserve owed, no traffic
    link_drv[out_row] = 1'b0;
    wait_cycles(10);
    owe_hold_vc[out_row] = 5;
    owe_hold[out_row] = 3;
    link_drv[out_row] = 1'b1;
    wait_cycles(4 * timeout);
    if (drain[out_row] != 0)
      model.error($sformatf("drain %b with only owed credits outstanding", drain[out_row]));

    // Every credit of VC 0 held: its packets wait and drain
    link_drv[out_row] = 1'b0;
    wait_cycles(10);
    owe_hold_vc[out_row] = 0;
    owe_hold[out_row] = VcReserve + SharedSlots;
    link_drv[out_row] = 1'b1;
    wait_cycles(50);
    for (int k = 0; k < 4; k++) ids.push_back(inject(b, out_row, 0, 1 + 2 * k, 0));
    wait_drain(out_row, 8'b0000_0001, 4 * timeout + 1000, "owed_drain with VC 0 held");
    last_return = last_return_at(out_row);
    check_drain_after(out_row, 0, last_return, timeout);
    metrics.push_back($sformatf(
                      "METRIC owed_drain vc0_drain_after_last_return=%0d limit=%0d",
                      drain_rise[out_row][0] - last_return,
                      timeout + 64
                      ));
    wait_cycles(100);
    if (model.count_of(out_row, CauseDrain) != 4)
      model.error($sformatf(
                  "%0d drain counts for 4 VC 0 packets", model.count_of(out_row, CauseDrain)));

    // The payment ends the drain
    release_hold(out_row);
    released = cyc;
    wait_drain_end(out_row, 8'b0000_0001, released, "owed_drain after the payment", ended);
    for (int k = 0; k < 4; k++) ids.push_back(inject(b, out_row, 0, 9 - 2 * k, 0));
    wait_quiet(5000, "owed_drain");
    final_checks("owed_drain");
    for (int k = 4; k < 8; k++) begin
      if (model.pkts[ids[k]].tail_cycle < 0)
        model.error($sformatf("VC 0 packet %0d sent after the payment was not delivered", ids[k]));
    end
    if (model.missing[out_row] != 4)
      model.error($sformatf(
                  "%0d packets discarded, the 4 sent with VC 0's credits held expected",
                  model.missing[out_row]
                  ));
    for (int k = 0; k < model.pkts.size(); k++) begin
      if (model.pkts[k].missing && k != ids[0] && k != ids[1] && k != ids[2] && k != ids[3])
        model.error($sformatf("VC %0d packet %0d was discarded", model.pkts[k].vc, k));
    end
  endtask

  // DRAIN ARBITRATION
  // The neighbor pays nothing after link-up, so the four VCs that carry packets drain together.
  // Each holds eight 1-flit packets in one column buffer, and their inputs keep the column
  // channel busy, so every draining VC asks for a discard in every cycle. Each must still be
  // served within the drain arbiter's bound of NumVcs cycles.
  localparam int unsigned DrainSlack = 6;  // channel to column buffer head, and grant to credit

  task automatic test_drain_burst();
    int     out_row;
    int     row;
    int     vcs     [4];
    int     timeout;
    int     bound;
    longint waiting [4];
    longint worst   [4];
    longint served  [4];
    longint start;
    string  line;
    out_row = 1 % NumRows;
    row = 2 % NumRows;
    vcs = '{1, 2, 3, 6};
    timeout = 200;
    bound = NumVcs;
    start_drain_test(out_row, timeout);
    sink_stuck[out_row] = 1'b1;
    links_up();
    foreach (vcs[k]) begin
      add_flow(input_at(row, k), out_row, vcs[k]);
      set_source(input_at(row, k), len_mask(1), -1, 3);
    end
    start = cyc;
    while (drain[out_row] == 0) begin
      @(posedge clk);
      if (cyc - start > 4 * timeout + 1000) begin
        model.error("no VC drained with the neighbor paying nothing");
        finish_test();
      end
    end
    foreach (vcs[k]) begin
      if (model.col_inflight[row][out_row][vcs[k]] < int'(VcDepth) - 1)
        model.error($sformatf(
                    "VC %0d held only %0d flits in column buffer %0d when drain began",
                    vcs[k],
                    model.col_inflight[row][out_row][vcs[k]],
                    row
                    ));
      waiting[k] = 0;
      worst[k]   = 0;
      served[k]  = 0;
    end

    // Cycles each VC asks, from its last discard
    repeat (4 * timeout) begin
      @(negedge clk);
      foreach (vcs[k]) begin
        if (col_credit_out[out_row][row].valid &&
            int'(col_credit_out[out_row][row].vc) == vcs[k]) begin
          waiting[k] = 0;
          served[k]++;
        end else if (drain[out_row][vcs[k]] && model.col_inflight[row][out_row][vcs[k]] > 0) begin
          waiting[k]++;
          if (waiting[k] > worst[k]) worst[k] = waiting[k];
        end else begin
          waiting[k] = 0;
        end
      end
    end
    line = $sformatf("METRIC drain_burst bound=%0d slack=%0d", bound, DrainSlack);
    foreach (vcs[k]) begin
      line = {
        line, $sformatf(" vc%0d_worst=%0d vc%0d_drained=%0d", vcs[k], worst[k], vcs[k], served[k])
      };
      if (worst[k] > bound + DrainSlack)
        model.error($sformatf(
                    "VC %0d asked for a discard for %0d cycles in column buffer %0d, bound %0d",
                    vcs[k],
                    worst[k],
                    row,
                    bound
                    ));
      if (served[k] < timeout / 2)
        model.error($sformatf(
                    "VC %0d drained %0d packets in %0d cycles", vcs[k], served[k], 4 * timeout));
    end
    metrics.push_back(line);
    stop_sources();
    sink_stuck[out_row] = 1'b0;
    wait_quiet(20000, "drain_burst");
    final_checks("drain_burst");
  endtask

  // LINK-DOWN AROUND A START
  // A packet enters an idle output and the link falls a swept number of cycles after its header
  // reaches the column buffer, so that link-down meets the head owned, started and sending, and
  // the tx queue holding a first flit with the rest of its packet behind it. A packet with
  // nothing sent starts again in the next session, a packet cut at the pins loses its rest.
  task automatic test_link_down_sweep();
    int out_row;
    int a;
    int id;
    int second;
    int lens    [2];
    start_test();
    out_row = 1 % NumRows;
    links_up();
    a = input_at(0, 1);
    lens = '{9, 3};
    for (int d = 0; d < 14; d++) begin
      foreach (lens[k]) begin
        id = inject(a, out_row, 3 + k, lens[k], 0);
        second = inject(a, out_row, 3 + k, 1 + below(9), 0);
        wait_in_column(id, "swept packet");
        wait_cycles(d);
        link_drv[out_row] = 1'b0;
        wait_cycles(8 + below(8));
        link_drv[out_row] = 1'b1;
        wait_quiet(3000, "link_down_sweep");
        if (model.pkts[id].tail_cycle < 0 && !model.pkts[id].partial)
          model.error($sformatf("packet %0d neither delivered nor cut", id));
        if (model.pkts[second].tail_cycle < 0 && !model.pkts[second].partial)
          model.error($sformatf("packet %0d behind packet %0d neither delivered nor cut", second, id
                      ));
      end
    end
    final_checks("link_down_sweep");
    metrics.push_back($sformatf(
                      "METRIC link_down_sweep cut=%0d delivered=%0d",
                      model.partial[out_row],
                      model.tx_whole[out_row]
                      ));
    if (model.partial[out_row] == 0) model.error("no packet was cut at the pins");
  endtask

  // PORT RESET AROUND A START
  // As the link-down sweep, with port reset set while the link is up. The link layer then takes
  // the link down, and the port comes back once its tx discard is over. A packet cut at the pins
  // and every packet discarded whole count once as tx port reset.
  task automatic test_port_reset_sweep();
    int     out_row;
    int     a;
    int     id;
    int     second;
    longint start;
    start_test();
    out_row = 1 % NumRows;
    model.allow_missing[out_row] = 1'b1;
    model.port_reset_cuts[out_row] = 1'b1;
    links_up();
    a = input_at(2, 2);
    for (int d = 0; d < 14; d++) begin
      for (int k = 0; k < 2; k++) begin
        id = inject(a, out_row, 5 - k, (k == 0) ? 9 : 4, 0);
        second = inject(a, out_row, 5 - k, 1 + below(9), 0);
        wait_in_column(id, "swept packet");
        wait_cycles(d);
        cfg_drv[out_row].port_reset = 1'b1;
        wait_cycles(3);
        link_drv[out_row] = 1'b0;
        wait_cycles(10 + below(10));
        cfg_drv[out_row].port_reset = 1'b0;
        start = cyc;
        do begin
          @(posedge clk);
          if (cyc - start > 500) begin
            model.error("tx discard still busy 500 cycles after port reset");
            finish_test();
          end
        end while (tx_busy[out_row]);
        link_drv[out_row] = 1'b1;
        wait_quiet(3000, "port_reset_sweep");
      end
    end
    final_checks("port_reset_sweep");
    metrics.push_back($sformatf(
                      "METRIC port_reset_sweep cut=%0d discarded=%0d delivered=%0d tx_link_down=%0d tx_port_reset=%0d",
                      model.partial[out_row],
                      model.missing[out_row],
                      model.tx_whole[out_row],
                      model.count_of(
                          out_row, CauseTxLinkDown
                      ),
                      model.count_of(
                          out_row, CauseTxPortReset
                      )
                      ));
    if (model.partial[out_row] == 0 || model.missing[out_row] == 0)
      model.error("port reset did not both cut a packet and discard one whole");
    if (model.count_of(out_row, CauseDrain) != 0)
      model.error("the watchdog drained during the port reset sweep");
  endtask

  // DISCARD END AFTER PORT RESET
  // The output's half of the rule for ready_o after port reset. tx_discard_busy_o is high in every
  // cycle in which a packet that the tx began to discard in port reset is in the middle, from its
  // header's column credit to its tail's, and low from the cycle after the column credit of the
  // last such tail. The ingress half raises ready_o in the cycle after that, which gives the two
  // cycles of the interface notes. The sink has paid nothing of its advertisement, so no packet
  // starts and every column credit of the output in port reset is a discard. Two streams per
  // row share each column buffer, so their tails come late, and port reset is cleared at a
  // delay that walks across the discards.
  localparam int unsigned DiscardTailRounds = 12;

  task automatic test_reset_discard_tail();
    int     out_row;
    int     cleared_inside;
    longint counted_before;
    start_test();
    out_row = 1 % NumRows;
    cfg_drv[out_row].wdog_timeout = '0;  // only port reset discards
    model.allow_missing[out_row] = 1'b1;
    model.port_reset_cuts[out_row] = 1'b1;
    sink_stuck[out_row] = 1'b1;
    links_up();
    cleared_inside = 0;
    for (int round = 0; round < int'(DiscardTailRounds); round++) begin
      int     ids       [$];
      int     late;
      int     discarded;
      longint first_exit[int];
      longint last_exit [int];
      int     exits     [int];
      longint clear_at;
      longint last_tail;
      longint quiet_from;
      longint sent_before;
      string  where;
      where = $sformatf("reset_discard_tail round %0d", round);

      // Two streams per row, each a 9-flit packet and one of random length, on eight VCs
      for (int r = 0; r < NumRows; r++) begin
        for (int k = 0; k < 2; k++) begin
          int source;
          int vc;
          source = input_at(r, r + k);
          vc = (2 * r + k + round) % NumVcs;
          ids.push_back(inject(source, out_row, vc, 9, 0));
          ids.push_back(inject(source, out_row, vc, 1 + below(9), 0));
        end
      end
      for (int i = 0; i < ids.size(); i += 2) wait_in_column(ids[i], where);
      wait_cycles(20);

      // Port reset, the link dropped by the link layer, and the clear after a delay
      exit_log.delete();
      busy_log.delete();
      exit_watch = out_row;
      sent_before = model.tx_flits[out_row];
      counted_before = model.count_of(out_row, CauseTxPortReset);
      cfg_drv[out_row].port_reset = 1'b1;
      wait_cycles(2);
      link_drv[out_row] = 1'b0;
      wait_cycles(1 + 5 * round + below(3));
      cfg_drv[out_row].port_reset = 1'b0;
      late = -1;
      if (round % 3 == 2) late = inject(input_at(0, 0), out_row, round % NumVcs, 1 + below(9), 0);

      // The discards end, then a quiet window
      quiet_from = cyc;
      while (cyc - quiet_from < 100) begin
        @(posedge clk);
        if (tx_busy[out_row] || (exit_log.size() != 0 && exit_log[$].cyc > quiet_from))
          quiet_from = cyc;
        if (busy_log.size() > 4000) begin
          model.error($sformatf("%s: tx discard still busy 4000 cycles after port reset", where));
          finish_test();
        end
      end
      exit_watch = -1;
      if (model.tx_flits[out_row] != sent_before)
        model.error($sformatf("%s: a flit left with the advertisement unpaid", where));

      // Each packet seen leaving a column buffer was discarded whole
      foreach (exit_log[i]) begin
        int id;
        id = exit_log[i].id;
        if (!exits.exists(id)) begin
          exits[id] = 0;
          first_exit[id] = exit_log[i].cyc;
        end
        if (exit_log[i].index != exits[id])
          model.error($sformatf("%s: packet %0d left its column buffer with flit %0d after %0d flits",
                                where, id, exit_log[i].index, exits[id]));
        exits[id]++;
        last_exit[id] = exit_log[i].cyc;
      end
      last_tail = -1;
      discarded = 0;
      foreach (exits[id]) begin
        if (id == late)
          model.error($sformatf("%s: packet %0d, which reached the output after the clear, was discarded",
                                where, id));
        if (exits[id] != model.pkts[id].len)
          model.error($sformatf("%s: discard of packet %0d stopped after %0d of %0d flits",
                                where, id, exits[id], model.pkts[id].len));
        if (last_exit[id] > last_tail) last_tail = last_exit[id];
        discarded++;
      end
      if (discarded == 0) model.error($sformatf("%s: nothing was discarded in port reset", where));
      if (model.count_of(out_row, CauseTxPortReset) - counted_before != discarded)
        model.error($sformatf("%s: %0d packets discarded, COUNT_CAUSE[17] rose by %0d", where,
                              discarded, model.count_of(out_row, CauseTxPortReset) - counted_before));

      // The discard flag against the column credits
      clear_at = -1;
      foreach (busy_log[i]) begin
        busy_sample_t s;
        s = busy_log[i];
        if (clear_at < 0 && i > 0 && !s.port_reset) clear_at = s.cyc;
        // A flit's column credit leaves the cycle after its discard
        if (s.cyc >= last_tail && s.busy)
          model.error($sformatf("%s: tx_discard_busy_o high in cycle %0d, %0d cycles after the discard of the last tail",
                                where, s.cyc, s.cyc - last_tail + 1));
        if (s.cyc < last_tail && !s.busy) begin
          foreach (exits[id]) begin
            if (s.cyc >= first_exit[id] - 1 && s.cyc < last_exit[id])
              model.error($sformatf("%s: tx_discard_busy_o low in cycle %0d, inside the discard of packet %0d (cycles %0d to %0d)",
                                    where, s.cyc, id, first_exit[id] - 1, last_exit[id] - 1));
          end
        end
      end
      if (clear_at >= 0 && clear_at <= last_tail) cleared_inside++;
      metrics.push_back($sformatf(
                        "METRIC reset_discard_tail round=%0d discarded=%0d clear_to_last_tail=%0d",
                        round, discarded, last_tail - clear_at));

      // The next session delivers every packet that was not discarded
      sink_stuck[out_row] = 1'b0;
      link_drv[out_row] = 1'b1;
      wait_cycles(4);
      wait_quiet(5000, where);
      foreach (ids[i]) begin
        bit gone;
        gone = exits.exists(ids[i]);
        if (gone == (model.pkts[ids[i]].tail_cycle >= 0))
          model.error($sformatf("%s: packet %0d %s", where, ids[i],
                                gone ? "was both discarded and delivered" : "was neither discarded nor delivered"));
      end
      if (late >= 0 && model.pkts[late].tail_cycle < 0)
        model.error($sformatf("%s: packet %0d sent after the clear was not delivered", where, late));

      // A session with the advertisement unpaid for the next round
      link_drv[out_row] = 1'b0;
      wait_cycles(4);
      sink_stuck[out_row] = 1'b1;
      link_drv[out_row] = 1'b1;
      wait_cycles(4);
    end
    metrics.push_back($sformatf("METRIC reset_discard_tail rounds=%0d clear_inside_discard=%0d",
                                DiscardTailRounds, cleared_inside));
    if (cleared_inside == 0) model.error("port reset was never cleared before the last tail was discarded");
    sink_stuck[out_row] = 1'b0;
    link_drv[out_row] = 1'b0;
    wait_cycles(4);
    link_drv[out_row] = 1'b1;
    wait_cycles(4);
    wait_quiet(3000, "reset_discard_tail");
    final_checks("reset_discard_tail");
  endtask

  // LINK-DOWN DURING A DISCARD
  // Slow 9-flit packets are cut at the pins, so the head discards the rest of the packet as it
  // trickles in, and the link falls a second time during that discard.
  task automatic test_link_down_discard();
    int     out_row;
    int     a;
    longint start;
    start_test();
    out_row = 3 % NumRows;
    links_up();
    a = input_at(1, 1);
    add_flow(a, out_row, 4);
    set_source(a, len_mask(9), -1, 2);
    drv_idle_pct[a] = 80;
    for (int k = 0; k < 8; k++) begin
      wait_cycles(50 + below(50));
      start = cyc;
      while (!(model.tx_open[out_row][4] >= 0 && model.tx_next[out_row][4] >= 2 &&
               model.tx_next[out_row][4] <= 4)) begin
        @(posedge clk);
        if (cyc - start > 3000) begin
          model.error("no packet in flight to cut");
          finish_test();
        end
      end
      link_drv[out_row] = 1'b0;
      wait_cycles(2 + below(3));
      link_drv[out_row] = 1'b1;
      wait_cycles(2 + below(8));
      link_drv[out_row] = 1'b0;
      wait_cycles(4 + below(8));
      link_drv[out_row] = 1'b1;
    end
    stop_sources();
    drv_idle_pct[a] = 0;
    wait_quiet(20000, "link_down_discard");
    final_checks("link_down_discard");
    metrics.push_back($sformatf("METRIC link_down_discard cut=%0d", model.partial[out_row]));
    if (model.partial[out_row] < 8) model.error("fewer than eight packets were cut");
  endtask

  // KEPT FIRST FLIT
  // The link falls as the first flit of a VC 7 packet enters the tx queue, so the flit waits
  // there for a start in the next session. That session's neighbor keeps a residue of 250 slots,
  // so it pays only 6 credits of VC 0's reserve, which the tx counts as 6 free shared credits.
  // The 9-flit packet cannot start, while packets of VCs 0 to 6 of at most 6 flits wait behind it
  // with the credits they need, and none of them may drain. VC 7 drains at its timeout, its
  // packet counts once as drain, and the others are then sent.
  task automatic test_kept_start();
    int     out_row;
    int     a;
    int     b;
    int     c;
    int     timeout;
    int     kept;
    int     late;
    int     latency;
    int     ids         [$];
    longint start;
    longint aim;
    longint up_at;
    longint last_return;
    longint first_tx;
    out_row = 1 % NumRows;
    timeout = 200;
    start_drain_test(out_row, timeout);
    links_up();
    a = input_at(2, 1);
    b = input_at(0, 3);
    c = input_at(3, 2);

    // Column channel to pins at zero load
    kept = inject(a, out_row, 7, 9, 0);
    wait_delivered(kept, 500, "kept_start calibration");
    latency = int'(model.pkts[kept].tx_cycle - model.pkts[kept].col_cycle);
    wait_quiet(2000, "kept_start calibration");

    // Link-down one cycle before the first flit would leave
    owe_residue[out_row] = 250;
    kept = inject(a, out_row, 7, 9, 0);
    wait_in_column(kept, "kept_start");
    aim = model.pkts[kept].col_cycle + latency - 1;
    while (cyc + 1 < aim) @(posedge clk);
    link_drv[out_row] = 1'b0;
    wait_cycles(4);
    if (model.pkts[kept].tx_flits != 0)
      model.error($sformatf("VC 7 packet %0d left before the link fell", kept));

    // Packets of VCs 0 to 6 wait while the link is down
    for (int v = 0; v < 7; v++) begin
      ids.push_back(inject(b, out_row, v, 1 + v % 6, 0));
      ids.push_back(inject(c, out_row, v, 6 - v % 6, 0));
    end
    wait_cycles(40);
    up_at = link_up_at[out_row];
    link_drv[out_row] = 1'b1;
    while (link_up_at[out_row] == up_at) @(posedge clk);
    up_at = link_up_at[out_row];

    // Nothing starts before the kept packet, and only VC 7 drains
    start = cyc;
    while (!drain[out_row][7]) begin
      @(negedge clk);
      if ((drain[out_row] & 8'h7F) != 0)
        model.error($sformatf(
                    "drain %b while the VC 7 flit waited and the other VCs' packets fit the credits",
                    drain[out_row]
                    ));
      if (last_tx[out_row] >= up_at) model.error("a packet left ahead of the kept VC 7 packet");
      if (model.errors != 0) finish_test();
      if (cyc - start > 4 * timeout + 1000) begin
        model.error("the kept VC 7 packet never drained");
        finish_test();
      end
    end
    wait_cycles(2);
    last_return = last_return_at(out_row);
    check_drain_after(out_row, 7, last_return, timeout);

    // The others follow, then VC 7 is paid and sends again
    first_tx = -1;
    foreach (ids[k]) begin
      wait_delivered(ids[k], 2000, "kept_start");
      if (first_tx < 0 || model.pkts[ids[k]].tx_cycle < first_tx)
        first_tx = model.pkts[ids[k]].tx_cycle;
    end
    if (first_tx <= drain_rise[out_row][7])
      model.error(
          $sformatf(
          "a packet left at cycle %0d, before VC 7 drained at %0d", first_tx, drain_rise[out_row][7]
          ));
    release_hold(out_row);
    late = inject(a, out_row, 7, 5, 0);
    wait_delivered(late, 2000, "kept_start after the payment");
    wait_quiet(5000, "kept_start");
    final_checks("kept_start");
    for (int v = 0; v < 7; v++)
      if (drain_rise[out_row][v] >= 0) model.error($sformatf("VC %0d entered drain", v));
    if (model.count_of(out_row, CauseDrain) != 1)
      model.error($sformatf(
                  "%0d drain counts for the one kept packet", model.count_of(out_row, CauseDrain)));
    if (model.missing[out_row] != 1 || !model.pkts[kept].missing)
      model.error($sformatf(
                  "%0d packets discarded, only the kept VC 7 packet %0d expected",
                  model.missing[out_row],
                  kept
                  ));
    metrics.push_back($sformatf(
                      "METRIC kept_start vc7_drain_after_last_return=%0d limit=%0d first_tx_after_drain=%0d",
                      drain_rise[out_row][7] - last_return,
                      timeout + 64,
                      first_tx - drain_rise[out_row][7]
                      ));
  endtask

  // WATCHDOG AT LINK-UP
  // A 9-flit packet waits on every VC when the link comes up with a timeout of 8 cycles, and
  // the neighbor pays its advertisement in its receiver's order, one return a cycle. Link-up
  // restarts the timers as a return does, so no packet may be drained while the first return
  // comes within the timeout, and every one must be drained when it comes one cycle later. A
  // VC whose packet has started can still drain when a return takes longer than the timeout
  // with all eight VCs on the link, but that discards nothing, so the packets are checked and
  // not the drain flags. The watchdog is off while the link is down, or the packets would drain
  // there.
  localparam int unsigned LinkUpTimeout = 8;

  task automatic test_link_up_timeout();
    int     out_row;
    int     ids       [     $];
    longint up_at;
    longint first_rise[NumVcs];
    longint first_fall[NumVcs];
    out_row = 0;
    start_drain_test(out_row, 0);
    owe_mode[out_row] = OweInOrder;
    links_up();
    for (int delay = 1; delay <= LinkUpTimeout + 1; delay++) begin

      // Packets on every VC while the link is down
      cfg_drv[out_row].wdog_timeout = '0;
      link_drv[out_row] = 1'b0;
      wait_cycles(6);
      ids.delete();
      for (int v = 0; v < NumVcs; v++) begin
        ids.push_back(inject(input_at(v, v / NumRows), out_row, v, 9, 0));
      end
      foreach (ids[k]) wait_in_column(ids[k], "link_up_timeout");
      wait_cycles(20);

      // Link-up, first return after the delay
      model.allow_missing[out_row] = (delay > LinkUpTimeout);
      owe_delay[out_row] = delay;
      cfg_drv[out_row].wdog_timeout = 16'(LinkUpTimeout);
      link_drv[out_row] = 1'b1;
      @(negedge clk);
      up_at = link_up_at[out_row];
      for (int v = 0; v < NumVcs; v++) begin
        first_rise[v] = -1;
        first_fall[v] = -1;
      end
      repeat (LinkUpTimeout + 80) begin
        @(negedge clk);
        for (int v = 0; v < NumVcs; v++) begin
          if (drain[out_row][v] && first_rise[v] < 0) first_rise[v] = cyc;
          if (!drain[out_row][v] && first_rise[v] >= 0 && first_fall[v] < 0) first_fall[v] = cyc;
        end
      end
      wait_quiet(3000, "link_up_timeout");

      if (delay <= LinkUpTimeout) begin
        foreach (ids[k]) begin
          if (model.pkts[ids[k]].tail_cycle < 0)
            model.error($sformatf(
                        "VC %0d packet %0d not delivered, first return %0d cycles after link-up",
                        model.pkts[ids[k]].vc,
                        ids[k],
                        delay
                        ));
        end
      end else begin
        foreach (ids[k]) begin
          if (model.pkts[ids[k]].tx_flits != 0)
            model.error($sformatf(
                        "VC %0d packet %0d sent, first return %0d cycles after link-up",
                        model.pkts[ids[k]].vc,
                        ids[k],
                        delay
                        ));
        end
        for (int v = 0; v < NumVcs; v++) begin
          if (first_rise[v] < up_at + LinkUpTimeout || first_rise[v] > up_at + LinkUpTimeout + 64)
            model.error($sformatf(
                        "VC %0d drain at %0d cycles after link-up, first return after %0d",
                        v,
                        (first_rise[v] < 0) ? -1 : first_rise[v] - up_at,
                        delay
                        ));
          if (first_fall[v] < 0 || first_fall[v] > up_at + delay + 64)
            model.error($sformatf("VC %0d drain did not end at the first return", v));
        end
        if (model.count_of(out_row, CauseDrain) != NumVcs)
          model.error(
              $sformatf(
              "%0d drain counts for %0d packets", model.count_of(out_row, CauseDrain), NumVcs));
        metrics.push_back($sformatf(
                          "METRIC link_up_timeout timeout=%0d drain_after_up=%0d drained=%0d",
                          LinkUpTimeout,
                          first_rise[0] - up_at,
                          model.count_of(
                              out_row, CauseDrain
                          )
                          ));
      end
    end
    final_checks("link_up_timeout");
  endtask

  // LONG WAIT FOR THE LINK
  // VCs 0 and 1 stream into one output, and in the Clos build their class has a weight of 200
  // against 1 for the class of VC 2. A VC 2 packet that has started then waits about 200 cycles
  // for each of its flits, with its credits taken, while the neighbor returns every credit
  // within a few cycles. With a timeout of 100 nothing may drain. The dragonfly build serves
  // the VCs round robin and runs the same traffic.
  task automatic test_link_wait();
    int     out_row;
    int     timeout;
    int     streams [3];
    int     ids     [$];
    longint span;
    longint worst;
    out_row = 3 % NumRows;
    timeout = 100;
    start_test();
    cfg_drv[out_row].wdog_timeout = 16'(timeout);
    gcfg.clos_weight[0] = 8'd200;
    links_up();
    streams = '{input_at(0, 0), input_at(1, 1), input_at(2, 2)};
    foreach (streams[k]) begin
      add_flow(streams[k], out_row, k / 2);
      set_source(streams[k], len_mask(9), -1, 3);
    end
    wait_cycles(100);
    for (int k = 0; k < 4; k++) ids.push_back(inject(input_at(3, 3), out_row, 2, 9, 0));
    foreach (ids[k]) wait_delivered(ids[k], 20000, "link_wait");
    stop_sources();
    wait_quiet(20000, "link_wait");
    final_checks("link_wait");

    worst = 0;
    foreach (ids[k]) begin
      span = model.pkts[ids[k]].tail_cycle - model.pkts[ids[k]].tx_cycle;
      if (span > worst) worst = span;
    end
    for (int v = 0; v < NumVcs; v++)
      if (drain_rise[out_row][v] >= 0) model.error($sformatf("VC %0d entered drain", v));
    if (Build == BuildClos && worst < 8 * timeout)
      model.error($sformatf("longest VC 2 packet took %0d cycles, no long wait", worst));
    metrics.push_back($sformatf(
                      "METRIC link_wait timeout=%0d vc2_longest_packet=%0d drained=%0d",
                      timeout,
                      worst,
                      model.count_of(
                          out_row, CauseDrain
                      )
                      ));
  endtask

  // FLIT SHOWN AT LINK-DOWN
  // The link falls in the cycle in which a flit of a packet is at the pins of an idle output,
  // for a first, a middle and a last flit and a 1-flit packet, and the link layer ignores that
  // flit. A packet that sent nothing starts again whole in the next session. A packet that sent
  // a flit is cut and counted once as tx link down. A second packet of the VC follows it whole.
  task automatic test_shown_at_down();
    int     out_row;
    int     a;
    int     vc;
    int     len;
    int     index;
    int     id;
    int     second;
    int     latency        [2];
    bit     kept;
    longint aim;
    longint up_at;
    longint cut_before;
    longint counted_before;
    longint taken_before;
    longint ignored_before;
    longint cut;
    longint counted;
    longint taken;
    string  where;
    start_test();
    out_row = 2 % NumRows;
    links_up();
    a = input_at(1, 3);

    // Column channel to pins at zero load, for 1- and 9-flit packets
    foreach (latency[k]) begin
      id = inject(a, out_row, 6, (k == 0) ? 1 : 9, 0);
      wait_delivered(id, 500, "shown_at_down calibration");
      latency[k] = int'(model.pkts[id].tx_cycle - model.pkts[id].col_cycle);
      if (model.pkts[id].tail_cycle - model.pkts[id].tx_cycle != model.pkts[id].len - 1)
        model.error($sformatf("calibration packet %0d not sent at line rate", id));
      wait_quiet(2000, "shown_at_down calibration");
    end

    for (int step = 0; step < 8; step++) begin
      vc  = (step < 4) ? 6 : 1;
      len = (step % 4 == 3) ? 1 : 9;
      case (step % 4)
        0: index = 0;
        1: index = 1 + below(7);
        2: index = 8;
        default: index = 0;
      endcase
      kept = (index == 0);
      where = $sformatf("shown_at_down step %0d (flit %0d of %0d)", step, index, len);
      cut_before = model.partial[out_row];
      counted_before = model.count_of(out_row, CauseTxLinkDown);
      taken_before = model.tx_flits[out_row];
      ignored_before = tx_ignored[out_row];

      // Link-down in the cycle the flit is at the pins
      id = inject(a, out_row, vc, len, 0);
      second = inject(a, out_row, vc, 1 + below(9), 0);
      wait_in_column(id, where);
      aim = model.pkts[id].col_cycle + index + ((len == 1) ? latency[0] : latency[1]);
      while (cyc + 1 < aim) @(posedge clk);
      link_drv[out_row] = 1'b0;
      wait_cycles(4);
      if (tx_ignored[out_row] != ignored_before + 1 || ignored_id[out_row] != id ||
          ignored_index[out_row] != index)
        model.error($sformatf(
                    "%s: %0d flits shown at link-down, last packet %0d flit %0d, expected packet %0d",
                    where,
                    tx_ignored[out_row] - ignored_before,
                    ignored_id[out_row],
                    ignored_index[out_row],
                    id
                    ));
      taken = model.pkts[id].tx_flits;
      if (taken != index)
        model.error($sformatf("%s: %0d flits taken before link-down", where, taken));
      wait_cycles(10 + below(30));
      link_drv[out_row] = 1'b1;
      up_at = cyc;
      wait_quiet(3000, where);

      // The kept packet leaves whole in the new session, the cut one is counted once
      if (kept) begin
        if (model.pkts[id].partial || model.pkts[id].tail_cycle < 0 ||
            model.pkts[id].tx_flits != len || model.pkts[id].tx_cycle <= up_at)
          model.error($sformatf("%s: packet %0d not sent again whole after link-up", where, id));
      end else if (!model.pkts[id].partial || model.pkts[id].tx_flits != index) begin
        model.error($sformatf("%s: packet %0d not cut after %0d flits", where, id, index));
      end
      counted = model.count_of(out_row, CauseTxLinkDown) - counted_before;
      cut = model.partial[out_row] - cut_before;
      if (cut != (kept ? 0 : 1)) model.error($sformatf("%s: %0d packets cut", where, cut));
      if (counted != cut)
        model.error($sformatf("%s: %0d tx link-down counts for %0d packets cut", where, counted, cut
                    ));
      if (model.pkts[second].partial || model.pkts[second].tail_cycle < 0 ||
          model.pkts[second].tx_flits != model.pkts[second].len)
        model.error($sformatf("%s: packet %0d behind it not sent whole", where, second));

      // TX_FLITS counts the flits taken and never the one shown at link-down
      taken = model.tx_flits[out_row] - taken_before;
      if (taken != index + (kept ? len : 0) + model.pkts[second].len)
        model.error($sformatf("%s: %0d flits taken", where, taken));
      if (model.ev_tx_flits[out_row] != model.tx_flits[out_row])
        model.error($sformatf(
                    "%s: %0d flits taken, %0d tx flit events",
                    where,
                    model.tx_flits[out_row],
                    model.ev_tx_flits[out_row]
                    ));
    end
    final_checks("shown_at_down");
    metrics.push_back($sformatf(
                      "METRIC shown_at_down shown=%0d cut=%0d counted=%0d flits=%0d events=%0d",
                      tx_ignored[out_row],
                      model.partial[out_row],
                      model.count_of(
                          out_row, CauseTxLinkDown
                      ),
                      model.tx_flits[out_row],
                      model.ev_tx_flits[out_row]
                      ));
  endtask

  // LARGE CREDIT POOLS
  // DS_CREDITS is written in port reset, once at its largest (reserve 255, shared 511) and
  // once at reserve 100 and shared 224, and loaded at the next link-up. Both hold more credits
  // than 10 bits count. The neighbor holds back its advertisement for a while, then pays it,
  // stalls while eight VCs fill its buffer, and resumes. Nothing may overrun the buffer or be
  // lost, the stalled buffer must be full but for less than a packet per VC and one in the
  // shared pool, and the credits in use must read as 511 whenever more are in use.
  function automatic int sink_in_use(int out_row);
    int total;
    total = 0;
    for (int v = 0; v < NumVcs; v++) total += model.sink[out_row].outstanding[v];
    return total;
  endfunction

  function automatic void check_credits_used(int out_row, string where);
    int in_use;
    int expect_status;
    in_use = sink_in_use(out_row);
    expect_status = (in_use > 511) ? 511 : in_use;
    if (int'(credits_used[out_row]) != expect_status)
      model.error($sformatf(
                  "%s: %0d credits in use, status reads %0d, %0d expected",
                  where,
                  in_use,
                  credits_used[out_row],
                  expect_status
                  ));
  endfunction

  task automatic test_large_credits();
    int     out_row;
    int     reserves[2];
    int     shareds [2];
    int     pool;
    int     in_use;
    int     slack;
    longint start;
    string  where;
    string  line;
    start_test();
    out_row = 2 % NumRows;
    cfg_drv[out_row].wdog_timeout = '0;  // the stall outlasts any timeout
    reserves = '{255, 100};
    shareds = '{511, 224};
    line = "METRIC large_credits";
    for (int s = 0; s < 2; s++) begin
      where = $sformatf("reserve %0d shared %0d", reserves[s], shareds[s]);
      pool = NumVcs * reserves[s] + shareds[s];

      // DS_CREDITS written in port reset
      cfg_drv[out_row].port_reset = 1'b1;
      wait_cycles(4);
      cfg_drv[out_row].ds_reserve = 8'(reserves[s]);
      cfg_drv[out_row].ds_shared  = OccW'(shareds[s]);
      wait_cycles(4);
      cfg_drv[out_row].port_reset = 1'b0;
      wait_cycles(4);

      // Session start with the advertisement held back
      owe_mode[out_row]  = OweLate;
      owe_delay[out_row] = 100;
      link_drv[out_row]  = 1'b1;
      wait_cycles(50);
      check_credits_used(out_row, {where, ", advertisement owed"});
      start = cyc;
      while (!advertised(
          out_row
      )) begin
        @(posedge clk);
        if (cyc - start > 2000) begin
          model.error($sformatf("%s: advertisement not paid within 2000 cycles", where));
          finish_test();
        end
      end
      wait_cycles(8);
      check_credits_used(out_row, {where, ", advertisement paid"});

      // Eight VCs fill the stalled neighbor
      sink_stuck[out_row] = 1'b1;
      for (int v = 0; v < NumVcs; v++) begin
        add_flow(input_at(v, v / NumRows), out_row, v);
        set_source(input_at(v, v / NumRows), 9'b111111111, -1, 3);
      end
      start = cyc;
      last_tx[out_row] = cyc;
      do begin
        @(posedge clk);
        if (cyc - start > 20000) begin
          model.error($sformatf("%s: the link still sends 20000 cycles into the stall", where));
          finish_test();
        end
      end while (cyc - last_tx[out_row] < 200);
      in_use = sink_in_use(out_row);
      slack  = (NumVcs + 1) * (MaxPktFlits - 1);
      if (in_use > pool || in_use < pool - slack)
        model.error($sformatf(
                    "%s: %0d credits in use at the stall, %0d to %0d expected",
                    where,
                    in_use,
                    pool - slack,
                    pool
                    ));
      check_credits_used(out_row, {where, ", stalled"});
      line = {
        line,
        $sformatf(
            " r%0d_s%0d_in_use=%0d/%0d status=%0d",
            reserves[s],
            shareds[s],
            in_use,
            pool,
            credits_used[out_row]
        )
      };

      // The neighbor resumes and every packet leaves
      stop_sources();
      sink_stuck[out_row] = 1'b0;
      wait_quiet(40000, where);
      for (int i = 0; i < NumInputs; i++) begin
        src_on[i] = 1'b0;
        src_rows[i].delete();
        src_vcs[i].delete();
      end
      link_drv[out_row] = 1'b0;
      wait_cycles(10);
    end
    if (model.count_of(out_row, CauseDrain) != 0) model.error("the output drained");
    final_checks("large_credits");
    metrics.push_back(line);
  endtask

  // LINK SHARE
  // Eight VCs saturate one output. Dragonfly shares the link equally by VC, Clos by the traffic
  // class weights, with a zero weight taken as one.
  task automatic test_link_share();
    longint start_flits[           NumVcs];
    longint total;
    longint window;
    real    expected   [           NumVcs];
    real    share;
    real    weight_sum;
    real    busy;
    int     weight     [NumTrafficClasses];
    string  line;
    start_test();
    if (Build == BuildClos) begin
      gcfg.clos_weight[0] = 8'd1;
      gcfg.clos_weight[1] = 8'd2;
      gcfg.clos_weight[2] = 8'd4;
      gcfg.clos_weight[3] = 8'd0;
    end
    links_up();
    for (int v = 0; v < NumVcs; v++) begin
      add_flow(v % NumInputs, 0, v);
      set_source(v % NumInputs, 9'b111111111, -1, 3);
    end
    weight_sum = 0.0;
    for (int t = 0; t < NumTrafficClasses; t++) begin
      weight[t] = (gcfg.clos_weight[t] == 0) ? 1 : int'(gcfg.clos_weight[t]);
      weight_sum += real'(weight[t]);
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (Build == BuildClos) expected[v] = real'(weight[v/2]) / weight_sum / 2.0;
      else expected[v] = 1.0 / real'(NumVcs);
    end
    window = 4000;
    wait_cycles(800);
    for (int v = 0; v < NumVcs; v++) start_flits[v] = model.tx_vc_flits[0][v];
    wait_cycles(int'(window));
    total = 0;
    for (int v = 0; v < NumVcs; v++) total += model.tx_vc_flits[0][v] - start_flits[v];
    busy = ratio(total, window);
    line = $sformatf("METRIC link_share busy=%0.3f", busy);
    if (Build == BuildClos) begin
      for (int t = 0; t < NumTrafficClasses; t++) begin
        share = ratio(
            model.tx_vc_flits[0][2*t] - start_flits[2*t] +
                      model.tx_vc_flits[0][2*t+1] - start_flits[2*t+1],
            total
        );
        line = {line, $sformatf(" tc%0d=%0.3f/%0.3f", t, share, 2.0 * expected[2*t])};
        if (share < 2.0 * expected[2*t] - 0.04 || share > 2.0 * expected[2*t] + 0.04)
          model.error($sformatf(
                      "traffic class %0d got %0.3f of the link, %0.3f expected",
                      t,
                      share,
                      2.0 * expected[2*t]
                      ));
      end
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        share = ratio(model.tx_vc_flits[0][v] - start_flits[v], total);
        line  = {line, $sformatf(" vc%0d=%0.3f", v, share)};
        if (share < expected[v] - 0.04 || share > expected[v] + 0.04)
          model.error($sformatf(
                      "VC %0d got %0.3f of the link, %0.3f expected", v, share, expected[v]));
      end
    end
    metrics.push_back(line);
    if (busy < 0.95) model.error($sformatf("saturated output busy %0.3f, below 0.95", busy));
    stop_sources();
    wait_quiet(20000, "link share");
    final_checks("link share");
  endtask

  // DRAIN_CLEAR AND THE TIMER
  // One VC streams into an output whose neighbor then stops paying. A clear before the
  // timeout changes nothing. A clear in drain ends it and restarts the timer, so the VC drains
  // again the timeout after. A clear in the cycle the VC would enter drain keeps it out and
  // restarts the timer the same way.
  int probe_row = -1;
  int probe_vc = 0;
  int probe_left = -1;  // flits of probe_vc not credited after its latest return

  always @(negedge clk) begin
    if (probe_row >= 0 && model != null && model.sink[probe_row].last_return[probe_vc] == cyc)
      probe_left = model.sink[probe_row].outstanding[probe_vc];
  end

  // Drives a DRAIN_CLEAR pulse of one VC in cycle when, as the monitor numbers cycles.
  task automatic clear_drain_in(int out_row, int vc, longint when);
    @(negedge clk);
    if (cyc > when - 1) begin
      model.error($sformatf("DRAIN_CLEAR for cycle %0d asked in cycle %0d", when, cyc));
      finish_test();
    end
    while (cyc < when - 1) @(negedge clk);
    cfg_drv[out_row].drain_clear[vc] = 1'b1;
  endtask

  // Checks one VC's drain flag in every cycle from first to rise_at, where it must rise, and
  // drives a DRAIN_CLEAR pulse in cycle clear_at if that is not negative.
  task automatic expect_drain_rise(int out_row, int vc, longint first, longint rise_at,
                                   longint clear_at, string where);
    forever begin
      @(negedge clk);
      if (cyc == clear_at - 1) cfg_drv[out_row].drain_clear[vc] = 1'b1;
      if (cyc >= first && drain[out_row][vc] != (cyc >= rise_at)) begin
        model.error($sformatf(
                    "%s: VC %0d drain %0d in cycle %0d, rise expected in cycle %0d",
                    where,
                    vc,
                    drain[out_row][vc],
                    cyc,
                    rise_at
                    ));
        finish_test();
      end
      if (cyc >= rise_at) break;
    end
  endtask

  task automatic test_drain_clear_timer();
    int     out_row;
    int     a;
    int     vc;
    int     timeout;
    longint stop_at;
    longint first_clear;
    longint last_return;
    longint cleared;
    longint meet;
    longint first_rise;
    out_row = 1 % NumRows;
    vc = 3;
    timeout = 200;
    start_drain_test(out_row, timeout);
    links_up();
    a = input_at(2, 1);
    add_flow(a, out_row, vc);
    set_source(a, 9'b111111111, -1, 3);
    probe_row = out_row;
    probe_vc  = vc;
    wait_cycles(300);
    if (drain[out_row] != 0) model.error("drain while credits flow");

    // The neighbor stops. A clear halfway to the timeout leaves the entry time alone.
    sink_stuck[out_row] = 1'b1;
    stop_at = cyc;
    first_clear = stop_at + timeout / 2;
    clear_drain_in(out_row, vc, first_clear);
    wait_drain(out_row, NumVcs'(1) << vc, 2 * timeout, "drain_clear_timer");
    last_return = model.sink[out_row].last_return[vc];
    if (probe_left <= 0)
      model.error($sformatf(
                  "setup: %0d flits in flight after the last return in cycle %0d (stop %0d)",
                  probe_left,
                  last_return,
                  stop_at
                  ));
    if (first_clear <= last_return || first_clear >= last_return + timeout + 1)
      model.error(
          $sformatf(
          "setup: first clear in cycle %0d, last return in cycle %0d", first_clear, last_return));
    first_rise = drain_rise[out_row][vc];
    if (first_rise != last_return + timeout + 2 || drain_fall[out_row][vc] >= 0)
      model.error($sformatf(
                  "VC %0d entered drain %0d cycles after its last return, cleared on the way, expected %0d",
                  vc,
                  drain_rise[out_row][vc] - last_return,
                  timeout + 2
                  ));

    // A clear in drain ends it in the next cycle and restarts the timer
    wait_cycles(40);
    cleared = cyc + 3;
    clear_drain_in(out_row, vc, cleared);
    expect_drain_rise(out_row, vc, cleared + 1, cleared + 1 + timeout, -1, "clear in drain");

    // The clear meets the expiry: end the drain, then clear again in the cycle the VC would
    // enter drain
    wait_cycles(30);
    cleared = cyc + 3;
    meet = cleared + timeout;
    clear_drain_in(out_row, vc, cleared);
    expect_drain_rise(out_row, vc, cleared + 1, meet + 1 + timeout, meet, "clear at the expiry");
    metrics.push_back($sformatf(
                      "METRIC drain_clear_timer timeout=%0d first_drain_after_last_return=%0d",
                      timeout,
                      first_rise - last_return
                      ));
    probe_row = -1;

    // The neighbor pays again
    sink_stuck[out_row] = 1'b0;
    stop_sources();
    wait_quiet(20000, "drain_clear_timer");
    final_checks("drain_clear_timer");
    if (model.missing[out_row] == 0) model.error("the drains discarded nothing");
  endtask

  // LINK TURN AFTER A DISCARD
  // VC 0 drains and keeps its column buffer at row 0 discarding, while VC 1 streams from the
  // same buffer and VC 5 from another. Each link read of VC 1 gives that buffer's next cycle
  // to a discard. VC 3's packet, started from the same buffer, must still be granted within
  // NumVcs cycles for each of its flits.
  task automatic test_disc_turn();
    int out_row;
    int drained;
    int streamer;
    int other;
    int late;
    int timeout;
    int id;
    int asked;
    int granted;
    longint injected;
    out_row = NumRows - 1;
    timeout = 100;
    start_drain_test(out_row, timeout);
    links_up();
    drained  = input_at(0, 0);
    streamer = input_at(0, 1);
    late     = input_at(0, 2);
    other    = input_at(1, 0);
    add_flow(drained, out_row, 0);
    set_source(drained, len_mask(9), -1, 3);
    add_flow(streamer, out_row, 1);
    set_source(streamer, len_mask(9), -1, 3);
    add_flow(other, out_row, 5);
    set_source(other, len_mask(9), -1, 3);
    sink_keep[out_row][0] = 1'b1;
    wait_drain(out_row, 8'b0000_0001, 4 * timeout + 1000, "disc_turn");
    wait_cycles(300);

    // One packet on VC 3 from the discarding buffer, 400 cycles old so that it wins the
    // subswitch by age. The link bound lets each of its 9 flits wait NumVcs cycles, and its
    // start, the pipeline and the zero-load budget add the rest.
    id = inject(late, out_row, 3, MaxPktFlits, 400);
    injected = cyc;
    asked = 0;
    granted = 0;
    while (model.pkts[id].tail_cycle < 0 && cyc - injected < 2000) begin
      @(negedge clk);
      if (g_output[NumRows-1].u_output.link_req[3]) asked++;
      if (g_output[NumRows-1].u_output.link_grant[3]) granted++;
    end
    metrics.push_back($sformatf(
                      "METRIC disc_turn vc3_delivered_after=%0d limit=%0d vc3_link_requests=%0d vc3_link_grants=%0d",
                      (model.pkts[id].tail_cycle < 0) ? -1 : model.pkts[id].tail_cycle - injected,
                      MaxPktFlits * NumVcs + 64,
                      asked,
                      granted
                      ));
    if (model.pkts[id].tail_cycle < 0 ||
        model.pkts[id].tail_cycle - injected > MaxPktFlits * NumVcs + 64)
      model.error($sformatf(
                  "VC 3 packet %0d not delivered within %0d cycles while VCs 1 and 5 stream and VC 0 drains",
                  id,
                  MaxPktFlits * NumVcs + 64
                  ));

    stop_sources();
    sink_keep[out_row][0] = 1'b0;
    wait_cycles(200);
    release_hold(out_row);
    wait_quiet(20000, "disc_turn");
    final_checks("disc_turn");
  endtask

  // RANDOM TRAFFIC
  // Plain traffic has neighbor stalls well under the watchdog, so nothing may be lost. With
  // stalls, neighbors also stall past the watchdog and software clears drains. With sessions,
  // links flap as well.
  bit random_done;

  typedef enum int {
    RandomPlain,
    RandomStalls,
    RandomSessions
  } random_mode_e;

  task automatic random_faults(random_mode_e mode);
    int o;
    int action;
    while (!random_done) begin
      wait_cycles(300 + below(600));
      if (random_done) break;
      o = below(NumRows);
      case (mode)
        RandomPlain:  action = 0;
        RandomStalls: action = (below(3) == 0) ? 2 : 0;
        default:      action = below(4);
      endcase
      case (action)
        0, 3: begin
          sink_stuck[o] = 1'b1;
          wait_cycles((mode == RandomPlain) ? 50 + below(300) : 100 + below(500));
          sink_stuck[o] = 1'b0;
        end
        1: begin
          link_drv[o] = 1'b0;
          wait_cycles(20 + below(500));
          cfg_drv[o].ds_reserve = 8'(1 + below(9));
          cfg_drv[o].ds_shared  = OccW'(9 - int'(cfg_drv[o].ds_reserve) + below(40));
          wait_cycles(4);
          link_drv[o] = 1'b1;
        end
        default: cfg_drv[o].drain_clear = NumVcs'(rnd());
      endcase
    end
  endtask

  task automatic test_random(random_mode_e mode);
    int flows;
    int packets;
    int left;
    bit sessions;
    sessions = (mode != RandomPlain);
    start_test();
    phantom_pct = 5;
    for (int o = 0; o < NumRows; o++) begin
      if (below(2) != 0) begin
        cfg_drv[o].ds_reserve = 8'(1 + below(9));
        cfg_drv[o].ds_shared  = OccW'(9 - int'(cfg_drv[o].ds_reserve) + below(40));
      end
      cfg_drv[o].wdog_timeout = sessions ? 16'(200 + below(200)) : 16'h0400;
      model.allow_missing[o] = sessions;
      sink_delay_min[o] = 1 + below(4);
      sink_delay_max[o] = sink_delay_min[o] + below(40);
      sink_gap[o] = below(3);
      sink_max[o] = 1 + below(15);
    end
    for (int o = 0; o < NumRows; o++)
      metrics.push_back($sformatf(
                        "METRIC %s config out%0d reserve=%0d shared=%0d timeout=%0d delay=%0d..%0d gap=%0d max_count=%0d",
                        test_name,
                        o,
                        cfg_drv[o].ds_reserve,
                        cfg_drv[o].ds_shared,
                        cfg_drv[o].wdog_timeout,
                        sink_delay_min[o],
                        sink_delay_max[o],
                        sink_gap[o],
                        sink_max[o]
                        ));
    links_up();
    if (mode == RandomSessions) for (int o = 0; o < NumRows; o++) owe_random[o] = 1'b1;
    packets = sessions ? 3000 : 2500;
    for (int i = 0; i < NumInputs; i++) begin
      flows = 1 + below(3);
      for (int f = 0; f < flows; f++) add_flow(i, below(NumRows), below(NumVcs));
      set_source(i, 9'(1 + below(511)), packets / NumInputs, 1 + below(4), (below(4
                 ) == 0) ? 700 : 0);
      src_gap[i] = below(10);
      drv_idle_pct[i] = below(30);
    end
    random_done = 1'b0;
    fork
      random_faults(mode);
    join_none
    forever begin
      wait_cycles(100);
      left = 0;
      for (int i = 0; i < NumInputs; i++) left += src_left[i] + queued_pkts(i);
      if (left == 0) break;
    end
    random_done = 1'b1;
    wait_cycles(1200);
    for (int o = 0; o < NumRows; o++) begin
      sink_stuck[o] = 1'b0;
      link_drv[o]   = 1'b1;
    end
    wait_quiet(40000, "random");
    final_checks("random");
    for (int o = 0; o < NumRows; o++) begin
      metrics.push_back($sformatf(
                        "METRIC %s out%0d flits=%0d whole=%0d cut=%0d drained=%0d excess=%0d",
                        test_name,
                        o,
                        model.tx_flits[o],
                        model.tx_whole[o],
                        model.partial[o],
                        model.count_of(
                            o, CauseDrain
                        ),
                        model.count_of(
                            o, CauseExcessCredit
                        )
                        ));
    end
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    now   = '0;
    for (int r = 0; r < NumRows; r++) begin
      row_bus[r] = '0;
      tx_credit[r] = '0;
      link_up[r] = 1'b0;
      cfg_drv[r] = default_cfg();
      cfg[r] = cfg_drv[r];
    end
    gcfg = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "line_rate_9";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 32'h9E3779B9 ^ (seed * 32'h85EBCA6B);
    if (rng_state == 0) rng_state = 1;
    max_cycles = 300000;
    model = new(NumRows, NumCols, MyCol, seed);
    case (test_name)
      "line_rate_1":       test_line_rate(1);
      "line_rate_5":       test_line_rate(5);
      "line_rate_9":       test_line_rate(9);
      "two_flows":         test_two_flows();
      "shared_credit":     test_shared_credit();
      "slow_credit":       test_slow_credit();
      "grant_bound":       test_grant_bound();
      "converge":          test_converge();
      "lock_wait":         test_lock_wait();
      "excess_credit":     test_excess_credit();
      "tx_link_down":      test_tx_link_down();
      "stuck_output":      test_stuck_output();
      "link_down_long":    test_link_down_long();
      "link_share":        test_link_share();
      "credit_starve":     test_credit_starve();
      "drain_idle_vc":     test_drain_idle_vc();
      "drain_shared":      test_drain_shared();
      "advertise":         test_advertise();
      "owed_drain":        test_owed_drain();
      "drain_burst":       test_drain_burst();
      "link_down_sweep":   test_link_down_sweep();
      "port_reset_sweep":  test_port_reset_sweep();
      "reset_discard_tail": test_reset_discard_tail();
      "link_down_discard": test_link_down_discard();
      "kept_start":        test_kept_start();
      "link_up_timeout":   test_link_up_timeout();
      "link_wait":         test_link_wait();
      "shown_at_down":     test_shown_at_down();
      "large_credits":     test_large_credits();
      "drain_clear_timer": test_drain_clear_timer();
      "disc_turn":         test_disc_turn();
      "random":            test_random(RandomPlain);
      "random_stalls":     test_random(RandomStalls);
      "random_sessions":   test_random(RandomSessions);
      default:             model.error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
