// Flow hash for ordered packets: CRC-8 (polynomial 0x1D) over input port, traffic class and destination.
module okr_route_hash (
    input  logic [okr_pkg::PortW-1:0] in_port_i,
    input  logic [               1:0] tclass_i,
    input  logic [okr_pkg::DestW-1:0] dest_i,
    output logic [               7:0] hash_o
);

  import okr_pkg::*;

  localparam int unsigned MsgW = PortW + 2 + DestW;
  localparam logic [7:0] Poly = 8'h1D;

  logic [MsgW-1:0] message;

  assign message = {in_port_i, tclass_i, dest_i};

  // Bit-serial CRC, unrolled into an XOR network, most significant message bit first
  always_comb begin
    hash_o = '0;
    for (int i = MsgW - 1; i >= 0; i--) begin
      if (hash_o[7] ^ message[i]) begin
        hash_o = {hash_o[6:0], 1'b0} ^ Poly;
      end else begin
        hash_o = {hash_o[6:0], 1'b0};
      end
    end
  end

endmodule
