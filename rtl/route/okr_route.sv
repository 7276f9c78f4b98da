// Route lookup of one input port: table read, SECDED, candidate choice and VC assignment.
module okr_route #(
    parameter okr_pkg::build_e Build   = okr_pkg::BuildDragonfly,
    parameter int unsigned     NumRows = 8,
    parameter int unsigned     NumCols = 8
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                  [   okr_pkg::PortW-1:0]                     port_num_i,
    input  okr_pkg::glob_cfg_t                                                gcfg_i,
    input  okr_pkg::port_cfg_t                                                cfg_i,
    input  logic                  [okr_pkg::MaxPorts-1:0][okr_pkg::CongW-1:0] cong_i,
    input  okr_pkg::route_req_t                                               req_i,
    output okr_pkg::route_rsp_t                                               rsp_o,
    input  okr_pkg::table_wr_t                                                tbl_wr_i,
    input  okr_pkg::table_rd_t                                                tbl_rd_i,
    output logic                                                              tbl_rd_valid_o,
    output logic                  [   okr_pkg::CodeW-1:0]                     tbl_rd_data_o,
    output logic                                                              busy_o,
    output okr_pkg::port_events_t                                             events_o,
    output okr_pkg::err_rec_t                                                 err_o
);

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

  import okr_pkg::*;

  localparam int unsigned NumPorts = NumRows * NumCols;
  localparam int unsigned PortIdxW = $clog2(NumPorts);
  localparam int unsigned ColBits = $clog2(NumCols);
  localparam int unsigned RankW = PortIdxW + 1;
  localparam int unsigned NumPicks = 3;
  localparam int unsigned NumStages = 4;
  localparam int unsigned TermIdxW = $clog2(TermEntries);
  localparam int unsigned SwitchIdxW = $clog2(SwitchEntries);
  localparam int unsigned GroupIdxW = $clog2(GroupEntries);
  localparam int unsigned DrawW = 16;
  localparam int unsigned HashW = 8;
  localparam int unsigned LfsrW = 16;
  localparam int unsigned LfsrSteps = 16;
  localparam logic [LfsrW-1:0] LfsrTaps = 16'hB400;  // x^16 + x^14 + x^13 + x^11 + 1, Galois form
  localparam logic [LfsrW-PortW-1:0] LfsrSeedLow = 10'h2A5;
  localparam int unsigned BiasSumW = CongW + 3;
  localparam int unsigned MaxLocalLevel = 2;
  localparam int unsigned MaxGlobalLevel = 1;
  localparam int unsigned LevelW = 3;  // holds the level after a global hop from level 3

  // PIPELINE RECORDS
  typedef struct packed {
    logic           valid;
    logic           bank;
    logic [VcW-1:0] in_vc;
    pkt_hdr_t       hdr;
  } stage1_t;

  typedef struct packed {
    logic                           valid;
    logic                           bank;
    logic [VcW-1:0]                 in_vc;
    logic                           mclass;
    logic [1:0]                     tclass;
    logic                           ordered;
    logic                           use_table;    // Clos: destination below this switch
    logic                           inter_group;  // dragonfly: group table applies
    table_e                         table_sel;
    logic [TableIdxW-1:0]           index;
    logic                           hash_bit;     // picks one of two candidates
    logic [NumPicks-1:0][RankW-1:0] rank;
  } stage2_t;

  typedef struct packed {
    logic                           valid;
    logic                           bank;
    logic [VcW-1:0]                 in_vc;
    logic                           mclass;
    logic [1:0]                     tclass;
    logic                           ordered;
    logic                           use_table;
    logic                           inter_group;
    table_e                         table_sel;
    logic [TableIdxW-1:0]           index;
    logic                           hash_bit;
    logic [EntryW-1:0]              entry;
    logic                           corrected;
    logic                           uncorrectable;
    logic [NumPicks-1:0][PortW-1:0] pick;
    logic [NumPicks-1:0]            found;
  } stage3_t;

  typedef struct packed {
    logic             valid;
    logic             bank;
    logic [VcW-1:0]   in_vc;
    logic             mclass;
    logic [1:0]       tclass;
    cause_e           cause;     // table faults found so far
    logic [PortW-1:0] min_port;  // minimal choice, or the Clos choice
    port_role_e       min_role;
    logic [CongW-1:0] min_cong;
    logic [PortW-1:0] alt_port;  // non-minimal global port
    logic [CongW-1:0] alt_cong;
    logic             alt_try;   // the adaptive comparison applies
  } stage4_t;

  stage1_t s1_d, s1_q;
  stage2_t s2_d, s2_q;
  stage3_t s3_d, s3_q;
  stage4_t s4_d, s4_q;
  route_rsp_t rsp_d, rsp_q;

  // PORT NUMBER HELPERS
  function automatic logic [PortW-1:0] cong_index(input logic [PortW-1:0] port);
    logic [RowW-1:0] row;
    logic [ColW-1:0] col;
    row = RowW'(port >> ColBits);
    col = ColW'(port & PortW'(NumCols - 1));
    return {row, col};
  endfunction

  function automatic logic [RankW-1:0] scale(input logic [DrawW-1:0] draw,
                                             input logic [RankW-1:0] n);
    logic [DrawW+RankW-1:0] product;
    product = (DrawW + RankW)'(draw) * (DrawW + RankW)'(n);
    return RankW'(product >> DrawW);
  endfunction

  // CONFIGURATION MASKS
  logic [NumPorts-1:0] pick_mask;
  logic [RankW-1:0] pick_count;
  logic [NumPicks-1:0][RankW-1:0] pick_rank;
  logic [NumPicks-1:0][PortIdxW-1:0] pick_index;
  logic [NumPicks-1:0] pick_found;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (Build == BuildClos) begin
        pick_mask[p] = (gcfg_i.roles[p] == RoleUp);
      end else begin
        pick_mask[p] = (gcfg_i.roles[p] == RoleGlobal);
      end
    end
  end

  // DRAWS
  // The state is loaded from the port number in the first cycle after reset, so ports
  // draw different sequences. A reset to a pin value would need an asynchronous load.
  logic [LfsrW-1:0] lfsr_d, lfsr_q;
  logic seeded_q;

  always_comb begin
    lfsr_d = lfsr_q;
    for (int i = 0; i < LfsrSteps; i++) begin
      lfsr_d = (lfsr_d >> 1) ^ (lfsr_d[0] ? LfsrTaps : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q   <= LfsrW'(1);
      seeded_q <= 1'b0;
    end else if (!seeded_q) begin
      lfsr_q   <= {port_num_i, LfsrSeedLow};
      seeded_q <= 1'b1;
    end else begin
      lfsr_q <= lfsr_d;
    end
  end

  // STAGE 1: INPUT REGISTER AND BANK SAMPLE
  always_comb begin
    s1_d       = '0;
    s1_d.valid = req_i.valid;
    s1_d.bank  = gcfg_i.table_bank;
    s1_d.in_vc = req_i.in_vc;
    s1_d.hdr   = req_i.hdr;
  end

  // STAGE 1: DESTINATION SPLIT
  logic [DestW-1:0] above_term;
  logic [TermIdxW-1:0] term_field;
  logic [DestW-1:0] switch_field;
  logic [GroupIdxW-1:0] group_field;
  logic same_group;
  logic same_switch;
  logic use_table;
  table_e table_sel;
  logic [TableIdxW-1:0] table_index;
  logic [HashW-1:0] hash;

  assign above_term   = s1_q.hdr.dest >> gcfg_i.term_bits;
  assign term_field   = s1_q.hdr.dest[TermIdxW-1:0] & ~({TermIdxW{1'b1}} << gcfg_i.term_bits);
  assign switch_field = above_term & ~({DestW{1'b1}} << gcfg_i.switch_bits);
  assign group_field  = GroupIdxW'(above_term >> gcfg_i.switch_bits);
  assign same_group   = (group_field == gcfg_i.my_group);
  assign same_switch  = (switch_field == DestW'(gcfg_i.my_switch));

  // STAGE 1: TABLE CHOICE
  always_comb begin
    use_table = 1'b1;
    table_sel = TableGroup;
    if (Build == BuildClos) begin
      case (gcfg_i.clos_level)
        2'd0: begin
          use_table = same_group && same_switch;
          table_sel = TableTerm;
        end
        2'd1: begin
          use_table = same_group;
          table_sel = TableSwitch;
        end
        default: begin
          use_table = 1'b1;
          table_sel = TableGroup;
        end
      endcase
    end else if (!same_group) begin
      table_sel = TableGroup;
    end else if (!same_switch) begin
      table_sel = TableSwitch;
    end else begin
      table_sel = TableTerm;
    end
  end

  always_comb begin
    case (table_sel)
      TableSwitch: table_index = TableIdxW'(switch_field[SwitchIdxW-1:0]);
      TableTerm:   table_index = TableIdxW'(term_field);
      default:     table_index = TableIdxW'(group_field);
    endcase
  end

  // STAGE 1: FLOW HASH AND RANKS
  okr_route_hash u_hash (
      .in_port_i(port_num_i),
      .tclass_i (s1_q.hdr.tclass),
      .dest_i   (s1_q.hdr.dest),
      .hash_o   (hash)
  );

  // Clos ranks: flow hash, first draw, second draw, all among the up ports.
  // Dragonfly ranks: one draw among all global ports, and the same draw among all
  // global ports but one (the minimal port, known only in stage 3) with its successor.
  // Draw ranks do not depend on the request, so they are scaled a cycle ahead.
  logic [NumPicks-1:0][RankW-1:0] draw_rank_d, draw_rank_q;

  always_comb begin
    logic [RankW-1:0] count_less;
    count_less = (pick_count == '0) ? '0 : pick_count - 1'b1;
    if (Build == BuildClos) begin
      draw_rank_d[0] = '0;
      draw_rank_d[1] = scale({lfsr_q[7:0], 8'h00}, pick_count);
      draw_rank_d[2] = scale({lfsr_q[15:8], 8'h00}, pick_count);
    end else begin
      draw_rank_d[0] = scale(lfsr_q, pick_count);
      draw_rank_d[1] = scale(lfsr_q, count_less);
      draw_rank_d[2] = draw_rank_d[1] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      draw_rank_q <= '0;
    end else begin
      draw_rank_q <= draw_rank_d;
    end
  end

  always_comb begin
    pick_rank = draw_rank_q;
    if (Build == BuildClos) begin
      pick_rank[0] = scale({hash, 8'h00}, pick_count);
    end
  end

  always_comb begin
    s2_d             = '0;
    s2_d.valid       = s1_q.valid;
    s2_d.bank        = s1_q.bank;
    s2_d.in_vc       = s1_q.in_vc;
    s2_d.mclass      = s1_q.hdr.mclass;
    s2_d.tclass      = s1_q.hdr.tclass;
    s2_d.ordered     = s1_q.hdr.ordered;
    s2_d.use_table   = use_table;
    s2_d.inter_group = (Build == BuildDragonfly) && !same_group;
    s2_d.table_sel   = table_sel;
    s2_d.index       = table_index;
    s2_d.hash_bit    = hash[HashW-1];
    s2_d.rank        = pick_rank;
  end

  // TABLES
  logic [NumStages-1:0] flight_valid;
  logic [NumStages-1:0] flight_bank;
  logic [CodeW-1:0] lookup_code;

  assign flight_valid = {s4_q.valid, s3_q.valid, s2_q.valid, s1_q.valid};
  assign flight_bank  = {s4_q.bank, s3_q.bank, s2_q.bank, s1_q.bank};

  okr_route_store #(
      .NumStages(NumStages)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .gcfg_i        (gcfg_i),
      .lookup_i      (s1_q.valid && use_table),
      .lookup_table_i(table_sel),
      .lookup_bank_i (s1_q.bank),
      .lookup_index_i(table_index),
      .lookup_code_o (lookup_code),
      .flight_valid_i(flight_valid),
      .flight_bank_i (flight_bank),
      .tbl_wr_i      (tbl_wr_i),
      .tbl_rd_i      (tbl_rd_i),
      .tbl_rd_valid_o(tbl_rd_valid_o),
      .tbl_rd_data_o (tbl_rd_data_o),
      .busy_o        (busy_o)
  );

  // STAGE 2: SECDED
  logic [EntryW-1:0] entry;
  logic entry_single;
  logic entry_double;

  okr_secded_dec u_dec (
      .code_i  (lookup_code),
      .data_o  (entry),
      .single_o(entry_single),
      .double_o(entry_double)
  );

  // STAGE 2: PORT PICKS
  okr_route_pick #(
      .Width   (NumPorts),
      .NumPicks(NumPicks)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .mask_i (pick_mask),
      .count_o(pick_count),
      .rank_i (s2_q.rank),
      .index_o(pick_index),
      .found_o(pick_found)
  );

  always_comb begin
    s3_d               = '0;
    s3_d.valid         = s2_q.valid;
    s3_d.bank          = s2_q.bank;
    s3_d.in_vc         = s2_q.in_vc;
    s3_d.mclass        = s2_q.mclass;
    s3_d.tclass        = s2_q.tclass;
    s3_d.ordered       = s2_q.ordered;
    s3_d.use_table     = s2_q.use_table;
    s3_d.inter_group   = s2_q.inter_group;
    s3_d.table_sel     = s2_q.table_sel;
    s3_d.index         = s2_q.index;
    s3_d.hash_bit      = s2_q.hash_bit;
    s3_d.entry         = entry;
    s3_d.corrected     = s2_q.use_table && entry_single;
    s3_d.uncorrectable = s2_q.use_table && entry_double;
    for (int p = 0; p < NumPicks; p++) begin
      s3_d.pick[p] = PortW'(pick_index[p]);
    end
    s3_d.found = pick_found;
  end

  // STAGE 3: CANDIDATES
  // Levels and roles of every port that can be chosen are read in parallel, so that
  // the choices below only steer them.
  logic entry_valid;
  logic entry_second;
  logic [PortW-1:0] cand0;
  logic [PortW-1:0] cand1;
  logic entry_unknown;
  logic cand0_ok;
  logic cand1_ok;
  logic [CongW-1:0] cand0_cong;
  logic [CongW-1:0] cand1_cong;
  port_role_e cand0_role;
  port_role_e cand1_role;
  logic [NumPicks-1:0][CongW-1:0] pick_cong;
  logic take_second;
  logic [PortW-1:0] min_port;
  logic [CongW-1:0] min_cong;
  port_role_e min_role;
  logic [PortW-1:0] alt_port;
  logic [CongW-1:0] alt_cong;
  logic alt_found;
  logic [PortW-1:0] up_port;
  logic up_found;
  logic [PortW-1:0] chosen_port;
  port_role_e chosen_role;
  logic [CongW-1:0] chosen_cong;
  cause_e table_cause;

  assign entry_valid = s3_q.entry[EntryW-1];
  assign entry_second = s3_q.entry[EntryW-2];
  assign cand1 = s3_q.entry[2*PortW-1:PortW];
  assign cand0 = s3_q.entry[PortW-1:0];
  assign cand0_ok = (32'(cand0) < NumPorts);
  assign cand1_ok = entry_second && (32'(cand1) < NumPorts);
  assign entry_unknown = !entry_valid || (take_second ? !cand1_ok : !cand0_ok);
  assign cand0_cong = cong_i[cong_index(cand0)];
  assign cand1_cong = cong_i[cong_index(cand1)];
  assign cand0_role = port_role_e'(gcfg_i.roles[cand0]);
  assign cand1_role = port_role_e'(gcfg_i.roles[cand1]);

  always_comb begin
    for (int p = 0; p < NumPicks; p++) begin
      pick_cong[p] = cong_i[cong_index(s3_q.pick[p])];
    end
  end

  // Unordered packets take the less congested of two candidates while adaptivity is on. A
  // candidate beyond the array is only taken when the hash names it, and then discarded.
  always_comb begin
    if (!entry_second) begin
      take_second = 1'b0;
    end else if (s3_q.ordered || !gcfg_i.adaptive_en) begin
      take_second = s3_q.hash_bit;
    end else if (!cand0_ok || !cand1_ok) begin
      take_second = !cand0_ok && cand1_ok;
    end else begin
      take_second = (cand1_cong < cand0_cong) || ((cand1_cong == cand0_cong) && s3_q.hash_bit);
    end
  end

  assign min_port = take_second ? cand1 : cand0;
  assign min_cong = take_second ? cand1_cong : cand0_cong;
  assign min_role = take_second ? cand1_role : cand0_role;

  // Dragonfly non-minimal port: the rank-th global port other than the minimal one
  always_comb begin
    if (min_role != RoleGlobal) begin
      alt_port  = s3_q.pick[0];
      alt_cong  = pick_cong[0];
      alt_found = s3_q.found[0];
    end else if (s3_q.pick[1] >= min_port) begin
      alt_port  = s3_q.pick[2];
      alt_cong  = pick_cong[2];
      alt_found = s3_q.found[2];
    end else begin
      alt_port  = s3_q.pick[1];
      alt_cong  = pick_cong[1];
      alt_found = s3_q.found[1];
    end
  end

  // Clos up port: the flow hash for ordered packets and with adaptivity off, else the less
  // congested of two draws
  always_comb begin
    up_found = s3_q.found[1];
    if (s3_q.ordered || !gcfg_i.adaptive_en) begin
      up_port  = s3_q.pick[0];
      up_found = s3_q.found[0];
    end else if (pick_cong[2] < pick_cong[1]) begin
      up_port = s3_q.pick[2];
    end else begin
      up_port = s3_q.pick[1];
    end
  end

  always_comb begin
    if (s3_q.use_table) begin
      chosen_port = min_port;
      chosen_role = min_role;
      chosen_cong = min_cong;
      if (s3_q.uncorrectable) begin
        table_cause = CauseTableUncorr;
      end else if (entry_unknown) begin
        table_cause = CauseUnknownDest;
      end else begin
        table_cause = CauseNone;
      end
    end else begin
      chosen_port = up_port;
      chosen_role = RoleUp;
      chosen_cong = '0;
      table_cause = up_found ? CauseNone : CauseUnknownDest;
    end
  end

  always_comb begin
    s4_d = '0;
    s4_d.valid = s3_q.valid;
    s4_d.bank = s3_q.bank;
    s4_d.in_vc = s3_q.in_vc;
    s4_d.mclass = s3_q.mclass;
    s4_d.tclass = s3_q.tclass;
    s4_d.cause = table_cause;
    s4_d.min_port = chosen_port;
    s4_d.min_role = chosen_role;
    s4_d.min_cong = chosen_cong;
    s4_d.alt_port = alt_port;
    s4_d.alt_cong = alt_cong;
    s4_d.alt_try  = (Build == BuildDragonfly) && gcfg_i.adaptive_en
                 && (cfg_i.role == RoleTerminal) && !s3_q.ordered && s3_q.inter_group
                 && alt_found;
  end

  // TABLE ERROR REPORT
  port_events_t events_d, events_q;
  err_rec_t err_d, err_q;

  always_comb begin
    events_d = '0;
    events_d.cause[CauseTableCorr] = cnt_inc_t'(s3_q.valid && s3_q.corrected);
    err_d = '0;
    err_d.valid = s3_q.valid && (s3_q.corrected || s3_q.uncorrectable);
    err_d.cause = s3_q.uncorrectable ? CauseTableUncorr : CauseTableCorr;
    err_d.detail = {s3_q.table_sel, (DetailW - 2 - TableIdxW)'(0), s3_q.index};
  end

  // STAGE 4: ADAPTIVE CHOICE
  // The non-minimal path is taken only when the minimal level exceeds twice its level plus the bias.
  logic [BiasSumW-1:0] alt_weight;
  logic take_alt;
  logic [PortW-1:0] out_port;
  port_role_e out_role;
  logic [LevelW-1:0] cur_level;
  logic [1:0] out_level;
  logic bad_vc;
  logic bad_turn;
  logic [VcW-1:0] out_vc;
  cause_e cause;

  assign alt_weight = (BiasSumW'(s4_q.alt_cong) << 1) + BiasSumW'(gcfg_i.df_bias);
  assign take_alt   = s4_q.alt_try && (BiasSumW'(s4_q.min_cong) > alt_weight);
  assign out_port   = take_alt ? s4_q.alt_port : s4_q.min_port;
  assign out_role   = take_alt ? RoleGlobal : s4_q.min_role;

  // STAGE 4: VC AND TURN
  assign cur_level  = LevelW'(s4_q.in_vc[1:0]) + LevelW'(cfg_i.role == RoleGlobal);

  always_comb begin
    bad_vc    = 1'b0;
    bad_turn  = 1'b0;
    out_level = '0;
    if (Build == BuildClos) begin
      out_vc   = {s4_q.tclass, s4_q.mclass};
      bad_turn = (cfg_i.role == RoleUp) && (out_role == RoleUp);
    end else begin
      case (out_role)
        RoleLocal: begin
          out_level = cur_level[1:0];
          bad_vc    = (cur_level > LevelW'(MaxLocalLevel));
        end
        RoleGlobal: begin
          out_level = cur_level[1:0];
          bad_vc    = (cur_level > LevelW'(MaxGlobalLevel));
        end
        default: begin
          out_level = '0;
        end
      endcase
      out_vc   = {s4_q.mclass, out_level};
      bad_turn = (cfg_i.role == RoleLocal) && (out_role == RoleLocal);
    end
  end

  always_comb begin
    if (s4_q.cause != CauseNone) begin
      cause = s4_q.cause;
    end else if (bad_turn) begin
      cause = CauseBadTurn;
    end else if (bad_vc) begin
      cause = CauseBadVc;
    end else begin
      cause = CauseNone;
    end
  end

  always_comb begin
    rsp_d = '0;
    if (s4_q.valid) begin
      rsp_d.valid = 1'b1;
      rsp_d.in_vc = s4_q.in_vc;
      rsp_d.cause = cause;
      rsp_d.ok    = (cause == CauseNone);
    end
    if (s4_q.valid && (cause == CauseNone)) begin
      rsp_d.out_row = RowW'(out_port >> ColBits);
      rsp_d.out_col = ColW'(out_port & PortW'(NumCols - 1));
      rsp_d.out_vc  = out_vc;
    end
  end

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      s1_q     <= '0;
      s2_q     <= '0;
      s3_q     <= '0;
      s4_q     <= '0;
      rsp_q    <= '0;
      events_q <= '0;
      err_q    <= '0;
    end else begin
      s1_q     <= s1_d;
      s2_q     <= s2_d;
      s3_q     <= s3_d;
      s4_q     <= s4_d;
      rsp_q    <= rsp_d;
      events_q <= events_d;
      err_q    <= err_d;
    end
  end

  assign rsp_o = rsp_q;
  assign events_o = events_q;
  assign err_o = err_q;

  // UNUSED CONFIGURATION
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.port_reset, cfg_i.legal_vcs, cfg_i.dest_limit, cfg_i.ds_reserve,
                        cfg_i.ds_shared, cfg_i.wdog_timeout, cfg_i.open_timeout, cfg_i.leak_timeout,
                        cfg_i.drain_clear};

  // ASSERTIONS
  `OKR_ASSERT(fixed_latency_a, req_i.valid |-> ##RouteLatency rsp_o.valid)
  `OKR_ASSERT(no_extra_rsp_a, rsp_o.valid |-> $past(req_i.valid, RouteLatency))
  `OKR_ASSERT(rsp_vc_a, rsp_o.valid |-> (rsp_o.in_vc == $past(req_i.in_vc, RouteLatency)))
  `OKR_ASSERT(rsp_ok_a, rsp_o.valid |-> (rsp_o.ok == (rsp_o.cause == CauseNone)))
  `OKR_ASSERT(rsp_port_a,
              rsp_o.ok |-> ((32'(rsp_o.out_row) < NumRows) && (32'(rsp_o.out_col) < NumCols)))
  `OKR_ASSERT(ecc_exclusive_a, !(s3_q.corrected && s3_q.uncorrectable))
  `OKR_ASSERT_KNOWN(rsp_valid_known_a, rsp_o.valid)

endmodule
