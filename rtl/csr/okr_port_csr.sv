// Per-port registers, counters, table access and pending error record of one tile.
module okr_port_csr (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                  [    okr_pkg::PortW-1:0] port_num_i,
    input  okr_pkg::glob_cfg_t                             gcfg_i,
    input  okr_pkg::csr_req_t                              req_i,
    output okr_pkg::csr_rsp_t                              rsp_o,
    output okr_pkg::port_cfg_t                             cfg_o,
    input  okr_pkg::port_events_t                          events_i,
    input  okr_pkg::err_rec_t     [                   3:0] err_i,
    input  okr_pkg::port_status_t                          status_i,
    output okr_pkg::table_wr_t                             tbl_wr_o,
    output okr_pkg::table_rd_t                             tbl_rd_o,
    input  logic                                           tbl_rd_valid_i,
    input  logic                  [    okr_pkg::CodeW-1:0] tbl_rd_data_i,
    output okr_pkg::log_rec_t                              log_o,
    input  logic                                           log_pop_i,
    output okr_pkg::tile_lost_t                            log_lost_o,
    output logic                  [okr_pkg::NumCauses-1:0] cause_seen_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  // RESET STAGE
  // The release passes one flop here, so the reset tree of the unit starts and ends inside it.
  logic rst_n;

  okr_reset_sync #(
      .Stages(1)
  ) u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONSTANTS
  localparam int unsigned NumErrSources = 4;
  localparam int unsigned NumTraffic = 4;
  localparam int unsigned WordW = 6;
  localparam logic [31:0] DrainClearMask = (32'd1 << NumVcs) - 32'd1;

  localparam logic [WordW-1:0] WordCtrl = 6'd0;
  localparam logic [WordW-1:0] WordDestLimit = 6'd1;
  localparam logic [WordW-1:0] WordDsCredits = 6'd2;
  localparam logic [WordW-1:0] WordWdogTimeout = 6'd3;
  localparam logic [WordW-1:0] WordOpenTimeout = 6'd4;
  localparam logic [WordW-1:0] WordLeakTimeout = 6'd5;
  localparam logic [WordW-1:0] WordStatus = 6'd6;
  localparam logic [WordW-1:0] WordBufStatus = 6'd7;
  localparam logic [WordW-1:0] WordDrainClear = 6'd8;
  localparam logic [WordW-1:0] WordTxCreditStatus = 6'd9;
  localparam logic [WordW-1:0] WordCauseBase = 6'd16;  // cause n at word 16 + n
  localparam logic [WordW-1:0] WordCauseFirst = 6'd17;
  localparam logic [WordW-1:0] WordCauseLast = 6'd36;
  localparam logic [WordW-1:0] WordTrafficFirst = 6'd40;
  localparam logic [WordW-1:0] WordTrafficLast = 6'd43;

  localparam int unsigned TrafficRxPkts = 0;
  localparam int unsigned TrafficRxFlits = 1;
  localparam int unsigned TrafficTxPkts = 2;
  localparam int unsigned TrafficTxFlits = 3;

  // Register layouts
  typedef struct packed {
    logic [15:0]       reserved_high;
    logic [NumVcs-1:0] legal_vcs;
    logic [6:0]        reserved_low;
    logic              port_reset;
  } ctrl_reg_t;

  typedef struct packed {
    logic [6:0]      reserved_high;
    logic [OccW-1:0] ds_shared;
    logic [7:0]      reserved_low;
    logic [7:0]      ds_reserve;
  } ds_credits_reg_t;

  typedef struct packed {
    logic [15:0]       reserved_high;
    logic [NumVcs-1:0] drain;
    logic [4:0]        reserved_low;
    logic              tx_session;
    logic              rx_session;
    logic              ready;
  } status_reg_t;

  typedef struct packed {
    logic [6:0]      reserved_high;
    logic [OccW-1:0] free_count;
    logic [6:0]      reserved_low;
    logic [OccW-1:0] occupancy;
  } buf_status_reg_t;

  typedef struct packed {
    logic [14:0]     reserved_high;
    logic            tx_busy;
    logic [6:0]      reserved_low;
    logic [OccW-1:0] credits_used;
  } tx_credit_status_reg_t;

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  function automatic logic [CounterW-1:0] saturating_add(input logic [CounterW-1:0] value,
                                                         input logic [CounterW-1:0] increment);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // REQUEST REGISTER
  csr_req_t             req_q;
  logic                 match;
  logic                 port_access;
  logic     [WordW-1:0] word;
  logic     [      4:0] cause_index;
  logic     [      1:0] traffic_index;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= req_i;
    end
  end

  assign match         = (req_q.port == port_num_i);
  assign port_access   = req_q.valid && !req_q.table_space && match;
  assign word          = req_q.addr[WordW+1:2];
  assign cause_index   = 5'(word - WordCauseBase);
  assign traffic_index = 2'(word - WordTrafficFirst);

  // CONFIGURATION REGISTERS
  logic                         port_reset_q;
  logic         [   NumVcs-1:0] legal_vcs_q;
  logic         [    DestW-1:0] dest_limit_q;
  logic         [          7:0] ds_reserve_q;
  logic         [     OccW-1:0] ds_shared_q;
  logic         [ TimeoutW-1:0] wdog_timeout_q;
  logic         [ TimeoutW-1:0] open_timeout_q;
  logic         [ TimeoutW-1:0] leak_timeout_q;
  logic         [   NumVcs-1:0] drain_clear_q;
  port_role_e                   role_q;

  // COUNTERS
  port_events_t                 events_q;
  logic         [ CounterW-1:0] cause_count_q  [1:NumCauses-1];
  logic         [ CounterW-1:0] traffic_count_q[   NumTraffic];
  logic         [NumCauses-1:0] cause_seen_q;

  // READ IMAGE AND DECODE
  logic                         mapped;
  logic                         read_only;
  logic                         reg_error;
  logic         [         31:0] rdata;
  logic         [         31:0] write_mask;
  logic         [         31:0] merged;

  always_comb begin
    ctrl_reg_t             ctrl_reg;
    ds_credits_reg_t       ds_credits_reg;
    status_reg_t           status_reg;
    buf_status_reg_t       buf_status_reg;
    tx_credit_status_reg_t tx_credit_status_reg;

    ctrl_reg                          = '0;
    ctrl_reg.port_reset               = port_reset_q;
    ctrl_reg.legal_vcs                = legal_vcs_q;

    ds_credits_reg                    = '0;
    ds_credits_reg.ds_reserve         = ds_reserve_q;
    ds_credits_reg.ds_shared          = ds_shared_q;

    status_reg                        = '0;
    status_reg.ready                  = status_i.ready;
    status_reg.rx_session             = status_i.rx_session;
    status_reg.tx_session             = status_i.tx_session;
    status_reg.drain                  = status_i.drain;

    buf_status_reg                    = '0;
    buf_status_reg.occupancy          = status_i.occupancy;
    buf_status_reg.free_count         = status_i.free_count;

    tx_credit_status_reg              = '0;
    tx_credit_status_reg.credits_used = status_i.tx_credits_used;
    tx_credit_status_reg.tx_busy      = status_i.tx_busy;

    mapped                            = 1'b1;
    read_only                         = 1'b0;
    rdata                             = '0;
    case (word) inside
      WordCtrl:        rdata = ctrl_reg;
      WordDestLimit:   rdata = 32'(dest_limit_q);
      WordDsCredits:   rdata = ds_credits_reg;
      WordWdogTimeout: rdata = 32'(wdog_timeout_q);
      WordOpenTimeout: rdata = 32'(open_timeout_q);
      WordLeakTimeout: rdata = 32'(leak_timeout_q);
      WordStatus: begin
        read_only = 1'b1;
        rdata     = status_reg;
      end
      WordBufStatus: begin
        read_only = 1'b1;
        rdata     = buf_status_reg;
      end
      WordDrainClear:  rdata = '0;
      WordTxCreditStatus: begin
        read_only = 1'b1;
        rdata     = tx_credit_status_reg;
      end
      [WordCauseFirst : WordCauseLast]: begin
        rdata = cause_count_q[cause_index];
      end
      [WordTrafficFirst : WordTrafficLast]: begin
        rdata = traffic_count_q[traffic_index];
      end
      default:         mapped = 1'b0;
    endcase
  end

  assign reg_error  = !mapped || (req_q.write && read_only);
  assign write_mask = strobe_mask(req_q.strb);
  assign merged     = (rdata & ~write_mask) | (req_q.wdata & write_mask);

  // REGISTER WRITE
  logic                  reg_write;
  logic [    NumVcs-1:0] drain_clear_write;
  logic [ NumCauses-1:0] cause_clear;
  logic [NumTraffic-1:0] traffic_clear;

  assign reg_write = port_access && req_q.write && !reg_error;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      port_reset_q   <= 1'b1;
      legal_vcs_q    <= '1;
      dest_limit_q   <= '1;
      ds_reserve_q   <= 8'(VcReserve);
      ds_shared_q    <= OccW'(SharedSlots);
      wdog_timeout_q <= TimeoutW'(16'h0400);
      open_timeout_q <= TimeoutW'(16'h0100);
      leak_timeout_q <= TimeoutW'(16'h1000);
      drain_clear_q  <= '0;
      role_q         <= RoleTerminal;
    end else begin
      drain_clear_q <= (reg_write && (word == WordDrainClear)) ? drain_clear_write : '0;
      role_q        <= port_role_e'(gcfg_i.roles[port_num_i]);
      if (reg_write) begin
        unique case (word)
          WordCtrl: begin
            port_reset_q <= merged[0];
            legal_vcs_q  <= merged[15:8];
          end
          WordDestLimit: dest_limit_q <= merged[DestW-1:0];
          WordDsCredits: begin
            ds_reserve_q <= merged[7:0];
            ds_shared_q  <= merged[16+:OccW];
          end
          WordWdogTimeout: wdog_timeout_q <= merged[TimeoutW-1:0];
          WordOpenTimeout: open_timeout_q <= merged[TimeoutW-1:0];
          WordLeakTimeout: leak_timeout_q <= merged[TimeoutW-1:0];
          default: ;
        endcase
      end
    end
  end

  assign drain_clear_write = NumVcs'(req_q.wdata & write_mask & DrainClearMask);

  always_comb begin
    cfg_o              = '0;
    cfg_o.port_reset   = port_reset_q;
    cfg_o.role         = role_q;
    cfg_o.legal_vcs    = legal_vcs_q;
    cfg_o.dest_limit   = dest_limit_q;
    cfg_o.ds_reserve   = ds_reserve_q;
    cfg_o.ds_shared    = ds_shared_q;
    cfg_o.wdog_timeout = wdog_timeout_q;
    cfg_o.open_timeout = open_timeout_q;
    cfg_o.leak_timeout = leak_timeout_q;
    cfg_o.drain_clear  = drain_clear_q;
  end

  // COUNTER UPDATE
  // A clear takes the whole counter, and an increment in the same cycle is lost.
  always_comb begin
    cause_clear   = '0;
    traffic_clear = '0;
    if (port_access && req_q.write) begin
      for (int n = 1; n < NumCauses; n++) begin
        cause_clear[n] = (word == WordCauseBase + WordW'(n));
      end
      for (int t = 0; t < NumTraffic; t++) begin
        traffic_clear[t] = (word == WordTrafficFirst + WordW'(t));
      end
    end
  end

  logic [NumTraffic-1:0] traffic_events;

  assign traffic_events[TrafficRxPkts]  = events_q.rx_pkt;
  assign traffic_events[TrafficRxFlits] = events_q.rx_flit;
  assign traffic_events[TrafficTxPkts]  = events_q.tx_pkt;
  assign traffic_events[TrafficTxFlits] = events_q.tx_flit;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      events_q     <= '0;
      cause_seen_q <= '0;
      for (int n = 1; n < NumCauses; n++) begin
        cause_count_q[n] <= '0;
      end
      for (int t = 0; t < NumTraffic; t++) begin
        traffic_count_q[t] <= '0;
      end
    end else begin
      events_q     <= events_i;
      cause_seen_q <= '0;
      for (int n = 1; n < NumCauses; n++) begin
        cause_seen_q[n] <= (events_i.cause[n] != '0);
        if (cause_clear[n]) begin
          cause_count_q[n] <= '0;
        end else begin
          cause_count_q[n] <= saturating_add(cause_count_q[n], CounterW'(events_q.cause[n]));
        end
      end
      for (int t = 0; t < NumTraffic; t++) begin
        if (traffic_clear[t]) begin
          traffic_count_q[t] <= '0;
        end else begin
          traffic_count_q[t] <= saturating_add(traffic_count_q[t], CounterW'(traffic_events[t]));
        end
      end
    end
  end

  assign cause_seen_o = cause_seen_q;

  // TABLE ACCESS
  // Table writes go to every port's copy. Reads and the answers go through port 0 only.
  logic                      table_write;
  logic                      table_read;
  table_e                    table_sel;
  logic      [TableIdxW-1:0] table_index;
  table_wr_t                 tbl_wr_q;
  table_rd_t                 tbl_rd_q;
  logic                      rd_pending_q;

  assign table_write = req_q.valid && req_q.table_space && req_q.write && (req_q.bcast || match);
  assign table_read  = req_q.valid && req_q.table_space && !req_q.write && match;
  assign table_sel   = req_q.addr[12] ? (req_q.addr[8] ? TableTerm : TableSwitch) : TableGroup;
  assign table_index = req_q.addr[12] ? TableIdxW'(req_q.addr[7:2]) : req_q.addr[11:2];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tbl_wr_q     <= '0;
      tbl_rd_q     <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      tbl_wr_q.valid     <= table_write;
      tbl_wr_q.table_sel <= table_sel;
      tbl_wr_q.index     <= table_index;
      tbl_wr_q.data      <= req_q.wdata[EntryW-1:0];
      tbl_rd_q.valid     <= table_read;
      tbl_rd_q.table_sel <= table_sel;
      tbl_rd_q.index     <= table_index;
      if (table_read) begin
        rd_pending_q <= 1'b1;
      end else if (tbl_rd_valid_i) begin
        rd_pending_q <= 1'b0;
      end
    end
  end

  assign tbl_wr_o = tbl_wr_q;
  assign tbl_rd_o = tbl_rd_q;

  // RESPONSE
  csr_rsp_t rsp_q;
  csr_rsp_t rsp_d;

  always_comb begin
    rsp_d = '0;
    if (port_access) begin
      rsp_d.valid = 1'b1;
      rsp_d.err   = reg_error;
      rsp_d.rdata = (reg_error || req_q.write) ? '0 : rdata;
    end
    if (req_q.valid && req_q.table_space && req_q.write && match) begin
      rsp_d.valid = 1'b1;
    end
    if (tbl_rd_valid_i && rd_pending_q) begin
      rsp_d.valid = 1'b1;
      rsp_d.rdata = 32'(tbl_rd_data_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

  // ERROR RECORD SLOT
  // Records of the four units are merged round robin into one slot. Records that find the
  // slot full or lose the merge are added to the units' own lost records, and the sum goes
  // to the error log every cycle.
  err_rec_t   [NumErrSources-1:0] err_q;
  logic       [NumErrSources-1:0] err_request;
  logic       [NumErrSources-1:0] err_grant;
  logic                           err_any;
  logic                           slot_free;
  logic                           take;
  err_rec_t                       winner;
  log_rec_t                       log_q;
  log_rec_t                       log_d;
  tile_lost_t                     lost_now;
  tile_lost_t                     lost_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q <= err_i;
    end
  end

  always_comb begin
    for (int i = 0; i < NumErrSources; i++) begin
      err_request[i] = err_q[i].valid;
    end
  end

  assign slot_free = !log_q.valid || log_pop_i;
  assign take      = slot_free && err_any;

  okr_rr_arb #(
      .N(NumErrSources)
  ) u_err_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (err_request),
      .advance_i(slot_free),
      .grant_o  (err_grant),
      .valid_o  (err_any)
  );

  always_comb begin
    winner = '0;
    for (int i = 0; i < NumErrSources; i++) begin
      if (err_grant[i]) begin
        winner = err_q[i];
      end
    end
  end

  always_comb begin
    log_d = log_q;
    if (log_pop_i) begin
      log_d.valid = 1'b0;
    end
    if (take) begin
      log_d.valid  = 1'b1;
      log_d.port   = port_num_i;
      log_d.cause  = winner.cause;
      log_d.detail = winner.detail;
    end
  end

  always_comb begin
    lost_now = '0;
    for (int i = 0; i < NumErrSources; i++) begin
      lost_now = lost_now + TileLostW'(err_request[i]) + TileLostW'(err_q[i].lost);
    end
    lost_now = lost_now - TileLostW'(take);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      log_q  <= '0;
      lost_q <= '0;
    end else begin
      log_q  <= log_d;
      lost_q <= lost_now;
    end
  end

  assign log_o      = log_q;
  assign log_lost_o = lost_q;

  // UNUSED
  // The tile reads its role only. Offsets are word aligned, cause 0 is no cause, and the
  // register bits above DS_CREDITS.ds_shared are reserved.
  logic unused_signals;
  assign unused_signals = ^{gcfg_i, req_q.addr[1:0], events_q.cause[CauseNone], merged[31:25],
                            winner.valid, winner.lost};

  // ASSERTIONS
  logic table_address_legal;
  logic port_offset_legal;

  assign table_address_legal = (!req_q.addr[12] || (req_q.addr[11:9] == 3'b000))
                               && (req_q.addr[1:0] == 2'b00);
  assign port_offset_legal = (req_q.addr[12:8] == '0) && (req_q.addr[1:0] == 2'b00);

  `OKR_ASSERT(pop_needs_record_a, log_pop_i |-> log_q.valid)
  `OKR_ASSERT(read_data_expected_a, tbl_rd_valid_i |-> rd_pending_q)
  `OKR_ASSERT(one_outstanding_a, req_q.valid |-> !rd_pending_q)
  `OKR_ASSERT(bcast_is_table_write_a,
              req_q.valid && req_q.bcast |-> req_q.write && req_q.table_space)
  `OKR_ASSERT(table_address_legal_a, req_q.valid && req_q.table_space |-> table_address_legal)
  `OKR_ASSERT(port_offset_legal_a, req_q.valid && !req_q.table_space |-> port_offset_legal)
  `OKR_ASSERT(table_write_not_busy_a, tbl_wr_o.valid |-> !status_i.table_busy)
  `OKR_ASSERT_KNOWN(rsp_valid_known_a, rsp_o.valid)
  `OKR_ASSERT_KNOWN(log_valid_known_a, log_o.valid)

endmodule
