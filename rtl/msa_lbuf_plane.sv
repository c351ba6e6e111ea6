module msa_lbuf_plane
  import msa_pkg::*;
  import msa_ecc_pkg::*;
  import msa_lbuf_pkg::*;
#(
    parameter int unsigned WORDS = MSA_WORDS_PER_LINE,
    localparam int unsigned ADDR_W = $clog2(WORDS),
    localparam int unsigned LINE_W = $clog2(MSA_LBUF_LINES),
    localparam int unsigned WORD_COL_W = $clog2(MSA_CODES_PER_WORD)
) (
    input logic clk,
    input logic rst_n,
    input logic sleep,

    // issue
    input logic                       issue_load,
    input logic      [WORD_COL_W-1:0] issue_word_col,
    input msa_code_t                  issue_code,
    input logic                       issue_err,

    // access stage
    input  logic              read_mid,
    input  logic              read_top,
    input  logic              write,
    input  logic [LINE_W-1:0] line,
    input  logic [ADDR_W-1:0] addr,
    input  logic              inject_single,
    input  logic              inject_double,

    // flags of the held words, two clocks after the access
    output logic sec_mid,
    output logic sec_top,
    output logic ded_mid,
    output logic ded_top,

    // window
    input  logic                                              load_codes,
    input  logic              [WORD_COL_W-1:0]                word_col,
    input  msa_lbuf_row_src_e                                 top_src,
    input  msa_lbuf_row_src_e                                 bottom_src,
    input  logic                                              decode_valid,
    input  logic              [           1:0]                channel,
    input  msa_dec_table_t                                    pwl_table,
    input  logic              [ MSA_SEG_W-1:0]                nseg,
    input  logic              [           3:0][MSA_LIN_W-1:0] black_level,
    input  logic                                              stage5_valid,
    input  logic                                              stage6_valid,
    input  logic                                              load_taps,
    input  msa_lbuf_col_src_e                                 left_src,
    input  msa_lbuf_col_src_e                                 right_src,
    output msa_tap3_t                                         taps,
    output logic                                              taps_err
);

  // write buffer, one code a column of the word being assembled
  msa_code_t [MSA_CODES_PER_WORD-1:0] buffer_code;
  logic [MSA_CODES_PER_WORD-1:0] buffer_err;
  msa_ecc_check_t buffer_check;

  // The check bits are summed as the codes arrive, so that the SRAM inputs come straight from
  // flops in the write stage. The code is linear, so the check of the word is the XOR of the
  // checks of its codes, each taken in its own slot.
  msa_ecc_data_t code_placed;
  msa_ecc_check_t code_check;

  always_comb begin
    code_placed = '0;
    code_placed[issue_word_col*MSA_CODE_W+:MSA_CODE_W] = issue_code;
  end

  msa_secded_enc u_enc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(issue_load),
      .data    (code_placed),
      .check   (code_check)
  );

  always_ff @(posedge clk) begin
    if (issue_load) begin
      buffer_code[issue_word_col] <= issue_code;
      buffer_err[issue_word_col] <= issue_err;
      buffer_check <= issue_word_col == '0 ? code_check : buffer_check ^ code_check;
    end
  end

  // words with an uncorrectable stagger word among their codes are stored poisoned
  msa_ecc_data_t word_mid;
  msa_ecc_data_t word_top;
  logic          word_mid_err;
  logic          word_top_err;

  msa_lbuf_lines #(
      .WORDS(WORDS)
  ) u_lines (
      .clk          (clk),
      .rst_n        (rst_n),
      .sleep        (sleep),
      .read_mid     (read_mid),
      .read_top     (read_top),
      .write        (write),
      .line         (line),
      .addr         (addr),
      .write_data   (buffer_code),
      .write_check  (buffer_check),
      .write_poison (|buffer_err),
      .inject_single(inject_single),
      .inject_double(inject_double),
      .sec_mid      (sec_mid),
      .sec_top      (sec_top),
      .ded_mid      (ded_mid),
      .ded_top      (ded_top),
      .word_mid     (word_mid),
      .word_top     (word_top),
      .word_mid_err (word_mid_err),
      .word_top_err (word_top_err)
  );

  // The entering code is read back from the write buffer. The next write to its slot comes
  // eight issues later, when the column has long left the code select.
  msa_lbuf_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_codes  (load_codes),
      .word_col    (word_col),
      .top_src     (top_src),
      .bottom_src  (bottom_src),
      .word_mid    (word_mid),
      .word_top    (word_top),
      .word_mid_err(word_mid_err),
      .word_top_err(word_top_err),
      .enter_code  (buffer_code[word_col]),
      .enter_err   (buffer_err[word_col]),
      .decode_valid(decode_valid),
      .channel     (channel),
      .pwl_table   (pwl_table),
      .nseg        (nseg),
      .black_level (black_level),
      .stage5_valid(stage5_valid),
      .stage6_valid(stage6_valid),
      .load_taps   (load_taps),
      .left_src    (left_src),
      .right_src   (right_src),
      .taps        (taps),
      .taps_err    (taps_err)
  );

`ifndef SYNTHESIS
  // The reset clears the access stage, and the issue that starts a write also runs this clock,
  // so $past reads the clock just before, never one from before a reset.
  a_write_on_last_column :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> $past(
      issue_load
  ) && $past(
      issue_word_col
  ) == '1);
`endif

endmodule
