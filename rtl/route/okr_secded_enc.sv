// SECDED check-bit generator for a route table entry.
module okr_secded_enc (
    input  logic [okr_pkg::EntryW-1:0] data_i,
    output logic [ okr_pkg::CodeW-1:0] code_o
);

  import okr_pkg::*;

  localparam int unsigned HammingW = EccW - 1;

  localparam logic [HammingW-1:0] DataPos[EntryW] = SecdedDataPos;

  logic [HammingW-1:0] hamming;

  // HAMMING CHECK BITS
  always_comb begin
    hamming = '0;
    for (int i = 0; i < EntryW; i++) begin
      for (int j = 0; j < HammingW; j++) begin
        if (DataPos[i][j]) begin
          hamming[j] = hamming[j] ^ data_i[i];
        end
      end
    end
  end

  // OVERALL PARITY
  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
