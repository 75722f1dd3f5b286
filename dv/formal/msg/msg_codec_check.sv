// Message RAM codec correction check

module msg_codec_check (
    input logic [31:0] word_i,
    input logic [ 1:0] flips_i,
    input logic [ 5:0] bit_a_i,
    input logic [ 5:0] bit_b_i,
    input logic [31:0] read_data_i,
    input logic [ 6:0] read_check_i
);

  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeW = DataW + CheckW;

  // Data bits of each check bit, typed in from the code table of the specification
  localparam logic [DataW-1:0] CheckRows[CheckW] = '{
      32'h0000_1FFF,
      32'h007F_E00F,
      32'h1F81_E0F0,
      32'h638E_2311,
      32'hACB2_4D22,
      32'hD554_9644,
      32'hFA69_1888
  };

  // Allow no flip, one flip, or two flips at distinct code word bits
  always_comb begin
    assume (flips_i <= 2'd2);
    assume (bit_a_i < 6'(CodeW));
    assume (bit_b_i < 6'(CodeW));
    if (flips_i == 2'd2) assume (bit_a_i != bit_b_i);
  end

  // Encode the word, flip the chosen bits and decode
  logic [CheckW-1:0] check;
  logic [CodeW-1:0] flip_mask;
  logic [CodeW-1:0] code_word;
  logic [DataW-1:0] flipped_data;
  logic [CheckW-1:0] flipped_check;
  logic [DataW-1:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;

  assign flip_mask = (flips_i >= 2'd1 ? CodeW'(1) << bit_a_i : '0) |
                     (flips_i == 2'd2 ? CodeW'(1) << bit_b_i : '0);
  assign code_word = {check, word_i} ^ flip_mask;
  assign flipped_data = code_word[DataW-1:0];
  assign flipped_check = code_word[CodeW-1:DataW];

  stg_msg_codec u_codec (
      .enc_data_i         (word_i),
      .enc_check_o        (check),
      .dec_data_i         (flipped_data),
      .dec_check_i        (flipped_check),
      .dec_data_o         (dec_data),
      .dec_corrected_o    (dec_corrected),
      .dec_uncorrectable_o(dec_uncorrectable)
  );

  // Decode any stored word, whatever its errors, on a second copy
  logic [CheckW-1:0] unused_check;
  logic [DataW-1:0] any_data;
  logic any_corrected;
  logic any_uncorrectable;

  stg_msg_codec u_any (
      .enc_data_i         (read_data_i),
      .enc_check_o        (unused_check),
      .dec_data_i         (read_data_i),
      .dec_check_i        (read_check_i),
      .dec_data_o         (any_data),
      .dec_corrected_o    (any_corrected),
      .dec_uncorrectable_o(any_uncorrectable)
  );

  // Own encoder and syndrome decoder from the table
  logic [CheckW-1:0] table_check;
  logic [CheckW-1:0] syndrome;
  logic [DataW-1:0] table_data;
  logic table_corrected;
  logic table_uncorrectable;

  always_comb begin
    for (int i = 0; i < CheckW; i++) begin
      table_check[i] = ^(word_i & CheckRows[i]);
      syndrome[i] = ^(read_data_i & CheckRows[i]) ^ read_check_i[i];
    end
    table_data = read_data_i;
    table_corrected = $countones(syndrome) == 1;
    for (int j = 0; j < DataW; j++) begin
      if (syndrome == {CheckRows[6][j], CheckRows[5][j], CheckRows[4][j], CheckRows[3][j],
                       CheckRows[2][j], CheckRows[1][j], CheckRows[0][j]}) begin
        table_data[j]   = !read_data_i[j];
        table_corrected = 1'b1;
      end
    end
    table_uncorrectable = syndrome != '0 && !table_corrected;
  end

  // Clean, corrected or flagged as the number of flips says
  logic encode_matches_table;
  logic clean_word_passes;
  logic single_flip_corrected;
  logic double_flip_detected;
  logic decode_matches_table;

  assign encode_matches_table = check == table_check;
  assign clean_word_passes = flips_i != 2'd0 ||
      (dec_data == word_i && !dec_corrected && !dec_uncorrectable);
  assign single_flip_corrected = flips_i != 2'd1 ||
      (dec_data == word_i && dec_corrected && !dec_uncorrectable);
  assign double_flip_detected = flips_i != 2'd2 ||
      (dec_uncorrectable && !dec_corrected && dec_data == flipped_data);
  assign decode_matches_table = any_data == table_data && any_corrected == table_corrected &&
      any_uncorrectable == table_uncorrectable;

  always_comb begin
    assert (encode_matches_table);
    assert (clean_word_passes);
    assert (single_flip_corrected);
    assert (double_flip_detected);
    assert (decode_matches_table);
  end

  // Reach a flipped check bit, a double flip across data and check bits, and a syndrome that
  // no single or double flip gives
  always_comb begin
    cover (flips_i == 2'd1 && bit_a_i == 6'd38 && dec_corrected);
    cover (flips_i == 2'd2 && bit_a_i == 6'd0 && bit_b_i == 6'd32 && dec_uncorrectable);
    cover (flips_i == 2'd0 && word_i == '1 && !dec_corrected && !dec_uncorrectable);
    cover ($countones(syndrome) == 3 && any_uncorrectable);
  end

endmodule
