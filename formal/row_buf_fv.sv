// Formal harness: flits through one row buffer, each read once and in order per VC.
module okr_row_buf_fv
  import okr_pkg::*;
(
    input logic                  clk_i,
    input logic                  row_valid_i,
    input logic                  row_mine_i,    // for this tile's column
    input logic      [  VcW-1:0] row_vc_i,
    input logic                  row_first_i,
    input logic                  row_last_i,
    input logic      [ RowW-1:0] row_out_row_i,
    input logic      [ LenW-1:0] row_len_i,
    input logic      [TimeW-1:0] row_arrival_i,
    input logic      [TimeW-1:0] now_i,
    input logic                  grant_i,
    input logic      [  VcW-1:0] grant_vc_i
);

  localparam int unsigned SeqW = 4;
  localparam int unsigned TagW = SeqW + 2 + RowW;

  // RESET
  // The initial value is formal-only. It holds reset in the first cycle and never again.
  // The unit releases its registers one cycle later through its reset stage, and the
  // models and checks here release with them.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = u_dut.rst_n;

  // ROW BUS
  // Every flit carries its sequence number within its VC and a copy of its marks and
  // output row in the low data bits, so the output shows where it came from.
  logic      [NumVcs-1:0][SeqW-1:0] in_seq_q;
  logic      [  TagW-1:0]           row_tag;
  int_flit_t                        row;
  logic                             accept;

  assign accept = row_valid_i && row_mine_i;
  assign row_tag = {row_out_row_i, row_last_i, row_first_i, in_seq_q[row_vc_i]};

  always_comb begin
    row = '0;
    row.valid = row_valid_i;
    row.side.out_row = row_out_row_i;
    row.side.out_col = row_mine_i ? '0 : 3'd1;
    row.side.out_vc = row_vc_i;
    row.side.first = row_first_i;
    row.side.last = row_last_i;
    row.side.len = row_len_i;
    row.side.arrival = row_arrival_i;
    row.data = FlitW'(row_tag);
  end

  // DESIGN
  logic       [NumVcs-1:0]           head_valid;
  flit_side_t [NumVcs-1:0]           head_side;
  logic       [NumVcs-1:0][TimeW-2:0] head_key;
  vc_credit_t                        credit;
  int_flit_t                         flit;

  okr_row_buf u_dut (
      .clk_i       (clk_i),
      .rst_ni      (started_q),
      .my_col_i    ('0),
      .now_i       (now_i),
      .row_i       (row),
      .head_valid_o(head_valid),
      .head_side_o (head_side),
      .head_key_o  (head_key),
      .grant_i     (grant_i),
      .grant_vc_i  (grant_vc_i),
      .credit_o    (credit),
      .flit_o      (flit)
  );

  // SCOREBOARD
  // Per VC: the next sequence number sent, granted and read out, flits held by the buffer,
  // and the sender's credits in use.
  logic [NumVcs-1:0][    SeqW-1:0] grant_seq_q;
  logic [NumVcs-1:0][    SeqW-1:0] out_seq_q;
  logic [NumVcs-1:0][VcDepthW-1:0] held_q;
  logic [NumVcs-1:0][VcDepthW-1:0] used_q;
  logic [NumVcs-1:0]               in_v;
  logic [NumVcs-1:0]               grant_v;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      in_v[v]    = accept && row_vc_i == VcW'(v);
      grant_v[v] = grant_i && grant_vc_i == VcW'(v);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q    <= '0;
      grant_seq_q <= '0;
      out_seq_q   <= '0;
      held_q      <= '0;
      used_q      <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (in_v[v]) begin
          in_seq_q[v] <= in_seq_q[v] + 1'b1;
        end
        if (grant_v[v]) begin
          grant_seq_q[v] <= grant_seq_q[v] + 1'b1;
        end
        if (flit.valid && flit.side.out_vc == VcW'(v)) begin
          out_seq_q[v] <= out_seq_q[v] + 1'b1;
        end
        held_q[v] <= held_q[v] + VcDepthW'(in_v[v]) - VcDepthW'(grant_v[v]);
        used_q[v] <= used_q[v] + VcDepthW'(in_v[v])
            - VcDepthW'(credit.valid && credit.vc == VcW'(v));
      end
    end
  end

  // ASSUMPTIONS
  // The input buffer sends on a VC only with a row credit. The allocator grants only a
  // valid head.
  send_credit_m: assume property (@(posedge clk_i) !accept || used_q[row_vc_i] < VcDepth);
  grant_head_m: assume property (@(posedge clk_i) !grant_i || head_valid[grant_vc_i]);

  // PROPERTIES
  // A flit leaves with the next sequence number of its VC and with its own marks and row,
  // so none is lost, repeated or reordered. A VC shows a head exactly while it holds a flit.
  logic [TagW-1:0] out_tag;
  logic            out_ok;
  logic [NumVcs-1:0] head_ok;

  assign out_tag = flit.data[TagW-1:0];
  assign out_ok = !flit.valid
      || (out_tag == {flit.side.out_row, flit.side.last, flit.side.first,
                      out_seq_q[flit.side.out_vc]}
          && flit.side.out_col == '0);

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      head_ok[v] = head_valid[v] == (held_q[v] != '0) && held_q[v] <= VcDepth
          && (!head_valid[v] || head_side[v].out_vc == VcW'(v));
    end
  end

  in_order_p: assert property (@(posedge clk_i) !rst_ni || out_ok);

  // The tenth flit of a VC leaves, after its pointers have wrapped. This shows that the
  // assumptions leave room for real traffic.
  wrap_c: cover property (@(posedge clk_i) rst_ni && flit.valid && out_seq_q[flit.side.out_vc] == 4'd9);
  head_p: assert property (@(posedge clk_i) !rst_ni || head_ok == '1);

  // HELPERS
  // Where every flit of a VC sits, with its sequence number: the row bus register, the
  // entries from the read pointer, the head register and the read pipeline. They make the
  // proof inductive.
  localparam int unsigned PtrW = $clog2(VcDepth);
  localparam int unsigned EntryW = VcW + PtrW;

  logic [NumVcs-1:0] stored_ok;
  logic              in_reg_ok;
  logic              read_ok;
  logic [NumVcs-1:0] credit_ok;

  function automatic logic [TagW-1:0] entry_tag(input logic [EntryW-1:0] entry);
    return u_dut.u_ram.g_flops.mem_q[entry][TagW-1:0];
  endfunction

  function automatic logic [TagW-1:0] entry_side_tag(input logic [EntryW-1:0] entry);
    return {u_dut.side_row_q[entry], u_dut.side_last_q[entry], u_dut.side_first_q[entry],
            u_dut.u_ram.g_flops.mem_q[entry][SeqW-1:0]};
  endfunction

  function automatic logic [TagW-1:0] side_tag(input flit_side_t side, input logic [SeqW-1:0] seq);
    return {side.out_row, side.last, side.first, seq};
  endfunction

  always_comb begin
    logic [VcW-1:0] in_vc;
    logic [VcW-1:0] rd_vc;
    logic [VcW-1:0] out_vc;
    logic [SeqW-1:0] rd_seq;
    in_vc  = u_dut.in_side_q.out_vc;
    rd_vc  = u_dut.rd_entry_q[EntryW-1-:VcW];
    out_vc = u_dut.out_side_q.out_vc;
    for (int v = 0; v < NumVcs; v++) begin
      logic [VcDepthW-1:0] count;
      count = u_dut.count_q[v];
      stored_ok[v] = count <= VcDepth
          && held_q[v] == count + VcDepthW'(u_dut.in_valid_q && in_vc == VcW'(v))
          && PtrW'(u_dut.wr_ptr_q[v] - u_dut.rd_ptr_q[v]) == PtrW'(count)
          && in_seq_q[v] == SeqW'(grant_seq_q[v] + SeqW'(held_q[v]));
      for (int i = 0; i < VcDepth; i++) begin
        logic [EntryW-1:0] entry;
        entry = {VcW'(v), PtrW'(u_dut.rd_ptr_q[v] + PtrW'(i))};
        if (i < 32'(count)) begin
          stored_ok[v] &= entry_tag(entry) == entry_side_tag(entry)
              && entry_tag(entry)[SeqW-1:0] == SeqW'(grant_seq_q[v] + SeqW'(i));
        end
      end
      if (u_dut.head_valid_q[v]) begin
        stored_ok[v] &= u_dut.head_side_q[v].out_vc == VcW'(v)
            && u_dut.head_side_q[v].out_col == '0;
        if (count != '0) begin
          stored_ok[v] &= side_tag(u_dut.head_side_q[v], grant_seq_q[v])
              == entry_tag({VcW'(v), u_dut.rd_ptr_q[v]});
        end else begin
          stored_ok[v] &= u_dut.in_valid_q && in_vc == VcW'(v)
              && u_dut.head_side_q[v] == u_dut.in_side_q;
        end
      end
      credit_ok[v] = used_q[v] <= VcDepth && used_q[v] == held_q[v]
          + VcDepthW'(u_dut.rd_valid_q && rd_vc == VcW'(v))
          && u_dut.head_valid_q[v] == (held_q[v] != '0);
    end
    in_reg_ok = !u_dut.in_valid_q
        || (u_dut.in_data_q[TagW-1:0] == side_tag(u_dut.in_side_q,
                                                  SeqW'(grant_seq_q[in_vc] + SeqW'(u_dut.count_q[in_vc])))
            && u_dut.in_side_q.out_col == '0);
    rd_seq = out_seq_q[rd_vc] + SeqW'(u_dut.out_valid_q && out_vc == rd_vc);
    read_ok = (!u_dut.rd_valid_q
               || (side_tag(u_dut.rd_side_q, rd_seq) == entry_tag(u_dut.rd_entry_q)
                   && u_dut.rd_side_q.out_vc == rd_vc && u_dut.rd_side_q.out_col == '0
                   && grant_seq_q[rd_vc] == SeqW'(rd_seq + 1'b1)))
        && (!u_dut.out_valid_q
            || (u_dut.out_side_q.out_col == '0
                && grant_seq_q[out_vc] == SeqW'(out_seq_q[out_vc] + 1'b1
                                                + SeqW'(u_dut.rd_valid_q && rd_vc == out_vc))));
    for (int v = 0; v < NumVcs; v++) begin
      if (!(u_dut.rd_valid_q && rd_vc == VcW'(v)) && !(u_dut.out_valid_q && out_vc == VcW'(v))) begin
        read_ok &= grant_seq_q[v] == out_seq_q[v];
      end
    end
  end

  stored_h: assert property (@(posedge clk_i) !rst_ni || stored_ok == '1);
  in_reg_h: assert property (@(posedge clk_i) !rst_ni || in_reg_ok);
  read_h: assert property (@(posedge clk_i) !rst_ni || read_ok);
  credit_h: assert property (@(posedge clk_i) !rst_ni || credit_ok == '1);
  credit_out_h:
  assert property (@(posedge clk_i) !rst_ni
                   || (credit.valid == u_dut.rd_valid_q
                       && (!credit.valid || credit.vc == u_dut.rd_entry_q[EntryW-1-:VcW])));

endmodule
