// Formal harness: flits through one column buffer, each read once and in order per VC.
module okr_col_buf_fv
  import okr_pkg::*;
(
    input logic                          clk_i,
    input logic                          col_valid_i,
    input logic [   VcW-1:0]             col_vc_i,
    input logic                          col_first_i,
    input logic                          col_last_i,
    input logic [  LenW-1:0]             col_len_i,
    input logic [NumVcs-1:0]             claim_i,
    input logic [NumVcs-1:0]             drain_i,
    input logic                          rd_valid_i,
    input logic [   VcW-1:0]             rd_vc_i
);

  localparam int unsigned SeqW = 4;
  localparam int unsigned TagW = SeqW + 2;
  localparam int unsigned PtrW = $clog2(VcDepth);
  localparam int unsigned EntryW = VcW + PtrW;
  localparam int unsigned WaitW = $clog2(NumVcs + 1);

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // COLUMN CHANNEL
  // Every flit carries its sequence number within its VC and a copy of its marks in the
  // low data bits.
  logic [NumVcs-1:0][SeqW-1:0] in_seq_q;
  int_flit_t                   col;

  always_comb begin
    col = '0;
    col.valid = col_valid_i;
    col.side.out_vc = col_vc_i;
    col.side.first = col_first_i;
    col.side.last = col_last_i;
    col.side.len = col_len_i;
    col.data = FlitW'({col_first_i, col_last_i, in_seq_q[col_vc_i]});
  end

  // DESIGN
  vc_credit_t                        credit;
  logic       [NumVcs-1:0]           start_vis;
  logic       [NumVcs-1:0][LenW-1:0] start_len;
  logic       [NumVcs-1:0]           flit_rdy;
  logic       [NumVcs-1:0]           drain_rdy;
  logic                              drain_start;
  logic       [NumVcs-1:0]           waiting;
  logic       [   FlitW+1:0]         rd_data;
  logic       [ SwBufIdxW:0]         occupancy;

  okr_col_buf u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .col_i        (col),
      .col_credit_o (credit),
      .start_vis_o  (start_vis),
      .start_len_o  (start_len),
      .claim_i      (claim_i),
      .flit_rdy_o   (flit_rdy),
      .drain_i      (drain_i),
      .drain_rdy_o  (drain_rdy),
      .drain_start_o(drain_start),
      .waiting_o    (waiting),
      .rd_valid_i   (rd_valid_i),
      .rd_vc_i      (rd_vc_i),
      .rd_data_o    (rd_data),
      .occupancy_o  (occupancy)
  );

  // SCOREBOARD
  // Per VC: the next sequence number sent, read and seen at the read data, the flits
  // written and not read, and the subswitch's column credits in use.
  logic [NumVcs-1:0][    SeqW-1:0] read_seq_q;
  logic [NumVcs-1:0][    SeqW-1:0] out_seq_q;
  logic [NumVcs-1:0][VcDepthW-1:0] held_q;
  logic [NumVcs-1:0][VcDepthW-1:0] used_q;
  logic                            wr_valid_q;
  logic [   VcW-1:0]               wr_vc_q;
  logic                            out_valid_q;
  logic [   VcW-1:0]               out_vc_q;
  logic [NumVcs-1:0]               in_v;
  logic [NumVcs-1:0]               wr_v;
  logic [NumVcs-1:0]               rd_v;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      in_v[v] = col_valid_i && col_vc_i == VcW'(v);
      wr_v[v] = wr_valid_q && wr_vc_q == VcW'(v);
      rd_v[v] = rd_valid_i && rd_vc_i == VcW'(v);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q    <= '0;
      read_seq_q  <= '0;
      out_seq_q   <= '0;
      held_q      <= '0;
      used_q      <= '0;
      wr_valid_q  <= 1'b0;
      wr_vc_q     <= '0;
      out_valid_q <= 1'b0;
      out_vc_q    <= '0;
    end else begin
      wr_valid_q  <= col_valid_i;
      wr_vc_q     <= col_vc_i;
      out_valid_q <= rd_valid_i;
      out_vc_q    <= rd_vc_i;
      for (int v = 0; v < NumVcs; v++) begin
        in_seq_q[v]   <= in_seq_q[v] + SeqW'(in_v[v]);
        read_seq_q[v] <= read_seq_q[v] + SeqW'(rd_v[v]);
        out_seq_q[v]  <= out_seq_q[v] + SeqW'(out_valid_q && out_vc_q == VcW'(v));
        held_q[v]     <= held_q[v] + VcDepthW'(wr_v[v]) - VcDepthW'(rd_v[v]);
        used_q[v]     <= used_q[v] + VcDepthW'(in_v[v])
            - VcDepthW'(credit.valid && credit.vc == VcW'(v));
      end
    end
  end

  // ASSUMPTIONS
  // The subswitch sends on a VC only with a column credit, and a first flit carries a
  // length of 1 to 9. The output port claims only a visible start and reads a VC only while
  // it shows a flit for a claim or a drain.
  send_credit_m:
  assume property (@(posedge clk_i) !col_valid_i || (rst_ni && used_q[col_vc_i] < VcDepth));
  first_len_m:
  assume property (@(posedge clk_i) !col_valid_i || !col_first_i
                   || (col_len_i != '0 && 32'(col_len_i) <= MaxPktFlits));
  claim_m: assume property (@(posedge clk_i) (claim_i & ~start_vis) == '0);
  read_m:
  assume property (@(posedge clk_i) !rd_valid_i
                   || (rst_ni && (flit_rdy[rd_vc_i] || drain_rdy[rd_vc_i])));

  // PROPERTIES
  // A flit is read out with the next sequence number of its VC and its own marks, so none
  // is lost, repeated or reordered. A VC offers a flit exactly while it holds one.
  logic [NumVcs-1:0] ready_ok;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      ready_ok[v] = (flit_rdy[v] || drain_rdy[v]) == (held_q[v] != '0) && held_q[v] <= VcDepth;
    end
  end

`ifndef FV_DRAIN
  in_order_p:
  assert property (@(posedge clk_i) !rst_ni || !out_valid_q
                   || (rd_data[TagW-1:0] == {rd_data[FlitW+1:FlitW], out_seq_q[out_vc_q]}));
  ready_p: assert property (@(posedge clk_i) !rst_ni || ready_ok == '1);

`endif

  // The tenth flit of a VC is read, after its pointers have wrapped. This shows that the
  // assumptions leave room for real traffic.
  wrap_c: cover property (@(posedge clk_i) rst_ni && out_valid_q && out_seq_q[out_vc_q] == 4'd9);

  // HELPERS
  // Where every flit of a VC sits: the channel register and the entries from the read
  // pointer, with its sequence number. They make the proof inductive.
  logic [NumVcs-1:0] stored_ok;
  logic              reg_ok;
  logic              out_ok;

  localparam int unsigned RamWidth = FlitW + 2;

  function automatic logic [RamWidth-1:0] entry_word(input logic [EntryW-1:0] entry);
    return u_dut.u_ram.g_flops.mem_q[entry];
  endfunction

  always_comb begin
    logic [VcW-1:0] wr_vc;
    wr_vc = u_dut.col_side_q.out_vc;
    for (int v = 0; v < NumVcs; v++) begin
      stored_ok[v] = u_dut.count_q[v] == held_q[v]
          && PtrW'(u_dut.wr_ptr_q[v] - u_dut.rd_ptr_q[v]) == PtrW'(held_q[v])
          && used_q[v] <= VcDepth
          && used_q[v] == held_q[v] + VcDepthW'(wr_v[v])
                          + VcDepthW'(credit.valid && credit.vc == VcW'(v))
          && in_seq_q[v] == SeqW'(read_seq_q[v] + SeqW'(held_q[v]) + SeqW'(wr_v[v]))
          && read_seq_q[v] == SeqW'(out_seq_q[v] + SeqW'(out_valid_q && out_vc_q == VcW'(v)));
      for (int i = 0; i < VcDepth; i++) begin
        logic [RamWidth-1:0] word;
        word = entry_word({VcW'(v), PtrW'(u_dut.rd_ptr_q[v] + PtrW'(i))});
        if (i < 32'(held_q[v])) begin
          stored_ok[v] &= word[TagW-1:0] == {word[FlitW+1:FlitW],
                                             SeqW'(read_seq_q[v] + SeqW'(i))};
        end
      end
    end
    reg_ok = u_dut.col_valid_q == wr_valid_q
        && (!wr_valid_q
            || (wr_vc == wr_vc_q
                && u_dut.col_data_q[TagW-1:0] == {u_dut.col_side_q.first, u_dut.col_side_q.last,
                                                  SeqW'(read_seq_q[wr_vc] + SeqW'(held_q[wr_vc]))}));
    out_ok = credit.valid == out_valid_q && (!out_valid_q || credit.vc == out_vc_q);
  end

`ifndef FV_DRAIN
  stored_h: assert property (@(posedge clk_i) !rst_ni || stored_ok == '1);
  reg_h: assert property (@(posedge clk_i) !rst_ni || reg_ok);
  out_h: assert property (@(posedge clk_i) !rst_ni || out_ok);

`endif

  // DRAIN GRANT BOUND
  // Cycles that a VC has asked to drain a packet start without a pick. Every cycle with a
  // request picks one, and the pointer moves past each pick, so a request held from any
  // state is picked in its NumVcs-th cycle at the latest.
  logic [NumVcs-1:0][WaitW-1:0] drain_wait_q;
  logic [NumVcs-1:0]            drain_req;
  logic [NumVcs-1:0]            drain_in_bound;
  logic [NumVcs-1:0]            drain_rank_ok;
  logic [   VcW:0]              drain_ptr;
  logic                         drain_mask_ok;

  assign drain_req = drain_i & waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (!drain_req[v] || u_dut.drain_claim[v]) begin
          drain_wait_q[v] <= '0;
        end else if (drain_wait_q[v] != '1) begin
          drain_wait_q[v] <= drain_wait_q[v] + 1'b1;
        end
      end
    end
  end

  // The pointer is the lowest VC with priority. A VC's rank is its distance from the
  // pointer, and every cycle it waits takes at least one off its rank.
  always_comb begin
    drain_ptr     = '0;
    drain_mask_ok = 1'b0;
    for (int k = 0; k <= NumVcs; k++) begin
      if (u_dut.u_drain_arb.mask_q == ~NumVcs'((1 << k) - 1)) begin
        drain_mask_ok = 1'b1;
        drain_ptr     = (VcW + 1)'(k % NumVcs);
      end
    end
    for (int v = 0; v < NumVcs; v++) begin
      drain_in_bound[v] = 32'(drain_wait_q[v]) < NumVcs;
      drain_rank_ok[v]  = 32'(drain_wait_q[v]) + ((v + NumVcs - 32'(drain_ptr)) % NumVcs)
          < NumVcs;
    end
  end

`ifdef FV_DRAIN
  drain_bound_p: assert property (@(posedge clk_i) !rst_ni || drain_in_bound == '1);
  drain_mask_h: assert property (@(posedge clk_i) !rst_ni || drain_mask_ok);
  drain_rank_h: assert property (@(posedge clk_i) !rst_ni || drain_rank_ok == '1);
`endif

endmodule
