// Message RAM codec testbench

`timescale 1ns / 1ps

module tb_msg_codec;

  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned Pairs = CodeW * (CodeW - 1) / 2;
  localparam int unsigned Syndromes = 2 ** CheckW;
  localparam int unsigned ChecksPerWord = 1 + CodeW + Pairs + Syndromes - 1;
  localparam longint WatchdogClocks = 50_000_000;

  typedef logic [DataW-1:0] data_t;
  typedef logic [CheckW-1:0] check_t;
  typedef logic [CodeW-1:0] code_t;

  // Data bits of each check bit, typed in from the code table of the specification
  localparam data_t CheckRows[CheckW] = '{
      32'h0000_1FFF,
      32'h007F_E00F,
      32'h1F81_E0F0,
      32'h638E_2311,
      32'hACB2_4D22,
      32'hD554_9644,
      32'hFA69_1888
  };

  typedef enum logic [2:0] {
    KindIdle,
    KindClean,
    KindSingle,
    KindDouble,
    KindSyndrome
  } kind_e;

  typedef struct packed {
    data_t data;
    logic  corrected;
    logic  uncorrectable;
  } decoded_t;

  // Encode and decode from the table
  function automatic check_t model_check(input data_t data);
    check_t check;
    for (int i = 0; i < CheckW; i++) check[i] = ^(data & CheckRows[i]);
    return check;
  endfunction

  function automatic check_t model_column(input int bit_index);
    check_t column;
    for (int i = 0; i < CheckW; i++) column[i] = CheckRows[i][bit_index];
    return column;
  endfunction

  function automatic decoded_t model_decode(input data_t data, input check_t check);
    decoded_t result;
    check_t   syndrome;
    syndrome = check ^ model_check(data);
    result.data = data;
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    if (syndrome != '0) begin
      result.uncorrectable = 1'b1;
      if ($countones(syndrome) == 1) begin
        result.corrected = 1'b1;
        result.uncorrectable = 1'b0;
      end
      for (int j = 0; j < DataW; j++) begin
        if (syndrome == model_column(j)) begin
          result.data[j] = !data[j];
          result.corrected = 1'b1;
          result.uncorrectable = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Clock
  logic   clk = 1'b0;
  longint clocks = 0;

  always #6.25ns clk = !clk;
  always @(posedge clk) clocks <= clocks + 1;

  // Test controls
  int unsigned seed = 1;
  int unsigned words = 100;
  string test_name = "random";
  int unsigned errors = 0;

  // Stimulus: a code word of word with the bits of flips inverted
  data_t word = '0;
  code_t flips = '0;
  kind_e kind = KindIdle;
  check_t good_check;
  data_t enc_data;
  data_t dec_data;
  check_t dec_check;
  decoded_t expected;

  assign good_check = model_check(word);
  assign enc_data   = word;
  assign dec_data   = word ^ flips[DataW-1:0];
  assign dec_check  = good_check ^ flips[CodeW-1:DataW];
  assign expected   = model_decode(dec_data, dec_check);

  // Codec under test
  check_t enc_check;
  data_t  dec_data_out;
  logic   dec_corrected;
  logic   dec_uncorrectable;

  stg_msg_codec u_dut (
      .enc_data_i         (enc_data),
      .enc_check_o        (enc_check),
      .dec_data_i         (dec_data),
      .dec_check_i        (dec_check),
      .dec_data_o         (dec_data_out),
      .dec_corrected_o    (dec_corrected),
      .dec_uncorrectable_o(dec_uncorrectable)
  );

  // Concurrent checks, each counting the clocks on which it held
  int unsigned sva_encode = 0;
  int unsigned sva_clean = 0;
  int unsigned sva_single = 0;
  int unsigned sva_double = 0;
  int unsigned sva_table = 0;

  property encode_p;
    @(posedge clk) kind != KindIdle |-> enc_check == good_check;
  endproperty

  property clean_p;
    @(posedge clk) kind == KindClean |->
        dec_data_out == word && !dec_corrected && !dec_uncorrectable;
  endproperty

  property single_p;
    @(posedge clk) kind == KindSingle |->
        dec_data_out == word && dec_corrected && !dec_uncorrectable;
  endproperty

  property double_p;
    @(posedge clk) kind == KindDouble |->
        dec_uncorrectable && !dec_corrected && dec_data_out == dec_data;
  endproperty

  property table_p;
    @(posedge clk) kind != KindIdle |->
        {dec_data_out, dec_corrected, dec_uncorrectable} == expected;
  endproperty

  encode_matches_table :
  assert property (encode_p) begin
    if (kind != KindIdle) sva_encode++;
  end else $error("%m: check bits of %08h are %02h, not %02h", enc_data, enc_check, good_check);

  clean_word_passes :
  assert property (clean_p) begin
    if (kind == KindClean) sva_clean++;
  end else $error("%m: clean word %08h not passed unchanged", word);

  single_flip_corrected :
  assert property (single_p) begin
    if (kind == KindSingle) sva_single++;
  end else $error("%m: single flip %010h of %08h not corrected", flips, word);

  double_flip_detected :
  assert property (double_p) begin
    if (kind == KindDouble) sva_double++;
  end else $error("%m: double flip %010h of %08h not flagged uncorrectable", flips, word);

  decode_matches_table :
  assert property (table_p) begin
    if (kind != KindIdle) sva_table++;
  end else $error("%m: decode of %08h with check %02h differs from the table", dec_data, dec_check);

  // Watchdog
  initial begin
    #(WatchdogClocks * 12.5ns);
    $display("TEST FAILED: watchdog after %0d clocks", WatchdogClocks);
    $fatal(1);
  end

  // Report an error and count it
  function automatic void fail(input string message);
    $display("ERROR clock %0d: %s", clocks, message);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic string flip_text(input code_t mask);
    string text = "";
    for (int k = 0; k < CodeW; k++) begin
      if (mask[k]) text = {text, text == "" ? "" : " and ", $sformatf("%0d", k)};
    end
    return text == "" ? "none" : text;
  endfunction

  // Count the checks made
  longint checked_encode = 0;
  longint checked_clean = 0;
  longint checked_single = 0;
  longint checked_double = 0;
  longint checked_syndrome = 0;
  longint outcome_clean = 0;
  longint outcome_corrected = 0;
  longint outcome_uncorrectable = 0;

  function automatic string outcome(input decoded_t result);
    string text;
    text = $sformatf("data %08h corrected %0b", result.data, result.corrected);
    return {text, $sformatf(" uncorrectable %0b", result.uncorrectable)};
  endfunction

  // Apply one code word for a clock and compare the outputs
  task automatic apply(input kind_e new_kind, input code_t mask);
    decoded_t seen;
    decoded_t wanted;
    string where;
    @(negedge clk);
    kind  = new_kind;
    flips = mask;
    #1ns;
    seen = {dec_data_out, dec_corrected, dec_uncorrectable};

    if (enc_check != good_check) begin
      fail($sformatf("word %08h: check bits %02h, expected %02h", word, enc_check, good_check));
    end
    checked_encode++;

    // Expect the original word after no or one flip, and the data as read after two
    case (new_kind)
      KindClean: begin
        wanted = {word, 1'b0, 1'b0};
        checked_clean++;
      end
      KindSingle: begin
        wanted = {word, 1'b1, 1'b0};
        checked_single++;
      end
      KindDouble: begin
        wanted = {dec_data, 1'b0, 1'b1};
        checked_double++;
      end
      default: begin
        wanted = expected;
        checked_syndrome++;
      end
    endcase
    where = $sformatf("word %08h, flipped bits %s", word, flip_text(mask));
    if (seen != wanted) begin
      fail({where, ": expected ", outcome(wanted), ", seen ", outcome(seen)});
    end else if (seen != expected) begin
      fail({where, ": own decoder gives ", outcome(expected), ", seen ", outcome(seen)});
    end

    if (seen.uncorrectable) outcome_uncorrectable++;
    else if (seen.corrected) outcome_corrected++;
    else outcome_clean++;
  endtask

  // Check one word clean, under every single and double flip, and under every syndrome
  task automatic check_word(input data_t new_word);
    @(negedge clk);
    kind = KindIdle;
    word = new_word;

    apply(KindClean, '0);

    for (int a = 0; a < CodeW; a++) apply(KindSingle, code_t'(1) << a);

    for (int a = 0; a < CodeW; a++) begin
      for (int b = a + 1; b < CodeW; b++) apply(KindDouble, (code_t'(1) << a) | (code_t'(1) << b));
    end

    for (int s = 1; s < Syndromes; s++) apply(KindSyndrome, {check_t'(s), data_t'(0)});
  endtask

  function automatic void report(input int unsigned done, input int unsigned total);
    $display("clock %0d: %0d of %0d words, %0d errors", clocks, done, total, errors);
    $display("  checked %0d encodes, %0d clean, %0d single, %0d double, %0d syndromes",
             checked_encode, checked_clean, checked_single, checked_double, checked_syndrome);
  endfunction

  initial begin
    data_t word_list[$];
    longint total;
    int step;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 100;
    void'($urandom(seed));

    // Pick the words
    if (test_name == "directed") begin
      word_list.push_back('0);
      word_list.push_back('1);
      for (int j = 0; j < DataW; j++) word_list.push_back(data_t'(1) << j);
      for (int j = 0; j < DataW; j++) word_list.push_back(~(data_t'(1) << j));
    end else if (test_name == "random") begin
      for (int n = 0; n < int'(words); n++) word_list.push_back($urandom);
    end else begin
      $display("TEST FAILED: unknown test %s", test_name);
      $fatal(1);
    end
    $display("msg codec test %s, seed %0d, %0d words, %0d checks each", test_name, seed,
             word_list.size(), ChecksPerWord);

    // Run every word, reporting ten times
    step = (word_list.size() + 9) / 10;
    foreach (word_list[n]) begin
      check_word(word_list[n]);
      if ((n + 1) % step == 0 || n == word_list.size() - 1) report(n + 1, word_list.size());
    end
    @(negedge clk);
    kind = KindIdle;
    repeat (2) @(negedge clk);

    // Require every check on every word, and the concurrent checks on every clock
    total = word_list.size();
    if (checked_clean != total || checked_single != CodeW * total ||
        checked_double != Pairs * total || checked_syndrome != (Syndromes - 1) * total) begin
      fail("not every flip was checked");
    end
    if (sva_clean != checked_clean || sva_single != checked_single ||
        sva_double != checked_double || sva_encode != checked_encode ||
        sva_table != checked_encode) begin
      fail("a concurrent check did not hold on exactly the clocks of its checks");
    end
    $display("outcomes: %0d clean, %0d corrected, %0d uncorrectable", outcome_clean,
             outcome_corrected, outcome_uncorrectable);
    $display("concurrent checks held: %0d encode, %0d clean, %0d single, %0d double, %0d table",
             sva_encode, sva_clean, sva_single, sva_double, sva_table);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
