// Picks the k-th set bit of a port mask from registered block and in-block prefix counts.
module okr_route_pick #(
    parameter  int unsigned Width    = 64,             // power of two, at least 4
    parameter  int unsigned NumPicks = 3,
    localparam int unsigned IdxW     = $clog2(Width),
    localparam int unsigned CountW   = IdxW + 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [   Width-1:0]             mask_i,   // configuration, changes only while idle
    output logic [  CountW-1:0]             count_o,  // set bits of the registered mask
    input  logic [NumPicks-1:0][CountW-1:0] rank_i,   // zero-based rank among the set bits
    output logic [NumPicks-1:0][  IdxW-1:0] index_o,
    output logic [NumPicks-1:0]             found_o
);

  `include "okr_assert.svh"

  localparam int unsigned BlockW = (Width < 8) ? Width : 8;
  localparam int unsigned NumBlocks = Width / BlockW;
  localparam int unsigned InnerW = $clog2(BlockW);
  localparam int unsigned BlockIdxW = (NumBlocks > 1) ? IdxW - InnerW : 1;

  // PREFIX COUNTS
  // base[b] counts the set bits below block b, and inner[i] those below bit i inside its block.
  // Block counts are registered first to keep the configuration path short, and the mask
  // and in-block counts take the same two cycles so that all three stay consistent.
  localparam int unsigned BlockCountW = InnerW + 1;

  logic [NumBlocks-1:0][BlockCountW-1:0] block_count_d, block_count_q;
  logic [NumBlocks:0][CountW-1:0] base_d, base_q;
  logic [Width-1:0][InnerW-1:0] inner_d, inner_q;
  logic [Width-1:0] mask_q;
  logic [Width-1:0] mask_2q;

  always_comb begin
    for (int b = 0; b < NumBlocks; b++) begin
      block_count_d[b] = '0;
      for (int j = 0; j < BlockW; j++) begin
        block_count_d[b] = block_count_d[b] + BlockCountW'(mask_i[b*BlockW+j]);
      end
    end
  end

  always_comb begin
    logic [CountW-1:0] running;
    running   = '0;
    base_d[0] = '0;
    for (int b = 0; b < NumBlocks; b++) begin
      running     = running + CountW'(block_count_q[b]);
      base_d[b+1] = running;
    end
  end

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      inner_d[i] = '0;
      for (int j = (i / BlockW) * BlockW; j < i; j++) begin
        inner_d[i] = inner_d[i] + InnerW'(mask_q[j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
      base_q        <= '0;
      inner_q       <= '0;
      mask_q        <= '0;
      mask_2q       <= '0;
    end else begin
      block_count_q <= block_count_d;
      base_q        <= base_d;
      inner_q       <= inner_d;
      mask_q        <= mask_i;
      mask_2q       <= mask_q;
    end
  end

  assign count_o = base_q[NumBlocks];

  // SELECTION
  // The block whose prefix range holds the rank is found by parallel compares, then the
  // bit inside it whose in-block prefix equals the remaining offset.
  for (genvar p = 0; p < NumPicks; p++) begin : g_pick
    logic [NumBlocks-1:0] in_block;
    logic [InnerW-1:0] offset;
    logic [BlockW-1:0] block_mask;
    logic [BlockW-1:0][InnerW-1:0] block_inner;
    logic [BlockW-1:0] hit;
    logic [BlockIdxW-1:0] block_index;
    logic [InnerW-1:0] inner_index;

    always_comb begin
      offset      = '0;
      block_mask  = '0;
      block_inner = '0;
      block_index = '0;
      for (int b = 0; b < NumBlocks; b++) begin
        logic [InnerW-1:0] remaining;
        in_block[b] = (rank_i[p] >= base_q[b]) && (rank_i[p] < base_q[b+1]);
        remaining   = rank_i[p][InnerW-1:0] - base_q[b][InnerW-1:0];
        if (in_block[b]) begin
          offset      = offset | remaining;
          block_mask  = block_mask | mask_2q[b*BlockW+:BlockW];
          block_inner = block_inner | inner_q[b*BlockW+:BlockW];
          block_index = block_index | BlockIdxW'(b);
        end
      end
    end

    always_comb begin
      inner_index = '0;
      for (int j = 0; j < BlockW; j++) begin
        hit[j] = block_mask[j] && (block_inner[j] == offset);
        if (hit[j]) begin
          inner_index = inner_index | InnerW'(j);
        end
      end
    end

    if (NumBlocks > 1) begin : g_blocks
      assign index_o[p] = {block_index, inner_index};
    end else begin : g_one_block
      logic unused_block_index;
      assign unused_block_index = ^block_index;
      assign index_o[p] = inner_index;
    end

    assign found_o[p] = (rank_i[p] < count_o);

    `OKR_ASSERT(block_onehot_a, $onehot0(in_block))
    `OKR_ASSERT(hit_onehot_a, $onehot0(hit))
    `OKR_ASSERT(pick_in_mask_a, found_o[p] |-> mask_2q[index_o[p]])
  end

endmodule
