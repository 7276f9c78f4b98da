// Formal harness: exclusive ownership of the slots of one input buffer at a reduced size.
module okr_inbuf_fv
  import okr_pkg::*;
#(
    parameter int unsigned Slots = 16,
    localparam int unsigned BankSize = Slots / IbufBanks,
    localparam int unsigned BankSizeW = $clog2(BankSize),
    localparam int unsigned BankCountW = $clog2(BankSize + 1)
) (
    input logic                              clk_i,
    input ibuf_wr_t                          wr_i,
    input ibuf_rel_t                         rel_i,
    input ibuf_disc_t                        disc_i,
    input logic                              session_start_i,
    input vc_credit_t          [MaxCols-1:0] row_credit_i,
    input port_cfg_t                         cfg_i,
    input logic                [  TimeW-1:0] now_i
);

  localparam int unsigned NumCols = 2;

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  // Every input is left free: the ownership bitmap and the free lists must stay exact
  // whatever the ingress and the scheduler ask for, because a free of a slot that is not
  // owned is dropped.
  vc_credit_t   [     1:0] free;
  logic         [     1:0] free_residue;
  logic         [OccW-1:0] residue_count;
  logic                    empty;
  logic         [OccW-1:0] occupancy;
  logic         [OccW-1:0] free_count;
  int_flit_t               row;
  port_events_t            events;
  err_rec_t                err;

  okr_inbuf #(
      .NumCols(NumCols),
      .Slots  (Slots)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (wr_i),
      .rel_i          (rel_i),
      .disc_i         (disc_i),
      .session_start_i(session_start_i),
      .free_o         (free),
      .free_residue_o (free_residue),
      .residue_count_o(residue_count),
      .empty_o        (empty),
      .occupancy_o    (occupancy),
      .free_count_o   (free_count),
      .row_o          (row),
      .row_credit_i   (row_credit_i),
      .cfg_i          (cfg_i),
      .now_i          (now_i),
      .events_o       (events),
      .err_o          (err)
  );

  // FREE LISTS
  // In every bank the live part of the list holds distinct slots that nobody owns, and its
  // write pointer sits at the read pointer plus the count.
  logic [IbufBanks-1:0] live_unowned;
  logic [IbufBanks-1:0] live_distinct;
  logic [IbufBanks-1:0] pointers_ok;
  logic [IbufBanks-1:0][BankCountW-1:0] bank_count;

  for (genvar b = 0; b < IbufBanks; b++) begin : gen_bank
    logic [BankSizeW-1:0] idx[BankSize];
    logic [BankSizeW-1:0] rd_ptr;
    logic [BankSizeW-1:0] wr_ptr;
    logic [BankSize-1:0] live;

    assign rd_ptr = u_dut.gen_free_list[b].u_free_list.rd_ptr_q;
    assign wr_ptr = u_dut.gen_free_list[b].u_free_list.wr_ptr_q;
    assign bank_count[b] = u_dut.gen_free_list[b].u_free_list.count_q;
    for (genvar p = 0; p < BankSize; p++) begin : gen_entry
      assign idx[p] = u_dut.gen_free_list[b].u_free_list.idx_q[p];
    end

    always_comb begin
      live_unowned[b]  = 1'b1;
      live_distinct[b] = 1'b1;
      for (int p = 0; p < BankSize; p++) begin
        live[p] = 32'(BankSizeW'(BankSizeW'(p) - rd_ptr)) < 32'(bank_count[b]);
      end
      for (int p = 0; p < BankSize; p++) begin
        if (live[p] && u_dut.owned_q[b*BankSize+int'(idx[p])]) begin
          live_unowned[b] = 1'b0;
        end
        for (int q = p + 1; q < BankSize; q++) begin
          if (live[p] && live[q] && idx[p] == idx[q]) begin
            live_distinct[b] = 1'b0;
          end
        end
      end
      pointers_ok[b] = wr_ptr == BankSizeW'(rd_ptr + BankSizeW'(bank_count[b]))
          && 32'(bank_count[b]) <= BankSize;
    end
  end

  // PROPERTIES
  // No slot is allocated while owned, free and owned slots always add up to the buffer,
  // the occupancy counts the owned slots, and the residue is owned and counted.
  logic [31:0] free_sum;

  always_comb begin
    free_sum = '0;
    for (int b = 0; b < IbufBanks; b++) begin
      free_sum = free_sum + 32'(bank_count[b]);
    end
  end

  live_unowned_p: assert property (@(posedge clk_i) !rst_ni || live_unowned == '1);
  live_distinct_p: assert property (@(posedge clk_i) !rst_ni || live_distinct == '1);
  pointers_p: assert property (@(posedge clk_i) !rst_ni || pointers_ok == '1);
  alloc_unowned_p:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.alloc
                   || !u_dut.owned_q[u_dut.wr_slot[$clog2(Slots)-1:0]]);
  no_double_alloc_p: assert property (@(posedge clk_i) !rst_ni || !u_dut.double_alloc);
  free_owned_sum_p:
  assert property (@(posedge clk_i) !rst_ni || free_sum + $countones(u_dut.owned_q) == Slots);
  free_count_p: assert property (@(posedge clk_i) !rst_ni || 32'(free_count) == free_sum);
  occupancy_p:
  assert property (@(posedge clk_i) !rst_ni || 32'(occupancy) == $countones(u_dut.owned_q));
  residue_owned_p:
  assert property (@(posedge clk_i) !rst_ni || (u_dut.residue_q & ~u_dut.owned_q) == '0);
  residue_count_p:
  assert property (@(posedge clk_i) !rst_ni
                   || 32'(residue_count) == $countones(u_dut.residue_q));

endmodule
