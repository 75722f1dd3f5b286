// Message RAM SECDED codec

module stg_msg_codec
  import stg_pkg::*;
  import stg_msg_pkg::*;
(
    input  logic [         31:0] enc_data_i,
    output logic [EccCheckW-1:0] enc_check_o,
    input  logic [         31:0] dec_data_i,
    input  logic [EccCheckW-1:0] dec_check_i,
    output logic [         31:0] dec_data_o,
    output logic                 dec_corrected_o,
    output logic                 dec_uncorrectable_o
);

  `include "stg_assert.svh"

  // Column of the H matrix that belongs to a data bit
  function automatic logic [EccCheckW-1:0] column(input logic [4:0] bit_index);
    for (int i = 0; i < EccCheckW; i++) begin
      column[i] = EccRows[i][bit_index];
    end
  endfunction

  // Hsiao code: odd columns of weight three, all distinct
  function automatic logic columns_valid();
    columns_valid = 1'b1;
    for (int j = 0; j < 32; j++) begin
      columns_valid &= $countones(column(5'(j))) == 3;
      for (int k = 0; k < j; k++) begin
        columns_valid &= column(5'(j)) != column(5'(k));
      end
    end
  endfunction

  logic [EccCheckW-1:0] syndrome;
  logic [         31:0] flip;
  logic [EccCheckW-1:0] check_hit;

  // Encode the written word
  always_comb begin
    for (int i = 0; i < EccCheckW; i++) begin
      enc_check_o[i] = ^(enc_data_i & EccRows[i]);
    end
  end

  // Compare stored and recomputed check bits
  always_comb begin
    for (int i = 0; i < EccCheckW; i++) begin
      syndrome[i] = dec_check_i[i] ^ (^(dec_data_i & EccRows[i]));
    end
  end

  // Flip the data bit whose column equals the syndrome
  always_comb begin
    for (int j = 0; j < 32; j++) begin
      flip[j] = syndrome == column(5'(j));
    end
  end

  // Find a flipped check bit, a syndrome of weight one, and leave the data as they stand
  // Each weight is tested by its own compare, in parallel with the data columns, because a
  // borrow chain here sat on the slowest path of the message handler.
  always_comb begin
    for (int i = 0; i < EccCheckW; i++) begin
      check_hit[i] = syndrome == EccCheckW'(1 << i);
    end
  end

  assign dec_data_o          = dec_data_i ^ flip;
  assign dec_corrected_o     = (|flip) || (|check_hit);
  assign dec_uncorrectable_o = syndrome != '0 && !dec_corrected_o;

  `STG_ASSERT_INIT(hsiao_columns, columns_valid())

endmodule
