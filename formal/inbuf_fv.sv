// Formal harness: exclusive ownership of the slots of one input buffer at a reduced size.
module okr_inbuf_fv
  import okr_pkg::*;
#(
    parameter int unsigned Slots = 16,
    parameter int unsigned IngressVcs = 2,  // VCs that carry traffic in the chain proof
    parameter int unsigned OutVcs = 8,  // output VCs that released packets take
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
  // The unit releases its registers one cycle later through its reset stage, and the
  // models and checks here release with them.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = u_dut.rst_n;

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
      .rst_ni         (started_q),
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

`ifdef FV_CHAINS
  // INGRESS MODEL
  // The ingress writes the flits of a packet in order on its VC, and starts a packet over
  // an open one only while it discards that one. It releases or discards only closed
  // packets that it holds, one decision per VC and cycle, and keeps at most eight closed
  // packets per VC. It writes only while the buffer has a free slot, which the rx
  // accounting ensures in the router. Traffic uses the first IngressVcs VCs and releases
  // take the first OutVcs output VCs.
  localparam int unsigned ClosedDepth = 8;
  localparam int unsigned ClosedCountW = $clog2(ClosedDepth + 1);

  logic [NumVcs-1:0]                   model_open_q;
  logic [NumVcs-1:0][ClosedCountW-1:0] model_closed_q;
  logic                                wr_joins;
  logic                                wr_closes;
  logic                                disc_closed;

  assign wr_joins = wr_i.valid && !wr_i.first && disc_i.valid && disc_i.open
      && disc_i.vc == wr_i.vc;
  assign wr_closes = wr_i.valid && wr_i.last && !wr_joins;
  assign disc_closed = disc_i.valid && !disc_i.open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_open_q   <= '0;
      model_closed_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (disc_i.valid && disc_i.open && disc_i.vc == VcW'(v)) begin
          model_open_q[v] <= 1'b0;
        end
        if (wr_i.valid && wr_i.vc == VcW'(v) && !wr_joins) begin
          model_open_q[v] <= !wr_i.last;
        end
        model_closed_q[v] <= model_closed_q[v] + ClosedCountW'(wr_closes && wr_i.vc == VcW'(v))
            - ClosedCountW'((rel_i.valid && rel_i.vc == VcW'(v))
                            || (disc_closed && disc_i.vc == VcW'(v)));
      end
    end
  end

  write_slot_m: assume property (@(posedge clk_i) !wr_i.valid || free_count != '0);
  write_vc_m: assume property (@(posedge clk_i) !wr_i.valid || 32'(wr_i.vc) < IngressVcs);
  write_open_m:
  assume property (@(posedge clk_i) !wr_i.valid || wr_i.first || model_open_q[wr_i.vc]);
  write_first_m:
  assume property (@(posedge clk_i) !wr_i.valid || !wr_i.first || !model_open_q[wr_i.vc]
                   || (disc_i.valid && disc_i.open && disc_i.vc == wr_i.vc));
  write_close_m:
  assume property (@(posedge clk_i) !wr_closes || 32'(model_closed_q[wr_i.vc]) < ClosedDepth);
  release_vc_m: assume property (@(posedge clk_i) !rel_i.valid || 32'(rel_i.desc.out_vc) < OutVcs);
  release_held_m:
  assume property (@(posedge clk_i) !rel_i.valid || model_closed_q[rel_i.vc] != '0);
  discard_held_m:
  assume property (@(posedge clk_i) !disc_closed || (model_closed_q[disc_i.vc] != '0
                   && !(rel_i.valid && rel_i.vc == disc_i.vc)));
  discard_open_m:
  assume property (@(posedge clk_i) !disc_i.valid || !disc_i.open || model_open_q[disc_i.vc]);

  // DESIGN STATE BY CHAIN
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned QueueCount = NumVcs * NumCols;
  localparam int unsigned EntryW = $clog2(ClosedDepth);

  logic [NumVcs-1:0][ClosedDepth-1:0][SlotW-1:0] closed_head;
  logic [NumVcs-1:0][ClosedDepth-1:0][SlotW-1:0] closed_tail;
  logic [NumVcs-1:0][ClosedDepth-1:0]            closed_live;
  logic [NumVcs-1:0][     EntryW-1:0]            closed_rd;
  logic [NumVcs-1:0][     EntryW-1:0]            closed_wr;
  logic [NumVcs-1:0][ClosedCountW-1:0]           closed_count;

  // A closed entry is the chain's head, tail and length, then the open-age mark
  localparam int unsigned MarkW = 1;

  for (genvar v = 0; v < NumVcs; v++) begin : gen_closed
    assign closed_rd[v] = u_dut.gen_closed[v].u_closed.rd_ptr_q;
    assign closed_wr[v] = u_dut.gen_closed[v].u_closed.wr_ptr_q;
    assign closed_count[v] = u_dut.gen_closed[v].u_closed.count_q;
    for (genvar e = 0; e < ClosedDepth; e++) begin : gen_entry
      assign closed_head[v][e] = u_dut.gen_closed[v].u_closed.data_q[e][MarkW+LenW+SlotW+:SlotW];
      assign closed_tail[v][e] = u_dut.gen_closed[v].u_closed.data_q[e][MarkW+LenW+:SlotW];
      assign closed_live[v][e] = 32'(EntryW'(EntryW'(e) - closed_rd[v])) < 32'(closed_count[v]);
    end
  end

  logic [Slots-1:0][SlotW-1:0] next_slot;
  logic [Slots-1:0]            last_flag;

  for (genvar s = 0; s < Slots; s++) begin : gen_next
    assign next_slot[s] = u_dut.next_q[s];
    assign last_flag[s] = u_dut.last_q[s];
  end

  logic [QueueCount-1:0]            queue_valid;
  logic [QueueCount-1:0][SlotW-1:0] queue_head;
  logic [QueueCount-1:0][SlotW-1:0] queue_tail;

  // The queue in the read register is checked out, and its chain starts at the read slot.
  always_comb begin
    for (int q = 0; q < QueueCount; q++) begin
      queue_valid[q] = !u_dut.u_sched.empty_q[q];
      queue_head[q]  = u_dut.u_sched.head_q[q];
      queue_tail[q]  = u_dut.u_sched.tail_q[q];
      if (u_dut.u_sched.rd_valid_q && 32'(u_dut.u_sched.rd_queue_q) == q) begin
        queue_valid[q] = 1'b1;
        queue_head[q]  = u_dut.u_sched.rd_slot_q;
      end
    end
  end

  // CHAIN OWNERS
  // Every slot carries the chain that owns it, and the slots of a chain are kept in a
  // strict order (before_q) that the next pointers follow. When chains are joined, the
  // slots that stay in their chain come first, then the slots that move in, then a slot
  // written in the same cycle.
  localparam logic [2:0] OwnFree = 3'd0;
  localparam logic [2:0] OwnOpen = 3'd1;
  localparam logic [2:0] OwnClosed = 3'd2;
  localparam logic [2:0] OwnQueue = 3'd3;
  localparam logic [2:0] OwnWalk = 3'd4;
  localparam logic [2:0] OwnRead = 3'd5;  // read, freed in the next cycle

  typedef struct packed {
    logic [2:0]        kind;
    logic [3:0]        index;  // VC, or queue
    logic [EntryW-1:0] entry;  // closed packet
  } owner_t;

  owner_t [Slots-1:0]            owner_q;
  owner_t [Slots-1:0]            owner_d;
  logic   [Slots-1:0][Slots-1:0] before_q;
  logic   [Slots-1:0][Slots-1:0] before_d;
  logic   [Slots-1:0][      1:0] stage;

  function automatic logic [SlotIdxW-1:0] slot_index(logic [SlotW-1:0] slot);
    return slot[SlotIdxW-1:0];
  endfunction

  function automatic logic is_chained(owner_t own);
    return own.kind inside {OwnOpen, OwnClosed, OwnQueue, OwnWalk};
  endfunction

  owner_t         new_owner;
  logic [VcW-1:0] disc_vc;
  logic [VcW-1:0] rel_vc;

  assign disc_vc = disc_i.vc;
  assign rel_vc  = rel_i.vc;

  always_comb begin
    new_owner = '{kind: OwnOpen, index: 4'(wr_i.vc), entry: '0};
    if (u_dut.wr_joins_disc) begin
      new_owner = '{kind: OwnWalk, index: 4'(wr_i.vc), entry: '0};
    end else if (u_dut.close) begin
      new_owner = '{kind: OwnClosed, index: 4'(wr_i.vc), entry: closed_wr[wr_i.vc]};
    end

    for (int s = 0; s < Slots; s++) begin
      owner_d[s] = owner_q[s];

      // Decisions and closes
      if (disc_i.valid && disc_i.open && owner_q[s].kind == OwnOpen
          && owner_q[s].index == 4'(disc_vc)) begin
        owner_d[s] = '{kind: OwnWalk, index: 4'(disc_vc), entry: '0};
      end else if (disc_closed && owner_q[s].kind == OwnClosed
                   && owner_q[s].index == 4'(disc_vc)
                   && owner_q[s].entry == closed_rd[disc_vc]) begin
        owner_d[s] = '{kind: OwnWalk, index: 4'(disc_vc), entry: '0};
      end else if (rel_i.valid && owner_q[s].kind == OwnClosed
                   && owner_q[s].index == 4'(rel_vc) && owner_q[s].entry == closed_rd[rel_vc]) begin
        owner_d[s] = '{kind: OwnQueue, index: 4'(u_dut.rel_queue), entry: '0};
      end else if (u_dut.close && !u_dut.wr_starts && owner_q[s].kind == OwnOpen
                   && owner_q[s].index == 4'(wr_i.vc)) begin
        owner_d[s] = '{kind: OwnClosed, index: 4'(wr_i.vc), entry: closed_wr[wr_i.vc]};
      end

      // Reads and frees
      if (u_dut.read_go && owner_q[s].kind == OwnQueue
          && slot_index(u_dut.rd_slot) == SlotIdxW'(s)) begin
        owner_d[s] = '{kind: OwnRead, index: '0, entry: '0};
      end
      if (u_dut.out_valid_q && slot_index(u_dut.out_slot_q) == SlotIdxW'(s)) begin
        owner_d[s] = '0;
      end
      if (u_dut.walk_valid && slot_index(u_dut.walk_slot) == SlotIdxW'(s)) begin
        owner_d[s] = '0;
      end

      // Write
      stage[s] = (owner_d[s] == owner_q[s]) ? 2'd0 : 2'd1;
      if (u_dut.alloc && slot_index(u_dut.wr_slot) == SlotIdxW'(s)) begin
        owner_d[s] = new_owner;
        stage[s]   = 2'd2;
      end
    end

    for (int s = 0; s < Slots; s++) begin
      for (int t = 0; t < Slots; t++) begin
        before_d[s][t] = is_chained(owner_d[s]) && owner_d[s] == owner_d[t]
            && ((stage[s] != 2'd2 && stage[t] != 2'd2 && owner_q[s] == owner_q[t])
                ? before_q[s][t] : stage[s] < stage[t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q  <= '0;
      before_q <= '0;
    end else begin
      owner_q  <= owner_d;
      before_q <= before_d;
    end
  end

  // Ends of the chain that owns each slot
  logic [Slots-1:0]            chained;
  logic [Slots-1:0]            end_valid;
  logic [Slots-1:0][SlotW-1:0] end_head;
  logic [Slots-1:0][SlotW-1:0] end_tail;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      chained[s]   = is_chained(owner_q[s]);
      end_valid[s] = 1'b0;
      end_head[s]  = '0;
      end_tail[s]  = '0;
      case (owner_q[s].kind)
        OwnOpen: begin
          end_valid[s] = 32'(owner_q[s].index) < IngressVcs
              && u_dut.open_valid_q[owner_q[s].index[VcW-1:0]];
          end_head[s] = u_dut.open_head_q[owner_q[s].index[VcW-1:0]];
          end_tail[s] = u_dut.open_tail_q[owner_q[s].index[VcW-1:0]];
        end
        OwnClosed: begin
          end_valid[s] = 32'(owner_q[s].index) < IngressVcs
              && closed_live[owner_q[s].index[VcW-1:0]][owner_q[s].entry];
          end_head[s] = closed_head[owner_q[s].index[VcW-1:0]][owner_q[s].entry];
          end_tail[s] = closed_tail[owner_q[s].index[VcW-1:0]][owner_q[s].entry];
        end
        OwnQueue: begin
          end_valid[s] = queue_valid[owner_q[s].index];
          end_head[s]  = queue_head[owner_q[s].index];
          end_tail[s]  = queue_tail[owner_q[s].index];
        end
        OwnWalk: begin
          end_valid[s] = 32'(owner_q[s].index) < IngressVcs
              && u_dut.u_walker.list_valid_q[owner_q[s].index[VcW-1:0]];
          end_head[s] = u_dut.u_walker.list_head_q[owner_q[s].index[VcW-1:0]];
          end_tail[s] = u_dut.u_walker.list_tail_q[owner_q[s].index[VcW-1:0]];
        end
        default: ;
      endcase
    end
  end

  // CHAIN INVARIANTS
  // The order is strict and total on the slots of each chain and relates no others. The
  // head comes first and the tail last, and every other slot's next pointer names the slot
  // right after it. So every chain runs from its head to its tail through all of its slots,
  // and no slot is on two chains.
  logic [Slots-1:0] slot_ok;
  logic [Slots-1:0] order_ok;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic [SlotW-1:0] next;
      logic             has_before;
      logic             has_after;
      next = next_slot[s];
      slot_ok[s] = u_dut.owned_q[s] == (owner_q[s].kind != OwnFree)
          && (owner_q[s].kind == OwnRead)
             == (u_dut.out_valid_q && slot_index(u_dut.out_slot_q) == SlotIdxW'(s))
          && owner_q[s].kind <= OwnRead
          && (owner_q[s].kind == OwnClosed || owner_q[s].entry == '0)
          && (chained[s] || owner_q[s].index == '0);
      has_before = 1'b0;
      has_after  = 1'b0;
      for (int t = 0; t < Slots; t++) begin
        has_before |= before_q[t][s];
        has_after  |= before_q[s][t];
      end
      if (chained[s]) begin
        slot_ok[s] &= end_valid[s]
            && (!has_before || slot_index(end_head[s]) != SlotIdxW'(s))
            && (!has_after || slot_index(end_tail[s]) != SlotIdxW'(s));
        if (slot_index(end_tail[s]) != SlotIdxW'(s)) begin
          slot_ok[s] &= 32'(next) < Slots && before_q[s][slot_index(next)];
          for (int u = 0; u < Slots; u++) begin
            slot_ok[s] &= !(before_q[s][u] && before_q[u][slot_index(next)]);
          end
        end
      end

      order_ok[s] = !before_q[s][s];
      for (int t = 0; t < Slots; t++) begin
        if (before_q[s][t]) begin
          order_ok[s] &= chained[s] && owner_q[t] == owner_q[s];
          for (int u = 0; u < Slots; u++) begin
            order_ok[s] &= !before_q[t][u] || before_q[s][u];
          end
        end
        if (t != s && chained[s] && owner_q[t] == owner_q[s]) begin
          order_ok[s] &= before_q[s][t] || before_q[t][s];
        end
      end
    end
  end

  // The ends of every live chain are owned by it, and packets end on a last flit.
  function automatic logic ends_ok(logic [SlotW-1:0] head, logic [SlotW-1:0] tail, owner_t own,
                                   owner_t [Slots-1:0] owner);
    return 32'(head) < Slots && 32'(tail) < Slots && owner[slot_index(head)] == own
        && owner[slot_index(tail)] == own;
  endfunction

  logic [NumVcs-1:0]                  open_ok;
  logic [NumVcs-1:0][ClosedDepth-1:0] closed_ok;
  logic [QueueCount-1:0]              queue_ok;
  logic [NumVcs-1:0]                  walk_ok;
  logic                               read_ok;
  logic [NumVcs-1:0]                  model_ok;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      owner_t own;
      own = '{kind: OwnOpen, index: 4'(v), entry: '0};
      open_ok[v] = !u_dut.open_valid_q[v]
          || ends_ok(u_dut.open_head_q[v], u_dut.open_tail_q[v], own, owner_q);
      for (int e = 0; e < ClosedDepth; e++) begin
        own = '{kind: OwnClosed, index: 4'(v), entry: EntryW'(e)};
        closed_ok[v][e] = !closed_live[v][e]
            || (ends_ok(closed_head[v][e], closed_tail[v][e], own, owner_q)
                && last_flag[slot_index(closed_tail[v][e])]);
      end
      own = '{kind: OwnWalk, index: 4'(v), entry: '0};
      walk_ok[v] = !u_dut.u_walker.list_valid_q[v]
          || ends_ok(u_dut.u_walker.list_head_q[v], u_dut.u_walker.list_tail_q[v], own, owner_q);
      model_ok[v] = u_dut.open_valid_q[v] == model_open_q[v]
          && closed_count[v] == model_closed_q[v]
          && closed_wr[v] == EntryW'(closed_rd[v] + EntryW'(closed_count[v]))
          && 32'(model_closed_q[v]) <= ClosedDepth
          && (32'(v) < IngressVcs || (!model_open_q[v] && model_closed_q[v] == '0
                                      && !u_dut.u_walker.list_valid_q[v]));
    end
    for (int q = 0; q < QueueCount; q++) begin
      owner_t own;
      own = '{kind: OwnQueue, index: 4'(q), entry: '0};
      queue_ok[q] = !queue_valid[q]
          || (ends_ok(queue_head[q], queue_tail[q], own, owner_q)
              && last_flag[slot_index(queue_tail[q])] && q < OutVcs * NumCols);
    end
    read_ok = !u_dut.out_valid_q || 32'(u_dut.out_slot_q) < Slots;
  end

  // ONE INDEX FOR ALL
  // Each chain invariant is asserted at one slot, VC, closed entry and queue that the solver
  // picks freely, and all of them are assumed at every index for the cycle before the
  // checked one. The assumption takes two registers because sby checks a clocked assumption
  // one cycle earlier than a clocked assertion. So the induction step covers every index
  // without assuming what it proves.
  (* anyconst *) logic [SlotIdxW-1:0] checked_slot;
  (* anyconst *) logic [VcW-1:0] checked_vc;
  (* anyconst *) logic [EntryW-1:0] checked_entry;
  (* anyconst *) logic [$clog2(QueueCount)-1:0] checked_queue;
  logic       all_ok;
  logic [1:0] all_ok_q = 2'b11;  // formal-only initial value

  assign all_ok = !rst_ni || (model_ok == '1 && slot_ok == '1 && order_ok == '1 && open_ok == '1
      && closed_ok == '1 && queue_ok == '1 && walk_ok == '1);

  always_ff @(posedge clk_i) all_ok_q <= {all_ok_q[0], all_ok};

  // The covers leave the assumption out, because it only slows their search.
`ifndef FV_TRAFFIC
  all_ok_m: assume property (@(posedge clk_i) all_ok_q[1]);
