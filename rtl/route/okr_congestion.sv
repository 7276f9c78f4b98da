// Congestion level of one output and its share of the array-wide level broadcast.
module okr_congestion #(
    parameter int unsigned NumRows = 8,
    parameter int unsigned NumCols = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input okr_pkg::glob_cfg_t gcfg_i,
    input logic [okr_pkg::OccW-1:0] credits_used_i,
    input logic [9:0] col_occupancy_i,
    output logic [okr_pkg::CongW-1:0] level_o,
    input logic [okr_pkg::MaxRows-1:0][okr_pkg::CongW-1:0] col_levels_i,
    output logic [okr_pkg::MaxRows-1:0][okr_pkg::CongW-1:0] col_vec_o,
    input logic [okr_pkg::MaxCols-1:0][okr_pkg::MaxRows-1:0][okr_pkg::CongW-1:0] row_vecs_i,
    output logic [okr_pkg::MaxPorts-1:0][okr_pkg::CongW-1:0] levels_o
);

  import okr_pkg::*;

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

  localparam int unsigned LoadW = 11;

  logic [LoadW-1:0] load;
  logic [NumCongThresh-1:0] above;
  logic [CongW-1:0] level_d;
  logic [CongW-1:0] level_q;
  logic [MaxRows-1:0][CongW-1:0] col_vec_d;
  logic [MaxRows-1:0][CongW-1:0] col_vec_q;
  logic [MaxPorts-1:0][CongW-1:0] levels_d;
  logic [MaxPorts-1:0][CongW-1:0] levels_q;

  logic unused_cfg;

  assign unused_cfg = ^{gcfg_i.table_bank, gcfg_i.adaptive_en, gcfg_i.term_bits, gcfg_i.switch_bits,
                        gcfg_i.my_group, gcfg_i.my_switch, gcfg_i.clos_level, gcfg_i.df_bias,
                        gcfg_i.clos_weight, gcfg_i.inject_mask, gcfg_i.roles};

  // LOCAL LEVEL
  assign load = LoadW'(credits_used_i) + LoadW'(col_occupancy_i);

  always_comb begin
    level_d = '0;
    for (int t = 0; t < NumCongThresh; t++) begin
      above[t] = (load > LoadW'(gcfg_i.cong_thresh[t]));
      level_d  = level_d + CongW'(above[t]);
    end
  end

  // GATHER AND BROADCAST
  // Rows and columns outside the array read as idle.
  always_comb begin
    col_vec_d = '0;
    for (int r = 0; r < NumRows; r++) begin
      col_vec_d[r] = col_levels_i[r];
    end
  end

  always_comb begin
    levels_d = '0;
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < NumCols; c++) begin
        levels_d[r*MaxCols+c] = row_vecs_i[c][r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      level_q   <= '0;
      col_vec_q <= '0;
      levels_q  <= '0;
    end else begin
      level_q   <= level_d;
      col_vec_q <= col_vec_d;
      levels_q  <= levels_d;
    end
  end

  assign level_o   = level_q;
  assign col_vec_o = col_vec_q;
  assign levels_o  = levels_q;

endmodule
