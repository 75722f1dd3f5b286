// Header CRC byte update

module stg_crc16 (
  input  logic [15:0] crc_i,
  input  logic [7:0]  data_i,
  output logic [15:0] crc_o
);

  localparam logic [15:0] Poly = 16'h1021;

  // Shift in one byte, most significant bit first
  always_comb begin
    crc_o = crc_i;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (crc_o[15] ^ data_i[bit_index]) begin
        crc_o = {crc_o[14:0], 1'b0} ^ Poly;
      end else begin
        crc_o = {crc_o[14:0], 1'b0};
      end
    end
  end

endmodule
