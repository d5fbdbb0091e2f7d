package bhm_ecc_ref_pkg;

  localparam int unsigned HSIAO_WORDS = 8;
  localparam int unsigned HSIAO_CHECK_COL_FIRST = 56;
  localparam int unsigned HSIAO_CHECK_COL_LAST = 62;

  typedef enum int {
    HSIAO_CLEAN,
    HSIAO_DATA_FIXED,
    HSIAO_CHECK_FIXED,
    HSIAO_UNCORRECTABLE
  } hsiao_result_e;

  typedef logic [63:0][7:0] hsiao_columns_t;
  typedef logic [7:0][63:0] hsiao_rows_t;

  // parity-check columns of data bits 0 to 63: the weight-three sets in lexicographic order, then
  // the five-bit runs
  function automatic hsiao_columns_t hsiao_build_columns();
    hsiao_columns_t columns;
    int unsigned index;
    columns = '0;
    index   = 0;
    for (int unsigned a = 0; a < 8; a++) begin
      for (int unsigned b = a + 1; b < 8; b++) begin
        for (int unsigned c = b + 1; c < 8; c++) begin
          columns[index][a] = 1'b1;
          columns[index][b] = 1'b1;
          columns[index][c] = 1'b1;
          index++;
        end
      end
    end
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned i = 0; i < 5; i++) columns[56+k][(k+i)%8] = 1'b1;
    end
    return columns;
  endfunction

  // data bits that feed each check bit
  function automatic hsiao_rows_t hsiao_build_rows(hsiao_columns_t columns);
    hsiao_rows_t rows;
    for (int unsigned i = 0; i < 8; i++) begin
      for (int unsigned j = 0; j < 64; j++) rows[i][j] = columns[j][i];
    end
    return rows;
  endfunction

  // built once at time 0, before any process encodes
  hsiao_columns_t hsiao_columns = hsiao_build_columns();
  hsiao_rows_t hsiao_rows = hsiao_build_rows(hsiao_build_columns());

  function automatic logic [7:0] hsiao_column(int unsigned j);
    return hsiao_columns[j];
  endfunction

  function automatic logic [7:0] hsiao_encode(logic [63:0] data);
    logic [7:0] check;
    for (int unsigned i = 0; i < 8; i++) check[i] = ^(data & hsiao_rows[i]);
    return check;
  endfunction

  function automatic logic [7:0] hsiao_poison(logic [63:0] data);
    return hsiao_encode(data) ^ 8'hff;
  endfunction

  function automatic logic [7:0] hsiao_syndrome(logic [63:0] data, logic [7:0] check);
    return check ^ hsiao_encode(data);
  endfunction

  function automatic hsiao_result_e hsiao_decode(
      logic [63:0] data, logic [7:0] check, output logic [63:0] fixed, output logic [7:0] synd);
    synd  = hsiao_syndrome(data, check);
    fixed = data;
    if (synd == '0) return HSIAO_CLEAN;
    if ($countones(synd) == 1) return HSIAO_CHECK_FIXED;
    for (int unsigned j = 0; j < 64; j++) begin
      if (hsiao_columns[j] == synd) begin
        fixed[j] = ~fixed[j];
        return HSIAO_DATA_FIXED;
      end
    end
    return HSIAO_UNCORRECTABLE;
  endfunction

  // the eight check bytes of a 64-byte line, word w at byte w
  function automatic logic [63:0] line_check_bytes(logic [511:0] line);
    logic [63:0] checks;
    for (int unsigned w = 0; w < HSIAO_WORDS; w++) checks[w*8+:8] = hsiao_encode(line[w*64+:64]);
    return checks;
  endfunction

  // check burst column and byte offset of a slot
  function automatic int unsigned check_column_of(int unsigned slot);
    return HSIAO_CHECK_COL_FIRST + slot / 4;
  endfunction

  function automatic int unsigned check_byte_of(int unsigned slot, int unsigned word);
    return 8 * (slot % 4) + word;
  endfunction

  function automatic bit is_check_column(int unsigned col);
    return col >= HSIAO_CHECK_COL_FIRST && col <= HSIAO_CHECK_COL_LAST;
  endfunction

endpackage
