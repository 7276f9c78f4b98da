// Route tables of one port with their CSR access and the bank busy flag.
module okr_route_store #(
    parameter int unsigned NumStages = 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  okr_pkg::glob_cfg_t                          gcfg_i,
    // Lookup side, active bank
    input  logic                                        lookup_i,
    input  okr_pkg::table_e                             lookup_table_i,
    input  logic                                        lookup_bank_i,
    input  logic               [okr_pkg::TableIdxW-1:0] lookup_index_i,
    output logic               [    okr_pkg::CodeW-1:0] lookup_code_o,   // the cycle after lookup_i
    input  logic               [         NumStages-1:0] flight_valid_i,  // lookups in flight
    input  logic               [         NumStages-1:0] flight_bank_i,   // bank each one sampled
    // CSR side, shadow bank
    input  okr_pkg::table_wr_t                          tbl_wr_i,
    input  okr_pkg::table_rd_t                          tbl_rd_i,
    output logic                                        tbl_rd_valid_o,
    output logic               [    okr_pkg::CodeW-1:0] tbl_rd_data_o,
    output logic                                        busy_o
);

  `include "okr_assert.svh"

  import okr_pkg::*;

  localparam int unsigned TermIdxW = $clog2(TermEntries);
  localparam int unsigned SwitchIdxW = $clog2(SwitchEntries);
  localparam int unsigned GroupIdxW = $clog2(GroupEntries);

  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic                 bank;
    table_e               table_sel;
    logic [TableIdxW-1:0] index;
    logic [CodeW-1:0]     code;
  } access_t;

  access_t access_d, access_q;

  // TABLES
  logic lookup_group;
  logic lookup_switch;
  logic lookup_term;
  table_e lookup_table_q;
  logic [CodeW-1:0] group_code;
  logic [CodeW-1:0] switch_code;
  logic [CodeW-1:0] term_code;
  logic [CodeW-1:0] group_access_code;
  logic [CodeW-1:0] switch_access_code;
  logic [CodeW-1:0] term_access_code;
  logic [CodeW-1:0] write_code;

  assign lookup_group  = lookup_i && (lookup_table_i == TableGroup);
  assign lookup_switch = lookup_i && (lookup_table_i == TableSwitch);
  assign lookup_term   = lookup_i && (lookup_table_i == TableTerm);

  okr_route_table #(
      .Depth(GroupEntries)
  ) u_group (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_i      (lookup_group),
      .lookup_bank_i (lookup_bank_i),
      .lookup_index_i(lookup_index_i[GroupIdxW-1:0]),
      .lookup_code_o (group_code),
      .access_i      (access_q.valid && (access_q.table_sel == TableGroup)),
      .access_write_i(access_q.write),
      .access_bank_i (access_q.bank),
      .access_index_i(access_q.index[GroupIdxW-1:0]),
      .access_code_i (access_q.code),
      .access_code_o (group_access_code)
  );

  okr_route_table #(
      .Depth(SwitchEntries)
  ) u_switch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_i      (lookup_switch),
      .lookup_bank_i (lookup_bank_i),
      .lookup_index_i(lookup_index_i[SwitchIdxW-1:0]),
      .lookup_code_o (switch_code),
      .access_i      (access_q.valid && (access_q.table_sel == TableSwitch)),
      .access_write_i(access_q.write),
      .access_bank_i (access_q.bank),
      .access_index_i(access_q.index[SwitchIdxW-1:0]),
      .access_code_i (access_q.code),
      .access_code_o (switch_access_code)
  );

  okr_route_table #(
      .Depth(TermEntries)
  ) u_term (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_i      (lookup_term),
      .lookup_bank_i (lookup_bank_i),
      .lookup_index_i(lookup_index_i[TermIdxW-1:0]),
      .lookup_code_o (term_code),
      .access_i      (access_q.valid && (access_q.table_sel == TableTerm)),
      .access_write_i(access_q.write),
      .access_bank_i (access_q.bank),
      .access_index_i(access_q.index[TermIdxW-1:0]),
      .access_code_i (access_q.code),
      .access_code_o (term_access_code)
  );

  // LOOKUP RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_table_q <= TableGroup;
    end else begin
      lookup_table_q <= lookup_table_i;
    end
  end

  always_comb begin
    case (lookup_table_q)
      TableSwitch: lookup_code_o = switch_code;
      TableTerm:   lookup_code_o = term_code;
      default:     lookup_code_o = group_code;
    endcase
  end

  // CSR ACCESS
  // The shadow bank is sampled with the request, and the RAM is reached a cycle later,
  // in step with the lookup pipeline, so a lookup and an access never share a bank.
  logic   rd_valid_q;
  table_e rd_table_q;

  okr_secded_enc u_enc (
      .data_i(tbl_wr_i.data),
      .code_o(write_code)
  );

  // The injection mask is applied after encoding, so software can plant any error pattern.
  always_comb begin
    access_d = '0;
    access_d.bank = !gcfg_i.table_bank;
    if (tbl_wr_i.valid) begin
      access_d.valid     = 1'b1;
      access_d.write     = 1'b1;
      access_d.table_sel = tbl_wr_i.table_sel;
      access_d.index     = tbl_wr_i.index;
      access_d.code      = write_code ^ gcfg_i.inject_mask;
    end else if (tbl_rd_i.valid) begin
      access_d.valid     = 1'b1;
      access_d.table_sel = tbl_rd_i.table_sel;
      access_d.index     = tbl_rd_i.index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q   <= '0;
      rd_valid_q <= 1'b0;
      rd_table_q <= TableGroup;
    end else begin
      access_q   <= access_d;
      rd_valid_q <= access_q.valid && !access_q.write;
      if (access_q.valid && !access_q.write) begin
        rd_table_q <= access_q.table_sel;
      end
    end
  end

  assign tbl_rd_valid_o = rd_valid_q;

  always_comb begin
    case (rd_table_q)
      TableGroup:  tbl_rd_data_o = group_access_code;
      TableSwitch: tbl_rd_data_o = switch_access_code;
      TableTerm:   tbl_rd_data_o = term_access_code;
      default:     tbl_rd_data_o = '0;
    endcase
  end

  // BANK BUSY
  // Registered, so that the bank select from the configuration tree does not run straight
  // through to the port.
  logic busy_d;
  logic busy_q;

  always_comb begin
    busy_d = 1'b0;
    for (int s = 0; s < NumStages; s++) begin
      busy_d |= flight_valid_i[s] && (flight_bank_i[s] != gcfg_i.table_bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign busy_o = busy_q;

  // UNUSED CONFIGURATION
  logic unused_cfg;

  assign unused_cfg = ^{gcfg_i.adaptive_en, gcfg_i.term_bits, gcfg_i.switch_bits, gcfg_i.my_group,
                        gcfg_i.my_switch, gcfg_i.clos_level, gcfg_i.cong_thresh, gcfg_i.df_bias,
                        gcfg_i.clos_weight, gcfg_i.roles};

  // ASSERTIONS
  `OKR_ASSERT(one_table_a, $onehot0({lookup_group, lookup_switch, lookup_term}))
  `OKR_ASSERT(one_access_a, !(tbl_wr_i.valid && tbl_rd_i.valid))
  `OKR_ASSERT(no_write_busy_a, tbl_wr_i.valid |-> !busy_d && !busy_q)
  `OKR_ASSERT_KNOWN(busy_known_a, busy_o)

endmodule
