module msa_lbuf_window
  import msa_pkg::*;
  import msa_ecc_pkg::*;
  import msa_lbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // code select
    input logic                                               load_codes,
    input logic              [$clog2(MSA_CODES_PER_WORD)-1:0] word_col,
    input msa_lbuf_row_src_e                                  top_src,
    input msa_lbuf_row_src_e                                  bottom_src,
    input msa_ecc_data_t                                      word_mid,
    input msa_ecc_data_t                                      word_top,
    input logic                                               word_mid_err,
    input logic                                               word_top_err,
    input msa_code_t                                          enter_code,
    input logic                                               enter_err,

    // decode
    input logic                                          decode_valid,
    input logic           [          1:0]                channel,
    input msa_dec_table_t                                pwl_table,
    input logic           [MSA_SEG_W-1:0]                nseg,
    input logic           [          3:0][MSA_LIN_W-1:0] black_level,
    input logic                                          stage5_valid,
    input logic                                          stage6_valid,

    // horizontal taps, registered by the caller
    input  logic              load_taps,
    input  msa_lbuf_col_src_e left_src,
    input  msa_lbuf_col_src_e right_src,
    output msa_tap3_t         taps,
    output logic              taps_err
);

  localparam int unsigned ROWS = 3;
  localparam int unsigned COLUMNS = 5;
  localparam int unsigned TOP = 0;
  localparam int unsigned CENTRE = 1;
  localparam int unsigned BOTTOM = 2;
  localparam int unsigned CENTRE_COLUMN = 2;
  localparam int unsigned OLDEST_COLUMN = COLUMNS - 1;

  // code select with vertical mirroring
  msa_code_t code_mid;
  msa_code_t code_top;
  msa_code_t [ROWS-1:0] code_select;
  logic [ROWS-1:0] err_select;

  assign code_mid = word_mid[word_col*MSA_CODE_W+:MSA_CODE_W];
  assign code_top = word_top[word_col*MSA_CODE_W+:MSA_CODE_W];

  always_comb begin
    case (top_src)
      MSA_LBUF_ROW_ENTER: {code_select[TOP], err_select[TOP]} = {enter_code, enter_err};
      MSA_LBUF_ROW_MID:   {code_select[TOP], err_select[TOP]} = {code_mid, word_mid_err};
      default:            {code_select[TOP], err_select[TOP]} = {code_top, word_top_err};
    endcase
    case (bottom_src)
      MSA_LBUF_ROW_ENTER: {code_select[BOTTOM], err_select[BOTTOM]} = {enter_code, enter_err};
      MSA_LBUF_ROW_MID:   {code_select[BOTTOM], err_select[BOTTOM]} = {code_mid, word_mid_err};
      default:            {code_select[BOTTOM], err_select[BOTTOM]} = {code_top, word_top_err};
    endcase
    code_select[CENTRE] = code_mid;
    err_select[CENTRE]  = word_mid_err;
  end

  msa_code_t [ROWS-1:0] codes_q;
  logic [ROWS-1:0] codes_err_q;

  always_ff @(posedge clk) begin
    if (load_codes) begin
      codes_q     <= code_select;
      codes_err_q <= err_select;
    end
  end

  // decode, one decoder a row
  msa_lin_t [ROWS-1:0] lin;
  logic [ROWS-1:0] lin_valid;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    msa_pwl_dec u_dec (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (decode_valid),
        .code       (codes_q[row]),
        .channel    (channel),
        .pwl_table  (pwl_table),
        .nseg       (nseg),
        .black_level(black_level),
        .out_valid  (lin_valid[row]),
        .lin        (lin[row])
    );
  end

  // error flags beside the decoders
  logic [ROWS-1:0] err_stage5;
  logic [ROWS-1:0] err_stage6;
  logic [ROWS-1:0] err_newest;

  always_ff @(posedge clk) begin
    if (decode_valid) err_stage5 <= codes_err_q;
    if (stage5_valid) err_stage6 <= err_stage5;
    if (stage6_valid) err_newest <= err_stage6;
  end

  // column shift, index 0 is the newest column, still in the decoders' last stage
  msa_lin_t [COLUMNS-1:1][ROWS-1:0] column_lin;
  logic [COLUMNS-1:1][ROWS-1:0] column_err;

  always_ff @(posedge clk) begin
    if (load_taps) begin
      column_lin <= {column_lin[COLUMNS-2:1], lin};
      column_err <= {column_err[COLUMNS-2:1], err_newest};
    end
  end

  // horizontal mirroring
  msa_lin_t [ROWS-1:0] left_lin;
  msa_lin_t [ROWS-1:0] right_lin;
  logic [ROWS-1:0] left_err;
  logic [ROWS-1:0] right_err;

  always_comb begin
    case (left_src)
      MSA_LBUF_COL_NEWEST: {left_lin, left_err} = {lin, err_newest};
      MSA_LBUF_COL_CENTRE:
      {left_lin, left_err} = {column_lin[CENTRE_COLUMN], column_err[CENTRE_COLUMN]};
      default: {left_lin, left_err} = {column_lin[OLDEST_COLUMN], column_err[OLDEST_COLUMN]};
    endcase
    case (right_src)
      MSA_LBUF_COL_NEWEST: {right_lin, right_err} = {lin, err_newest};
      MSA_LBUF_COL_CENTRE:
      {right_lin, right_err} = {column_lin[CENTRE_COLUMN], column_err[CENTRE_COLUMN]};
      default: {right_lin, right_err} = {column_lin[OLDEST_COLUMN], column_err[OLDEST_COLUMN]};
    endcase
  end

  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      taps[row][0] = left_lin[row];
      taps[row][1] = column_lin[CENTRE_COLUMN][row];
      taps[row][2] = right_lin[row];
    end
  end

  assign taps_err = |{left_err, column_err[CENTRE_COLUMN], right_err};

`ifndef SYNTHESIS
  logic [2:0] decode_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) decode_valid_q <= '0;
    else decode_valid_q <= {decode_valid_q[1:0], decode_valid};
  end

  a_decoders_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) lin_valid == {ROWS{decode_valid_q[2]}});

  a_stage5_follows_decode :
  assert property (@(posedge clk) disable iff (!rst_n) stage5_valid == decode_valid_q[0]);

  a_stage6_follows_decode :
  assert property (@(posedge clk) disable iff (!rst_n) stage6_valid == decode_valid_q[1]);

  a_taps_follow_decode :
  assert property (@(posedge clk) disable iff (!rst_n) load_taps == decode_valid_q[2]);

  a_sources_known :
  assert property (@(posedge clk) disable iff (!rst_n) load_codes |-> !$isunknown(
      {top_src, bottom_src, word_col}
  ));
`endif

endmodule
