package msa_lbuf_pkg;

  // where a vertical tap is taken from: the row entering the window or a line two or four rows up
  typedef enum logic [1:0] {
    MSA_LBUF_ROW_ENTER = 2'd0,
    MSA_LBUF_ROW_MID   = 2'd1,
    MSA_LBUF_ROW_TOP   = 2'd2
  } msa_lbuf_row_src_e;

  // where a horizontal tap is taken from: the newest column, the centre or the oldest column
  typedef enum logic [1:0] {
    MSA_LBUF_COL_NEWEST = 2'd0,
    MSA_LBUF_COL_CENTRE = 2'd1,
    MSA_LBUF_COL_OLDEST = 2'd2
  } msa_lbuf_col_src_e;

endpackage
