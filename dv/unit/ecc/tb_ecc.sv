module tb_ecc;
  timeunit 1ns; timeprecision 1ps;

  import bhm_pkg::*;
  import bhm_ecc_pkg::*;

  localparam int CODE_BITS = WORD_W + CHECK_W;
  localparam int RANDOM_WORDS = 2000;
  localparam int FLIP_WORDS = 300;
  localparam int PAIR_WORDS = 4;
  localparam int PAIR_SAMPLES = 20000;

  // reference columns, built here from the code's column rule
  logic [CHECK_W-1:0] ref_column[WORD_W];

  int errors = 0;
  int checks = 0;
  int corrected = 0;
  int named = 0;
  int uncorrectable = 0;

  localparam int REPORT_LIMIT = 20;

  function automatic void fail(string msg);
    errors++;
    if (errors <= REPORT_LIMIT) $error("%s", msg);
  endfunction

  function automatic void expect_true(bit cond, string msg);
    checks++;
    if (!cond) fail(msg);
  endfunction

  // Weight-three columns in lexicographic order of their bit sets: walk the
  // three-digit octal numbers upwards and keep those with rising digits.
  function automatic void build_columns();
    int n;
    n = 0;
    for (int key = 0; key < 512; key++) begin
      int a, b, c;
      a = key / 64;
      b = (key / 8) % 8;
      c = key % 8;
      if (a < b && b < c) begin
        ref_column[n] = 8'((1 << a) | (1 << b) | (1 << c));
        n++;
      end
    end
    if (n != 56) fail($sformatf("%0d weight-three columns, expected 56", n));
    for (int k = 0; k < 8; k++) begin
      logic [15:0] wide;
      wide = 16'h001F << k;
      ref_column[56+k] = wide[7:0] | wide[15:8];
    end
  endfunction

  function automatic logic [CHECK_W-1:0] set_of(int a, int b, int c);
    return 8'((1 << a) | (1 << b) | (1 << c));
  endfunction

  function automatic logic [CHECK_W-1:0] ref_check(logic [WORD_W-1:0] data);
    logic [CHECK_W-1:0] check;
    check = '0;
    for (int j = 0; j < WORD_W; j++) begin
      if (data[j]) check ^= ref_column[j];
    end
    return check;
  endfunction

  // reference decode: the syndrome, the bit it names (-1 for none) and the class
  typedef struct {
    logic [CHECK_W-1:0] synd;
    int                 data_bit;
    int                 check_bit;
    bit                 ue;
  } ref_result_t;

  function automatic ref_result_t ref_decode(logic [WORD_W-1:0] data, logic [CHECK_W-1:0] check);
    ref_result_t r;
    r.synd      = check ^ ref_check(data);
    r.data_bit  = -1;
    r.check_bit = -1;
    for (int j = 0; j < WORD_W; j++) begin
      if (r.synd == ref_column[j]) r.data_bit = j;
    end
    for (int i = 0; i < CHECK_W; i++) begin
      if (r.synd == 8'(1 << i)) r.check_bit = i;
    end
    r.ue = r.synd != 0 && r.data_bit < 0 && r.check_bit < 0;
    return r;
  endfunction

  function automatic logic [WORD_W-1:0] random_word();
    logic [WORD_W-1:0] w;
    w = {$urandom(), $urandom()};
    case ($urandom_range(
        7
    ))
      0: w = '0;
      1: w = '1;
      2: w = WORD_W'(1) << $urandom_range(WORD_W - 1);
      default: ;
    endcase
    return w;
  endfunction

  // compare every field of the package's decode with the reference
  function automatic void compare_decode(logic [WORD_W-1:0] data, logic [CHECK_W-1:0] check,
                                         string what);
    ecc_word_t                got;
    ref_result_t              r;
    logic        [WORD_W-1:0] want_data;
    got = ecc_decode(data, check);
    r = ref_decode(data, check);
    want_data = data;
    if (r.data_bit >= 0) want_data[r.data_bit] = ~want_data[r.data_bit];
    expect_true(got.synd == r.synd, $sformatf(
                "%s: syndrome %02h, expected %02h", what, got.synd, r.synd));
    expect_true(got.ce == (r.data_bit >= 0 || r.check_bit >= 0), $sformatf(
                "%s: ce %0b for syndrome %02h", what, got.ce, r.synd));
    expect_true(got.ue == r.ue, $sformatf("%s: ue %0b for syndrome %02h", what, got.ue, r.synd));
    expect_true(got.data == want_data, $sformatf(
                "%s: data %016h, expected %016h", what, got.data, want_data));
  endfunction

  // flip code bit p of a word: data bits first, then the check bits
  function automatic void flip(inout logic [WORD_W-1:0] data, inout logic [CHECK_W-1:0] check,
                               input int p);
    if (p < WORD_W) data[p] = ~data[p];
    else check[p-WORD_W] = ~check[p-WORD_W];
  endfunction

  initial begin
    logic [WORD_W-1:0] data;
    logic [WORD_W-1:0] bad_data;
    logic [CHECK_W-1:0] check;
    logic [CHECK_W-1:0] bad_check;
    ecc_word_t got;

    build_columns();

    // column rule against the examples the code names
    expect_true(ref_column[0] == set_of(0, 1, 2), "reference column of bit 0");
    expect_true(ref_column[1] == set_of(0, 1, 3), "reference column of bit 1");
    expect_true(ref_column[5] == set_of(0, 1, 7), "reference column of bit 5");
    expect_true(ref_column[6] == set_of(0, 2, 3), "reference column of bit 6");
    expect_true(ref_column[55] == set_of(5, 6, 7), "reference column of bit 55");
    expect_true(ref_column[56] == 8'h1F && ref_column[63] == 8'h8F,
                "reference weight-five columns");
    for (int j = 0; j < WORD_W; j++) begin
      expect_true(ecc_check(WORD_W'(1) << j) == ref_column[j], $sformatf(
                  "column of data bit %0d is %02h, expected %02h",
                  j,
                  ecc_check(
                      WORD_W'(1) << j
                  ),
                  ref_column[j]
                  ));
    end

    // zero is a code word
    expect_true(ecc_check('0) == '0, "check byte of zero");
    got = ecc_decode('0, '0);
    expect_true(!got.ce && !got.ue && got.synd == '0 && got.data == '0, "decode of zero");

    // clean words
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      data = random_word();
      expect_true(
          ecc_check(data) == ref_check(data), $sformatf(
          "check byte of %016h is %02h, expected %02h", data, ecc_check(data), ref_check(data)));
      got = ecc_decode(data, ref_check(data));
      expect_true(!got.ce && !got.ue && got.synd == '0 && got.data == data, $sformatf(
                  "clean word %016h not clean", data));
    end

    // every single flip of data and check
    for (int n = 0; n < FLIP_WORDS; n++) begin
      data  = random_word();
      check = ref_check(data);
      for (int p = 0; p < CODE_BITS; p++) begin
        bad_data  = data;
        bad_check = check;
        flip(bad_data, bad_check, p);
        got = ecc_decode(bad_data, bad_check);
        compare_decode(bad_data, bad_check, $sformatf("single flip %0d of %016h", p, data));
        expect_true(got.ce && !got.ue && got.data == data, $sformatf(
                    "single flip %0d of %016h not corrected", p, data));
        if (p < WORD_W) begin
          expect_true(got.synd == ref_column[p], $sformatf("flip %0d named %02h", p, got.synd));
          corrected++;
        end else begin
          expect_true(got.synd == 8'(1 << (p - WORD_W)), $sformatf(
                      "check flip %0d named %02h", p - WORD_W, got.synd));
          named++;
        end
      end
    end

    // every double flip of a few words, then random pairs
    for (int n = 0; n < PAIR_WORDS; n++) begin
      data  = random_word();
      check = ref_check(data);
      for (int p = 0; p < CODE_BITS; p++) begin
        for (int q = p + 1; q < CODE_BITS; q++) begin
          bad_data  = data;
          bad_check = check;
          flip(bad_data, bad_check, p);
          flip(bad_data, bad_check, q);
          got = ecc_decode(bad_data, bad_check);
          expect_true(got.ue && !got.ce, $sformatf(
                      "double flip %0d %0d of %016h not uncorrectable", p, q, data));
          uncorrectable++;
        end
      end
    end
    for (int n = 0; n < PAIR_SAMPLES; n++) begin
      int p, q;
      data = random_word();
      check = ref_check(data);
      p = $urandom_range(CODE_BITS - 1);
      q = (p + 1 + $urandom_range(CODE_BITS - 2)) % CODE_BITS;
      bad_data = data;
      bad_check = check;
      flip(bad_data, bad_check, p);
      flip(bad_data, bad_check, q);
      got = ecc_decode(bad_data, bad_check);
      compare_decode(bad_data, bad_check, $sformatf("double flip %0d %0d", p, q));
      expect_true(got.ue && !got.ce, $sformatf(
                  "double flip %0d %0d of %016h not uncorrectable", p, q, data));
      uncorrectable++;
    end

    // poisoned check bytes
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      data = random_word();
      got  = ecc_decode(data, ecc_check(data) ^ CHECK_POISON);
      expect_true(
          got.ue && !got.ce && got.synd == 8'hFF && got.data == data, $sformatf(
          "poisoned %016h decodes ce %0b ue %0b syndrome %02h", data, got.ce, got.ue, got.synd));
    end

    // any word and check byte
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      compare_decode(random_word(), 8'($urandom()), "random pair");
    end

    $display("ecc: %0d checks, %0d data flips corrected, %0d check flips named, %0d double flips",
             checks, corrected, named, uncorrectable);
    if (errors == 0 && checks > 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED with %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
