// Downstream credit state of one output, per VC reserve and a shared pool.
module okr_tx_credit #(
    parameter int unsigned AvailW = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input okr_pkg::link_credit_t tx_credit_i,  // raw
    input logic accept_i,  // session up
    input logic reload_i,  // link-up
    input logic [okr_pkg::NumVcs-1:0] start_grant_i,  // one-hot
    input logic [okr_pkg::NumVcs-1:0][okr_pkg::LenW-1:0] start_len_i,  // length asked per VC
    input logic [7:0] ds_reserve_i,
    input logic [okr_pkg::OccW-1:0] ds_shared_i,
    output logic [okr_pkg::NumVcs-1:0][AvailW-1:0] avail_o,
    output logic [okr_pkg::NumVcs-1:0][AvailW-1:0] reserve_o,  // reserve alone
    output logic [okr_pkg::NumVcs-1:0] taken_o,  // credits of own packets outstanding
    output logic [okr_pkg::NumVcs-1:0] returned_o,
    output logic [okr_pkg::OccW-1:0] credits_used_o,
    output logic excess_o,
    output okr_pkg::err_rec_t err_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  localparam int unsigned OutW = AvailW;
  localparam int unsigned SumW = OutW + VcW;

  // A VC can hold its reserve and the whole shared pool, and the sums add up NumVcs counts.
  localparam int unsigned MaxVcCredits = 2 ** $bits(ds_reserve_i) + 2 ** OccW - 2;

  if (MaxVcCredits >= 2 ** OutW || NumVcs * (2 ** OutW - 1) >= 2 ** SumW) begin : gen_width_check
    $error("okr_tx_credit: AvailW is too narrow for the largest DS_CREDITS");
  end

  // CREDIT INPUT REGISTER
  link_credit_t credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= tx_credit_i;
    end
  end

  // START REGISTER
  // A start is registered first and reaches the outstanding count a cycle later, which
  // keeps the adders off the allocation path. The shared part of every VC's request is
  // worked out beside the start arbiter and picked by the grant.
  logic                        last_valid_q;
  logic [   VcW-1:0]           last_vc_q;
  logic [  OutW-1:0]           last_len_q;
  logic [  OutW-1:0]           last_shared_q;
  logic [NumVcs-1:0][OutW-1:0] reserve_free;
  logic [NumVcs-1:0][OutW-1:0] need_shared;
  logic [   VcW-1:0]           grant_vc;
  logic [  OutW-1:0]           grant_len;
  logic [  OutW-1:0]           grant_shared;

  always_comb begin
    grant_vc     = '0;
    grant_len    = '0;
    grant_shared = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (OutW'(start_len_i[v]) > reserve_free[v]) begin
        need_shared[v] = OutW'(start_len_i[v]) - reserve_free[v];
      end else begin
        need_shared[v] = '0;
      end
      if (start_grant_i[v]) begin
        grant_vc     = VcW'(v);
        grant_len    = OutW'(start_len_i[v]);
        grant_shared = need_shared[v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= 1'b0;
      last_vc_q     <= '0;
      last_len_q    <= '0;
      last_shared_q <= '0;
    end else begin
      last_valid_q  <= |start_grant_i;
      last_vc_q     <= grant_vc;
      last_len_q    <= grant_len;
      last_shared_q <= grant_shared;
    end
  end

  // RETURNS
  // A return is clipped to zero outstanding. It cannot be for the start still in the
  // register, because no flit of that packet has left yet.
  logic [NumVcs-1:0][OutW-1:0] out_q;
  logic [NumVcs-1:0]           ret_hit;
  logic [  OutW-1:0]           ret_out;
  logic [  OutW-1:0]           ret_amount;
  logic                        excess;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      ret_hit[v] = accept_i && credit_q.valid && (credit_q.count != '0) && (credit_q.vc == VcW'(v));
    end
    ret_out = out_q[credit_q.vc];
    if (OutW'(credit_q.count) > ret_out) begin
      ret_amount = ret_out;
      excess     = |ret_hit;
    end else begin
      ret_amount = OutW'(credit_q.count);
      excess     = 1'b0;
    end
  end

  // OUTSTANDING
  // At link-up every credit is held by the downstream until its advertisement pays it
  // back, so each VC is loaded with its reserve and VC 0 also with the shared pool.
  logic [NumVcs-1:0][  OutW:0] out_started;
  logic [NumVcs-1:0][  OutW:0] out_next;
  logic [NumVcs-1:0][OutW-1:0] out_load;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      out_started[v] = {1'b0, out_q[v]};
      if (last_valid_q && (last_vc_q == VcW'(v))) begin
        out_started[v] = out_started[v] + {1'b0, last_len_q};
      end
      out_next[v] = out_started[v];
      if (ret_hit[v]) begin
        out_next[v] = out_started[v] - {1'b0, ret_amount};
      end
      out_load[v] = OutW'(ds_reserve_i);
      if (v == 0) begin
        out_load[v] = OutW'(ds_reserve_i) + OutW'(ds_shared_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (reload_i) begin
      out_q <= out_load;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        out_q[v] <= out_next[v][OutW-1:0];
      end
    end
  end

  // CREDITS TAKEN BY PACKETS
  // The part of the outstanding count that the VC's own packets took in this session. A
  // return pays for it first and for the advertisement after, so credits the downstream
  // still owes never look like a VC waiting on its own flits.
  logic [NumVcs-1:0][OutW-1:0] taken_q;
  logic [NumVcs-1:0][OutW-1:0] taken_started;
  logic [NumVcs-1:0][OutW-1:0] taken_next;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      taken_started[v] = taken_q[v];
      if (last_valid_q && (last_vc_q == VcW'(v))) begin
        taken_started[v] = taken_q[v] + last_len_q;
      end
      taken_next[v] = taken_started[v];
      if (ret_hit[v]) begin
        taken_next[v] = (ret_amount > taken_started[v]) ? '0 : taken_started[v] - ret_amount;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (reload_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_next;
    end
  end

  // AVAILABLE CREDITS
  // The sum over VCs takes its own cycle. avail_q counts every start up to the previous
  // cycle's, that start is taken off below, and a return of the previous cycle only
  // makes the figure conservative.
  logic [NumVcs-1:0][  OutW-1:0] shared_part;
  logic [  SumW-1:0]             shared_used;
  logic [  OutW-1:0]             shared_free;
  logic [NumVcs-1:0][AvailW-1:0] avail_d;
  logic [NumVcs-1:0][AvailW-1:0] avail_q;

  always_comb begin
    shared_used = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (out_started[v][OutW-1:0] > OutW'(ds_reserve_i)) begin
        reserve_free[v] = '0;
        shared_part[v]  = out_started[v][OutW-1:0] - OutW'(ds_reserve_i);
      end else begin
        reserve_free[v] = OutW'(ds_reserve_i) - out_started[v][OutW-1:0];
        shared_part[v]  = '0;
      end
      shared_used = shared_used + SumW'(shared_part[v]);
    end
    if (shared_used < SumW'(ds_shared_i)) begin
      shared_free = OutW'(SumW'(ds_shared_i) - shared_used);
    end else begin
      shared_free = '0;
    end
    for (int v = 0; v < NumVcs; v++) begin
      avail_d[v] = AvailW'(reserve_free[v]) + AvailW'(shared_free);
    end
  end

  logic [NumVcs-1:0][AvailW-1:0] reserve_q;

  // Clear both at link-up. Otherwise the first cycle of the session would see a figure
  // worked out from the previous session's counts rather than from the load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q   <= '0;
      reserve_q <= '0;
    end else if (reload_i) begin
      avail_q   <= '0;
      reserve_q <= '0;
    end else begin
      avail_q   <= avail_d;
      reserve_q <= reserve_free;
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [AvailW-1:0] taken;
      taken = '0;
      if (last_valid_q) begin
        taken = (last_vc_q == VcW'(v)) ? last_len_q : last_shared_q;
      end
      avail_o[v] = (avail_q[v] > taken) ? avail_q[v] - taken : '0;
    end
  end

  // Reserve left to each VC, without the shared pool, on the same timing as avail_o
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [AvailW-1:0] own;
      own = '0;
      if (last_valid_q && (last_vc_q == VcW'(v))) begin
        own = last_len_q;
      end
      reserve_o[v] = (reserve_q[v] > own) ? reserve_q[v] - own : '0;
    end
  end

  // STATUS
  logic [SumW-1:0] used_sum;

  always_comb begin
    used_sum = '0;
    for (int v = 0; v < NumVcs; v++) begin
      used_sum   = used_sum + SumW'(out_q[v]);
      taken_o[v] = (taken_started[v] != '0);
    end
  end

  assign returned_o = ret_hit;
  assign excess_o   = excess;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_o <= '0;
      err_o          <= '0;
    end else begin
      credits_used_o <= (used_sum > SumW'({OccW{1'b1}})) ? '1 : OccW'(used_sum);
      err_o.valid <= excess;
      err_o.cause <= excess ? CauseExcessCredit : CauseNone;
      err_o.detail <= {
        (ret_out > OutW'(8'hFF)) ? 8'hFF : ret_out[7:0], 1'b0, credit_q.vc, credit_q.count
      };
    end
  end

  // ASSERTIONS
  // The pool sizes are static during a session.
  logic [AvailW-1:0] grant_avail;

  always_comb begin
    grant_avail = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (start_grant_i[v]) begin
        grant_avail = avail_o[v];
      end
    end
  end

`ifndef OKR_NO_ASSERT
  logic [NumVcs-1:0][SumW-1:0] load_expect;
  logic [  SumW-1:0]           total_expect;
  logic [  SumW-1:0]           vc_limit;

  always_comb begin
    total_expect = SumW'(ds_shared_i);
    for (int v = 0; v < NumVcs; v++) begin
      load_expect[v] = SumW'(ds_reserve_i) + ((v == 0) ? SumW'(ds_shared_i) : '0);
      total_expect   = total_expect + SumW'(ds_reserve_i);
    end
    vc_limit = SumW'(ds_reserve_i) + SumW'(ds_shared_i);
  end
`endif

  `OKR_ASSERT(shared_limit_a, accept_i |-> shared_used <= SumW'(ds_shared_i))
  `OKR_ASSERT(one_start_a, $onehot0(start_grant_i))
  `OKR_ASSERT(start_fits_a, (|start_grant_i) |-> grant_len <= grant_avail)
  `OKR_ASSERT(start_session_a, (|start_grant_i) |-> accept_i && !reload_i)
  `OKR_ASSERT(reload_idle_a, reload_i |-> !last_valid_q)
  for (genvar v = 0; v < NumVcs; v++) begin : gen_vc_checks
    `OKR_ASSERT(out_range_a, !out_started[v][OutW] && !out_next[v][OutW])
    `OKR_ASSERT(reload_load_a, reload_i |=> SumW'(out_q[v]) == $past(load_expect[v]))
    `OKR_ASSERT(reload_held_a, reload_i |=> avail_o[v] == '0)
    `OKR_ASSERT(taken_in_out_a, taken_q[v] <= out_q[v])
    `OKR_ASSERT(out_limit_a,
                accept_i |-> SumW'(out_q[v]) <= vc_limit && SumW'(out_started[v]) <= vc_limit)
  end

  // The whole downstream buffer is held right after link-up, and never more.
  `OKR_ASSERT(reload_total_a, reload_i |=> used_sum == $past(total_expect))
  `OKR_ASSERT(used_limit_a, accept_i |-> used_sum <= total_expect)

  // CREDIT CONSERVATION
  // Each VC's outstanding count rebuilt from the ports: the load at link-up, plus every start
  // granted since, minus every return clipped at what is outstanding. A start reaches the
  // count two cycles after its grant and a return one cycle after the pins, and a return is
  // clipped before the start still in the register is added, because no flit of that
  // packet can have left.
`ifndef OKR_NO_ASSERT
  logic         [NumVcs-1:0][SumW-1:0] cons_out_q;
  logic         [NumVcs-1:0][SumW-1:0] cons_out_d;
  logic         [NumVcs-1:0][OutW-1:0] cons_start_q;
  link_credit_t                        cons_credit_q;
  logic                                cons_excess;

  always_comb begin
    cons_excess = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      logic [SumW-1:0] returned;
      returned = '0;
      if (accept_i && cons_credit_q.valid && cons_credit_q.count != '0 &&
          cons_credit_q.vc == VcW'(v)) begin
        if (SumW'(cons_credit_q.count) > cons_out_q[v]) begin
          returned    = cons_out_q[v];
          cons_excess = 1'b1;
        end else begin
          returned = SumW'(cons_credit_q.count);
        end
      end
      cons_out_d[v] = cons_out_q[v] + SumW'(cons_start_q[v]) - returned;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_out_q    <= '0;
      cons_start_q  <= '0;
      cons_credit_q <= '0;
    end else begin
      cons_credit_q <= tx_credit_i;
      for (int v = 0; v < NumVcs; v++) begin
        cons_start_q[v] <= start_grant_i[v] ? OutW'(start_len_i[v]) : '0;
      end
      cons_out_q <= reload_i ? load_expect : cons_out_d;
    end
  end
`endif

  `OKR_ASSERT(excess_clipped_a, excess_o == cons_excess)
  for (genvar v = 0; v < NumVcs; v++) begin : gen_conservation
    `OKR_ASSERT(out_conserved_a, SumW'(out_q[v]) == cons_out_q[v])
  end

endmodule
