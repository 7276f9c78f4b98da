// Input buffer of one port, from the ingress writes to the row bus.
module okr_inbuf #(
    parameter int unsigned NumCols = 8,
    parameter int unsigned Slots   = okr_pkg::IbufSlots  // smaller only in formal proofs
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  okr_pkg::ibuf_wr_t                            wr_i,
    input  okr_pkg::ibuf_rel_t                           rel_i,
    input  okr_pkg::ibuf_disc_t                          disc_i,
    input  logic                                         session_start_i,
    output okr_pkg::vc_credit_t   [                 1:0] free_o,           // [0] read, [1] walker
    output logic                  [                 1:0] free_residue_o,
    output logic                  [   okr_pkg::OccW-1:0] residue_count_o,
    output logic                                         empty_o,
    output logic                  [   okr_pkg::OccW-1:0] occupancy_o,
    output logic                  [   okr_pkg::OccW-1:0] free_count_o,
    output okr_pkg::int_flit_t                           row_o,
    input  okr_pkg::vc_credit_t   [okr_pkg::MaxCols-1:0] row_credit_i,
    input  okr_pkg::port_cfg_t                           cfg_i,
    input  logic                  [  okr_pkg::TimeW-1:0] now_i,
    output okr_pkg::port_events_t                        events_o,
    output okr_pkg::err_rec_t                            err_o
);

  import okr_pkg::*;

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

  localparam int unsigned ColIdxW = $clog2(NumCols);
  localparam int unsigned QueueCount = NumVcs * NumCols;
  localparam int unsigned QueueIdxW = VcW + ColIdxW;
  localparam int unsigned BankSize = Slots / IbufBanks;
  localparam int unsigned BankSizeW = $clog2(BankSize);
  localparam int unsigned SlotIdxW = BankW + BankSizeW;  // slot number bits, zero above
  localparam int unsigned BankCountW = $clog2(BankSize + 1);
  localparam int unsigned ChainW = 2 * SlotW + LenW;
  localparam int unsigned ClosedW = ChainW + 1;  // chain and open-age mark
  localparam int unsigned ClosedDepth = 8;
  localparam int unsigned ClosedCountW = $clog2(ClosedDepth + 1);
  localparam int unsigned DescW = $bits(pkt_desc_t) + VcW;
  localparam int unsigned EpochW = 2;  // top bits of the arrival stamp

  // READ REGISTER (from the scheduler)
  logic rd_valid;
  logic [SlotW-1:0] rd_slot;
  logic [QueueIdxW-1:0] rd_queue;
  logic rd_first;
  logic [BankW-1:0] rd_bank;
  logic rd_last;
  logic [SlotW-1:0] rd_next;
  logic read_go;
  logic yield;

  assign rd_bank = rd_slot[SlotIdxW-1-:BankW];
  assign read_go = rd_valid && !yield;

  // WRITE BANK CHOICE
  // The write avoids the bank of the read register. If no other bank has a free slot,
  // the write takes the read's bank and the read waits a cycle.
  logic [IbufBanks-1:0][BankCountW-1:0] bank_free_count;
  logic [IbufBanks-1:0][BankSizeW-1:0] bank_free_idx;
  logic [IbufBanks-1:0] bank_has_free;
  logic [IbufBanks-1:0] bank_candidate;
  logic [BankW-1:0] wr_bank;
  logic [BankW-1:0] wr_bank_last_q;
  logic alloc;
  logic [SlotW-1:0] wr_slot;

  always_comb begin
    for (int b = 0; b < IbufBanks; b++) begin
      bank_has_free[b]  = bank_free_count[b] != '0;
      bank_candidate[b] = bank_has_free[b] && !(rd_valid && rd_bank == BankW'(b));
    end
  end

  always_comb begin
    logic found;
    logic [BankW-1:0] bank;
    found   = 1'b0;
    wr_bank = rd_bank;
    for (int k = 1; k <= IbufBanks; k++) begin
      bank = wr_bank_last_q + BankW'(k);
      if (!found && bank_candidate[bank]) begin
        found   = 1'b1;
        wr_bank = bank;
      end
    end
  end

  assign yield   = wr_i.valid && rd_valid && (bank_candidate == '0);
  assign alloc   = wr_i.valid && bank_has_free[wr_bank];
  assign wr_slot = SlotW'({wr_bank, bank_free_idx[wr_bank]});

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_last_q <= '0;
    end else if (alloc) begin
      wr_bank_last_q <= wr_bank;
    end
  end

  // FLIT BANKS
  logic [IbufBanks-1:0][FlitW-1:0] bank_rdata;

  for (genvar b = 0; b < IbufBanks; b++) begin : gen_bank
    logic bank_we;
    logic bank_re;

    assign bank_we = alloc && wr_bank == BankW'(b);
    assign bank_re = read_go && rd_bank == BankW'(b);

    okr_ram_1rw #(
        .Depth(BankSize),
        .Width(FlitW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .req_i  (bank_we || bank_re),
        .we_i   (bank_we),
        .addr_i (bank_we ? wr_slot[BankSizeW-1:0] : rd_slot[BankSizeW-1:0]),
        .wdata_i(wr_i.data),
        .rdata_o(bank_rdata[b])
    );

    `OKR_ASSERT(one_access_a, !(bank_we && bank_re))
  end

  // FREES
  // The read side frees a slot the cycle after its read, the walker in the cycle it
  // reads the next pointer. A free of a slot that is not owned is dropped and reported.
  logic [1:0] free_req;
  logic [1:0][SlotW-1:0] free_slot;
  logic [1:0] free_ok;
  logic [1:0] double_free;
  logic [Slots-1:0] owned_q;

  logic out_valid_q;
  logic [SlotW-1:0] out_slot_q;
  logic [VcW-1:0] out_in_vc;
  logic walk_valid;
  logic [SlotW-1:0] walk_slot;
  logic [VcW-1:0] walk_vc;

  assign free_req[0] = out_valid_q;
  assign free_slot[0] = out_slot_q;
  assign free_req[1] = walk_valid;
  assign free_slot[1] = walk_slot;

  assign free_ok[0] = free_req[0] && owned_q[free_slot[0][SlotIdxW-1:0]];
  assign free_ok[1] = free_req[1] && owned_q[free_slot[1][SlotIdxW-1:0]]
      && !(free_req[0] && free_slot[0][SlotIdxW-1:0] == free_slot[1][SlotIdxW-1:0]);
  assign double_free = free_req & ~free_ok;

  assign free_o[0].valid = free_ok[0];
  assign free_o[0].vc = free_ok[0] ? out_in_vc : '0;
  assign free_o[1].valid = free_ok[1];
  assign free_o[1].vc = walk_vc;

  // FREE LISTS
  for (genvar b = 0; b < IbufBanks; b++) begin : gen_free_list
    logic [1:0] push;
    logic [1:0][BankSizeW-1:0] push_idx;

    always_comb begin
      for (int k = 0; k < 2; k++) begin
        push[k]     = free_ok[k] && free_slot[k][SlotIdxW-1-:BankW] == BankW'(b);
        push_idx[k] = free_slot[k][BankSizeW-1:0];
      end
    end

    okr_free_list #(
        .Depth(BankSize)
    ) u_free_list (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .pop_i     (alloc && wr_bank == BankW'(b)),
        .pop_idx_o (bank_free_idx[b]),
        .push_i    (push),
        .push_idx_i(push_idx),
        .count_o   (bank_free_count[b])
    );
  end

  // OWNERSHIP
  logic double_alloc;
  logic [Slots-1:0] kept;  // owned after this cycle's frees
  logic [Slots-1:0] owned_d;
  logic [OccW-1:0] occupancy_q;
  logic [OccW-1:0] occupancy_kept;
  logic [OccW-1:0] free_count;

  assign double_alloc = alloc && owned_q[wr_slot[SlotIdxW-1:0]];

  always_comb begin
    kept = owned_q;
    for (int k = 0; k < 2; k++) begin
      if (free_ok[k]) begin
        kept[free_slot[k][SlotIdxW-1:0]] = 1'b0;
      end
    end
    owned_d = kept;
    if (alloc) begin
      owned_d[wr_slot[SlotIdxW-1:0]] = 1'b1;
    end
    occupancy_kept = occupancy_q - OccW'(free_ok[0]) - OccW'(free_ok[1]);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owned_q     <= '0;
      occupancy_q <= '0;
    end else begin
      owned_q     <= owned_d;
      occupancy_q <= occupancy_kept + OccW'(alloc);
    end
  end

  // RESIDUE
  // The slots held when a session starts are its residue. The copy is taken after the
  // start cycle's frees, and nothing is written in that cycle, because no VC has a slot by
  // the counts.
  logic [Slots-1:0] residue_q;
  logic [ OccW-1:0] residue_count_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      free_residue_o[k] = free_ok[k] && residue_q[free_slot[k][SlotIdxW-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      residue_q       <= '0;
      residue_count_q <= '0;
    end else if (session_start_i) begin
      residue_q       <= kept;
      residue_count_q <= occupancy_kept;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (free_ok[k]) begin
          residue_q[free_slot[k][SlotIdxW-1:0]] <= 1'b0;
        end
      end
      residue_count_q <= residue_count_q - OccW'(free_residue_o[0]) - OccW'(free_residue_o[1]);
    end
  end

  assign residue_count_o = residue_count_q;

  always_comb begin
    free_count = '0;
    for (int b = 0; b < IbufBanks; b++) begin
      free_count = free_count + OccW'(bank_free_count[b]);
    end
  end

  // OPEN PACKETS
  // A non-first write that meets a discard of its open packet joins the discarded chain.
  logic [NumVcs-1:0] open_valid_q;
  logic [NumVcs-1:0][SlotW-1:0] open_head_q;
  logic [NumVcs-1:0][SlotW-1:0] open_tail_q;
  logic [NumVcs-1:0][LenW-1:0] open_len_q;

  logic disc_open;
  logic wr_starts;
  logic wr_joins_disc;
  logic chain_link;
  logic close;
  logic [SlotW-1:0] close_head;
  logic [LenW-1:0] close_len;

  assign disc_open = disc_i.valid && disc_i.open;
  assign wr_starts = wr_i.first || !open_valid_q[wr_i.vc];
  assign wr_joins_disc = alloc && !wr_starts && disc_open && disc_i.vc == wr_i.vc;
  assign chain_link = alloc && !wr_starts;
  assign close = alloc && wr_i.last && !wr_joins_disc;
  assign close_head = wr_starts ? wr_slot : open_head_q[wr_i.vc];
  assign close_len = wr_starts ? LenW'(1) : open_len_q[wr_i.vc] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= '0;
      open_head_q  <= '0;
      open_tail_q  <= '0;
      open_len_q   <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (disc_open && disc_i.vc == VcW'(v)) begin
          open_valid_q[v] <= 1'b0;
        end
        if (alloc && wr_i.vc == VcW'(v)) begin
          if (wr_starts) begin
            open_valid_q[v] <= !wr_i.last;
            open_head_q[v]  <= wr_slot;
            open_tail_q[v]  <= wr_slot;
            open_len_q[v]   <= LenW'(1);
          end else if (!wr_joins_disc) begin
            open_valid_q[v] <= !wr_i.last;
            open_tail_q[v]  <= wr_slot;
            open_len_q[v]   <= open_len_q[v] + 1'b1;
          end
        end
      end
    end
  end

  // OPEN PACKET AGE
  // A packet held open for 1,024 cycles or more has a wrapped stamp at its release. Each VC
  // keeps the top two time bits of its header write, the cycle of the stamp, and marks the
  // packet once they are three behind, at an age between 513 and 1,023. The mark is taken at
  // the tail. That is enough because the checker releases a closed packet far sooner than the
  // 256 cycles it would need to pass that window unmarked.
  logic [EpochW-1:0] now_epoch;
  logic [NumVcs-1:0][EpochW-1:0] open_epoch_q;
  logic [NumVcs-1:0] open_old_q;
  logic close_old;

  assign now_epoch = now_i[TimeW-1-:EpochW];
  assign close_old = !wr_starts && open_old_q[wr_i.vc];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_epoch_q <= '0;
      open_old_q   <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (alloc && wr_starts && wr_i.vc == VcW'(v)) begin
          open_epoch_q[v] <= now_epoch;
          open_old_q[v]   <= 1'b0;
        end else if (now_epoch - open_epoch_q[v] == EpochW'(3)) begin
          open_old_q[v] <= 1'b1;
        end
      end
    end
  end

  // CLOSED PACKETS
  // Closed packets of each input VC wait in order for the release or discard decision.
  logic [NumVcs-1:0] closed_push;
  logic [NumVcs-1:0] closed_pop;
  logic [NumVcs-1:0] closed_ready;
  logic [NumVcs-1:0] closed_valid;
  logic [NumVcs-1:0][ClosedW-1:0] closed_data;
  logic [NumVcs-1:0][ClosedCountW-1:0] unused_closed_count;

  for (genvar v = 0; v < NumVcs; v++) begin : gen_closed
    assign closed_push[v] = close && wr_i.vc == VcW'(v);
    assign closed_pop[v] = (rel_i.valid && rel_i.vc == VcW'(v))
        || (disc_i.valid && !disc_i.open && disc_i.vc == VcW'(v));

    okr_fifo #(
        .Depth(ClosedDepth),
        .Width(ClosedW)
    ) u_closed (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .in_valid_i (closed_push[v]),
        .in_ready_o (closed_ready[v]),
        .in_data_i  ({close_head, wr_slot, close_len, close_old}),
        .out_valid_o(closed_valid[v]),
        .out_ready_i(closed_pop[v]),
        .out_data_o (closed_data[v]),
        .count_o    (unused_closed_count[v])
    );
  end

  // RELEASE
  logic [SlotW-1:0] rel_head;
  logic [SlotW-1:0] rel_tail;
  logic [LenW-1:0] rel_len;
  logic [QueueIdxW-1:0] rel_queue;
  logic rel_open_old;

  assign {rel_head, rel_tail, rel_len, rel_open_old} = closed_data[rel_i.vc];
  assign rel_queue = {rel_i.desc.out_vc, rel_i.desc.out_col[ColIdxW-1:0]};

  // DISCARD
  logic [SlotW-1:0] disc_head;
  logic [SlotW-1:0] disc_tail;
  logic [SlotW-1:0] closed_disc_head;
  logic [SlotW-1:0] closed_disc_tail;
  logic [ LenW-1:0] unused_disc_len;
  logic             unused_disc_old;

  assign {closed_disc_head, closed_disc_tail, unused_disc_len, unused_disc_old} =
      closed_data[disc_i.vc];
  assign disc_head = disc_i.open ? open_head_q[disc_i.vc] : closed_disc_head;
  assign disc_tail = !disc_i.open ? closed_disc_tail
      : (wr_joins_disc ? wr_slot : open_tail_q[disc_i.vc]);

  logic walk_link_valid;
  logic [SlotW-1:0] walk_link_slot;
  logic [SlotW-1:0] walk_link_next;
  logic [SlotW-1:0] walk_next;
  logic walk_busy;

  okr_inbuf_walker u_walker (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .append_i     (disc_i.valid),
      .append_vc_i  (disc_i.vc),
      .append_head_i(disc_head),
      .append_tail_i(disc_tail),
      .walk_valid_o (walk_valid),
      .walk_slot_o  (walk_slot),
      .walk_vc_o    (walk_vc),
      .walk_next_i  (walk_next),
      .link_valid_o (walk_link_valid),
      .link_slot_o  (walk_link_slot),
      .link_next_o  (walk_link_next),
      .busy_o       (walk_busy)
  );

  // SCHEDULER
  logic sched_link_valid;
  logic [SlotW-1:0] sched_link_slot;
  logic [SlotW-1:0] sched_link_next;
  logic sched_busy;

  okr_inbuf_sched #(
      .NumCols(NumCols)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .append_i      (rel_i.valid),
      .append_queue_i(rel_queue),
      .append_head_i (rel_head),
      .append_tail_i (rel_tail),
      .yield_i       (yield),
      .rd_next_i     (rd_next),
      .rd_last_i     (rd_last),
      .rd_valid_o    (rd_valid),
      .rd_slot_o     (rd_slot),
      .rd_queue_o    (rd_queue),
      .rd_first_o    (rd_first),
      .link_valid_o  (sched_link_valid),
      .link_slot_o   (sched_link_slot),
      .link_next_o   (sched_link_next),
      .row_credit_i  (row_credit_i),
      .busy_o        (sched_busy)
  );

  // NEXT POINTERS AND LAST MARKS
  // Three writers never share a slot: the open chain's tail, a queue's tail and a
  // garbage list's tail.
  logic [SlotW-1:0] next_q [Slots];
  logic [Slots-1:0] last_q;

  always_ff @(posedge clk_i) begin
    if (chain_link) begin
      next_q[open_tail_q[wr_i.vc][SlotIdxW-1:0]] <= wr_slot;
    end
    if (sched_link_valid) begin
      next_q[sched_link_slot[SlotIdxW-1:0]] <= sched_link_next;
    end
    if (walk_link_valid) begin
      next_q[walk_link_slot[SlotIdxW-1:0]] <= walk_link_next;
    end
    if (alloc) begin
      last_q[wr_slot[SlotIdxW-1:0]] <= wr_i.last;
    end
  end

  assign rd_next   = next_q[rd_slot[SlotIdxW-1:0]];
  assign rd_last   = last_q[rd_slot[SlotIdxW-1:0]];
  assign walk_next = next_q[walk_slot[SlotIdxW-1:0]];

  // DESCRIPTORS
  // Written at release and read with the header. Later flits of the packet take the
  // copy kept per queue, because the header slot may be reused once it is read.
  logic desc_re;
  logic [DescW-1:0] desc_rdata;
  pkt_desc_t hdr_desc;
  logic [VcW-1:0] hdr_in_vc;

  assign desc_re = read_go && rd_first;

  okr_ram_1r1w #(
      .Depth(Slots),
      .Width(DescW)
  ) u_desc (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (rel_i.valid),
      .waddr_i(rel_head[SlotIdxW-1:0]),
      .wdata_i({rel_i.desc, rel_i.vc}),
      .re_i   (desc_re),
      .raddr_i(rd_slot[SlotIdxW-1:0]),
      .rdata_o(desc_rdata)
  );

  assign {hdr_desc, hdr_in_vc} = desc_rdata;

  // READ OUTPUT STAGE
  logic [QueueIdxW-1:0] out_queue_q;
  logic out_first_q;
  logic out_last_q;
  logic [RowW-1:0] cur_row_q[QueueCount];
  logic [LenW-1:0] cur_len_q[QueueCount];
  logic [TimeW-1:0] cur_arrival_q[QueueCount];
  logic [VcW-1:0] cur_in_vc_q[QueueCount];
  logic [RowW-1:0] out_row;
  logic [LenW-1:0] out_len;
  logic [TimeW-1:0] out_arrival;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_slot_q  <= '0;
      out_queue_q <= '0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= read_go;
      if (read_go) begin
        out_slot_q  <= rd_slot;
        out_queue_q <= rd_queue;
        out_first_q <= rd_first;
        out_last_q  <= rd_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q && out_first_q) begin
      cur_row_q[out_queue_q]     <= hdr_desc.out_row;
      cur_len_q[out_queue_q]     <= hdr_desc.len;
      cur_arrival_q[out_queue_q] <= hdr_desc.arrival;
      cur_in_vc_q[out_queue_q]   <= hdr_in_vc;
    end
  end

  assign out_row     = out_first_q ? hdr_desc.out_row : cur_row_q[out_queue_q];
  assign out_len     = out_first_q ? hdr_desc.len : cur_len_q[out_queue_q];
  assign out_arrival = out_first_q ? hdr_desc.arrival : cur_arrival_q[out_queue_q];
  assign out_in_vc   = out_first_q ? hdr_in_vc : cur_in_vc_q[out_queue_q];

  // OLD PACKETS
  // A packet can wait here longer than its arrival stamp takes to wrap. It is marked old
  // while its age is between 512 and 1023, and then leaves with a stamp 512 cycles back,
  // so the switch ranks it as old rather than young.
  logic [     Slots-1:0][EpochW-1:0] slot_epoch_q;
  logic [     Slots-1:0]             slot_old_q;
  logic [QueueCount-1:0]             cur_old_q;
  logic                              rel_old;
  logic                              out_old;
  logic [     TimeW-1:0]             rel_age;

  assign rel_age = now_i - rel_i.desc.arrival;
  assign rel_old = rel_age[TimeW-1] || rel_open_old;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_epoch_q <= '0;
      slot_old_q   <= '0;
      cur_old_q    <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (rel_i.valid && (rel_head == SlotW'(s))) begin
          slot_epoch_q[s] <= rel_i.desc.arrival[TimeW-1-:EpochW];
          slot_old_q[s]   <= rel_old;
        end else if (now_epoch - slot_epoch_q[s] == EpochW'(3)) begin
          slot_old_q[s] <= 1'b1;
        end
      end
      for (int q = 0; q < QueueCount; q++) begin
        if (out_valid_q && out_first_q && (out_queue_q == QueueIdxW'(q))) begin
          cur_old_q[q] <= slot_old_q[out_slot_q[SlotIdxW-1:0]];
        end else if (now_epoch - cur_arrival_q[q][TimeW-1-:EpochW] == EpochW'(3)) begin
          cur_old_q[q] <= 1'b1;
        end
      end
    end
  end

  assign out_old = out_first_q ? slot_old_q[out_slot_q[SlotIdxW-1:0]] : cur_old_q[out_queue_q];

  // ROW BUS REGISTER
  logic row_valid_q;
  flit_side_t row_side_q;
  logic [FlitW-1:0] row_data_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
      row_side_q  <= '0;
    end else begin
      row_valid_q <= out_valid_q;
      if (out_valid_q) begin
        row_side_q.out_row <= out_row;
        row_side_q.out_col <= ColW'(out_queue_q[ColIdxW-1:0]);
        row_side_q.out_vc  <= out_queue_q[QueueIdxW-1-:VcW];
        row_side_q.first   <= out_first_q;
        row_side_q.last    <= out_last_q;
        row_side_q.len     <= out_len;
        row_side_q.arrival <= out_old ? now_i - TimeW'(512) : out_arrival;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q) begin
      row_data_q <= bank_rdata[out_slot_q[SlotIdxW-1-:BankW]];
    end
  end

  assign row_o.valid = row_valid_q;
  assign row_o.side  = row_side_q;
  assign row_o.data  = row_data_q;

  // LEAK DETECTION
  // The buffer is idle with slots owned, nothing released is waiting and nothing moves.
  logic leak_idle;
  logic leak_fire;
  logic leak_done_q;
  logic [TimeoutW-1:0] leak_count_q;

  assign leak_idle = occupancy_q != '0 && !wr_i.valid && !rel_i.valid && !disc_i.valid
      && !sched_busy && !out_valid_q && !walk_busy;
  assign leak_fire = leak_idle && !leak_done_q && cfg_i.leak_timeout != '0
      && leak_count_q + 1'b1 == cfg_i.leak_timeout;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      leak_count_q <= '0;
      leak_done_q  <= 1'b0;
    end else if (!leak_idle) begin
      leak_count_q <= '0;
      leak_done_q  <= 1'b0;
    end else if (!leak_done_q && cfg_i.leak_timeout != '0) begin
      leak_count_q <= leak_count_q + 1'b1;
      leak_done_q  <= leak_fire;
    end
  end

  // EVENTS AND ERROR RECORD
  port_events_t events_d;
  port_events_t events_q;
  err_rec_t err_d;
  err_rec_t err_q;

  always_comb begin
    events_d = '0;
    events_d.cause[CauseDoubleAlloc] = cnt_inc_t'(double_alloc);
    events_d.cause[CauseDoubleFree] = cnt_inc_t'(double_free[0]) + cnt_inc_t'(double_free[1]);
    events_d.cause[CauseLeak] = cnt_inc_t'(leak_fire);

    err_d = '0;
    if (double_alloc) begin
      err_d.valid  = 1'b1;
      err_d.cause  = CauseDoubleAlloc;
      err_d.detail = DetailW'(wr_slot);
    end else if (double_free[0]) begin
      err_d.valid  = 1'b1;
      err_d.cause  = CauseDoubleFree;
      err_d.detail = DetailW'(free_slot[0]);
    end else if (double_free[1]) begin
      err_d.valid  = 1'b1;
      err_d.cause  = CauseDoubleFree;
      err_d.detail = DetailW'(free_slot[1]);
    end else if (leak_fire) begin
      err_d.valid  = 1'b1;
      err_d.cause  = CauseLeak;
      err_d.detail = DetailW'(occupancy_q);
    end

    // One record per cycle, and the other faults of the cycle are reported as lost
    err_d.lost = UnitLostW'(double_alloc) + UnitLostW'(double_free[0]) +
                 UnitLostW'(double_free[1]) + UnitLostW'(leak_fire) - UnitLostW'(err_d.valid);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
      err_q    <= '0;
    end else begin
      events_q <= events_d;
      err_q    <= err_d;
    end
  end

  assign events_o     = events_q;
  assign err_o        = err_q;

  // STATUS
  assign empty_o      = occupancy_q == '0 && !walk_busy;
  assign occupancy_o  = occupancy_q;
  assign free_count_o = free_count;

  // Only the leak timeout is used here.
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ASSERTIONS
  if (Slots != IbufBanks * (1 << BankSizeW) || SlotIdxW > SlotW) begin : gen_slots_check
    $error("okr_inbuf: Slots must be a power of two from 8 to 256");
  end

  // Ownership
  `OKR_ASSERT(alloc_unowned_a, alloc |-> !owned_q[wr_slot[SlotIdxW-1:0]])
  `OKR_ASSERT(free_read_owned_a, free_req[0] |-> owned_q[free_slot[0][SlotIdxW-1:0]])
  `OKR_ASSERT(free_walk_owned_a, free_req[1] |-> owned_q[free_slot[1][SlotIdxW-1:0]])
  `OKR_ASSERT(free_distinct_a, free_req == 2'b11 |-> free_slot[0] != free_slot[1])
  `OKR_ASSERT(read_owned_a, read_go |-> owned_q[rd_slot[SlotIdxW-1:0]])
  `OKR_ASSERT(occupancy_sum_a, 32'(occupancy_q) + 32'(free_count) == Slots)
  `OKR_ASSERT(occupancy_bitmap_a, 32'(occupancy_q) == $countones(owned_q))

  // Residue
  `OKR_ASSERT(residue_owned_a, (residue_q & ~owned_q) == '0)
  `OKR_ASSERT(residue_count_a, 32'(residue_count_q) == $countones(residue_q))
  `OKR_ASSERT(no_write_at_start_a, session_start_i |-> !wr_i.valid)

  // Write side
  `OKR_ASSERT(write_has_slot_a, wr_i.valid |-> bank_has_free != '0)
  `OKR_ASSERT(write_continues_a, wr_i.valid && !wr_i.first |-> open_valid_q[wr_i.vc])
  `OKR_ASSERT(
      write_first_on_open_a,
      wr_i.valid && wr_i.first && open_valid_q[wr_i.vc] |-> disc_open && disc_i.vc == wr_i.vc)
  `OKR_ASSERT(closed_fits_a, closed_push == '0 || (closed_push & closed_ready) != '0)

  // Decisions
  `OKR_ASSERT(disc_open_has_chain_a, disc_open |-> open_valid_q[disc_i.vc])
  `OKR_ASSERT(rel_has_packet_a, rel_i.valid |-> closed_valid[rel_i.vc])
  `OKR_ASSERT(disc_has_packet_a, disc_i.valid && !disc_i.open |-> closed_valid[disc_i.vc])
  `OKR_ASSERT(rel_disc_distinct_a,
              rel_i.valid && disc_i.valid && !disc_i.open |-> rel_i.vc != disc_i.vc)
  `OKR_ASSERT(rel_len_a, rel_i.valid |-> rel_i.desc.len == rel_len)
  `OKR_ASSERT(rel_col_a, rel_i.valid |-> 32'(rel_i.desc.out_col) < NumCols)

  // Descriptors and read
  `OKR_ASSERT(desc_no_collision_a, rel_i.valid && desc_re |-> rel_head != rd_slot)
  `OKR_ASSERT(
      header_queue_a,
      out_valid_q && out_first_q |-> {hdr_desc.out_vc, hdr_desc.out_col[ColIdxW-1:0]} == out_queue_q)
  `OKR_ASSERT(header_len_a, out_valid_q && out_first_q |-> out_last_q == (hdr_desc.len == LenW'(1)))
  `OKR_ASSERT_KNOWN(row_valid_known_a, row_o.valid)
  `OKR_ASSERT_KNOWN(free_valid_known_a, {free_o[0].valid, free_o[1].valid})

`ifndef OKR_NO_ASSERT
  // True age
  // The cycle of each header write follows its packet to the row bus. A packet whose true
  // age is 512 or more must be released old and leave with a stamp in the old range, and a
  // younger one with a stamp no younger than itself.
  localparam int unsigned CycleW = 32;
  localparam int unsigned ClosedPtrW = $clog2(ClosedDepth);

  logic [CycleW-1:0] check_cycle_q;
  logic [NumVcs-1:0][CycleW-1:0] check_open_q;
  logic [CycleW-1:0] check_closed_q[NumVcs][ClosedDepth];
  logic [NumVcs-1:0][ClosedPtrW-1:0] check_push_ptr_q;
  logic [NumVcs-1:0][ClosedPtrW-1:0] check_pop_ptr_q;
  logic [CycleW-1:0] check_slot_q[Slots];
  logic [CycleW-1:0] check_queue_q[QueueCount];
  logic [CycleW-1:0] check_row_q;
  logic [CycleW-1:0] check_close;
  logic [CycleW-1:0] check_rel;
  logic [CycleW-1:0] check_out;
  logic [CycleW-1:0] check_rel_age;
  logic [CycleW-1:0] check_row_age;
  logic [CycleW-1:0] check_row_floor;
  logic [TimeW-1:0] check_row_rank;

  assign check_close = wr_starts ? check_cycle_q : check_open_q[wr_i.vc];
  assign check_rel = check_closed_q[rel_i.vc][check_pop_ptr_q[rel_i.vc]];
  assign check_out = out_first_q ? check_slot_q[out_slot_q[SlotIdxW-1:0]]
      : check_queue_q[out_queue_q];
  assign check_rel_age = check_cycle_q - check_rel;
  assign check_row_age = check_cycle_q - check_row_q;
  assign check_row_floor = check_row_age < CycleW'(512) ? check_row_age : CycleW'(512);
  assign check_row_rank = now_i - row_side_q.arrival;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      check_cycle_q    <= '0;
      check_open_q     <= '0;
      check_push_ptr_q <= '0;
      check_pop_ptr_q  <= '0;
      check_row_q      <= '0;
    end else begin
      check_cycle_q <= check_cycle_q + 1'b1;
      for (int v = 0; v < NumVcs; v++) begin
        if (alloc && wr_starts && wr_i.vc == VcW'(v)) begin
          check_open_q[v] <= check_cycle_q;
        end
        if (closed_push[v]) begin
          check_push_ptr_q[v] <= check_push_ptr_q[v] + 1'b1;
        end
        if (closed_pop[v]) begin
          check_pop_ptr_q[v] <= check_pop_ptr_q[v] + 1'b1;
        end
      end
      if (out_valid_q) begin
        check_row_q <= check_out;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close) begin
      check_closed_q[wr_i.vc][check_push_ptr_q[wr_i.vc]] <= check_close;
    end
    if (rel_i.valid) begin
      check_slot_q[rel_head[SlotIdxW-1:0]] <= check_rel;
    end
    if (out_valid_q && out_first_q) begin
      check_queue_q[out_queue_q] <= check_slot_q[out_slot_q[SlotIdxW-1:0]];
    end
  end

  `OKR_ASSERT(release_old_a, rel_i.valid && check_rel_age >= CycleW'(512) |-> rel_old)
  `OKR_ASSERT(row_age_a, row_valid_q |-> CycleW'(check_row_rank) >= check_row_floor)
`endif

endmodule
