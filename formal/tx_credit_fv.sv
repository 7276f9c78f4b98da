// Formal harness: downstream credit conservation of one output.
module okr_tx_credit_fv
  import okr_pkg::*;
#(
    parameter int unsigned Reserve = 2,
    parameter int unsigned Shared = 3
) (
    input logic                         clk_i,
    input logic                         link_up_i,
    input link_credit_t                 tx_credit_i,
    input logic        [3:0]            paid_i,  // owed credits in the return
    input logic                         residue_free_i,  // a residue slot is freed
    input logic        [NumVcs-1:0]           start_grant_i,
    input logic        [NumVcs-1:0][LenW-1:0] start_len_i,
    input logic                         send_i,
    input logic        [   VcW-1:0]     send_vc_i
);

  localparam int unsigned AvailW = 10;
  localparam int unsigned CountW = 12;

  // The pool sizes are fixed per task. With them symbolic the pool and conservation tasks
  // did not finish, and only the VC task, which has no pool invariant, takes them free.
  logic [7:0] ds_reserve_i;
  logic [OccW-1:0] ds_shared_i;

`ifdef FV_ANY_POOL
  // Free sizes, held for the whole run. The registers have no reset or initial value, so
  // the solver picks them. An anyconst attribute is not kept by the slang front end.
  logic [7:0] any_reserve_q;
  logic [OccW-1:0] any_shared_q;

  always_ff @(posedge clk_i) begin
    any_reserve_q <= any_reserve_q;
    any_shared_q  <= any_shared_q;
  end

  assign ds_reserve_i = any_reserve_q;
  assign ds_shared_i = any_shared_q;
`else
  assign ds_reserve_i = 8'(Reserve);
  assign ds_shared_i = OccW'(Shared);