`endif

  // PROPERTIES
  // The invariants above, and the double-free count of the buffer stays at zero.
  model_p: assert property (@(posedge clk_i) !rst_ni || model_ok[checked_vc]);
  slot_p: assert property (@(posedge clk_i) !rst_ni || slot_ok[checked_slot]);
  order_p: assert property (@(posedge clk_i) !rst_ni || order_ok[checked_slot]);
  open_p: assert property (@(posedge clk_i) !rst_ni || open_ok[checked_vc]);
  closed_p:
  assert property (@(posedge clk_i) !rst_ni || closed_ok[checked_vc][checked_entry]);
  queue_p: assert property (@(posedge clk_i) !rst_ni || queue_ok[checked_queue]);
  walk_p: assert property (@(posedge clk_i) !rst_ni || walk_ok[checked_vc]);
  read_p: assert property (@(posedge clk_i) !rst_ni || read_ok);
  no_double_free_p: assert property (@(posedge clk_i) !rst_ni || u_dut.double_free == '0);
`endif

`ifdef FV_TRAFFIC
  // COVERS
  // The ingress model reaches both frees in one cycle, a release as the last slot of its
  // queue is read, a write that joins a discarded packet behind a garbage list, and a link
  // behind a queue while it is read.
  both_frees_c: cover property (@(posedge clk_i) rst_ni && u_dut.free_ok == 2'b11);
  tail_release_c:
  cover property (@(posedge clk_i) rst_ni && u_dut.u_sched.append_cur && u_dut.u_sched.cur_at_tail
                  && u_dut.read_go);
  join_discard_c:
  cover property (@(posedge clk_i) rst_ni && u_dut.wr_joins_disc && u_dut.walk_link_valid);
  queue_link_c: cover property (@(posedge clk_i) rst_ni && u_dut.sched_link_valid && u_dut.read_go);
`endif

endmodule
