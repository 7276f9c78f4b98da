// SECDED checker and corrector for a route table entry.
module okr_secded_dec (
    input  logic [ okr_pkg::CodeW-1:0] code_i,
    output logic [okr_pkg::EntryW-1:0] data_o,
    output logic                       single_o,  // one bit flipped and corrected
    output logic                       double_o   // uncorrectable
);

  import okr_pkg::*;

  localparam int unsigned HammingW = EccW - 1;

  localparam logic [HammingW-1:0] DataPos[EntryW] = SecdedDataPos;
  localparam logic [HammingW-1:0] LastPos = 5'd19;

  logic [EntryW-1:0] data;
  logic [HammingW-1:0] stored;
  logic [CodeW-1:0] expected;
  logic [HammingW-1:0] syndrome;
  logic parity_error;
  logic [EntryW-1:0] flip;

  assign data   = code_i[EntryW-1:0];
  assign stored = code_i[CodeW-2:EntryW];

  okr_secded_enc u_enc (
      .data_i(data),
      .code_o(expected)
  );

  logic unused_expected;

  assign unused_expected = ^{expected[CodeW-1], expected[EntryW-1:0]};

  // SYNDROME
  assign syndrome = stored ^ expected[CodeW-2:EntryW];
  assign parity_error = ^code_i;

  // CLASSIFY
  // An odd error count that points past the last position is at least three flips.
  assign single_o = parity_error && (syndrome <= LastPos);
  assign double_o = (!parity_error && (syndrome != '0)) || (parity_error && (syndrome > LastPos));

  // CORRECT
  always_comb begin
    for (int i = 0; i < EntryW; i++) begin
      flip[i] = parity_error && (syndrome == DataPos[i]);
    end
  end

  assign data_o = data ^ flip;

endmodule