`endif

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // LINK SESSION
  // Mirrors the output port: credits reload in the first cycle the link is seen up, and
  // the session accepts starts and returns from the next cycle.
  logic link_up_q;
  logic session_q;
  logic accept;
  logic reload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
      session_q <= 1'b0;
    end else begin
      link_up_q <= link_up_i;
      session_q <= link_up_q;
    end
  end

  assign accept = link_up_q && session_q;
  assign reload = link_up_q && !session_q;

  // DESIGN
  logic [NumVcs-1:0][AvailW-1:0] avail;
  logic [NumVcs-1:0][AvailW-1:0] reserve;
  logic [NumVcs-1:0]             taken;
  logic [NumVcs-1:0]             returned;
  logic [  OccW-1:0]             credits_used;
  logic                          excess;
  err_rec_t                      err;

  okr_tx_credit #(
      .AvailW(AvailW)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tx_credit_i   (tx_credit_i),
      .accept_i      (accept),
      .reload_i      (reload),
      .start_grant_i (start_grant_i),
      .start_len_i   (start_len_i),
      .ds_reserve_i  (ds_reserve_i),
      .ds_shared_i   (ds_shared_i),
      .avail_o       (avail),
      .reserve_o     (reserve),
      .taken_o       (taken),
      .returned_o    (returned),
      .credits_used_o(credits_used),
      .excess_o      (excess),
      .err_o         (err)
  );

  // SENDER AND DOWNSTREAM MODEL
  // Per VC: flits reserved by a start and not yet sent, flits of the session held
  // downstream, credits the downstream still owes from its advertisement, and credits on
  // their way back through the credit input register. The residue counts the downstream
  // slots held by earlier sessions. Each session starts with the whole pool owed.
  logic [NumVcs-1:0][CountW-1:0] unsent_q;
  logic [NumVcs-1:0][CountW-1:0] held_q;
  logic [NumVcs-1:0][CountW-1:0] owed_q;
  logic [NumVcs-1:0][CountW-1:0] returning_q;
  logic [CountW-1:0]             residue_q;
  logic [   LenW-1:0]            grant_len;
  logic [   VcW-1:0]             grant_vc;
  logic [CountW-1:0]             pool_total;

  assign pool_total = CountW'(NumVcs * Reserve + Shared);

  always_comb begin
    grant_len = '0;
    grant_vc  = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (start_grant_i[v]) begin
        grant_len = start_len_i[v];
        grant_vc  = VcW'(v);
      end
    end
  end

  logic [NumVcs-1:0][CountW-1:0] unsent_d;
  logic [NumVcs-1:0][CountW-1:0] held_d;
  logic [NumVcs-1:0][CountW-1:0] owed_d;
  logic [NumVcs-1:0][CountW-1:0] returning_d;
  logic [CountW-1:0]             residue_d;
  logic [CountW+3:0]             held_sum;
  logic [CountW+3:0]             owed_sum_d;
  logic [CountW+3:0]             owed_sum;

  always_comb begin
    held_sum = '0;
    owed_sum = '0;
    for (int v = 0; v < NumVcs; v++) begin
      held_sum = held_sum + (CountW + 4)'(held_q[v]);
      owed_sum = owed_sum + (CountW + 4)'(owed_q[v]);
    end
    residue_d = residue_q - CountW'(residue_free_i);
    if (reload) begin
      residue_d = residue_d + CountW'(held_sum);
    end
    owed_sum_d = '0;
    for (int v = 0; v < NumVcs; v++) begin
      unsent_d[v]    = unsent_q[v];
      held_d[v]      = held_q[v];
      owed_d[v]      = owed_q[v];
      returning_d[v] = '0;
      if (reload) begin
        unsent_d[v] = '0;
        held_d[v]   = '0;
        owed_d[v]   = CountW'(Reserve) + ((v == 0) ? CountW'(Shared) : '0);
      end
      if (start_grant_i[v]) begin
        unsent_d[v] = unsent_d[v] + CountW'(start_len_i[v]);
      end
      if (send_i && send_vc_i == VcW'(v)) begin
        unsent_d[v] = unsent_d[v] - 1'b1;
        held_d[v]   = held_d[v] + 1'b1;
      end
      if (tx_credit_i.valid && tx_credit_i.vc == VcW'(v)) begin
        owed_d[v]      = owed_d[v] - CountW'(paid_i);
        held_d[v]      = held_d[v] - CountW'(tx_credit_i.count - paid_i);
        returning_d[v] = CountW'(tx_credit_i.count);
      end
      owed_sum_d = owed_sum_d + (CountW + 4)'(owed_d[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q    <= '0;
      held_q      <= '0;
      owed_q      <= '0;
      returning_q <= '0;
      residue_q   <= '0;
    end else begin
      unsent_q    <= unsent_d;
      held_q      <= held_d;
      owed_q      <= owed_d;
      returning_q <= returning_d;
      residue_q   <= residue_d;
    end
  end

  // ASSUMPTIONS
  // Starts come one at a time, in session, for 1 to 9 flits that fit the available credits,
  // as the output VC allocator guarantees. A flit leaves only from a started packet, one per
  // cycle.
  one_start_m: assume property (@(posedge clk_i) (start_grant_i & (start_grant_i - 1'b1)) == '0);
  start_session_m:
  assume property (@(posedge clk_i) start_grant_i == '0 || (rst_ni && accept && !reload));
  start_len_m:
  assume property (@(posedge clk_i) start_grant_i == '0
                   || (grant_len != '0 && 32'(grant_len) <= MaxPktFlits
                       && AvailW'(grant_len) <= avail[grant_vc]));
  send_started_m:
  assume property (@(posedge clk_i) !send_i || (rst_ni && accept && unsent_q[send_vc_i] != '0));

  // The downstream is honest. It returns 1 to 15 credits in session, each for a flit it
  // held or for a credit it owes, and it pays owed credits only while more are owed than
  // its residue holds. A return in the last cycle of a session is lost, as at the pins.
  residue_free_m: assume property (@(posedge clk_i) !residue_free_i || residue_q != '0);
`ifndef FV_POOL
  honest_return_m:
  assume property (@(posedge clk_i) !tx_credit_i.valid
                   || (rst_ni && accept && tx_credit_i.count != '0
                       && paid_i <= tx_credit_i.count
                       && CountW'(paid_i) <= owed_q[tx_credit_i.vc]
                       && CountW'(tx_credit_i.count - paid_i) <= held_q[tx_credit_i.vc]));
  residue_paid_m:
  assume property (@(posedge clk_i) !rst_ni || reload || owed_sum_d >= (CountW + 4)'(residue_d));
`endif

  // PROPERTIES
  // Sent minus returned is the outstanding count of every VC, counting flits reserved by a
  // start and not sent yet and credits still owed from the advertisement. In the
  // downstream's view (owed plus held per VC) the shared pool is never overdrawn, its buffer
  // with the residue never overflows, and an honest downstream never sees a credit clipped.
  logic [NumVcs-1:0] conserved;
  logic [CountW+3:0] ds_shared_used;
  logic [CountW-1:0] ds_count;

  always_comb begin
    ds_shared_used = '0;
    for (int v = 0; v < NumVcs; v++) begin
      conserved[v] = CountW'(u_dut.out_started[v])
          == unsent_q[v] + held_q[v] + owed_q[v] + returning_q[v];
      ds_count = held_q[v] + owed_q[v];
      if (ds_count > CountW'(ds_reserve_i)) begin
        ds_shared_used = ds_shared_used + (CountW + 4)'(ds_count - CountW'(ds_reserve_i));
      end
    end
  end

  // The pool task needs no model, so it proves the unit's own pool bound with any credit
  // input. The conservation task takes that bound as proved.
  // Helpers on the unit's own registers for both tasks.
  logic [NumVcs-1:0] no_carry;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      no_carry[v] = !u_dut.out_started[v][AvailW];
    end
  end

  logic start_length_ok;
  logic no_carry_ok;

  assign start_length_ok = !rst_ni || !u_dut.last_valid_q
      || (u_dut.last_len_q != '0 && u_dut.last_len_q <= AvailW'(MaxPktFlits)
          && u_dut.last_shared_q <= u_dut.last_len_q);
  assign no_carry_ok = !rst_ni || no_carry == '1;

`ifndef FV_POOL
  start_length_h: assert property (@(posedge clk_i) start_length_ok);
  no_carry_h: assert property (@(posedge clk_i) no_carry_ok);
`endif

  // The reserve left to a VC never exceeds what it has, so a start within the reserve fits.
  logic [NumVcs-1:0] reserve_in_avail;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      reserve_in_avail[v] = u_dut.reserve_o[v] <= avail[v];
    end
  end

`ifdef FV_POOL
  // SUMS OVER THE VCS
  // The pool bound needs the shared use of the next cycle to exceed this cycle's by at most
  // the shared part of the start, and each VC's shared part to be within the shared use.
  // Stated on the whole sums neither finished at the reset pool sizes, so the sums module
  // builds them as chains of partial sums, and its own task proves the chains for any
  // inputs. The VC task proves what the chains need of one VC at a time, for any pool
  // size, and ties the chains to the unit's sums.
  localparam int unsigned PoolSumW = AvailW + VcW + 2;

  logic [NumVcs-1:0][  AvailW:0] next_started;
  logic [NumVcs-1:0][AvailW-1:0] next_shared;
  logic [NumVcs-1:0][AvailW-1:0] shared_part;
  logic [  AvailW-1:0]           grant_shared;
  logic                          started_carry;
  logic [NumVcs-1:0]             vc_ok;
  logic                          sums_ok;
  logic [PoolSumW-1:0]           shared_sum;
  logic [PoolSumW-1:0]           next_sum;

  // Taken into local signals, because the hierarchical names do not reach a port here.
  always_comb begin
    shared_part = u_dut.shared_part;
    grant_shared = u_dut.grant_shared;
    started_carry = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      next_started[v] = {1'b0, u_dut.out_next[v][AvailW-1:0]};
      if (start_grant_i[v]) begin
        next_started[v] = next_started[v] + {1'b0, AvailW'(start_len_i[v])};
      end
      if (next_started[v][AvailW-1:0] > AvailW'(ds_reserve_i)) begin
        next_shared[v] = next_started[v][AvailW-1:0] - AvailW'(ds_reserve_i);
      end else begin
        next_shared[v] = '0;
      end
      started_carry |= next_started[v][AvailW] || u_dut.out_started[v][AvailW];
    end
  end

  okr_tx_pool_sums_fv #(
      .AvailW(AvailW)
  ) u_sums (
      .clk_i         (clk_i),
      .shared_part_i (shared_part),
      .next_shared_i (next_shared),
      .start_grant_i (start_grant_i),
      .grant_shared_i(grant_shared),
      .vc_ok_o       (vc_ok),
      .sums_ok_o     (sums_ok),
      .shared_sum_o  (shared_sum),
      .next_sum_o    (next_sum)
  );

  // The next sum is the shared use of the next cycle unless the link reloads or a count
  // carries.
  logic                next_valid_q;
  logic [PoolSumW-1:0] next_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_sum_q   <= '0;
    end else begin
      next_valid_q <= !reload && !started_carry;
      next_sum_q   <= next_sum;
    end
  end

  logic sums_tied;

  assign sums_tied = vc_ok == '1 && shared_sum == PoolSumW'(u_dut.shared_used)
      && (!next_valid_q || shared_sum == next_sum_q);

`ifdef FV_TX_VC
  vc_step_p: assert property (@(posedge clk_i) !rst_ni || reload || started_carry || sums_tied);
`else
  // Proved by the VC task, and by the sums task for any inputs.
  vc_step_m: assume property (@(posedge clk_i) !rst_ni || reload || started_carry || sums_tied);
  sums_m: assume property (@(posedge clk_i) sums_ok);

  // The available figure never exceeds what the present counts give, both figures of a VC
  // differ by the same shared part, a start in the register takes no more of the pool than
  // that part, and no VC holds more than its reserve and the whole pool.
  logic [NumVcs-1:0] avail_bound;
  logic [NumVcs-1:0] shared_even;
  logic [NumVcs-1:0] vc_bound;
  logic [AvailW-1:0] shared_left;

  always_comb begin
    shared_left = u_dut.avail_q[0] - u_dut.reserve_q[0];
    for (int v = 0; v < NumVcs; v++) begin
      avail_bound[v] = avail[v] <= u_dut.avail_d[v];
      shared_even[v] = u_dut.avail_q[v] >= u_dut.reserve_q[v]
          && u_dut.avail_q[v] - u_dut.reserve_q[v] == shared_left;
      vc_bound[v] = u_dut.out_started[v]
          <= (AvailW + 1)'(ds_reserve_i) + (AvailW + 1)'(ds_shared_i);
    end
  end

  logic unit_shared_ok;
  logic vc_bound_ok;
  logic avail_bound_ok;
  logic shared_even_ok;
  logic last_shared_ok;
  logic reserve_avail_ok;

  assign unit_shared_ok = !rst_ni || !accept
      || u_dut.shared_used <= (AvailW + VcW)'(ds_shared_i);
  assign vc_bound_ok = !rst_ni || vc_bound == '1;
  assign avail_bound_ok = !rst_ni || !accept || avail_bound == '1;
  assign shared_even_ok = !rst_ni || shared_even == '1;
  assign last_shared_ok = !rst_ni || !accept || !u_dut.last_valid_q
      || u_dut.last_shared_q <= shared_left;
  assign reserve_avail_ok = !rst_ni || !accept || reserve_in_avail == '1;

  // The shared pool left never falls by more than the shared part of the previous start.
  logic [AvailW-1:0] shared_free_q;
  logic              free_valid_q;
  logic              free_step_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_free_q <= '0;
      free_valid_q  <= 1'b0;
    end else begin
      shared_free_q <= u_dut.shared_free;
      free_valid_q  <= accept;
    end
  end

  assign free_step_ok = !rst_ni || !accept || !free_valid_q
      || (AvailW + 1)'(u_dut.shared_free) + (AvailW + 1)'(u_dut.last_shared_q)
         >= (AvailW + 1)'(shared_free_q);

  // PROOF GROUPS
  // At the reset and largest pool sizes the pool task is split into four tasks, one per group of
  // properties (the available bound of VCs 0 to 3 and of VCs 4 to 7 are groups of their
  // own). Each proves its own group, and takes as given the groups before it up to the
  // checked cycle and the groups after it up to the cycle before. By induction over
  // cycles, and over the groups within a cycle, all groups hold in every cycle. sby
  // applies a clocked assumption one cycle later than the values a clocked assertion
  // checks, so the groups before go through one register and the groups after through
  // two. Group 0 is the whole task.
`ifdef FV_POOL_GROUP
  localparam int unsigned PoolGroup = `FV_POOL_GROUP;
`else
  localparam int unsigned PoolGroup = 0;
`endif
  localparam int unsigned GroupCount = 4;

  logic [GroupCount-1:0] group_ok;
  logic [GroupCount-1:0] group_ok_q = '1;  // formal-only initial values
  logic [GroupCount-1:0] group_ok_qq = '1;

  assign group_ok[0] = unit_shared_ok && vc_bound_ok && no_carry_ok && free_step_ok;
  assign group_ok[1] = !rst_ni || !accept || avail_bound[3:0] == '1;
  assign group_ok[2] = !rst_ni || !accept || avail_bound[7:4] == '1;
  assign group_ok[3] = shared_even_ok && last_shared_ok && reserve_avail_ok && start_length_ok;

  always_ff @(posedge clk_i) begin
    group_ok_q  <= group_ok;
    group_ok_qq <= group_ok_q;
  end

  for (genvar g = 0; g < GroupCount; g++) begin : gen_group
    if (PoolGroup != 0 && g + 1 < PoolGroup) begin : gen_before
      group_m: assume property (@(posedge clk_i) group_ok_q[g]);
    end
    if (PoolGroup != 0 && g + 1 > PoolGroup) begin : gen_after
      group_m: assume property (@(posedge clk_i) group_ok_qq[g]);
    end
  end

  if (PoolGroup == 0 || PoolGroup == 1) begin : gen_group_1
    unit_shared_p: assert property (@(posedge clk_i) unit_shared_ok);
    vc_bound_h: assert property (@(posedge clk_i) vc_bound_ok);
    no_carry_h: assert property (@(posedge clk_i) no_carry_ok);
    free_step_h: assert property (@(posedge clk_i) free_step_ok);
  end
  if (PoolGroup == 0) begin : gen_group_2
    avail_bound_h: assert property (@(posedge clk_i) avail_bound_ok);
  end
  if (PoolGroup == 2) begin : gen_group_2_low
    avail_bound_h: assert property (@(posedge clk_i) group_ok[1]);
  end
  if (PoolGroup == 3) begin : gen_group_2_high
    avail_bound_h: assert property (@(posedge clk_i) group_ok[2]);
  end
  if (PoolGroup == 0 || PoolGroup == 4) begin : gen_group_3
    shared_even_h: assert property (@(posedge clk_i) shared_even_ok);
    last_shared_h: assert property (@(posedge clk_i) last_shared_ok);
    reserve_avail_p: assert property (@(posedge clk_i) reserve_avail_ok);
    start_length_h: assert property (@(posedge clk_i) start_length_ok);
  end
`endif
`else
  unit_shared_m:
  assume property (@(posedge clk_i) !rst_ni || !accept
                   || u_dut.shared_used <= (AvailW + VcW)'(ds_shared_i));
  conserved_p: assert property (@(posedge clk_i) !rst_ni || !accept || conserved == '1);
  no_excess_p: assert property (@(posedge clk_i) !rst_ni || !excess);
  ds_shared_p:
  assert property (@(posedge clk_i) !rst_ni || ds_shared_used <= (CountW + 4)'(ds_shared_i));
  ds_occupancy_p:
  assert property (@(posedge clk_i) !rst_ni
                   || (CountW + 4)'(residue_q) + held_sum <= (CountW + 4)'(pool_total));
`endif

  // HELPERS
  // Registers of the unit that follow the inputs one cycle later. They keep the induction
  // from starting in a state that no run can reach.
  logic         start_q;
  logic [VcW-1:0] start_vc_q;
  logic [LenW-1:0] start_len_q;
  link_credit_t credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q     <= 1'b0;
      start_vc_q  <= '0;
      start_len_q <= '0;
      credit_q    <= '0;
    end else begin
      start_q     <= start_grant_i != '0;
      start_vc_q  <= grant_vc;
      start_len_q <= grant_len;
      credit_q    <= tx_credit_i;
    end
  end

  logic [NumVcs-1:0] in_range;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      in_range[v] = u_dut.out_started[v] <= (AvailW + 1)'(ds_reserve_i) + (AvailW + 1)'(ds_shared_i)
          && unsent_q[v] <= pool_total && held_q[v] <= pool_total && owed_q[v] <= pool_total
          && returning_q[v] <= 12'd15;
    end
  end

`ifndef FV_POOL
  start_register_h:
  assert property (@(posedge clk_i) !rst_ni
                   || (u_dut.last_valid_q == start_q
                       && (!start_q || (u_dut.last_vc_q == start_vc_q
                                        && u_dut.last_len_q == AvailW'(start_len_q)))));
  credit_register_h: assert property (@(posedge clk_i) !rst_ni || u_dut.credit_q == credit_q);
  unsent_start_h:
  assert property (@(posedge clk_i) !rst_ni || !start_q
                   || unsent_q[start_vc_q] >= CountW'(start_len_q));
  range_h: assert property (@(posedge clk_i) !rst_ni || in_range == '1);
  residue_h:
  assert property (@(posedge clk_i) !rst_ni
                   || (owed_sum >= (CountW + 4)'(residue_q) && residue_q <= pool_total));
`endif

endmodule
