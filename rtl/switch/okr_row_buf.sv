// Row buffer for one input of the row: 8 VCs of 8 flits with a bypass head.
module okr_row_buf
  import okr_pkg::*;
#(
    localparam int unsigned KeyW = TimeW - 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic       [  ColW-1:0]           my_col_i,
    input  logic       [ TimeW-1:0]           now_i,
    input  int_flit_t                         row_i,         // raw row bus
    output logic       [NumVcs-1:0]           head_valid_o,
    output flit_side_t [NumVcs-1:0]           head_side_o,
    output logic       [NumVcs-1:0][KeyW-1:0] head_key_o,
    input  logic                              grant_i,       // head of grant_vc_i leaves this cycle
    input  logic       [   VcW-1:0]           grant_vc_i,
    output vc_credit_t                        credit_o,      // registered
    output int_flit_t                         flit_o         // two cycles after the grant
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

  localparam int unsigned PtrW = $clog2(VcDepth);
  localparam int unsigned EntryIdxW = SwBufIdxW;

  // ROW BUS REGISTER
  logic                   in_valid_q;
  flit_side_t             in_side_q;
  logic       [FlitW-1:0] in_data_q;
  logic                   accept;
  logic       [  VcW-1:0] in_vc;

  assign accept = row_i.valid && (row_i.side.out_col == my_col_i);
  assign in_vc  = in_side_q.out_vc;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_side_q <= row_i.side;
      in_data_q <= row_i.data;
    end
  end

  // PER-VC FIFO POINTERS
  logic [NumVcs-1:0][    PtrW-1:0] wr_ptr_q;
  logic [NumVcs-1:0][    PtrW-1:0] rd_ptr_q;
  logic [NumVcs-1:0][VcDepthW-1:0] count_q;
  logic [NumVcs-1:0]               push;
  logic [NumVcs-1:0]               pop;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      push[v] = in_valid_q && (in_vc == VcW'(v));
      pop[v]  = grant_i && (grant_vc_i == VcW'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (push[v]) begin
          wr_ptr_q[v] <= wr_ptr_q[v] + 1'b1;
        end
        if (pop[v]) begin
          rd_ptr_q[v] <= rd_ptr_q[v] + 1'b1;
        end
        if (push[v] && !pop[v]) begin
          count_q[v] <= count_q[v] + 1'b1;
        end else if (pop[v] && !push[v]) begin
          count_q[v] <= count_q[v] - 1'b1;
        end
      end
    end
  end

  // SIDEBAND FLOPS
  // The column and VC of a stored flit are implied by this buffer and the entry, so only
  // the remaining fields are kept per entry.
  logic [SwBufEntries-1:0][ RowW-1:0] side_row_q;
  logic [SwBufEntries-1:0]            side_first_q;
  logic [SwBufEntries-1:0]            side_last_q;
  logic [SwBufEntries-1:0][ LenW-1:0] side_len_q;
  logic [SwBufEntries-1:0][TimeW-1:0] side_arrival_q;
  logic [   EntryIdxW-1:0]            wr_entry;

  assign wr_entry = {in_vc, wr_ptr_q[in_vc]};

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      side_row_q[wr_entry]     <= in_side_q.out_row;
      side_first_q[wr_entry]   <= in_side_q.first;
      side_last_q[wr_entry]    <= in_side_q.last;
      side_len_q[wr_entry]     <= in_side_q.len;
      side_arrival_q[wr_entry] <= in_side_q.arrival;
    end
  end

  // AGE KEYS
  // Keys are saturated ages (now - arrival), larger is older. A head that stays counts up
  // and sticks at the maximum, so a waiting head never looks younger after a wrap.
  function automatic logic [KeyW-1:0] age_key(input logic [TimeW-1:0] age);
    return age[TimeW-1] ? '1 : age[KeyW-1:0];
  endfunction

  function automatic logic [KeyW-1:0] older(input logic [KeyW-1:0] key);
    return (key == '1) ? key : key + 1'b1;
  endfunction

  logic [TimeW-1:0] now_next;
  logic [ KeyW-1:0] raw_key;
  logic [ KeyW-1:0] in_key_q;

  assign now_next = now_i + 1'b1;
  assign raw_key  = age_key(now_next - row_i.side.arrival);

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_key_q <= raw_key;
    end
  end

  // OLD ENTRIES
  // An entry behind the head can wait here longer than the stamp wraps, for example at a
  // converged output at radix 64. It is marked old while its age is between 512 and 1023,
  // which the top two bits of the stamp show, and an old entry keeps the maximum key.
  localparam int unsigned EpochW = 2;

  logic [SwBufEntries-1:0] side_old_q;
  logic [SwBufEntries-1:0] turns_old;

  always_comb begin
    for (int e = 0; e < SwBufEntries; e++) begin
      turns_old[e] = (now_i[TimeW-1-:EpochW] - side_arrival_q[e][TimeW-1-:EpochW]) == EpochW'(3);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      side_old_q <= '0;
    end else begin
      for (int e = 0; e < SwBufEntries; e++) begin
        if (in_valid_q && (wr_entry == EntryIdxW'(e))) begin
          side_old_q[e] <= (in_key_q == '1);
        end else if (turns_old[e]) begin
          side_old_q[e] <= 1'b1;
        end
      end
    end
  end

  // HEAD REGISTERS
  // The head of every VC is kept in flops, loaded from the row bus when the VC runs empty,
  // so the allocator starts from registers. Only the final select waits for the grant.
  logic       [NumVcs-1:0]           head_valid_q;
  flit_side_t [NumVcs-1:0]           head_side_q;
  logic       [NumVcs-1:0][KeyW-1:0] head_key_q;
  logic       [NumVcs-1:0]           raw_hit;
  logic       [NumVcs-1:0]           left_if_pop;
  logic       [NumVcs-1:0]           left_if_stay;
  flit_side_t [NumVcs-1:0]           next_side;
  logic       [NumVcs-1:0][KeyW-1:0] next_key;
  flit_side_t [NumVcs-1:0]           pop_side;
  logic       [NumVcs-1:0][KeyW-1:0] pop_key;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [EntryIdxW-1:0] entry;
      raw_hit[v] = accept && (row_i.side.out_vc == VcW'(v));
      left_if_stay[v] = (count_q[v] != '0) || push[v];
      left_if_pop[v] = (count_q[v] > VcDepthW'(1)) || ((count_q[v] == VcDepthW'(1)) && push[v]);

      // second entry of the VC, needed when the head leaves
      entry = {VcW'(v), rd_ptr_q[v] + 1'b1};
      next_side[v].out_row = side_row_q[entry];
      next_side[v].out_col = my_col_i;
      next_side[v].out_vc = VcW'(v);
      next_side[v].first = side_first_q[entry];
      next_side[v].last = side_last_q[entry];
      next_side[v].len = side_len_q[entry];
      next_side[v].arrival = side_arrival_q[entry];
      next_key[v] = side_old_q[entry] ? '1 : age_key(now_next - side_arrival_q[entry]);

      if (!left_if_pop[v]) begin
        pop_side[v] = row_i.side;
        pop_key[v]  = raw_key;
      end else if (count_q[v] == VcDepthW'(1)) begin
        pop_side[v] = in_side_q;
        pop_key[v]  = older(in_key_q);
      end else begin
        pop_side[v] = next_side[v];
        pop_key[v]  = next_key[v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (pop[v]) begin
          head_valid_q[v] <= left_if_pop[v] || raw_hit[v];
        end else begin
          head_valid_q[v] <= left_if_stay[v] || raw_hit[v];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < NumVcs; v++) begin
      if (pop[v]) begin
        head_side_q[v] <= pop_side[v];
        head_key_q[v]  <= pop_key[v];
      end else if (left_if_stay[v]) begin
        head_key_q[v] <= older(head_key_q[v]);
      end else begin
        head_side_q[v] <= row_i.side;
        head_key_q[v]  <= raw_key;
      end
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_side_o  = head_side_q;
  assign head_key_o   = head_key_q;

  // DATA RAM
  // The read is issued the cycle after the grant, so a flit granted from the row bus
  // register has already been written and no read bypass is needed.
  logic                       rd_valid_q;
  logic       [EntryIdxW-1:0] rd_entry_q;
  flit_side_t                 rd_side_q;
  logic                       out_valid_q;
  flit_side_t                 out_side_q;
  logic       [    FlitW-1:0] rd_data;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= grant_i;
      out_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      rd_entry_q <= {grant_vc_i, rd_ptr_q[grant_vc_i]};
      rd_side_q  <= head_side_q[grant_vc_i];
    end
    if (rd_valid_q) begin
      out_side_q <= rd_side_q;
    end
  end

  okr_ram_1r1w #(
      .Depth(SwBufEntries),
      .Width(FlitW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (in_valid_q),
      .waddr_i(wr_entry),
      .wdata_i(in_data_q),
      .re_i   (rd_valid_q),
      .raddr_i(rd_entry_q),
      .rdata_o(rd_data)
  );

  assign flit_o.valid = out_valid_q;
  assign flit_o.side  = out_side_q;
  assign flit_o.data  = rd_data;

  // ROW CREDIT
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      credit_o <= '0;
    end else begin
      credit_o.valid <= grant_i;
      credit_o.vc    <= grant_vc_i;
    end
  end

  // ASSERTIONS
  for (genvar v = 0; v < NumVcs; v++) begin : gen_vc_checks
    `OKR_ASSERT(no_overflow_a, push[v] && !pop[v] |-> count_q[v] < VcDepthW'(VcDepth))
    `OKR_ASSERT(count_range_a, count_q[v] <= VcDepthW'(VcDepth))
    `OKR_ASSERT(pop_has_head_a, pop[v] |-> head_valid_o[v])
    `OKR_ASSERT(count_matches_ptrs_a, PtrW'(count_q[v]) == PtrW'(wr_ptr_q[v] - rd_ptr_q[v]))
  end
`ifndef OKR_NO_ASSERT
  // The head registers must match the entry at the read pointer, or the row bus register
  // while the VC is empty.
  for (genvar v = 0; v < NumVcs; v++) begin : gen_head_checks
    logic [EntryIdxW-1:0] entry;
    assign entry = {VcW'(v), rd_ptr_q[v]};
    `OKR_ASSERT(head_valid_a, head_valid_q[v] == ((count_q[v] != '0) || push[v]))
    `OKR_ASSERT(head_stored_a,
                head_valid_q[v] && count_q[v] != '0
                |-> head_side_q[v].out_row == side_row_q[entry]
                    && head_side_q[v].first == side_first_q[entry]
                    && head_side_q[v].last == side_last_q[entry]
                    && head_side_q[v].len == side_len_q[entry]
                    && head_side_q[v].arrival == side_arrival_q[entry]
                    && head_side_q[v].out_vc == VcW'(v)
                    && head_side_q[v].out_col == my_col_i)
    `OKR_ASSERT(head_key_a,
                head_valid_q[v] |-> head_key_q[v] == '1 || head_key_q[v] == age_key(
                    now_i - head_side_q[v].arrival
                ))
    `OKR_ASSERT(head_bypass_a, head_valid_q[v] && count_q[v] == '0 |-> head_side_q[v] == in_side_q)
  end
`endif
  `OKR_ASSERT(no_same_entry_rw_a, in_valid_q && rd_valid_q |-> wr_entry != rd_entry_q)
  `OKR_ASSERT_KNOWN(flit_valid_known_a, flit_o.valid)
  `OKR_ASSERT_KNOWN(credit_known_a, credit_o)

endmodule
