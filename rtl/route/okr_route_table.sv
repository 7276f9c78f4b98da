// One route table with an active and a shadow bank of single-port RAM.
module okr_route_table #(
    parameter  int unsigned Depth = 64,
    localparam int unsigned IdxW  = $clog2(Depth)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Lookup side, active bank
    input  logic                      lookup_i,
    input  logic                      lookup_bank_i,
    input  logic [          IdxW-1:0] lookup_index_i,
    output logic [okr_pkg::CodeW-1:0] lookup_code_o,   // the cycle after lookup_i
    // CSR side, shadow bank
    input  logic                      access_i,
    input  logic                      access_write_i,
    input  logic                      access_bank_i,
    input  logic [          IdxW-1:0] access_index_i,
    input  logic [okr_pkg::CodeW-1:0] access_code_i,
    output logic [okr_pkg::CodeW-1:0] access_code_o    // the cycle after a read access
);

  `include "okr_assert.svh"

  import okr_pkg::*;

  localparam int unsigned NumBanks = 2;

  logic [NumBanks-1:0] bank_req;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][IdxW-1:0] bank_addr;
  logic [NumBanks-1:0][CodeW-1:0] bank_rdata;
  logic lookup_bank_q;
  logic access_bank_q;

  // BANK PORTS
  // The lookup wins a bank that both sides want. The CSR never sends that, see the assertion.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic lookup_here;
    logic access_here;

    assign lookup_here  = lookup_i && (lookup_bank_i == 1'(b));
    assign access_here  = access_i && (access_bank_i == 1'(b));
    assign bank_req[b]  = lookup_here || access_here;
    assign bank_we[b]   = access_here && access_write_i && !lookup_here;
    assign bank_addr[b] = lookup_here ? lookup_index_i : access_index_i;

    okr_ram_1rw #(
        .Depth(Depth),
        .Width(CodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(access_code_i),
        .rdata_o(bank_rdata[b])
    );
  end

  // READ STEERING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_bank_q <= 1'b0;
      access_bank_q <= 1'b0;
    end else begin
      if (lookup_i) begin
        lookup_bank_q <= lookup_bank_i;
      end
      if (access_i && !access_write_i) begin
        access_bank_q <= access_bank_i;
      end
    end
  end

  assign lookup_code_o = bank_rdata[lookup_bank_q];
  assign access_code_o = bank_rdata[access_bank_q];

  `OKR_ASSERT(bank_conflict_a, !(lookup_i && access_i && (lookup_bank_i == access_bank_i)))

endmodule
