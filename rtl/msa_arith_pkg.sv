package msa_arith_pkg;
  import msa_pkg::*;

  localparam int unsigned MSA_KERNEL_TAPS = 3;
  localparam int unsigned MSA_KERNEL_SHIFT = 4;
  localparam int unsigned MSA_ROW_SUM_W = MSA_LIN_W + 2;
  localparam int unsigned MSA_KERNEL_SUM_W = MSA_LIN_W + 4;

  // value times factor as byte x nibble pieces, summed by rows and joined one step a stage, so
  // that no multiplier is wider than 8 x 4 and no carry chain is longer than 24 bits
  localparam int unsigned MSA_FACTOR_W = 16;
  localparam int unsigned MSA_PIECE_BYTE_W = 8;
  localparam int unsigned MSA_PIECE_NIBBLE_W = 4;
  localparam int unsigned MSA_PIECE_BYTES = MSA_LIN_W / MSA_PIECE_BYTE_W;
  localparam int unsigned MSA_PIECE_NIBBLES = MSA_FACTOR_W / MSA_PIECE_NIBBLE_W;
  localparam int unsigned MSA_PIECE_W = MSA_PIECE_BYTE_W + MSA_PIECE_NIBBLE_W;
  localparam int unsigned MSA_PIECE_ROW_W = MSA_PIECE_BYTE_W + MSA_FACTOR_W;
  localparam int unsigned MSA_PRODUCT_W = MSA_LIN_W + MSA_FACTOR_W;

  // a ratio is a 9.7 fixed-point factor, and a value times a ratio is rounded to the nearest
  localparam int unsigned MSA_RATIO_FRAC_W = 7;

  typedef logic [MSA_ROW_SUM_W-1:0] msa_row_sum_t;
  typedef logic [MSA_KERNEL_SUM_W-1:0] msa_kernel_sum_t;
  typedef logic [MSA_PIECE_W-1:0] msa_piece_t;
  typedef msa_piece_t [MSA_PIECE_BYTES-1:0][MSA_PIECE_NIBBLES-1:0] msa_pieces_t;
  typedef logic [MSA_PIECE_ROW_W-1:0] msa_piece_row_t;
  typedef msa_piece_row_t [MSA_PIECE_BYTES-1:0] msa_piece_rows_t;
  typedef logic [MSA_PRODUCT_W-1:0] msa_product_t;

  // the half that rounds a product by a ratio, added to the lowest row of its pieces
  localparam msa_piece_row_t MSA_RATIO_HALF = msa_piece_row_t'(1 << (MSA_RATIO_FRAC_W - 1));

  // a + 2b + c along one row of taps
  function automatic msa_row_sum_t weigh_row(input msa_lin_t [MSA_KERNEL_TAPS-1:0] taps);
    return msa_row_sum_t'(taps[0]) + (msa_row_sum_t'(taps[1]) << 1) + msa_row_sum_t'(taps[2]);
  endfunction

  // rows weighted the same way, then rounded to the mean
  function automatic msa_lin_t weigh_rows(input msa_row_sum_t [MSA_KERNEL_TAPS-1:0] rows);
    msa_kernel_sum_t sum;
    sum = msa_kernel_sum_t'(rows[0]) + (msa_kernel_sum_t'(rows[1]) << 1) +
        msa_kernel_sum_t'(rows[2]) + msa_kernel_sum_t'(1 << (MSA_KERNEL_SHIFT - 1));
    return msa_lin_t'(sum >> MSA_KERNEL_SHIFT);
  endfunction

  // every byte of the value times every nibble of the factor
  function automatic msa_pieces_t multiply_pieces(input msa_lin_t value,
                                                  input logic [MSA_FACTOR_W-1:0] factor);
    msa_pieces_t pieces;
    for (int row = 0; row < MSA_PIECE_BYTES; row++) begin
      for (int column = 0; column < MSA_PIECE_NIBBLES; column++) begin
        pieces[row][column] = value[row*MSA_PIECE_BYTE_W+:MSA_PIECE_BYTE_W] *
            factor[column*MSA_PIECE_NIBBLE_W+:MSA_PIECE_NIBBLE_W];
      end
    end
    return pieces;
  endfunction

  // the pieces of each byte of the value summed, the rounding term added to the lowest row
  function automatic msa_piece_rows_t sum_rows(input msa_pieces_t pieces,
                                               input msa_piece_row_t round);
    msa_piece_rows_t rows;
    for (int row = 0; row < MSA_PIECE_BYTES; row++) begin
      rows[row] = (row == 0) ? round : '0;
      for (int column = 0; column < MSA_PIECE_NIBBLES; column++) begin
        rows[row] = rows[row] +
            (msa_piece_row_t'(pieces[row][column]) << (column * MSA_PIECE_NIBBLE_W));
      end
    end
    return rows;
  endfunction

  // the rows joined into the whole product
  function automatic msa_product_t join_rows(input msa_piece_rows_t rows);
    return msa_product_t'(rows[0]) + (msa_product_t'(rows[1]) << MSA_PIECE_BYTE_W);
  endfunction

  // the rows of a value times a ratio, summed with MSA_RATIO_HALF, joined and shifted down to the
  // normalized value; every ratio is clamped to 256 at commit, so the result fits in 24 bits
  function automatic msa_out_t join_ratio_rows(input msa_piece_rows_t rows);
    return msa_out_t'(join_rows(rows) >> MSA_RATIO_FRAC_W);
  endfunction

endpackage
