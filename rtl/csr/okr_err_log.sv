// Error log FIFO fed round robin from the pending record of every tile.
module okr_err_log #(
    parameter int unsigned NumPorts = 64,
    parameter int unsigned Depth = 16,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  okr_pkg::log_rec_t   [         NumPorts-1:0] log_i,
    output logic                [         NumPorts-1:0] log_pop_o,
    input  okr_pkg::tile_lost_t [         NumPorts-1:0] log_lost_i,
    input  logic                                        read_pop_i,
    output okr_pkg::log_rec_t                           head_o,
    output logic                [           CountW-1:0] count_o,
    input  logic                                        lost_clear_i,
    output logic                [okr_pkg::CounterW-1:0] lost_o,
    output logic                                        lost_event_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned GroupPorts = (NumPorts < 8) ? NumPorts : 8;
  localparam int unsigned NumGroups = NumPorts / GroupPorts;
  localparam int unsigned GroupSumW = TileLostW + $clog2(GroupPorts + 1);
  localparam int unsigned LostIncW = GroupSumW + $clog2(NumGroups + 1) + 1;

  // The pointers wrap by overflow.
  if ((Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("okr_err_log: Depth must be a power of two");
  end

  if (NumPorts % GroupPorts != 0) begin : g_group_check
    $error("okr_err_log: NumPorts must be a multiple of the group size");
  end

  typedef struct packed {
    logic [PortW-1:0]   port;
    cause_e             cause;
    logic [DetailW-1:0] detail;
  } entry_t;

  // TILE ARBITRATION
  // A port stays masked for two cycles after its grant, because it can still show the record
  // just taken: one cycle for the pop to reach the tile, and one for a register that the top
  // may place on the record on its way back.
  logic   [NumPorts-1:0] log_valid;
  logic   [NumPorts-1:0] log_request;
  logic   [NumPorts-1:0] grant;
  logic                  grant_valid;
  logic   [NumPorts-1:0] pop_q;
  logic   [NumPorts-1:0] popped_q;
  entry_t                selected;
  logic                  rec_valid_q;
  entry_t                rec_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      log_valid[p] = log_i[p].valid;
    end
  end

  assign log_request = log_valid & ~pop_q & ~popped_q;

  okr_rr_arb #(
      .N(NumPorts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (log_request),
      .advance_i(1'b1),
      .grant_o  (grant),
      .valid_o  (grant_valid)
  );

  always_comb begin
    selected = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (grant[p]) begin
        selected.port   = log_i[p].port;
        selected.cause  = log_i[p].cause;
        selected.detail = log_i[p].detail;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q       <= '0;
      popped_q    <= '0;
      rec_valid_q <= 1'b0;
      rec_q       <= '0;
    end else begin
      pop_q       <= grant;
      popped_q    <= pop_q;
      rec_valid_q <= grant_valid;
      rec_q       <= selected;
    end
  end

  assign log_pop_o = pop_q;

  // RECORD FIFO
  // A record that meets a full FIFO is dropped and counted, unless a read pops in the same
  // cycle.
  entry_t              entries_q[Depth];
  logic   [  PtrW-1:0] wr_ptr_q;
  logic   [  PtrW-1:0] rd_ptr_q;
  logic   [CountW-1:0] count_q;
  logic                full;
  logic                empty;
  logic                push;
  logic                pop;
  logic                dropped;

  assign full    = (count_q == CountW'(Depth));
  assign empty   = (count_q == '0);
  assign pop     = read_pop_i && !empty;
  assign push    = rec_valid_q && (!full || pop);
  assign dropped = rec_valid_q && !push;

  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[wr_ptr_q] <= rec_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_comb begin
    head_o       = '0;
    head_o.valid = !empty;
    if (!empty) begin
      head_o.port   = entries_q[rd_ptr_q].port;
      head_o.cause  = entries_q[rd_ptr_q].cause;
      head_o.detail = entries_q[rd_ptr_q].detail;
    end
  end

  assign count_o = count_q;

  // LOST RECORDS
  // The tiles' lost counts are summed in two registered steps, groups of eight ports and then
  // the groups, so that the saturating add has its cycle to itself. A clear keeps the losses
  // arriving in its cycle, because dropping them would break the record balance.
  logic [NumGroups-1:0][GroupSumW-1:0] group_sum;
  logic [NumGroups-1:0][GroupSumW-1:0] group_sum_q;
  logic                                dropped_q;
  logic [ LostIncW-1:0]                lost_inc;
  logic [ LostIncW-1:0]                lost_inc_q;
  logic [ CounterW-1:0]                lost_q;
  logic [   CounterW:0]                lost_sum;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_sum[g] = '0;
      for (int p = 0; p < GroupPorts; p++) begin
        group_sum[g] = group_sum[g] + GroupSumW'(log_lost_i[g*GroupPorts+p]);
      end
    end
  end

  always_comb begin
    lost_inc = LostIncW'(dropped_q);
    for (int g = 0; g < NumGroups; g++) begin
      lost_inc = lost_inc + LostIncW'(group_sum_q[g]);
    end
  end

  assign lost_sum = {1'b0, lost_q} + (CounterW + 1)'(lost_inc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q <= '0;
      dropped_q   <= 1'b0;
      lost_inc_q  <= '0;
      lost_q      <= '0;
    end else begin
      group_sum_q <= group_sum;
      dropped_q   <= dropped;
      lost_inc_q  <= lost_inc;
      if (lost_clear_i) begin
        lost_q <= CounterW'(lost_inc_q);
      end else if (lost_sum[CounterW]) begin
        lost_q <= '1;
      end else begin
        lost_q <= lost_sum[CounterW-1:0];
      end
    end
  end

  assign lost_o       = lost_q;
  assign lost_event_o = (lost_inc_q != '0);

  // ASSERTIONS
  `OKR_ASSERT(pop_onehot_a, $onehot0(log_pop_o))
  `OKR_ASSERT(pop_of_valid_a, (log_pop_o & ~log_valid) == '0)
  `OKR_ASSERT(fifo_no_overflow_a, push |-> (!full || pop))
  `OKR_ASSERT(fifo_no_underflow_a, pop |-> !empty)
  `OKR_ASSERT(fifo_count_range_a, count_q <= CountW'(Depth))
  `OKR_ASSERT(drop_only_when_full_a, dropped |-> full && !pop)
  `OKR_ASSERT(lost_never_falls_a, !$past(lost_clear_i) |-> lost_q >= $past(lost_q))
  `OKR_ASSERT_KNOWN(pop_known_a, log_pop_o)

endmodule
