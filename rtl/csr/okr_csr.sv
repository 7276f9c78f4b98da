// APB4 slave with the global registers, the interrupt and the root of the CSR tree.
module okr_csr #(
    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,
    parameter int unsigned NumRows = 8,
    parameter int unsigned NumCols = 8,
    localparam int unsigned NumPorts = NumRows * NumCols
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         psel_i,
    input  logic                                         penable_i,
    input  logic                                         pwrite_i,
    input  logic                [                  31:0] paddr_i,
    input  logic                [                  31:0] pwdata_i,
    input  logic                [                   3:0] pstrb_i,
    input  logic                [                   2:0] pprot_i,
    output logic                [                  31:0] prdata_o,
    output logic                                         pready_o,
    output logic                                         pslverr_o,
    output logic                                         irq_o,
    output okr_pkg::glob_cfg_t                           gcfg_o,
    output okr_pkg::csr_req_t                            req_o,
    input  okr_pkg::csr_rsp_t                            rsp_i,
    input  okr_pkg::log_rec_t   [          NumPorts-1:0] log_i,
    output logic                [          NumPorts-1:0] log_pop_o,
    input  logic                [okr_pkg::NumCauses-1:0] cause_seen_i,
    input  okr_pkg::tile_lost_t [          NumPorts-1:0] log_lost_i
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
  localparam logic [31:0] IdValue = 32'h4F4B_5210;  // "OKR", version 1.0
  localparam logic [31:0] IrqMask = 32'h801F_FFFE;  // causes 1 to 20 and record lost
  localparam int unsigned IrqLostBit = 31;
  localparam int unsigned HoldCycles = 16;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);
  localparam int unsigned TreeTimeout = 64;  // cycles, far above the tree's fixed latency
  localparam int unsigned TreeWaitW = $clog2(TreeTimeout + 1);
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountW = $clog2(LogDepth + 1);
  localparam int unsigned WordW = 10;
  localparam int unsigned RolesPerWord = 16;

  // Global register word indices
  localparam logic [WordW-1:0] WordId = 10'd0;
  localparam logic [WordW-1:0] WordBuild = 10'd1;
  localparam logic [WordW-1:0] WordTableBank = 10'd2;
  localparam logic [WordW-1:0] WordRouteCtrl = 10'd3;
  localparam logic [WordW-1:0] WordCoord = 10'd4;
  localparam logic [WordW-1:0] WordDfBias = 10'd5;
  localparam logic [WordW-1:0] WordClosWeights = 10'd6;
  localparam logic [WordW-1:0] WordEccInject = 10'd7;
  localparam logic [WordW-1:0] WordCongFirst = 10'd8;
  localparam logic [WordW-1:0] WordCongLast = 10'd14;
  localparam logic [WordW-1:0] WordIrqStatus = 10'd16;
  localparam logic [WordW-1:0] WordIrqEnable = 10'd17;
  localparam logic [WordW-1:0] WordLogCount = 10'd18;
  localparam logic [WordW-1:0] WordLogData = 10'd19;
  localparam logic [WordW-1:0] WordLogLost = 10'd20;
  localparam logic [WordW-1:0] WordRolesFirst = 10'd64;
  localparam logic [WordW-1:0] WordRolesLast = 10'd67;

  // Register layouts
  typedef struct packed {
    logic [15:0] reserved_high;
    logic [3:0]  num_cols;
    logic [3:0]  num_rows;
    logic [6:0]  reserved_low;
    logic        build;
  } build_reg_t;

  typedef struct packed {
    logic [17:0] reserved_high;
    logic [1:0]  clos_level;
    logic [3:0]  switch_bits;
    logic [3:0]  term_bits;
    logic [2:0]  reserved_low;
    logic        adaptive_en;
  } route_ctrl_reg_t;

  typedef struct packed {
    logic [9:0] reserved_high;
    logic [5:0] my_switch;
    logic [5:0] reserved_low;
    logic [9:0] my_group;
  } coord_reg_t;

  typedef struct packed {
    logic               valid;
    logic               reserved_port;
    logic [PortW-1:0]   port;
    logic [2:0]         reserved_cause;
    cause_e             cause;
    logic [DetailW-1:0] detail;
  } log_data_reg_t;

  typedef enum logic {
    StIdle,
    StTree
  } state_e;

  // Byte enables as a bit mask
  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // STATE
  state_e state_q;
  state_e state_d;
  logic pready_q;
  logic pready_d;
  logic pslverr_q;
  logic pslverr_d;
  logic [31:0] prdata_q;
  logic [31:0] prdata_d;
  csr_req_t req_q;
  csr_req_t req_d;
  logic [HoldW-1:0] hold_q;
  logic [HoldW-1:0] hold_d;
  logic [TreeWaitW-1:0] tree_wait_q;
  logic [TreeWaitW-1:0] tree_wait_d;

  // GLOBAL REGISTERS
  logic table_bank_q;
  logic table_bank_d;
  route_ctrl_reg_t route_ctrl_q;
  route_ctrl_reg_t route_ctrl_d;
  coord_reg_t coord_q;
  coord_reg_t coord_d;
  logic [CongW:0] df_bias_q;
  logic [CongW:0] df_bias_d;
  logic [CodeW-1:0] inject_mask_q;
  logic [CodeW-1:0] inject_mask_d;
  logic [31:0] irq_status_q;
  logic [31:0] irq_status_d;
  logic [31:0] irq_enable_q;
  logic [31:0] irq_enable_d;
  logic irq_q;

  logic [NumTrafficClasses-1:0][WeightW-1:0] clos_weight_q;
  logic [NumTrafficClasses-1:0][WeightW-1:0] clos_weight_d;
  logic [NumCongThresh-1:0][CongThreshW-1:0] cong_thresh_q;
  logic [NumCongThresh-1:0][CongThreshW-1:0] cong_thresh_d;
  logic [NumPorts-1:0][1:0] roles_q;
  logic [NumPorts-1:0][1:0] roles_d;
  logic [MaxPorts-1:0][1:0] roles_all;  // absent ports read as terminal

  // ERROR LOG STATUS
  log_rec_t log_head;
  logic [LogCountW-1:0] log_count;
  logic [CounterW-1:0] log_lost;
  logic log_lost_event;

  // ADDRESS DECODE
  logic access;
  logic start;
  logic aligned;
  logic in_global;
  logic in_port;
  logic in_table;
  logic [WordW-1:0] word;
  logic [2:0] cong_index;
  logic [1:0] roles_index;
  logic glob_mapped;
  logic glob_read_only;
  logic [31:0] glob_rdata;
  logic access_error;
  logic held;
  logic [31:0] write_mask;
  logic [31:0] merged;

  assign access = psel_i && penable_i;
  assign start = access && !pready_q && (state_q == StIdle);
  assign aligned = (paddr_i[1:0] == 2'b00);
  assign word = paddr_i[WordW+1:2];
  assign cong_index = 3'(word - WordCongFirst);
  assign roles_index = 2'(word - WordRolesFirst);
  assign write_mask = strobe_mask(pstrb_i);
  assign in_global = (paddr_i[31:12] == '0);
  assign in_port = (paddr_i[31:16] == 16'h0001) && (paddr_i[15:8] < 8'(NumPorts));

  // Group entries fill 0x20000-0x20FFF, switch and terminal entries 0x21000-0x211FF.
  assign in_table = (paddr_i[31:13] == 19'h0_0010) && (!paddr_i[12] || (paddr_i[11:9] == 3'b000));

  always_comb begin
    roles_all = '0;
    roles_all[NumPorts-1:0] = roles_q;
  end

  // Global register read image
  always_comb begin
    build_reg_t    build_reg;
    log_data_reg_t log_data_reg;

    build_reg           = '0;
    build_reg.build     = (Build == BuildClos);
    build_reg.num_rows  = 4'(NumRows);
    build_reg.num_cols  = 4'(NumCols);

    log_data_reg        = '0;
    log_data_reg.valid  = log_head.valid;
    log_data_reg.port   = log_head.port;
    log_data_reg.cause  = log_head.cause;
    log_data_reg.detail = log_head.detail;

    glob_mapped         = 1'b1;
    glob_read_only      = 1'b0;
    glob_rdata          = '0;
    case (word) inside
      WordId: begin
        glob_read_only = 1'b1;
        glob_rdata     = IdValue;
      end
      WordBuild: begin
        glob_read_only = 1'b1;
        glob_rdata     = build_reg;
      end
      WordTableBank:   glob_rdata = 32'(table_bank_q);
      WordRouteCtrl:   glob_rdata = route_ctrl_q;
      WordCoord:       glob_rdata = coord_q;
      WordDfBias:      glob_rdata = 32'(df_bias_q);
      WordClosWeights: glob_rdata = clos_weight_q;
      WordEccInject:   glob_rdata = 32'(inject_mask_q);
      [WordCongFirst : WordCongLast]: begin
        glob_rdata = 32'(cong_thresh_q[cong_index]);
      end
      WordIrqStatus:   glob_rdata = irq_status_q;
      WordIrqEnable:   glob_rdata = irq_enable_q;
      WordLogCount: begin
        glob_read_only = 1'b1;
        glob_rdata     = 32'(log_count);
      end
      WordLogData: begin
        glob_read_only = 1'b1;
        glob_rdata     = log_data_reg;
      end
      WordLogLost:     glob_rdata = log_lost;
      [WordRolesFirst : WordRolesLast]: begin
        glob_rdata = roles_all[RolesPerWord*roles_index+:RolesPerWord];
      end
      default:         glob_mapped = 1'b0;
    endcase
  end

  assign merged = (glob_rdata & ~write_mask) | (pwdata_i & write_mask);

  // Errors are decided here for the whole map except the per-port offsets, which the tile
  // decodes.
  always_comb begin
    access_error = 1'b0;
    if (pwrite_i && !pprot_i[0]) begin
      access_error = 1'b1;
    end
    if (!pwrite_i && (pstrb_i != '0)) begin
      access_error = 1'b1;
    end
    if (!aligned || !((in_global && glob_mapped) || in_port || in_table)) begin
      access_error = 1'b1;
    end
    if (pwrite_i && in_global && glob_read_only) begin
      access_error = 1'b1;
    end
  end

  assign held = in_table && (hold_q != '0);

  // ACCESS CONTROL
  logic glob_write;
  logic glob_read;
  logic tree_timeout;

  assign tree_timeout = (state_q == StTree) && (tree_wait_q == TreeWaitW'(TreeTimeout - 1));

  always_comb begin
    state_d     = state_q;
    pready_d    = 1'b0;
    pslverr_d   = 1'b0;
    prdata_d    = '0;
    req_d       = '0;
    glob_write  = 1'b0;
    glob_read   = 1'b0;
    tree_wait_d = '0;

    unique case (state_q)
      StIdle: begin
        if (start) begin
          if (access_error) begin
            pready_d  = 1'b1;
            pslverr_d = 1'b1;
          end else if (in_global) begin
            pready_d   = 1'b1;
            glob_write = pwrite_i;
            glob_read  = !pwrite_i;
            prdata_d   = pwrite_i ? '0 : glob_rdata;
          end else if (!held) begin
            req_d.valid       = 1'b1;
            req_d.write       = pwrite_i;
            req_d.bcast       = in_table && pwrite_i;
            req_d.port        = in_port ? paddr_i[8+:PortW] : '0;
            req_d.table_space = in_table;
            req_d.addr        = in_table ? paddr_i[12:0] : {5'b0, paddr_i[7:0]};
            req_d.wdata       = pwdata_i;
            req_d.strb        = pstrb_i;
            state_d           = StTree;
          end
        end
      end
      // An access that no tile answers ends with an error rather than holding the bus.
      StTree: begin
        tree_wait_d = tree_wait_q + 1'b1;
        if (rsp_i.valid) begin
          pready_d  = 1'b1;
          pslverr_d = rsp_i.err;
          prdata_d  = rsp_i.err ? '0 : rsp_i.rdata;
          state_d   = StIdle;
        end else if (tree_timeout) begin
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
          state_d   = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  // GLOBAL REGISTER UPDATE
  logic log_read;
  logic log_lost_clear;
  logic commit;

  assign log_read       = glob_read && (word == WordLogData);
  assign log_lost_clear = glob_write && (word == WordLogLost);
  assign commit         = glob_write && (word == WordTableBank) && (merged[0] != table_bank_q);

  always_comb begin
    table_bank_d  = table_bank_q;
    route_ctrl_d  = route_ctrl_q;
    coord_d       = coord_q;
    df_bias_d     = df_bias_q;
    clos_weight_d = clos_weight_q;
    inject_mask_d = inject_mask_q;
    cong_thresh_d = cong_thresh_q;
    roles_d       = roles_q;
    irq_enable_d  = irq_enable_q;

    if (glob_write) begin
      case (word) inside
        WordTableBank:                  table_bank_d = merged[0];
        WordRouteCtrl: begin
          route_ctrl_d             = '0;
          route_ctrl_d.adaptive_en = merged[0];
          route_ctrl_d.term_bits   = merged[7:4];
          route_ctrl_d.switch_bits = merged[11:8];
          route_ctrl_d.clos_level  = merged[13:12];
        end
        WordCoord: begin
          coord_d           = '0;
          coord_d.my_group  = merged[9:0];
          coord_d.my_switch = merged[21:16];
        end
        WordDfBias:                     df_bias_d = merged[CongW:0];
        WordClosWeights:                clos_weight_d = merged;
        WordEccInject:                  inject_mask_d = merged[CodeW-1:0];
        [WordCongFirst : WordCongLast]: cong_thresh_d[cong_index] = merged[CongThreshW-1:0];
        WordIrqEnable:                  irq_enable_d = merged & IrqMask;
        [WordRolesFirst : WordRolesLast]: begin
          for (int p = 0; p < NumPorts; p++) begin
            if (p / RolesPerWord == int'(roles_index)) begin
              roles_d[p] = merged[2*(p%RolesPerWord)+:2];
            end
          end
        end
        default:                        ;
      endcase
    end
  end

  // Table accesses wait after a commit so that no write meets a lookup on the new shadow bank.
  always_comb begin
    hold_d = hold_q;
    if (commit) begin
      hold_d = HoldW'(HoldCycles);
    end else if (hold_q != '0) begin
      hold_d = hold_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StIdle;
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      req_q         <= '0;
      hold_q        <= '0;
      tree_wait_q   <= '0;
      table_bank_q  <= 1'b0;
      route_ctrl_q  <= '{adaptive_en: 1'b1, default: '0};
      coord_q       <= '0;
      df_bias_q     <= '0;
      clos_weight_q <= {NumTrafficClasses{WeightW'(1)}};
      inject_mask_q <= '0;
      for (int i = 0; i < NumCongThresh; i++) begin
        cong_thresh_q[i] <= CongThreshW'(32 * (i + 1));
      end
      roles_q      <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      state_q       <= state_d;
      pready_q      <= pready_d;
      pslverr_q     <= pslverr_d;
      prdata_q      <= prdata_d;
      req_q         <= req_d;
      hold_q        <= hold_d;
      tree_wait_q   <= tree_wait_d;
      table_bank_q  <= table_bank_d;
      route_ctrl_q  <= route_ctrl_d;
      coord_q       <= coord_d;
      df_bias_q     <= df_bias_d;
      clos_weight_q <= clos_weight_d;
      inject_mask_q <= inject_mask_d;
      cong_thresh_q <= cong_thresh_d;
      roles_q       <= roles_d;
      irq_status_q  <= irq_status_d;
      irq_enable_q  <= irq_enable_d;
      irq_q         <= |(irq_status_q & irq_enable_q);
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign req_o     = req_q;
  assign irq_o     = irq_q;

  // CONFIGURATION OUT
  // The array is driven from its own copy of the configuration, so that the 64-tile load stays
  // off the registers that the APB side reads.
  okr_pkg::glob_cfg_t gcfg_d;
  okr_pkg::glob_cfg_t gcfg_q;

  always_comb begin
    gcfg_d             = '0;
    gcfg_d.table_bank  = table_bank_q;
    gcfg_d.adaptive_en = route_ctrl_q.adaptive_en;
    gcfg_d.term_bits   = route_ctrl_q.term_bits;
    gcfg_d.switch_bits = route_ctrl_q.switch_bits;
    gcfg_d.clos_level  = route_ctrl_q.clos_level;
    gcfg_d.my_group    = coord_q.my_group;
    gcfg_d.my_switch   = coord_q.my_switch;
    gcfg_d.cong_thresh = cong_thresh_q;
    gcfg_d.df_bias     = df_bias_q;
    gcfg_d.clos_weight = clos_weight_q;
    gcfg_d.inject_mask = inject_mask_q;
    gcfg_d.roles       = roles_all;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      gcfg_q <= '0;
    end else begin
      gcfg_q <= gcfg_d;
    end
  end

  assign gcfg_o = gcfg_q;

  // ERROR LOG
  okr_err_log #(
      .NumPorts(NumPorts),
      .Depth   (LogDepth)
  ) u_err_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .log_i       (log_i),
      .log_pop_o   (log_pop_o),
      .log_lost_i  (log_lost_i),
      .read_pop_i  (log_read),
      .head_o      (log_head),
      .count_o     (log_count),
      .lost_clear_i(log_lost_clear),
      .lost_o      (log_lost),
      .lost_event_o(log_lost_event)
  );

  // INTERRUPT
  // A set in the cycle of a clearing write wins.
  always_comb begin
    logic [31:0] set;
    logic [31:0] clear;

    set                = '0;
    set[NumCauses-1:1] = cause_seen_i[NumCauses-1:1];
    set[IrqLostBit]    = log_lost_event;
    clear              = '0;
    if (glob_write && (word == WordIrqStatus)) begin
      clear = pwdata_i & write_mask;
    end
    irq_status_d = ((irq_status_q & ~clear) | set) & IrqMask;
  end

  // Cause 0 is no cause, and pprot bits 1 and 2 do not restrict access.
  logic unused_inputs;
  assign unused_inputs = ^{cause_seen_i[CauseNone], pprot_i[2:1]};

  // ASSERTIONS
  logic outstanding_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (req_o.valid) begin
      outstanding_q <= 1'b1;
    end else if (rsp_i.valid || tree_timeout) begin
      outstanding_q <= 1'b0;
    end
  end

  `OKR_ASSERT(apb_setup_then_access_a, psel_i && !penable_i |=> psel_i && penable_i)
  `OKR_ASSERT(apb_hold_access_a, psel_i && !(penable_i && pready_o) |=> psel_i && $stable(paddr_i)
                                 && $stable(pwrite_i) && $stable(pstrb_i) && $stable(pprot_i)
                                 && (!pwrite_i || $stable(pwdata_i)))
  `OKR_ASSERT(apb_ready_in_access_a, pready_o |-> psel_i && penable_i)
  `OKR_ASSERT(one_outstanding_a, req_o.valid |-> !outstanding_q)
  `OKR_ASSERT(no_rsp_without_req_a, rsp_i.valid |-> outstanding_q && !req_o.valid)
  `OKR_ASSERT(rsp_while_waiting_a, rsp_i.valid |-> state_q == StTree)
  `OKR_ASSERT(hold_before_table_a, req_o.valid && req_o.table_space |-> $past(hold_q) == '0)
  `OKR_ASSERT_KNOWN(pready_known_a, pready_o)
  `OKR_ASSERT_KNOWN(req_valid_known_a, req_o.valid)
  `OKR_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
