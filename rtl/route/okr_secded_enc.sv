// SECDED check-bit generator for a route table entry.
module okr_secded_enc (
    input  logic [okr_pkg::EntryW-1:0] data_i,
    output logic [ okr_pkg::CodeW-1:0] code_o
);

  import okr_pkg::*;

  localparam int unsigned HammingW = EccW - 1;

  // Hamming positions of the data bits, skipping the powers of two
  localparam logic [HammingW-1:0] DataPos[EntryW] = '{
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd9,
      5'd10,
      5'd11,
      5'd12,
      5'd13,
      5'd14,
      5'd15,
      5'd17,
      5'd18,
      5'd19
  };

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
