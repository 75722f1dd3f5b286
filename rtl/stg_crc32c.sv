// Frame CRC byte update

module stg_crc32c (
  input  logic [31:0] crc_i,
  input  logic [7:0]  data_i,
  output logic [31:0] crc_o
);

  // Reflected form of 0x1EDC6F41
  localparam logic [31:0] PolyReflected = 32'h82F6_3B78;

  // Shift in one byte, least significant bit first
  always_comb begin
    crc_o = crc_i ^ {24'h0, data_i};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (crc_o[0]) begin
        crc_o = {1'b0, crc_o[31:1]} ^ PolyReflected;
      end else begin
        crc_o = {1'b0, crc_o[31:1]};
      end
    end
  end

endmodule
