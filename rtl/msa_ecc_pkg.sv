package msa_ecc_pkg;

  localparam int unsigned MSA_ECC_DATA_W = 96;
  localparam int unsigned MSA_ECC_CHECK_W = 8;

  typedef logic [MSA_ECC_DATA_W-1:0] msa_ecc_data_t;
  typedef logic [MSA_ECC_CHECK_W-1:0] msa_ecc_check_t;
  typedef msa_ecc_check_t [MSA_ECC_DATA_W-1:0] msa_ecc_columns_t;
  typedef msa_ecc_data_t [MSA_ECC_CHECK_W-1:0] msa_ecc_rows_t;

  // A poisoned word stores its check bits XOR this mask, so it decodes with exactly this
  // syndrome. No single or double error gives a weight-7 syndrome, so the mask is never
  // mistaken for one, and a further flip of any bit leaves an even, uncorrectable syndrome.
  // lint_off: only the line buffer reads the mask
  /* verilator lint_off UNUSEDPARAM */
  localparam msa_ecc_check_t MSA_ECC_POISON = 8'h7F;
  /* verilator lint_on UNUSEDPARAM */

  // hsiao columns: every weight-3 pattern, then the lowest 40 weight-5 patterns
  function automatic msa_ecc_columns_t msa_ecc_columns();
    msa_ecc_columns_t columns;
    int unsigned      found;
    columns = '0;
    found   = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < 256; value++) begin
        if ($countones(value[7:0]) == weight && found < MSA_ECC_DATA_W) begin
          columns[found] = value[7:0];
          found++;
        end
      end
    end
    return columns;
  endfunction

  localparam msa_ecc_columns_t MSA_ECC_COLUMNS = msa_ecc_columns();

  function automatic msa_ecc_rows_t msa_ecc_rows();
    msa_ecc_rows_t rows;
    for (int unsigned check_bit = 0; check_bit < MSA_ECC_CHECK_W; check_bit++) begin
      for (int unsigned data_bit = 0; data_bit < MSA_ECC_DATA_W; data_bit++) begin
        rows[check_bit][data_bit] = MSA_ECC_COLUMNS[data_bit][check_bit];
      end
    end
    return rows;
  endfunction

  localparam msa_ecc_rows_t MSA_ECC_ROWS = msa_ecc_rows();

  // syndromes of one flipped bit, data or check
  function automatic logic [2**MSA_ECC_CHECK_W-1:0] msa_ecc_correctable();
    logic [2**MSA_ECC_CHECK_W-1:0] correctable;
    correctable = '0;
    for (int unsigned data_bit = 0; data_bit < MSA_ECC_DATA_W; data_bit++) begin
      correctable[MSA_ECC_COLUMNS[data_bit]] = 1'b1;
    end
    for (int unsigned check_bit = 0; check_bit < MSA_ECC_CHECK_W; check_bit++) begin
      correctable[1<<check_bit] = 1'b1;
    end
    return correctable;
  endfunction

  // lint_off: only the decoder reads the table
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [2**MSA_ECC_CHECK_W-1:0] MSA_ECC_CORRECTABLE = msa_ecc_correctable();
  /* verilator lint_on UNUSEDPARAM */

endpackage
