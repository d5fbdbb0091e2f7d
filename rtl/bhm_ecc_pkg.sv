package bhm_ecc_pkg;
  import bhm_pkg::*;

  localparam int unsigned NUM_WEIGHT3 = 56;

  typedef logic [WORD_W-1:0][CHECK_W-1:0] ecc_columns_t;
  typedef logic [CHECK_W-1:0][WORD_W-1:0] ecc_rows_t;

  typedef struct packed {
    logic               ce;
    logic               ue;
    logic [CHECK_W-1:0] synd;
    logic [WORD_W-1:0]  data;
  } ecc_word_t;

  // parity-check column of every data bit
  function automatic ecc_columns_t ecc_columns();
    ecc_columns_t columns;
    int unsigned  bit_index;
    columns   = '0;
    bit_index = 0;

    // weight three, lexicographic
    for (int unsigned a = 0; a < CHECK_W; a++) begin
      for (int unsigned b = a + 1; b < CHECK_W; b++) begin
        for (int unsigned c = b + 1; c < CHECK_W; c++) begin
          columns[bit_index][a] = 1'b1;
          columns[bit_index][b] = 1'b1;
          columns[bit_index][c] = 1'b1;
          bit_index++;
        end
      end
    end

    // weight five, rotated
    for (int unsigned k = 0; k < WORD_W - NUM_WEIGHT3; k++) begin
      for (int unsigned m = 0; m < 5; m++) begin
        columns[NUM_WEIGHT3+k][(k+m)%CHECK_W] = 1'b1;
      end
    end
    return columns;
  endfunction

  // data bits that feed each check bit
  function automatic ecc_rows_t ecc_rows();
    ecc_columns_t columns;
    ecc_rows_t    rows;
    columns = ecc_columns();
    for (int unsigned i = 0; i < CHECK_W; i++) begin
      for (int unsigned j = 0; j < WORD_W; j++) begin
        rows[i][j] = columns[j][i];
      end
    end
    return rows;
  endfunction

  localparam ecc_columns_t ECC_COLUMNS = ecc_columns();
  localparam ecc_rows_t ECC_ROWS = ecc_rows();

  function automatic logic [CHECK_W-1:0] ecc_check(input logic [WORD_W-1:0] data);
    logic [CHECK_W-1:0] check;
    for (int unsigned i = 0; i < CHECK_W; i++) begin
      check[i] = ^(data & ECC_ROWS[i]);
    end
    return check;
  endfunction

  function automatic ecc_word_t ecc_decode(input logic [WORD_W-1:0] data,
                                           input logic [CHECK_W-1:0] check);
    ecc_word_t               result;
    logic      [ WORD_W-1:0] flip;
    logic      [CHECK_W-1:0] synd;
    logic                    check_bit;

    synd = check ^ ecc_check(data);
    for (int unsigned j = 0; j < WORD_W; j++) begin
      flip[j] = synd == ECC_COLUMNS[j];
    end
    check_bit   = synd != '0 && (synd & (synd - 1'b1)) == '0;

    result.synd = synd;
    result.data = data ^ flip;
    result.ce   = check_bit || flip != '0;
    result.ue   = synd != '0 && !result.ce;
    return result;
  endfunction

endpackage
