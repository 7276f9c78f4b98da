// Unit testbench of the route unit and of an array of congestion slices against the reference model.

module tb_route #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 4,
    parameter int unsigned NumCols = 4
);

  import okr_pkg::*;
  import okr_route_model_pkg::*;
  import okr_unit_pkg::*;

  localparam int NumPorts = NumRows * NumCols;

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk;
  logic   rst_n;
  longint cyc = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ROUTE UNIT
  logic         [   PortW-1:0]            port_num;
  glob_cfg_t                              gcfg;
  port_cfg_t                              cfg;
  logic         [MaxPorts-1:0][CongW-1:0] cong;
  route_req_t                             req;
  route_rsp_t                             rsp;
  table_wr_t                              tbl_wr;
  table_rd_t                              tbl_rd;
  logic                                   tbl_rd_valid;
  logic         [   CodeW-1:0]            tbl_rd_data;
  logic                                   busy;
  port_events_t                           events;
  err_rec_t                               err;

  okr_route #(
      .Build  (Build),
      .NumRows(NumRows),
      .NumCols(NumCols)
  ) u_route (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .port_num_i    (port_num),
      .gcfg_i        (gcfg),
      .cfg_i         (cfg),
      .cong_i        (cong),
      .req_i         (req),
      .rsp_o         (rsp),
      .tbl_wr_i      (tbl_wr),
      .tbl_rd_i      (tbl_rd),
      .tbl_rd_valid_o(tbl_rd_valid),
      .tbl_rd_data_o (tbl_rd_data),
      .busy_o        (busy),
      .events_o      (events),
      .err_o         (err)
  );

  // CONGESTION ARRAY
  // Wired like the tiles of the router: levels gathered along each column, vectors along each row.
  logic [    OccW-1:0]            cg_credits[NumRows][NumCols];
  logic [         9:0]            cg_occ    [NumRows][NumCols];
  logic [   CongW-1:0]            cg_level  [NumRows][NumCols];
  logic [ MaxRows-1:0][CongW-1:0] cg_col_vec[NumRows][NumCols];
  logic [MaxPorts-1:0][CongW-1:0] cg_levels [NumRows][NumCols];

  for (genvar r = 0; r < NumRows; r++) begin : g_cong_row
    for (genvar c = 0; c < NumCols; c++) begin : g_cong_col
      logic [MaxRows-1:0][CongW-1:0] col_levels;
      logic [MaxCols-1:0][MaxRows-1:0][CongW-1:0] row_vecs;

      always_comb begin
        col_levels = '0;
        row_vecs   = '0;
        for (int rr = 0; rr < NumRows; rr++) col_levels[rr] = cg_level[rr][c];
        for (int cc = 0; cc < NumCols; cc++) row_vecs[cc] = cg_col_vec[r][cc];
      end

      okr_congestion #(
          .NumRows(NumRows),
          .NumCols(NumCols)
      ) u_cong (
          .clk_i          (clk),
          .rst_ni         (rst_n),
          .gcfg_i         (gcfg),
          .credits_used_i (cg_credits[r][c]),
          .col_occupancy_i(cg_occ[r][c]),
          .level_o        (cg_level[r][c]),
          .col_levels_i   (col_levels),
          .col_vec_o      (cg_col_vec[r][c]),
          .row_vecs_i     (row_vecs),
          .levels_o       (cg_levels[r][c])
      );
    end
  end

  // TEST STATE
  string       test_name;
  int unsigned seed;
  longint      max_cycles;
  bit          test_done = 1'b0;
  int          errors = 0;
  string       first_error = "";
  int unsigned rng_state;
  route_model  model;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic int unsigned rnd();
    return xorshift(rng_state);
  endfunction

  function automatic int below(int n);
    return int'(rnd() % n);
  endfunction

  // MONITOR STATE
  typedef struct {
    longint             start;
    logic [DetailW-1:0] detail;
  } log_expect_t;

  typedef struct {
    longint           due;
    logic [CodeW-1:0] data;
    int               table_sel;
    int               index;
  } read_expect_t;

  typedef struct {
    longint start;
    bit     bank;
  } flight_t;

  lookup_record                           pending                  [        $];
  lookup_record                           results                  [        $];
  read_expect_t                           reads                    [        $];
  log_expect_t                            corr_log                 [        $];
  log_expect_t                            uncorr_log               [        $];
  longint                                 corr_starts              [        $];
  flight_t                                flights                  [        $];
  longint                                 corr_seen = 0;
  longint                                 corr_expected = 0;
  longint                                 uncorr_expected = 0;
  longint                                 reads_checked = 0;
  longint                                 lookups_checked = 0;
  longint                                 busy_expected_cycles = 0;
  bit                                     shadow_in_flight = 1'b0;
  int                                     outcome_count            [NumCauses];
  int                                     level_count              [        4];
  longint                                 commit_cyc = -100;
  bit                                     cong_check_on = 1'b0;
  longint                                 cong_check_from = 0;
  longint                                 cong_checks = 0;
  int                                     cong_hist                [        8] [MaxPorts];

  glob_cfg_t                              prev_gcfg;
  port_cfg_t                              prev_cfg;
  logic         [   PortW-1:0]            prev_port;
  logic         [MaxPorts-1:0][CongW-1:0] prev_cong;

  function automatic logic [DetailW-1:0] detail_of(int table_sel, int index);
    logic [DetailW-1:0] detail;
    detail = '0;
    detail[15:14] = table_sel[1:0];
    detail[9:0] = index[9:0];
    return detail;
  endfunction

  function automatic string req_str(lookup_record rec);
    string text;
    text = $sformatf(
        "in_port %0d role %s in_vc %0d dest 0x%05h tclass %0d mclass %0d ordered %0d bank %0d table %0d index %0d",
        rec.in_port,
        rec.in_role.name(),
        rec.req.in_vc,
        rec.req.hdr.dest,
        rec.req.hdr.tclass,
        rec.req.hdr.mclass,
        rec.req.hdr.ordered,
        rec.bank,
        rec.pred.table_sel,
        rec.pred.index
    );
    if (rec.pred.table_sel >= 0)
      text = {
        text,
        $sformatf(" codeword 0x%05h", model.read(rec.bank, rec.pred.table_sel, rec.pred.index))
      };
    return {
      text, $sformatf(" hash 0x%02h", flow_hash(rec.in_port, rec.req.hdr.tclass, rec.req.hdr.dest))
    };
  endfunction

  function automatic string cfg_str(glob_cfg_t g);
    string text;
    text = $sformatf(
        "term_bits %0d switch_bits %0d my_group 0x%03h my_switch %0d clos_level %0d adaptive %0d bias %0d roles",
        g.term_bits,
        g.switch_bits,
        g.my_group,
        g.my_switch,
        g.clos_level,
        g.adaptive_en,
        g.df_bias
    );
    for (int p = 0; p < NumPorts; p++) text = {text, $sformatf(" %0d", g.roles[p])};
    return text;
  endfunction

  function automatic string cong_str();
    string text;
    text = "";
    for (int p = 0; p < NumPorts; p++) text = {text, $sformatf(" %0d", cong[model.cong_index(p)])};
    return text;
  endfunction

  function automatic bit in_flight();
    foreach (flights[i]) if (flights[i].start >= cyc - Latency + 1) return 1'b1;
    return 1'b0;
  endfunction

  function automatic glob_cfg_t route_view(glob_cfg_t g);
    glob_cfg_t v;
    v = g;
    v.table_bank = 1'b0;
    v.inject_mask = '0;
    v.cong_thresh = '0;
    v.clos_weight = '0;
    return v;
  endfunction

  function automatic void reset_monitor();
    pending.delete();
    reads.delete();
    corr_log.delete();
    uncorr_log.delete();
    corr_starts.delete();
    flights.delete();
    corr_seen = 0;
  endfunction

  // ROUTE MONITOR
  // Inputs are driven at the falling edge, so every value seen here is the one the design samples.
  always @(posedge clk) begin
    lookup_record rec;
    outcome_t     obs;
    int           must;
    int           may;
    bit           expect_busy;
    cyc++;
    if (!rst_n) begin
      // Registers start random in simulation, so the first clock edge is not checked.
      if (cyc > 1 && (rsp.valid || tbl_rd_valid || err.valid || events != '0 || busy))
        fail("route unit output active during reset");
      reset_monitor();
      shadow_in_flight = 1'b0;
    end else begin
      // Result
      if (pending.size() != 0 && pending[0].start + Latency == cyc) begin
        rec = pending.pop_front();
        obs = '{
            ok: rsp.ok,
            port: int'(rsp.out_row) * NumCols + int'(rsp.out_col),
            vc: int'(rsp.out_vc),
            cause: rsp.cause
        };
        rec.observed = obs;
        if (!rsp.valid) begin
          fail($sformatf("no result %0d cycles after request (%s)", Latency, req_str(rec)));
        end else if (rsp.in_vc != rec.req.in_vc) begin
          fail($sformatf("result in_vc %0d for request in_vc %0d", rsp.in_vc, rec.req.in_vc));
        end else if (rsp.ok && (int'(rsp.out_row) >= NumRows || int'(rsp.out_col) >= NumCols)) begin
          fail($sformatf(
               "result row %0d col %0d outside the array (%s)",
               rsp.out_row,
               rsp.out_col,
               req_str(
                   rec
               )
               ));
        end else if (rsp.ok && rsp.cause != CauseNone) begin
          fail($sformatf("ok result carries cause %s (%s)", rsp.cause.name(), req_str(rec)));
        end else if (!rec.pred.allows(obs)) begin
          fail($sformatf(
               "seed %0d cycle %0d request %s: expected %s, observed %s",
               seed,
               rec.start,
               req_str(
                   rec
               ),
               rec.pred.str(),
               outcome_str(
                   obs
               )
               ));
          $display("  configuration: %s", cfg_str(gcfg));
          $display("  congestion of ports:%s", cong_str());
        end
        lookups_checked++;
        if (obs.ok) level_count[obs.vc&3]++;
        else outcome_count[obs.cause]++;
        results.push_back(rec);
      end else if (rsp.valid) begin
        fail("result without a request");
      end

      // Raw table read
      if (reads.size() != 0 && reads[0].due == cyc) begin
        if (!tbl_rd_valid) fail($sformatf("no read data %0d cycles after the read", ReadLatency));
        else if (tbl_rd_data !== reads[0].data)
          fail($sformatf(
               "read of table %0d index %0d returned 0x%05h, expected 0x%05h",
               reads[0].table_sel,
               reads[0].index,
               tbl_rd_data,
               reads[0].data
               ));
        reads_checked++;
        void'(reads.pop_front());
      end else if (tbl_rd_valid) begin
        fail("read data without a read");
      end

      // Corrected-error counts
      for (int c = 0; c < NumCauses; c++) begin
        if (c != CauseTableCorr && events.cause[c] != '0)
          fail($sformatf("event on cause %0d from the route unit", c));
      end
      if (events.rx_pkt || events.rx_flit || events.tx_pkt || events.tx_flit)
        fail("traffic event from the route unit");
      corr_seen += events.cause[CauseTableCorr];
      must = 0;
      may  = 0;
      foreach (corr_starts[i]) begin
        if (corr_starts[i] + EventWindow <= cyc) must++;
        if (corr_starts[i] + 1 <= cyc) may++;
      end
      if (corr_seen < must) fail("corrected-error count missing for a corrected lookup");
      if (corr_seen > may) fail("corrected-error count without a corrected lookup");

      // Error records
      if (err.valid) begin
        if (err.cause == CauseTableCorr) begin
          if (corr_log.size() == 0) begin
            fail($sformatf(
                 "corrected-error record (detail 0x%04h) without a corrected lookup", err.detail));
          end else begin
            if (cyc < corr_log[0].start + 1 || cyc > corr_log[0].start + EventWindow ||
                err.detail != corr_log[0].detail)
              fail($sformatf(
                   "corrected-error record detail 0x%04h, expected 0x%04h",
                   err.detail,
                   corr_log[0].detail
                   ));
            void'(corr_log.pop_front());
          end
        end else if (err.cause == CauseTableUncorr) begin
          // A record of an uncorrectable entry is optional, but must name the entry.
          while (uncorr_log.size() != 0 && uncorr_log[0].start + EventWindow < cyc)
          void'(uncorr_log.pop_front());
          if (uncorr_log.size() == 0 || err.detail != uncorr_log[0].detail)
            fail($sformatf(
                 "uncorrectable-error record detail 0x%04h without such a lookup", err.detail));
          else void'(uncorr_log.pop_front());
        end else begin
          fail($sformatf("error record with cause %s from the route unit", err.cause.name()));
        end
      end
      if (corr_log.size() != 0 && corr_log[0].start + EventWindow < cyc)
        fail($sformatf("no corrected-error record for the lookup of cycle %0d", corr_log[0].start));

      // Busy one cycle after a lookup in flight reads the bank that is then the shadow
      expect_busy = shadow_in_flight;
      shadow_in_flight = 1'b0;
      foreach (flights[i]) begin
        if (flights[i].start >= cyc - 4 && flights[i].start <= cyc - 1 &&
            flights[i].bank != gcfg.table_bank)
          shadow_in_flight = 1'b1;
      end
      if (expect_busy) busy_expected_cycles++;
      if (busy !== expect_busy)
        fail($sformatf(
             "busy_o %0b, expected %0b (table_bank %0b the cycle before)",
             busy,
             expect_busy,
             prev_gcfg.table_bank
             ));

      // Testbench rule: the route configuration and congestion stay still under a lookup
      if (in_flight() && (route_view(
              gcfg
          ) != route_view(
              prev_gcfg
          ) || cfg != prev_cfg || port_num != prev_port || cong != prev_cong))
        fail("testbench changed the route configuration under a lookup");

      // New requests
      if (req.valid) begin
        rec = new();
        rec.start = cyc;
        rec.req = req;
        rec.in_port = int'(port_num);
        rec.in_role = cfg.role;
        rec.bank = gcfg.table_bank;
        if (port_role_e'(gcfg.roles[port_num]) != cfg.role)
          fail("testbench: port role differs between cfg and gcfg");
        rec.pred = model.predict(gcfg, cfg.role, int'(port_num), cong, req, gcfg.table_bank);
        pending.push_back(rec);
        flights.push_back('{start: cyc, bank: gcfg.table_bank});
        if (flights.size() > 8) void'(flights.pop_front());
        if (rec.pred.corrected) begin
          corr_expected++;
          corr_starts.push_back(cyc);
          corr_log.push_back('{start: cyc, detail: detail_of(rec.pred.table_sel, rec.pred.index)
                             });
        end
        if (rec.pred.uncorrectable) begin
          uncorr_expected++;
          uncorr_log.push_back('{start: cyc, detail: detail_of(rec.pred.table_sel, rec.pred.index)
                               });
        end
      end
      while (corr_starts.size() != 0 && corr_starts[0] + EventWindow < cyc && corr_seen > 0) begin
        void'(corr_starts.pop_front());
        corr_seen--;
      end
      if (tbl_rd.valid) begin
        reads.push_back('{due: cyc + ReadLatency,
                        data: model.read(!gcfg.table_bank, tbl_rd.table_sel, tbl_rd.index),
                        table_sel: int'(tbl_rd.table_sel), index: int'(tbl_rd.index)});
      end
      if (tbl_wr.valid) begin
        if (cyc < commit_cyc + CommitHold) fail("testbench: table write inside the commit hold");
        model.write(!gcfg.table_bank, tbl_wr.table_sel, tbl_wr.index, tbl_wr.data,
                    gcfg.inject_mask);
      end
      if (gcfg.table_bank != prev_gcfg.table_bank) commit_cyc = cyc;
    end
    prev_gcfg = gcfg;
    prev_cfg  = cfg;
    prev_port = port_num;
    prev_cong = cong;
    if (max_cycles != 0 && cyc >= max_cycles)
      fail($sformatf("cycle watchdog: test still running after %0d cycles", max_cycles));
    if (errors != 0) finish_test();
  end

  // CONGESTION MONITOR
  function automatic bit cong_recent(int port, int value);
    for (int age = 1; age <= CongMaxAge; age++) begin
      if (cong_hist[(cyc-age)%8][port] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string cong_recent_str(int port);
    string text;
    text = "";
    for (int age = 1; age <= CongMaxAge; age++)
    text = {text, $sformatf(" %0d", cong_hist[(cyc-age)%8][port])};
    return text;
  endfunction

  always @(posedge clk) begin
    int port;
    int value;
    if (!rst_n) begin
      cong_check_from = cyc + CongMaxAge + 2;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        for (int c = 0; c < NumCols; c++) begin
          cong_hist[cyc%8][r*NumCols+c] =
              cong_level(gcfg, int'(cg_credits[r][c]), int'(cg_occ[r][c]));
        end
      end
      if (cong_check_on && cyc >= cong_check_from) begin
        for (int r = 0; r < NumRows; r++) begin
          for (int c = 0; c < NumCols; c++) begin
            if (!cong_recent(r * NumCols + c, int'(cg_level[r][c])))
              fail($sformatf(
                   "seed %0d: level_o of tile (%0d,%0d) is %0d, last levels%s",
                   seed,
                   r,
                   c,
                   cg_level[r][c],
                   cong_recent_str(
                       r * NumCols + c
                   )
                   ));
            for (int rr = 0; rr < NumRows; rr++) begin
              for (int cc = 0; cc < NumCols; cc++) begin
                port  = rr * NumCols + cc;
                value = int'(cg_levels[r][c][rr*MaxCols+cc]);
                cong_checks++;
                if (!cong_recent(port, value))
                  fail($sformatf(
                       "seed %0d: tile (%0d,%0d) holds level %0d for port %0d, last levels%s",
                       seed,
                       r,
                       c,
                       value,
                       port,
                       cong_recent_str(
                           port
                       )
                       ));
              end
            end
          end
        end
      end
    end
  end

  // REPORT
  final if (!test_done) report_stopped(test_name, cyc);

  function automatic void finish_test();
    if (test_done) return;
    test_done = 1'b1;
    report_result(test_name, errors, first_error, $sformatf(
                  "tb_route: %0d lookups, %0d corrected, %0d uncorrectable, %0d reads, %0d congestion checks, %0d cycles",
                  lookups_checked,
                  corr_expected,
                  uncorr_expected,
                  reads_checked,
                  cong_checks,
                  cyc
                  ));
  endfunction

  // DRIVERS
  // Every task below starts and ends at a falling edge.
  task automatic idle_cycle();
    @(negedge clk);
    req    = '0;
    tbl_wr = '0;
    tbl_rd = '0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) idle_cycle();
  endtask

  task automatic drain();
    wait_cycles(Latency + 3);
  endtask

  task automatic issue(route_req_t request);
    @(negedge clk);
    req       = request;
    req.valid = 1'b1;
    tbl_wr    = '0;
    tbl_rd    = '0;
  endtask

  task automatic wait_hold();
    while (cyc + 1 < commit_cyc + CommitHold) idle_cycle();
  endtask

  task automatic table_write(int table_sel, int index, logic [EntryW-1:0] data);
    wait_hold();
    @(negedge clk);
    req = '0;
    tbl_rd = '0;
    tbl_wr = '{
        valid: 1'b1,
        table_sel: table_e'(table_sel),
        index: index[TableIdxW-1:0],
        data: data
    };
  endtask

  task automatic table_read(int table_sel, int index);
    wait_hold();
    @(negedge clk);
    req    = '0;
    tbl_wr = '0;
    tbl_rd = '{valid: 1'b1, table_sel: table_e'(table_sel), index: index[TableIdxW-1:0]};
  endtask

  // The mask is held still for a few cycles on either side of the writes that use it.
  task automatic set_mask(logic [CodeW-1:0] mask);
    wait_cycles(3);
    gcfg.inject_mask = mask;
    wait_cycles(2);
  endtask

  task automatic commit();
    @(negedge clk);
    req = '0;
    tbl_wr = '0;
    tbl_rd = '0;
    gcfg.table_bank = ~gcfg.table_bank;
  endtask

  task automatic commit_and_wait();
    commit();
    wait_cycles(CommitHold + 1);
  endtask

  function automatic int table_size(int table_sel);
    return (table_sel == TableGroup) ? GroupEntries : SwitchEntries;
  endfunction

  // Both banks of every table are written invalid.
  task automatic clear_tables();
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < 3; t++) begin
        for (int i = 0; i < table_size(t); i++) table_write(t, i, '0);
      end
      commit_and_wait();
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    req = '0;
    tbl_wr = '0;
    tbl_rd = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // CONFIGURATION HELPERS
  function automatic port_role_e role_of(int port);
    return port_role_e'(gcfg.roles[port]);
  endfunction

  function automatic void set_port(int port);
    port_num = port[PortW-1:0];
    cfg.role = role_of(port);
  endfunction

  // Dragonfly: terminal, local and global ports on every row, one up port read as terminal.
  function automatic void df_layout();
    gcfg.roles = '0;
    for (int p = 0; p < NumPorts; p++) begin
      case (p % 4)
        0: gcfg.roles[p] = RoleTerminal;
        1: gcfg.roles[p] = RoleLocal;
        2: gcfg.roles[p] = RoleGlobal;
        default:
        gcfg.roles[p] = (p == NumPorts - 1) ? RoleUp : (p % 8 == 3) ? RoleGlobal : RoleLocal;
      endcase
    end
    cfg.role = role_of(int'(port_num));
  endfunction

  // Clos: every fourth port is up.
  function automatic void clos_layout();
    gcfg.roles = '0;
    for (int p = 0; p < NumPorts; p++) gcfg.roles[p] = (p % 4 == 3) ? RoleUp : RoleDown;
    cfg.role = role_of(int'(port_num));
  endfunction

  function automatic void default_layout();
    if (Build == BuildDragonfly) df_layout();
    else clos_layout();
  endfunction

  function automatic int first_port(port_role_e role);
    for (int p = 0; p < NumPorts; p++) if (role_of(p) == role) return p;
    return -1;
  endfunction

  function automatic void set_split(int term_bits, int switch_bits, int group, int sw);
    gcfg.term_bits = term_bits[3:0];
    gcfg.switch_bits = switch_bits[3:0];
    gcfg.my_group = group[9:0];
    gcfg.my_switch = sw[5:0];
  endfunction

  function automatic logic [DestW-1:0] compose(int group, int sw, int term, int salt);
    int     tb;
    int     sb;
    longint d;
    tb = int'(gcfg.term_bits);
    sb = int'(gcfg.switch_bits);
    d = (longint'(group & 'h3FF) << (tb + sb)) | (longint'(sw & ((1 << sb) - 1)) << tb) |
        longint'(term & ((1 << tb) - 1));
    if (tb + sb + 10 < DestW) d = d | (longint'(salt) << (tb + sb + 10));
    return d[DestW-1:0];
  endfunction

  // A destination that looks up the given table entry; the salt fills the bits that do not matter.
  function automatic logic [DestW-1:0] dest_for(int table_sel, int index, int salt);
    case (table_sel)
      TableTerm:
      return compose(
          int'(gcfg.my_group), int'(gcfg.my_switch), index | ((salt & 'hFF) << 6), salt >> 8
      );
      TableSwitch: return compose(int'(gcfg.my_group), index, salt, salt >> 8);
      default: return compose(index, salt, salt >> 6, salt >> 12);
    endcase
  endfunction

  // Clos level that makes a table the one below this switch
  function automatic void clos_level_for(int table_sel);
    case (table_sel)
      TableTerm: gcfg.clos_level = 2'd0;
      TableSwitch: gcfg.clos_level = 2'd1;
      default: gcfg.clos_level = 2'd2;
    endcase
  endfunction

  function automatic route_req_t make_req(logic [DestW-1:0] dest, int in_vc, int tclass, int mclass,
                                          bit ordered);
    route_req_t r;
    r = '0;
    r.valid = 1'b1;
    r.in_vc = in_vc[VcW-1:0];
    r.hdr.dest = dest;
    r.hdr.tclass = tclass[1:0];
    r.hdr.mclass = mclass[0];
    r.hdr.ordered = ordered;
    r.hdr.check = hdr_check({ordered, tclass[1:0], mclass[0], dest});
    return r;
  endfunction

  // A legal input VC for the current input port
  function automatic int legal_vc(int mclass);
    int levels;
    if (Build == BuildClos) return below(NumVcs);
    case (cfg.role)
      RoleLocal: levels = 3;
      RoleGlobal: levels = 2;
      default: levels = 1;
    endcase
    return (mclass << 2) | below(levels);
  endfunction

  function automatic int random_port();
    return below(NumPorts);
  endfunction

  function automatic void random_cong();
    for (int i = 0; i < MaxPorts; i++) cong[i] = CongW'(rnd());
  endfunction

  function automatic int hash_bit(route_req_t r);
    return int'(flow_hash(int'(port_num), r.hdr.tclass, r.hdr.dest) >> 7);
  endfunction

  function automatic glob_cfg_t default_gcfg();
    glob_cfg_t g;
    g = '0;
    g.adaptive_en = 1'b0;
    g.term_bits = 4'd6;
    g.switch_bits = 4'd2;
    g.my_group = 10'h12;
    g.my_switch = 6'd1;
    for (int i = 0; i < NumCongThresh; i++) g.cong_thresh[i] = CongThreshW'(32 * (i + 1));
    for (int t = 0; t < NumTrafficClasses; t++) g.clos_weight[t] = 8'd1;
    return g;
  endfunction

  function automatic port_cfg_t default_cfg();
    port_cfg_t c;
    c = '0;
    c.legal_vcs = '1;
    c.dest_limit = '1;
    c.ds_reserve = 8'd9;
    c.ds_shared = 9'd184;
    return c;
  endfunction

  // TESTS
  // MODEL SELF-TEST
  // The model is checked against the published check values before any test uses it.
  function automatic void model_self_test();
    logic       [EntryW-1:0] masks   [5];
    logic       [EntryW-1:0] data;
    logic       [ CodeW-1:0] word;
    decoded_t                decoded;
    glob_cfg_t               g;
    route_req_t              r;
    outcome_t                o;
    masks = '{14'h2D5B, 14'h366D, 14'h078E, 14'h07F0, 14'h3800};
    if (crc8({56'h0, 72'h313233343536373839}, 72, 8'h07) != 8'hF4)
      fail("model: CRC-8 0x07 check value of 123456789 is not 0xF4");
    if (crc8({56'h0, 72'h313233343536373839}, 72, 8'h1D) != 8'h37)
      fail("model: CRC-8 0x1D check value of 123456789 is not 0x37");
    for (int j = 0; j < 5; j++) begin
      for (int i = 0; i < EntryW; i++) begin
        data = '0;
        data[i] = 1'b1;
        if (hamming_checks(data) [j] != masks[j][i])
          fail($sformatf("model: check bit %0d mask differs at data bit %0d", j, i));
      end
    end
    for (int n = 0; n < 64; n++) begin
      data = EntryW'(rnd());
      word = secded_encode(data);
      if (^word) fail("model: codeword parity is odd");
      decoded = secded_decode(word);
      if (decoded.corrected || decoded.uncorrectable || decoded.data != data)
        fail("model: clean codeword not decoded");
      for (int i = 0; i < CodeW; i++) begin
        decoded = secded_decode(word ^ (CodeW'(1) << i));
        if (!decoded.corrected || decoded.uncorrectable || decoded.data != data)
          fail($sformatf("model: single error at bit %0d not corrected", i));
        for (int k = i + 1; k < CodeW; k++) begin
          decoded = secded_decode(word ^ (CodeW'(1) << i) ^ (CodeW'(1) << k));
          if (!decoded.uncorrectable || decoded.corrected)
            fail($sformatf("model: double error at bits %0d and %0d not detected", i, k));
        end
      end
    end
    // VC and turn rules on hand-worked cases
    g = default_gcfg();
    g.roles[0] = RoleTerminal;
    g.roles[1] = RoleLocal;
    g.roles[2] = RoleGlobal;
    g.roles[3] = RoleUp;
    r = make_req(20'h0, 1, 2, 1, 1'b0);
    if (Build == BuildDragonfly) begin
      o = model.finish(g, RoleGlobal, r, 2);
      if (o.ok || o.cause != CauseBadVc) fail("model: global level 1 to global is not bad VC");
      o = model.finish(g, RoleLocal, r, 1);
      if (o.ok || o.cause != CauseBadTurn) fail("model: local to local is not bad turn");
      o = model.finish(g, RoleGlobal, r, 1);
      if (!o.ok || o.vc != 6) fail("model: global level 1 to local is not VC {1, 2}");
      o = model.finish(g, RoleLocal, r, 2);
      if (!o.ok || o.vc != 5) fail("model: local level 1 to global is not VC {1, 1}");
      o = model.finish(g, RoleGlobal, r, 3);
      if (!o.ok || o.vc != 4) fail("model: up port in the dragonfly is not level 0");
    end else begin
      o = model.finish(g, RoleUp, r, 3);
      if (o.ok || o.cause != CauseBadTurn) fail("model: up to up is not bad turn");
      o = model.finish(g, RoleDown, r, 1);
      if (!o.ok || o.vc != 5) fail("model: Clos VC is not {tclass, mclass}");
    end
    if (errors != 0) finish_test();
  endfunction

  // SHARED PIECES
  function automatic logic [EntryW-1:0] random_entry(int valid_pct, int second_pct,
                                                     int in_range_pct);
    int cand0;
    int cand1;
    cand0 = (below(100) < in_range_pct) ? random_port() : NumPorts + below(MaxPorts - NumPorts);
    cand1 = (below(100) < in_range_pct) ? random_port() : NumPorts + below(MaxPorts - NumPorts);
    if (cand1 == cand0) cand1 = (cand0 + 1) % NumPorts;
    return make_entry(below(100) < valid_pct, below(100) < second_pct, cand1, cand0);
  endfunction

  // Destination split that reaches every entry of one table; Clos level follows the table.
  task automatic split_for(int table_sel);
    drain();
    case (table_sel)
      TableTerm: set_split(6, 0, 'h12, 0);
      TableSwitch: set_split(4, 6, 'h12, 37);
      default: set_split(4, 2, 'h12, 1);
    endcase
    if (Build == BuildClos) clos_level_for(table_sel);
  endtask

  // Empty tables, destinations split for one table and the default port layout
  task automatic prepare_tables(int table_sel);
    clear_tables();
    split_for(table_sel);
    default_layout();
  endtask

  function automatic bit index_usable(int table_sel, int index);
    if (Build == BuildClos) return 1'b1;
    case (table_sel)
      TableTerm: return 1'b1;
      TableSwitch: return index != int'(gcfg.my_switch);
      default: return index != int'(gcfg.my_group);
    endcase
  endfunction

  function automatic int random_index(int table_sel);
    int index;
    do index = below(table_size(table_sel)); while (!index_usable(table_sel, index));
    return index;
  endfunction

  // An ordered request for one entry whose flow hash has bit 7 as asked.
  function automatic bit find_req(int table_sel, int index, int want, bit ordered,
                                  output route_req_t r);
    int sel;
    int idx;
    int mclass;
    for (int tries = 0; tries < 64; tries++) begin
      mclass = below(2);
      r = make_req(dest_for(table_sel, index, int'(rnd())), legal_vc(mclass), below(4), mclass,
                   ordered);
      model.select_table(gcfg, r.hdr.dest, sel, idx);
      if (sel != table_sel || idx != index)
        fail($sformatf(
             "testbench: destination 0x%05h does not reach table %0d index %0d",
             r.hdr.dest,
             table_sel,
             index
             ));
      if (want < 0 || hash_bit(r) == want) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic use_input(port_role_e role);
    int p;
    drain();
    p = first_port(role);
    if (p < 0) fail($sformatf("testbench: no port with role %s", role.name()));
    else set_port(p);
  endtask

  function automatic int count_cause(cause_e cause);
    return outcome_count[cause];
  endfunction

  // SECDED
  // Each entry is written through its own inject mask, read back raw and looked up once for
  // each candidate, so that every data bit reaches the result.
  task automatic secded_batch(int table_sel, logic [CodeW-1:0] masks[$], int valid_pct);
    int                      index[$];
    logic       [EntryW-1:0] entry[$];
    int                      idx;
    bit                      seen;
    route_req_t              r;
    split_for(table_sel);
    foreach (masks[i]) begin
      do begin
        idx  = random_index(table_sel);
        seen = 1'b0;
        foreach (index[k]) if (index[k] == idx) seen = 1'b1;
      end while (seen);
      index.push_back(idx);
      entry.push_back(random_entry(valid_pct, 100, 100));
    end
    foreach (masks[i]) begin
      set_mask(masks[i]);
      table_write(table_sel, index[i], entry[i]);
    end
    set_mask('0);
    foreach (masks[i]) begin
      if (model.read(
              !gcfg.table_bank, table_sel, index[i]
          ) !== (secded_encode(
              entry[i]
          ) ^ masks[i]))
        fail("testbench: table mirror differs from the encoded entry");
      table_read(table_sel, index[i]);
    end
    wait_cycles(ReadLatency + 1);
    commit();
    foreach (masks[i]) begin
      for (int want = 0; want < 2; want++) begin
        if (find_req(table_sel, index[i], want, 1'b1, r)) issue(r);
      end
    end
    drain();
  endtask

  task automatic test_secded_single();
    logic       [CodeW-1:0] masks       [$];
    int                     tables      [3];
    route_req_t             r;
    longint                 corr_before;
    tables = '{TableTerm, TableSwitch, TableGroup};
    clear_tables();
    use_input(RoleTerminal);
    foreach (tables[t]) begin
      masks.delete();
      for (int b = 0; b < CodeW; b++) masks.push_back(CodeW'(1) << b);
      secded_batch(tables[t], masks, 100);
      // Clean entries of the same table, for the baseline
      masks.delete();
      for (int b = 0; b < 4; b++) masks.push_back('0);
      secded_batch(tables[t], masks, 100);
    end
    if (corr_expected < 3 * CodeW * 2 - 6)
      fail($sformatf("only %0d corrected lookups were made", corr_expected));

    // An error in a table that the lookup does not use is not reported
    split_for(TableGroup);
    if (Build == BuildClos) gcfg.clos_level = 2'd2;
    set_mask(CodeW'(1) << 3);
    table_write(TableTerm, 5, make_entry(1'b1, 1'b0, 0, 1));
    table_write(TableSwitch, 1, make_entry(1'b1, 1'b0, 0, 1));
    set_mask('0);
    table_write(TableGroup, 'h40, make_entry(1'b1, 1'b0, 0, 2));
    table_read(TableTerm, 5);
    commit();
    corr_before = corr_expected;
    r = make_req(compose('h40, 1, 5, 0), legal_vc(0), 0, 0, 1'b1);
    issue(r);
    drain();
    if (corr_expected != corr_before) fail("testbench: group lookup predicted a corrected entry");
    if (outcome_count[CauseTableUncorr] != 0) fail("single errors gave an uncorrectable result");
  endtask

  task automatic test_secded_double();
    logic [CodeW-1:0] masks     [$];
    int               table_sel;
    clear_tables();
    use_input(RoleTerminal);
    table_sel = 0;
    for (int i = 0; i < CodeW; i++) begin
      for (int k = i + 1; k < CodeW; k++) begin
        masks.push_back((CodeW'(1) << i) | (CodeW'(1) << k));
        if (masks.size() == 19) begin
          secded_batch(table_sel, masks, 75);
          masks.delete();
          table_sel = (table_sel + 1) % 3;
        end
      end
    end
    if (masks.size() != 0) secded_batch(table_sel, masks, 75);
    if (uncorr_expected < CodeW * (CodeW - 1) / 2)
      fail($sformatf("only %0d uncorrectable lookups were made", uncorr_expected));
    if (outcome_count[CauseTableUncorr] != uncorr_expected)
      fail("uncorrectable count differs from the lookups made");
  endtask

  // COMMIT RACING A LOOKUP
  // The two banks hold different ports for every entry, so the result shows the bank used.
  function automatic int race_port(int bank, int index);
    return (bank == 0) ? (index % NumPorts) : ((index + 1 + index / NumPorts) % NumPorts);
  endfunction

  task automatic write_race_bank();
    int bank;
    bank = !gcfg.table_bank;
    for (int i = 0; i < 64; i++)
      table_write(TableTerm, i, make_entry(1'b1, 1'b0, 0, race_port(bank, i)));
  endtask

  // A lookup in cycle 0 and the commit in cycle offset (negative: before the lookup).
  task automatic race_trial(int offset, int index);
    int look_at;
    int flip_at;
    int last;
    look_at = (offset < 0) ? -offset : 0;
    flip_at = look_at + offset;
    last = (look_at > flip_at) ? look_at : flip_at;
    for (int j = 0; j <= last; j++) begin
      @(negedge clk);
      req = '0;
      tbl_wr = '0;
      tbl_rd = '0;
      if (j == look_at)
        req = make_req(dest_for(TableTerm, index, int'(rnd())), 0, below(4), 0, 1'b1);
      if (j == flip_at) gcfg.table_bank = ~gcfg.table_bank;
    end
    wait_cycles(CommitHold + 4);
  endtask

  // Lookups in twelve cycles in a row, with the commit in cycle flip_at.
  task automatic race_stream(int flip_at);
    for (int j = 0; j < 12; j++) begin
      @(negedge clk);
      tbl_wr = '0;
      tbl_rd = '0;
      req = make_req(dest_for(TableTerm, below(64), int'(rnd())), 0, below(4), 0, 1'b1);
      if (j == flip_at) gcfg.table_bank = ~gcfg.table_bank;
    end
    wait_cycles(CommitHold + 4);
  endtask

  task automatic test_commit_race();
    int old_bank_hits;
    int new_bank_hits;
    clear_tables();
    split_for(TableTerm);
    use_input(RoleTerminal);
    write_race_bank();
    commit_and_wait();
    write_race_bank();
    wait_cycles(4);
    results.delete();
    for (int offset = -3; offset <= 7; offset++) begin
      for (int rep = 0; rep < 4; rep++) race_trial(offset, below(64));
    end
    for (int f = 0; f < 12; f++) begin
      race_stream(f);
      race_stream(f);
    end
    drain();

    // Both banks must have been seen around commits
    old_bank_hits = 0;
    new_bank_hits = 0;
    foreach (results[i]) begin
      if (results[i].observed.ok && results[i].observed.port == race_port(0, results[i].pred.index))
        old_bank_hits++;
      if (results[i].observed.ok && results[i].observed.port == race_port(1, results[i].pred.index))
        new_bank_hits++;
    end
    if (old_bank_hits == 0 || new_bank_hits == 0) fail("lookups did not reach both banks");
    if (busy_expected_cycles == 0) fail("testbench: no lookup was in flight across a commit");
  endtask

  // ROLES, LEVELS AND TURNS
  task automatic fill_direct_tables();
    for (int i = 0; i < 64; i++) table_write(TableTerm, i, make_entry(1'b1, 1'b0, 0, i % NumPorts));
    for (int i = 0; i < 64; i++)
      table_write(TableSwitch, i, make_entry(1'b1, 1'b0, 0, (3 * i + 1) % NumPorts));
    for (int i = 0; i < 64; i++)
      table_write(TableGroup, i, make_entry(1'b1, 1'b0, 0, (5 * i + 2) % NumPorts));
    table_write(TableGroup, 'h12, make_entry(1'b1, 1'b0, 0, 3 % NumPorts));
    commit();
    wait_cycles(2);
  endtask

  // A lookup of one entry with a random level bit, traffic class and ordered bit
  task automatic issue_at_level(int table_sel, int index, int level, int mclass);
    issue(
        make_req(
        dest_for(table_sel, index, int'(rnd())), (below(2) << 2) | level, below(4), mclass, below(2)
        ));
  endtask

  task automatic roles_df();
    port_role_e roles  [3];
    int         levels;
    int         mclass;
    roles = '{RoleTerminal, RoleLocal, RoleGlobal};
    foreach (roles[k]) begin
      use_input(roles[k]);
      levels = (roles[k] == RoleLocal) ? 3 : (roles[k] == RoleGlobal) ? 2 : 1;
      for (int level = 0; level < levels; level++) begin
        for (int m = 0; m < 2; m++) begin
          for (int out = 0; out < NumPorts; out++) issue_at_level(TableTerm, out, level, m);
          for (int s = 0; s < 4; s++) begin
            if (s != int'(gcfg.my_switch)) issue_at_level(TableSwitch, s, level, m);
          end
          for (int g = 0; g < 40; g++) begin
            mclass = below(2);
            issue(make_req(
                  dest_for(TableGroup, g, int'(rnd())), (mclass << 2) | level, below(4), m, below(2)
                  ));
          end
        end
      end
    end
    drain();
    if (count_cause(CauseBadTurn) == 0 || count_cause(CauseBadVc) == 0)
      fail("testbench: bad turn or bad VC never exercised");
    for (int l = 0; l < 3; l++)
      if (level_count[l] == 0) fail($sformatf("level %0d never produced", l));
  endtask

  task automatic roles_clos();
    int ups;
    int downs;
    port_role_e roles[2];
    roles = '{RoleDown, RoleUp};
    for (int level = 0; level < 4; level++) begin
      foreach (roles[k]) begin
        use_input(roles[k]);
        gcfg.clos_level = level[1:0];
        for (int t = 0; t < NumPorts; t++)
        issue(make_req(compose('h12, 1, t, int'(rnd())), below(8), below(4), below(2), below(2)));
        for (int s = 0; s < 4; s++)
        issue(make_req(
              compose('h12, s, below(64), int'(rnd())), below(8), below(4), below(2), below(2)));
        for (int g = 0; g < 24; g++)
        issue(make_req(
              compose(g, below(4), below(64), int'(rnd())), below(8), below(4), below(2), below(2)
              ));
      end
    end
    drain();
    ups   = 0;
    downs = 0;
    foreach (results[i]) begin
      if (results[i].pred.table_sel < 0) ups++;
      else downs++;
    end
    if (ups == 0 || downs == 0) fail("testbench: up or down routes never exercised");
    if (count_cause(CauseBadTurn) == 0) fail("testbench: up to up turn never exercised");
  endtask

  task automatic test_roles();
    clear_tables();
    drain();
    set_split(6, 2, 'h12, 1);
    default_layout();
    fill_direct_tables();
    results.delete();
    if (Build == BuildDragonfly) roles_df();
    else roles_clos();
  endtask

  // UNKNOWN DESTINATION
  // Each candidate of the first 32 terminal entries that some request can choose
  task automatic issue_term_entries(bit ordered);
    route_req_t r;
    for (int i = 0; i < 32; i++) begin
      for (int want = 0; want < 2; want++) begin
        if (find_req(TableTerm, i, want, ordered, r)) issue(r);
      end
    end
  endtask

  task automatic test_unknown_dest();
    port_role_e roles[2];
    int         far;
    prepare_tables(TableTerm);
    for (int i = 0; i < 32; i++) begin
      far = NumPorts + (i % (MaxPorts - NumPorts));
      case (i % 3)
        0: ;
        1: table_write(TableTerm, i, make_entry(1'b1, 1'b0, 0, far));
        default: table_write(TableTerm, i, make_entry(1'b1, 1'b1, far, MaxPorts - 1));
      endcase
    end
    for (int g = 0; g < 16; g++) begin
      if (g % 2 == 1) table_write(TableGroup, g, make_entry(1'b1, 1'b0, 0, NumPorts + g));
    end
    commit();
    if (Build == BuildDragonfly) roles = '{RoleTerminal, RoleLocal};
    else roles = '{RoleDown, RoleUp};
    foreach (roles[k]) begin
      use_input(roles[k]);
      for (int pass = 0; pass < 3; pass++) begin
        drain();
        gcfg.adaptive_en = (pass == 2);
        issue_term_entries(pass == 0);
        if (Build == BuildDragonfly) begin
          // Group table, including an adaptive terminal input that must not go non-minimal
          for (int g = 0; g < 16; g++) begin
            if (g != int'(gcfg.my_group))
              issue(make_req(
                    dest_for(TableGroup, g, int'(rnd())), legal_vc(0), below(4), 0, pass == 0));
          end
        end
      end
    end
    drain();

    // Clos with no up port
    if (Build == BuildClos) begin
      gcfg.roles = '0;
      cfg.role = RoleDown;
      gcfg.clos_level = 2'd0;
      for (int pass = 0; pass < 3; pass++) begin
        drain();
        gcfg.adaptive_en = (pass == 2);
        for (int i = 0; i < 32; i++)
        issue(make_req(
              compose('h100 + i, below(4), below(64), 0), below(8), below(4), below(2), pass == 0));
      end
      drain();
    end
    if (count_cause(CauseUnknownDest) < 100) fail("testbench: too few unknown destinations");
  endtask

  // One candidate in range and the other not: only the chosen one decides.
  task automatic test_unknown_mixed();
    port_role_e roles[2];
    int         far;
    prepare_tables(TableTerm);
    for (int i = 0; i < 32; i++) begin
      far = NumPorts + (i % (MaxPorts - NumPorts));
      if (i % 2 == 0) table_write(TableTerm, i, make_entry(1'b1, 1'b1, far, i % NumPorts));
      else table_write(TableTerm, i, make_entry(1'b1, 1'b1, i % NumPorts, far));
    end
    commit();
    if (Build == BuildDragonfly) roles = '{RoleTerminal, RoleLocal};
    else roles = '{RoleDown, RoleUp};
    foreach (roles[k]) begin
      use_input(roles[k]);
      for (int pass = 0; pass < 2; pass++) begin
        issue_term_entries(pass == 0);
      end
    end
    drain();
    if (count_cause(CauseUnknownDest) < 32) fail("testbench: too few unknown destinations");
  endtask

  // FLOW HASH
  typedef struct {
    int         port;
    route_req_t req;
  } flow_t;

  task automatic fill_two_candidate_tables(int group_entries);
    for (int i = 0; i < 64; i++) table_write(TableTerm, i, random_entry(100, 100, 100));
    for (int i = 0; i < 64; i++) table_write(TableSwitch, i, random_entry(100, 100, 100));
    for (int i = 0; i < group_entries; i++) table_write(TableGroup, i, random_entry(100, 100, 100));
    commit();
    wait_cycles(2);
  endtask

  function automatic int legal_vc_for(port_role_e role, int mclass);
    if (Build == BuildClos) return below(NumVcs);
    case (role)
      RoleLocal: return (mclass << 2) | below(3);
      RoleGlobal: return (mclass << 2) | below(2);
      default: return mclass << 2;
    endcase
  endfunction

  function automatic flow_t random_flow();
    flow_t             f;
    int                mclass;
    logic  [DestW-1:0] dest;
    do f.port = random_port(); while (Build == BuildDragonfly && role_of(f.port) == RoleUp);
    dest = DestW'(rnd());
    if (below(4) == 0) dest = compose(int'(gcfg.my_group), below(4), below(64), int'(rnd()));
    mclass = below(2);
    f.req  = make_req(dest, legal_vc_for(role_of(f.port), below(2)), below(4), mclass, 1'b1);
    return f;
  endfunction

  // Random roles: dragonfly mixes every role, Clos draws a random number of up ports.
  function automatic void random_roles();
    int ups;
    gcfg.roles = '0;
    if (Build == BuildDragonfly) begin
      for (int p = 0; p < NumPorts; p++) begin
        case (below(
            10
        ))
          0, 1, 2: gcfg.roles[p] = RoleTerminal;
          3, 4, 5: gcfg.roles[p] = RoleLocal;
          6, 7, 8: gcfg.roles[p] = RoleGlobal;
          default: gcfg.roles[p] = RoleUp;
        endcase
      end
    end else begin
      ups = below(NumPorts / 2 + 1);
      for (int k = 0; k < ups; k++) gcfg.roles[random_port()] = RoleUp;
    end
    cfg.role = role_of(int'(port_num));
  endfunction

  // The same flows are looked up in several passes and every pass must give the same result as
  // the first. Pass 0 is ordered with adaptivity off, passes 1 and 2 are ordered with adaptivity
  // on, and pass 3 is unordered with adaptivity off. Congestion is redrawn for every port.
  task automatic hash_phase(int passes[$]);
    flow_t    flows  [$];
    int       order  [$];
    outcome_t first  [$];
    int       hashed;
    int       pass;
    for (int n = 0; n < 160; n++) flows.push_back(random_flow());
    for (int p = 0; p < NumPorts; p++) begin
      foreach (flows[i]) if (flows[i].port == p) order.push_back(i);
    end
    foreach (passes[n]) begin
      pass = passes[n];
      results.delete();
      for (int p = 0; p < NumPorts; p++) begin
        drain();
        set_port(p);
        random_cong();
        gcfg.adaptive_en = (pass == 1 || pass == 2);
        gcfg.df_bias = 4'(below(16));
        foreach (order[k]) begin
          if (flows[order[k]].port == p) begin
            flows[order[k]].req.hdr.ordered = (pass < 3);
            flows[order[k]].req.hdr.check = hdr_check(
                {
                  flows[order[k]].req.hdr.ordered,
                  flows[order[k]].req.hdr.tclass,
                  flows[order[k]].req.hdr.mclass,
                  flows[order[k]].req.hdr.dest
                }
            );
            issue(flows[order[k]].req);
          end
        end
      end
      drain();
      if (results.size() != order.size()) begin
        fail("testbench: result count differs from the flows issued");
        return;
      end
      hashed = 0;
      foreach (results[k]) begin
        if (results[k].pred.options.size() != 1)
          fail($sformatf(
               "testbench: prediction of a fixed flow is not unique (%s)", results[k].pred.str()));
        if (results[k].pred.hash_used) hashed++;
        if (n == 0) first.push_back(results[k].observed);
        else if (results[k].observed != first[k])
          fail($sformatf(
               "seed %0d: flow %s gave %s in pass %0d and %s in pass %0d",
               seed,
               req_str(
                   results[k]
               ),
               outcome_str(
                   results[k].observed
               ),
               pass,
               outcome_str(
                   first[k]
               ),
               passes[0]
               ));
      end
      if (hashed < 40) fail($sformatf("testbench: only %0d lookups used the hash", hashed));
    end
  endtask

  task automatic test_hash(bit unordered);
    int passes[$];
    if (unordered) passes = '{0, 3};
    else passes = '{0, 1, 2};
    prepare_tables(TableGroup);
    fill_two_candidate_tables(GroupEntries);
    for (int phase = 0; phase < 4; phase++) begin
      drain();
      if (phase > 0) random_roles();

      // The hash spreads the Clos flows over the up ports, so a phase keeps at least two
      if (Build == BuildClos) begin
        int ups[$];
        up_ports(ups);
        while (ups.size() < 2) begin
          gcfg.roles[random_port()] = RoleUp;
          up_ports(ups);
        end
        cfg.role = role_of(int'(port_num));
        gcfg.clos_level = phase[1:0];
      end
      hash_phase(passes);
    end
  endtask

  // ADAPTIVE CHOICE
  function automatic void up_ports(ref int ups[$]);
    ups.delete();
    for (int p = 0; p < NumPorts; p++) if (role_of(p) == RoleUp) ups.push_back(p);
  endfunction

  function automatic void global_ports(ref int globals[$], input int except);
    globals.delete();
    for (int p = 0; p < NumPorts; p++)
    if (role_of(p) == RoleGlobal && p != except) globals.push_back(p);
  endfunction

  function automatic logic [DestW-1:0] other_group_dest();
    int group;
    do group = below(64); while (group == int'(gcfg.my_group));
    return compose(group, below(4), below(16), int'(rnd()));
  endfunction

  // Every port of the list must have been chosen at least once.
  function automatic void expect_all_chosen(int ports[$], string what);
    int hits[MaxPorts];
    foreach (hits[p]) hits[p] = 0;
    foreach (results[i]) if (results[i].observed.ok) hits[results[i].observed.port]++;
    foreach (ports[k]) begin
      if (hits[ports[k]] == 0)
        fail(
            $sformatf(
            "seed %0d: %s never chose port %0d in %0d lookups", seed, what, ports[k], results.size()
            ));
    end
  endfunction

  task automatic set_cong_one(int port, int level, int others);
    drain();
    for (int i = 0; i < MaxPorts; i++) cong[i] = others[CongW-1:0];
    cong[model.cong_index(port)] = level[CongW-1:0];
  endtask

  task automatic rewrite_groups(int port);
    for (int g = 0; g < 64; g++) table_write(TableGroup, g, make_entry(1'b1, 1'b0, 0, port));
    commit();
    wait_cycles(2);
  endtask

  task automatic adaptive_df();
    port_role_e roles   [3];
    int         globals [$];
    int         minimal;
    int         mclass;
    roles = '{RoleTerminal, RoleLocal, RoleGlobal};

    // Two minimal candidates under random congestion, every input role
    foreach (roles[k]) begin
      use_input(roles[k]);
      for (int batch = 0; batch < 20; batch++) begin
        drain();
        random_cong();
        gcfg.df_bias = 4'(below(16));
        for (int n = 0; n < 16; n++) begin
          mclass = below(2);
          issue(make_req(
                below(
                    2
                ) ? other_group_dest() : compose(
                    int'(gcfg.my_group), below(4), below(16), 0
                ),
                legal_vc(
                    mclass
                ),
                below(
                    4
                ),
                mclass,
                1'b0
                ));
        end
      end
    end

    // Non-minimal draw away from a congested global port
    use_input(RoleTerminal);
    minimal = first_port(RoleGlobal);
    rewrite_groups(minimal);
    global_ports(globals, minimal);
    set_cong_one(minimal, 7, 0);
    gcfg.df_bias = '0;
    results.delete();
    for (int n = 0; n < 200; n++) issue(make_req(other_group_dest(), 0, below(4), below(2), 1'b0));
    drain();
    expect_all_chosen(globals, "non-minimal draw");

    // A bias that keeps the minimal port
    gcfg.df_bias = 4'd15;
    for (int n = 0; n < 50; n++) issue(make_req(other_group_dest(), 0, below(4), below(2), 1'b0));
    drain();

    // Ordered, local input, own group and adaptivity off all stay minimal
    gcfg.df_bias = '0;
    for (int n = 0; n < 50; n++) issue(make_req(other_group_dest(), 0, below(4), below(2), 1'b1));
    for (int n = 0; n < 50; n++)
      issue(make_req(
            compose(int'(gcfg.my_group), below(4), below(64), 0), 0, below(4), below(2), 1'b0));
    drain();
    gcfg.adaptive_en = 1'b0;
    for (int n = 0; n < 50; n++) issue(make_req(other_group_dest(), 0, below(4), below(2), 1'b0));
    drain();
    gcfg.adaptive_en = 1'b1;
    use_input(RoleLocal);
    for (int n = 0; n < 50; n++) issue(make_req(other_group_dest(), 0, below(4), below(2), 1'b0));

    // Minimal port local, every global port is a non-minimal choice
    use_input(RoleTerminal);
    minimal = first_port(RoleLocal);
    rewrite_groups(minimal);
    global_ports(globals, minimal);
    set_cong_one(minimal, 7, 1);
    gcfg.df_bias = 4'd1;
    results.delete();
    for (int n = 0; n < 200; n++) issue(make_req(other_group_dest(), 0, below(4), below(2), 1'b0));
    drain();
    expect_all_chosen(globals, "non-minimal draw from a local minimal port");

    // Random congestion and bias, where either choice may be legal
    for (int batch = 0; batch < 30; batch++) begin
      drain();
      random_cong();
      gcfg.df_bias = 4'(below(8));
      for (int n = 0; n < 16; n++) issue(make_req(other_group_dest(), 0, below(4), below(2), 1'b0));
    end
    drain();
  endtask

  task automatic adaptive_clos();
    int ups  [$];
    int hits;
    int rest [$];
    up_ports(ups);

    // Two down candidates under random congestion
    use_input(RoleDown);
    gcfg.clos_level = 2'd2;
    for (int batch = 0; batch < 40; batch++) begin
      drain();
      random_cong();
      for (int n = 0; n < 16; n++)
      issue(make_req(
            compose(below(64), below(4), below(16), 0), below(8), below(4), below(2), below(4) == 0
            ));
    end
    drain();

    // Up draws avoid a congested up port
    gcfg.clos_level = 2'd0;
    set_cong_one(ups[0], 7, 0);
    results.delete();
    for (int n = 0; n < 512; n++)
      issue(make_req(other_group_dest(), below(8), below(4), below(2), 1'b0));
    drain();
    hits = 0;
    foreach (results[i]) if (results[i].observed.ok && results[i].observed.port == ups[0]) hits++;
    // Two uniform draws land both on one port 1/U^2 of the time; one draw would give 1/U.
    if (hits * 100 > results.size() * 100 / (ups.size() * ups.size()) + results.size() * 6)
      fail($sformatf(
           "seed %0d: congested up port %0d taken %0d times in %0d lookups",
           seed,
           ups[0],
           hits,
           results.size()
           ));
    rest = ups;
    void'(rest.pop_front());
    expect_all_chosen(rest, "up draw");

    // Equal congestion reaches every up port
    set_cong_one(ups[0], 0, 0);
    results.delete();
    for (int n = 0; n < 256; n++)
      issue(make_req(other_group_dest(), below(8), below(4), below(2), 1'b0));
    drain();
    expect_all_chosen(ups, "up draw");

    // Ordered follows the hash, up input turns back
    for (int n = 0; n < 64; n++)
      issue(make_req(other_group_dest(), below(8), below(4), below(2), 1'b1));
    drain();
    use_input(RoleUp);
    for (int n = 0; n < 64; n++)
      issue(make_req(other_group_dest(), below(8), below(4), below(2), 1'b0));
    drain();
  endtask

  task automatic test_adaptive();
    prepare_tables(TableGroup);
    fill_two_candidate_tables(64);
    gcfg.adaptive_en = 1'b1;
    if (Build == BuildDragonfly) adaptive_df();
    else adaptive_clos();
  endtask

  // ROLES OF PORTS THAT DO NOT EXIST
  task automatic test_phantom_roles();
    prepare_tables(TableGroup);
    fill_two_candidate_tables(64);
    for (int p = NumPorts; p < MaxPorts; p++)
      gcfg.roles[p] = (Build == BuildDragonfly) ? RoleGlobal : RoleUp;
    use_input((Build == BuildDragonfly) ? RoleTerminal : RoleDown);
    gcfg.clos_level = 2'd0;
    for (int pass = 0; pass < 3; pass++) begin
      drain();
      gcfg.adaptive_en = (pass != 0);
      for (int i = 0; i < MaxPorts; i++) cong[i] = 3'd7;
      for (int p = NumPorts; p < MaxPorts; p++) cong[model.cong_index(p)] = '0;
      for (int n = 0; n < 200; n++)
      issue(make_req(other_group_dest(), 0, below(4), below(2), pass != 2));
    end
    drain();
  endtask

  // RANDOM
  task automatic random_config();
    int tb;
    int sb;
    drain();
    tb = below(8);
    sb = below(7);
    gcfg.term_bits = 4'(tb);
    gcfg.switch_bits = 4'(sb);
    gcfg.my_group = 10'(below(2) ? below(128) : int'(rnd()));
    gcfg.my_switch = 6'(below(10) == 0 ? int'(rnd()) : below(1 << sb));
    gcfg.clos_level = 2'(below(4));
    gcfg.adaptive_en = below(2);
    gcfg.df_bias = 4'(below(16));
    random_roles();
    do set_port(random_port()); while (Build == BuildDragonfly && cfg.role == RoleUp);
    random_cong();
  endtask

  function automatic logic [DestW-1:0] random_dest();
    if (below(5) < 2) return DestW'(rnd());
    return compose(
        below(
            2
        ) ? int'(gcfg.my_group) : below(
            128
        ),
        below(
            2
        ) ? int'(gcfg.my_switch) : below(
            64
        ),
        below(
            64
        ),
        int'(rnd())
    );
  endfunction

  function automatic logic [CodeW-1:0] random_mask(int errors_in_word);
    logic [CodeW-1:0] mask;
    int               first;
    int               second;
    mask = '0;
    if (errors_in_word == 0) return mask;
    first = below(CodeW);
    mask[first] = 1'b1;
    if (errors_in_word == 2) begin
      do second = below(CodeW); while (second == first);
      mask[second] = 1'b1;
    end
    return mask;
  endfunction

  task automatic random_writes();
    int n;
    int t;
    for (int kind = 0; kind < 3; kind++) begin
      set_mask(random_mask(kind));
      n = (kind == 0) ? 24 + below(24) : below(6);
      for (int k = 0; k < n; k++) begin
        t = below(3);
        table_write(t, (t == TableGroup) ? below(128) : below(64), random_entry(90, 60, 90));
      end
    end
    set_mask('0);
    for (int k = 0; k < 4; k++) begin
      t = below(3);
      table_read(t, (t == TableGroup) ? below(128) : below(64));
    end
  endtask

  task automatic test_random();
    int     mclass;
    longint last_commit;
    clear_tables();
    last_commit = cyc;
    for (int epoch = 0; epoch < 40; epoch++) begin
      random_config();
      random_writes();
      if (below(2)) begin
        commit();
        last_commit = cyc;
      end
      for (int n = 0; n < 100; n++) begin
        mclass = below(2);
        issue(make_req(random_dest(), legal_vc(mclass), below(4), mclass, below(3) == 0));
        if (below(3) == 0) wait_cycles(below(3));
        if (below(50) == 0 && cyc > last_commit + 20) begin
          commit();
          last_commit = cyc;
        end
        if (below(50) == 0) table_read(below(3), below(64));
      end
    end
    drain();
    if (count_cause(CauseTableUncorr) == 0 || corr_expected == 0)
      fail("testbench: random run made no table errors");
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid();
    int index;
    int stream;
    prepare_tables(TableTerm);
    fill_direct_tables();
    use_input((Build == BuildDragonfly) ? RoleTerminal : RoleDown);
    for (int round = 0; round < 9; round++) begin
      stream = 8 + below(12);
      repeat (stream) begin
        issue(make_req(dest_for(TableTerm, below(64), int'(rnd())), 0, below(4), below(2), 1'b1));
      end
      if (round % 3 == 1) table_read(TableTerm, below(64));

      // Reset is raised between clock edges and released at a falling edge, and the first
      // access goes in the first cycle after the release. The unit's reset stage releases its
      // registers one cycle after rst_ni rises.
      #2;
      rst_n = 1'b0;
      req = '0;
      tbl_wr = '0;
      tbl_rd = '0;
      repeat (2 + below(3)) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      index = below(64);
      case (round % 3)
        0: req = make_req(dest_for(TableTerm, index, int'(rnd())), 0, below(4), below(2), 1'b1);
        1: begin
          if (cyc + 1 < commit_cyc + CommitHold) fail("testbench: reset inside the commit hold");
          tbl_rd = '{valid: 1'b1, table_sel: TableTerm, index: 10'(index)};
        end
        default: begin
          if (cyc + 1 < commit_cyc + CommitHold) fail("testbench: reset inside the commit hold");
          tbl_wr = '{
              valid: 1'b1,
              table_sel: TableTerm,
              index: 10'(index),
              data: make_entry(1'b1, 1'b0, 0, (index + 3) % NumPorts)
          };
        end
      endcase
      idle_cycle();
      if (round % 3 == 2) begin
        table_read(TableTerm, index);
        wait_cycles(ReadLatency + 1);
        commit();
        issue(make_req(dest_for(TableTerm, index, int'(rnd())), 0, below(4), below(2), 1'b1));
      end
      drain();
      wait_cycles(CommitHold);
    end
    if (lookups_checked < 50) fail("testbench: too few lookups around resets");
  endtask

  // CONGESTION ARRAY
  task automatic cong_thresholds(bit extreme);
    int value;
    value = 0;
    for (int i = 0; i < NumCongThresh; i++) begin
      if (extreme) begin
        case (below(
            6
        ))
          0: gcfg.cong_thresh[i] = '0;
          1: gcfg.cong_thresh[i] = '1;
          default: gcfg.cong_thresh[i] = CongThreshW'(rnd());
        endcase
      end else begin
        value = value + 1 + below(110);
        gcfg.cong_thresh[i] = CongThreshW'(value);
      end
    end
  endtask

  // Inputs land on a threshold, one below or one above it a third of the time.
  task automatic cong_inputs(int r, int c, int credit_max, int occupancy_max);
    int target;
    int low;
    int high;
    if (below(3) == 0) begin
      target = int'(gcfg.cong_thresh[below(NumCongThresh)]) + below(3) - 1;
      if (target < 0) target = 0;
      if (target > credit_max + occupancy_max) target = credit_max + occupancy_max;
      low = (target > occupancy_max) ? target - occupancy_max : 0;
      high = (target < credit_max) ? target : credit_max;
      cg_credits[r][c] = OccW'(low + below(high - low + 1));
      cg_occ[r][c] = 10'(target - int'(cg_credits[r][c]));
    end else if (below(8) == 0) begin
      cg_credits[r][c] = below(2) ? OccW'(credit_max) : '0;
      cg_occ[r][c] = below(2) ? 10'(occupancy_max) : '0;
    end else begin
      cg_credits[r][c] = OccW'(below(credit_max + 1));
      cg_occ[r][c] = 10'(below(occupancy_max + 1));
    end
  endtask

  task automatic test_cong(bit extreme);
    int credit_max;
    int occupancy_max;
    int hold;
    int seen[8];
    credit_max = extreme ? 511 : 256;
    occupancy_max = extreme ? 1023 : 512;
    foreach (seen[i]) seen[i] = 0;
    cong_check_on = 1'b1;
    wait_cycles(CongMaxAge + 4);
    for (int n = 0; n < 4000; n++) begin
      if (n % 200 == 100) cong_thresholds(extreme);
      hold = ((n / 500) % 2 == 1) ? 6 : 1;
      if (n % hold == 0) begin
        for (int r = 0; r < NumRows; r++) begin
          for (int c = 0; c < NumCols; c++) begin
            cong_inputs(r, c, credit_max, occupancy_max);
            seen[cong_level(gcfg, int'(cg_credits[r][c]), int'(cg_occ[r][c]))]++;
          end
        end
      end
      idle_cycle();
    end
    wait_cycles(CongMaxAge + 2);
    cong_check_on = 1'b0;
    foreach (seen[i]) if (seen[i] == 0) fail($sformatf("testbench: level %0d never driven", i));
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    req = '0;
    tbl_wr = '0;
    tbl_rd = '0;
    cong = '0;
    port_num = '0;
    gcfg = default_gcfg();
    cfg = default_cfg();
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < NumCols; c++) begin
        cg_credits[r][c] = '0;
        cg_occ[r][c] = '0;
      end
    end
    foreach (outcome_count[i]) outcome_count[i] = 0;
    foreach (level_count[i]) level_count[i] = 0;
    foreach (cong_hist[i, p]) cong_hist[i][p] = 0;
    prev_gcfg = gcfg;
    prev_cfg  = cfg;
    prev_port = port_num;
    prev_cong = cong;
    if (!$value$plusargs("test=%s", test_name)) test_name = "roles";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed_state(seed);
    max_cycles = 400000;
    model = new(Build, NumRows, NumCols);
    model_self_test();
    default_layout();
    set_port(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    case (test_name)
      "secded_single":  test_secded_single();
      "secded_double":  test_secded_double();
      "commit_race":    test_commit_race();
      "roles":          test_roles();
      "unknown_dest":   test_unknown_dest();
      "unknown_mixed":  test_unknown_mixed();
      "hash":           test_hash(1'b0);
      "hash_unordered": test_hash(1'b1);
      "adaptive":       test_adaptive();
      "phantom_roles":  test_phantom_roles();
      "random":         test_random();
      "reset_mid":      test_reset_mid();
      "cong_levels":    test_cong(1'b0);
      "cong_extreme":   test_cong(1'b1);
      default:          fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    if (pending.size() != 0 || reads.size() != 0 || corr_log.size() != 0)
      fail("results still outstanding at the end of the test");
    finish_test();
  end

endmodule
