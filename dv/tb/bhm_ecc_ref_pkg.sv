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

  // parity-check column of data bit j: the weight-three sets in lexicographic order, then the
  // five-bit runs
  function automatic logic [64*8-1:0] hsiao_column_table();
    logic [64*8-1:0] table_bits;
    int unsigned index;
    table_bits = '0;
    index = 0;
    for (int unsigned a = 0; a < 8; a++) begin
      for (int unsigned b = a + 1; b < 8; b++) begin
        for (int unsigned c = b + 1; c < 8; c++) begin
          table_bits[index*8+a] = 1'b1;
          table_bits[index*8+b] = 1'b1;
          table_bits[index*8+c] = 1'b1;
          index++;
        end
      end
    end
    for (int unsigned j = 56; j < 64; j++) begin
      for (int unsigned i = 0; i < 5; i++) table_bits[j*8+(j-56+i)%8] = 1'b1;
    end
    return table_bits;
  endfunction

  localparam logic [64*8-1:0] HSIAO_COLUMNS = hsiao_column_table();

  function automatic logic [7:0] hsiao_column(int unsigned j);
    return j < 64 ? HSIAO_COLUMNS[j*8+:8] : '0;
  endfunction

  function automatic logic [7:0] hsiao_encode(logic [63:0] data);
    logic [7:0] check;
    check = '0;
    for (int unsigned j = 0; j < 64; j++) if (data[j]) check ^= hsiao_column(j);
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
      if (hsiao_column(j) == synd) begin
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
