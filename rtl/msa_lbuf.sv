module msa_lbuf
  import msa_pkg::*;
  import msa_lbuf_pkg::*;
#(
    parameter int unsigned WORDS = MSA_WORDS_PER_LINE
) (
    input logic clk,
    input logic rst_n,

    // lint_off: the unit reads only its own fields of the pipeline set
    /* verilator lint_off UNUSEDSIGNAL */
    input msa_cfg_t   cfg_pipe,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       issue_valid,
    // lint_off: framing is taken from the row and column, so the row end flag is left unread
    /* verilator lint_off UNUSEDSIGNAL */
    input msa_issue_t issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       sleep,

    output logic        win_valid,
    output msa_window_t win,

    // lint_off: the stagger buffer fields are for msa_stagger
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_inject_t inject,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        inject_ack_single,
    output logic        inject_ack_double,
    output logic        inject_ack_vs_single,
    output logic        inject_ack_vs_double,
    output msa_events_t events,
    output logic        busy_long,
    output logic        busy_short,
    output logic        busy_vshort
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned LINE_W = $clog2(MSA_LBUF_LINES);
  localparam int unsigned WORD_COL_W = $clog2(MSA_CODES_PER_WORD);
  localparam int unsigned ACCESS = 1;
  localparam int unsigned READ = 2;
  localparam int unsigned SELECT = 3;
  localparam int unsigned DECODE = 4;
  localparam int unsigned TAPS = 7;
  localparam msa_row_idx_t WINDOW_ROW_MIN = 12'd2;
  localparam msa_row_idx_t TOP_ROW_MIN = 12'd4;
  localparam msa_col_idx_t WINDOW_COL_MIN = 12'd2;
  localparam int unsigned LONG = 0;
  localparam int unsigned SHORT = 1;
  localparam int unsigned VSHORT = 2;
  localparam int unsigned PLANES = 3;

  typedef struct packed {
    logic                  window;
    logic                  out;
    logic                  read_mid;
    logic                  read_top;
    logic                  write;
    logic [LINE_W-1:0]     line;
    logic [ADDR_W-1:0]     addr;
    logic [WORD_COL_W-1:0] word_col;
    msa_lbuf_row_src_e     top_src;
    msa_lbuf_row_src_e     bottom_src;
    msa_lbuf_col_src_e     left_src;
    msa_lbuf_col_src_e     right_src;
    msa_meta_t             meta;
  } position_t;

  // position of the issue and of its output pixel
  msa_row_idx_t row;
  msa_col_idx_t col;
  msa_row_idx_t height;
  msa_col_idx_t width;
  logic         code_present;
  position_t    position;

  assign row    = issue.row;
  assign col    = issue.col;
  assign height = cfg_pipe.height;
  assign width  = cfg_pipe.width;

  assign code_present = row < height && col < width;

  always_comb begin
    position          = '0;
    position.window   = row >= WINDOW_ROW_MIN;
    position.out      = row >= WINDOW_ROW_MIN && col >= WINDOW_COL_MIN;
    position.read_mid = col[WORD_COL_W-1:0] == '0 && col < width && row >= WINDOW_ROW_MIN;
    position.read_top = col[WORD_COL_W-1:0] == '0 && col < width && row >= TOP_ROW_MIN;
    position.write    = col[WORD_COL_W-1:0] == '1 && code_present;
    position.line     = row[LINE_W-1:0];
    position.addr     = col[WORD_COL_W+:ADDR_W];
    position.word_col = col[WORD_COL_W-1:0];

    // mirrored rows: -2 reads 2, -1 reads 1, H reads H - 2, H + 1 reads H - 3
    if (row == WINDOW_ROW_MIN) position.top_src = MSA_LBUF_ROW_ENTER;
    else if (row == WINDOW_ROW_MIN + 12'd1) position.top_src = MSA_LBUF_ROW_MID;
    else position.top_src = MSA_LBUF_ROW_TOP;

    if (row < height) position.bottom_src = MSA_LBUF_ROW_ENTER;
    else if (row == height) position.bottom_src = MSA_LBUF_ROW_MID;
    else position.bottom_src = MSA_LBUF_ROW_TOP;

    // mirrored columns, likewise
    if (col == WINDOW_COL_MIN) position.left_src = MSA_LBUF_COL_NEWEST;
    else if (col == WINDOW_COL_MIN + 12'd1) position.left_src = MSA_LBUF_COL_CENTRE;
    else position.left_src = MSA_LBUF_COL_OLDEST;

    if (col < width) position.right_src = MSA_LBUF_COL_NEWEST;
    else if (col == width) position.right_src = MSA_LBUF_COL_CENTRE;
    else position.right_src = MSA_LBUF_COL_OLDEST;

    position.meta.row     = row - WINDOW_ROW_MIN;
    position.meta.col     = col - WINDOW_COL_MIN;
    position.meta.sof     = row == WINDOW_ROW_MIN && col == WINDOW_COL_MIN;
    position.meta.eol     = col == width + 12'd1;
    position.meta.eof     = issue.frame_end;
    position.meta.fill    = issue.fill;
    position.meta.linear  = issue.linear;
    position.meta.triple  = issue.triple;
    position.meta.filter  = issue.filter;
    position.meta.channel = msa_channel(cfg_pipe.cfa_phase, position.meta.row, position.meta.col);
  end

  // pipeline, from the select stage on only for rows that reach the window
  logic [LATENCY:1] valid_q;
  position_t position_q[LATENCY:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[ACCESS] <= issue_valid;
      valid_q[READ]   <= valid_q[ACCESS];
      valid_q[SELECT] <= valid_q[READ] && position_q[READ].window;
      for (int unsigned stage = SELECT + 1; stage <= LATENCY; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) position_q[ACCESS] <= position;
    if (valid_q[ACCESS]) position_q[READ] <= position_q[ACCESS];
    if (valid_q[READ] && position_q[READ].window) position_q[SELECT] <= position_q[READ];
    for (int unsigned stage = SELECT + 1; stage <= LATENCY; stage++) begin
      if (valid_q[stage-1]) position_q[stage] <= position_q[stage-1];
    end
  end

  // exposure enables, the short half idle in linear mode and the very short in dual and linear
  logic [PLANES-1:0][LATENCY:1] active;
  logic [PLANES-1:0] issue_active;

  always_comb begin
    for (int unsigned stage = 1; stage <= LATENCY; stage++) begin
      active[LONG][stage]   = valid_q[stage];
      active[SHORT][stage]  = valid_q[stage] && !position_q[stage].meta.linear;
      active[VSHORT][stage] = valid_q[stage] && position_q[stage].meta.triple;
    end
  end

  assign issue_active[LONG] = issue_valid;
  assign issue_active[SHORT] = issue_valid && !issue.linear;
  assign issue_active[VSHORT] = issue_valid && issue.triple;

  assign busy_long = |active[LONG];
  assign busy_short = |active[SHORT];
  assign busy_vshort = |active[VSHORT];

  // error injection, the long write first
  logic [PLANES-1:0] write_access;
  logic [PLANES-1:0] inject_single_to;
  logic [PLANES-1:0] inject_double_to;

  assign write_access[LONG] = active[LONG][ACCESS] && position_q[ACCESS].write;
  assign write_access[SHORT] = active[SHORT][ACCESS] && position_q[ACCESS].write;
  assign write_access[VSHORT] = active[VSHORT][ACCESS] && position_q[ACCESS].write;
  assign inject_double_to[LONG] = inject.lbuf_double && write_access[LONG];
  assign inject_double_to[SHORT] = inject.lbuf_double && write_access[SHORT] && !write_access[LONG];
  assign inject_single_to[LONG] = inject.lbuf_single && write_access[LONG] && !inject.lbuf_double;
  assign inject_single_to[SHORT] = inject.lbuf_single && write_access[SHORT] &&
      !inject_single_to[LONG] && !inject_double_to[SHORT];

  // very-short injection, the double first
  assign inject_double_to[VSHORT] = inject.lbuf_vs_double && write_access[VSHORT];
  assign inject_single_to[VSHORT] = inject.lbuf_vs_single && write_access[VSHORT] &&
      !inject.lbuf_vs_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_ack_single    <= 1'b0;
      inject_ack_double    <= 1'b0;
      inject_ack_vs_single <= 1'b0;
      inject_ack_vs_double <= 1'b0;
    end else begin
      inject_ack_single    <= inject_single_to[LONG] || inject_single_to[SHORT];
      inject_ack_double    <= inject_double_to[LONG] || inject_double_to[SHORT];
      inject_ack_vs_single <= inject_single_to[VSHORT];
      inject_ack_vs_double <= inject_double_to[VSHORT];
    end
  end

  // short half clock
  logic clk_short;

  msa_clk_gate u_short_gate (
      .clk    (clk),
      .en     (issue_active[SHORT] || busy_short),
      .test_en(1'b0),
      .gclk   (clk_short)
  );

  // very-short clock
  logic clk_vshort;

  msa_clk_gate u_vshort_gate (
      .clk    (clk),
      .en     (issue_active[VSHORT] || busy_vshort),
      .test_en(1'b0),
      .gclk   (clk_vshort)
  );

  // The very-short SRAMs wake at the first triple column and sleep again at the first column of
  // another mode or in blanking. Every access is made one clock after its issue, so the flag is
  // always set when a triple column reaches them.
  logic vshort_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vshort_frame_q <= 1'b0;
    else if (issue_valid) vshort_frame_q <= issue.triple;
    else if (sleep) vshort_frame_q <= 1'b0;
  end

  // Black level of each plane, taken at the first issue of a frame that runs the plane and held
  // to its end. Registering the select keeps it off the decoders, whose last stage is critical.
  logic                                  split_frame;
  logic [3:0][MSA_LIN_W-1:0]             black_short_q;
  logic [3:0][MSA_LIN_W-1:0]             black_vshort_q;
  logic [PLANES-1:0][3:0][MSA_LIN_W-1:0] plane_black;

  assign split_frame = msa_split_frame(cfg_pipe);

  always_ff @(posedge clk) begin
    if (issue_active[SHORT] && issue.frame_start) begin
      black_short_q <= split_frame ? cfg_pipe.black_s : cfg_pipe.black_level;
    end
    if (issue_active[VSHORT] && issue.frame_start) begin
      black_vshort_q <= split_frame ? cfg_pipe.black_vs : cfg_pipe.black_level;
    end
  end

  assign plane_black[LONG]   = cfg_pipe.black_level;
  assign plane_black[SHORT]  = black_short_q;
  assign plane_black[VSHORT] = black_vshort_q;

  // exposure planes
  logic [PLANES-1:0] plane_clk;
  logic [PLANES-1:0] plane_sleep;
  msa_code_t [PLANES-1:0] issue_code;
  logic [PLANES-1:0] issue_err;
  logic [PLANES-1:0] sec_mid;
  logic [PLANES-1:0] sec_top;
  logic [PLANES-1:0] ded_mid;
  logic [PLANES-1:0] ded_top;
  msa_tap3_t [PLANES-1:0] taps;
  logic [PLANES-1:0] taps_err;

  assign plane_clk[LONG]     = clk;
  assign plane_clk[SHORT]    = clk_short;
  assign plane_clk[VSHORT]   = clk_vshort;
  assign plane_sleep[LONG]   = sleep;
  assign plane_sleep[SHORT]  = sleep;
  assign plane_sleep[VSHORT] = sleep || !vshort_frame_q;
  assign issue_code[LONG]    = issue.code_long;
  assign issue_code[SHORT]   = issue.code_short;
  assign issue_code[VSHORT]  = issue.code_vshort;
  assign issue_err[LONG]     = issue.err_long;
  assign issue_err[SHORT]    = issue.err_short;
  assign issue_err[VSHORT]   = issue.err_vshort;

  for (genvar exposure = 0; exposure < PLANES; exposure++) begin : g_plane
    msa_lbuf_plane #(
        .WORDS(WORDS)
    ) u_plane (
        .clk           (plane_clk[exposure]),
        .rst_n         (rst_n),
        .sleep         (plane_sleep[exposure]),
        .issue_load    (issue_active[exposure] && code_present),
        .issue_word_col(position.word_col),
        .issue_code    (issue_code[exposure]),
        .issue_err     (issue_err[exposure]),
        .read_mid      (active[exposure][ACCESS] && position_q[ACCESS].read_mid),
        .read_top      (active[exposure][ACCESS] && position_q[ACCESS].read_top),
        .write         (write_access[exposure]),
        .line          (position_q[ACCESS].line),
        .addr          (position_q[ACCESS].addr),
        .inject_single (inject_single_to[exposure]),
        .inject_double (inject_double_to[exposure]),
        .sec_mid       (sec_mid[exposure]),
        .sec_top       (sec_top[exposure]),
        .ded_mid       (ded_mid[exposure]),
        .ded_top       (ded_top[exposure]),
        .load_codes    (active[exposure][SELECT]),
        .word_col      (position_q[SELECT].word_col),
        .top_src       (position_q[SELECT].top_src),
        .bottom_src    (position_q[SELECT].bottom_src),
        .decode_valid  (active[exposure][DECODE]),
        .channel       (position_q[DECODE].meta.channel),
        .pwl_table     (cfg_pipe.dec),
        .nseg          (cfg_pipe.dec_nseg),
        .black_level   (plane_black[exposure]),
        .stage5_valid  (active[exposure][DECODE+1]),
        .stage6_valid  (active[exposure][DECODE+2]),
        .load_taps     (active[exposure][TAPS]),
        .left_src      (position_q[TAPS].left_src),
        .right_src     (position_q[TAPS].right_src),
        .taps          (taps[exposure]),
        .taps_err      (taps_err[exposure])
    );
  end

  // The flags arrive with the held words and are qualified with the stage valid here, so that
  // a short clock stopped after a read cannot leave a count standing.
  logic [PLANES-1:0][1:0] read_corrected;
  logic [PLANES-1:0][1:0] read_uncorrectable;

  always_comb begin
    for (int unsigned exposure = 0; exposure < PLANES; exposure++) begin
      read_corrected[exposure]     = {sec_top[exposure], sec_mid[exposure]} &
          {2{active[exposure][SELECT]}};
      read_uncorrectable[exposure] = {ded_top[exposure], ded_mid[exposure]} &
          {2{active[exposure][SELECT]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.lbuf_sec <= 4'($countones(read_corrected));
      events.lbuf_ded <= 4'($countones(read_uncorrectable));
    end
  end

  // The window registers sit on the ungated clock, so that the short taps can be cleared in
  // linear mode while the short half is stopped. The clear is loaded at the first linear column
  // and held after it.
  msa_tap3_t [PLANES-1:0] taps_q;
  logic                   taps_err_q;
  logic                   short_cleared_q;
  logic                   taps_linear;
  logic                   taps_triple;
  logic                   short_taps_load;

  assign taps_linear = position_q[TAPS].meta.linear;
  assign taps_triple = position_q[TAPS].meta.triple;
  assign short_taps_load = active[SHORT][TAPS] || (active[LONG][TAPS] && !short_cleared_q);

  always_ff @(posedge clk) begin
    if (active[LONG][TAPS]) begin
      taps_q[LONG] <= taps[LONG];
      taps_err_q   <= taps_err[LONG] || (taps_err[SHORT] && !taps_linear) ||
          (taps_err[VSHORT] && taps_triple);
    end
    if (short_taps_load) taps_q[SHORT] <= taps_linear ? '0 : taps[SHORT];
    if (active[VSHORT][TAPS]) taps_q[VSHORT] <= taps[VSHORT];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) short_cleared_q <= 1'b0;
    else if (active[LONG][TAPS]) short_cleared_q <= taps_linear;
  end

  // output
  assign win_valid = valid_q[LATENCY] && position_q[LATENCY].out;

  // The very-short taps load in triple columns alone and are masked to zero at the output in
  // the others, so that dual and linear frames leave their registers untouched.
  always_comb begin
    win.meta        = position_q[LATENCY].meta;
    win.meta.err    = taps_err_q;
    win.taps_long   = taps_q[LONG];
    win.taps_short  = taps_q[SHORT];
    win.taps_vshort = position_q[LATENCY].meta.triple ? taps_q[VSHORT] : '0;
  end

`ifndef SYNTHESIS
  // columns arrive in raster order from (0, 0) to (HEIGHT + 1, WIDTH + 1)
  logic         expect_known;
  msa_row_idx_t expect_row;
  msa_col_idx_t expect_col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_known <= 1'b0;
    end else if (issue_valid) begin
      expect_known <= !(row == height + 12'd1 && col == width + 12'd1);
      if (col == width + 12'd1) begin
        expect_row <= row + 12'd1;
        expect_col <= '0;
      end else begin
        expect_row <= row;
        expect_col <= col + 12'd1;
      end
    end
  end

  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !$isunknown(
      {issue.row, issue.col, issue.fill, issue.linear, issue.triple}
  ));

  a_issue_triple_not_linear :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> !(issue.triple && issue.linear));

  a_issue_raster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && expect_known && !(row == '0 && col == '0) |->
    row == expect_row && col == expect_col);

  a_issue_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> row <= height + 12'd1 && col <= width + 12'd1);

  a_no_issue_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !sleep);

  a_win_known :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> !$isunknown(win));

  // The acknowledge checks start from registered antecedents, which the reset clears, because
  // the gated clock can stop across a reset, and a simulator that samples disable iff only at
  // the clock would keep an attempt from before the reset.
  logic ack_seen_q;
  logic ack_vs_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_seen_q    <= 1'b0;
      ack_vs_seen_q <= 1'b0;
    end else begin
      ack_seen_q    <= inject_ack_single || inject_ack_double;
      ack_vs_seen_q <= inject_ack_vs_single || inject_ack_vs_double;
    end
  end

  a_inject_acks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack_seen_q |-> !inject_ack_single && !inject_ack_double);

  a_inject_vs_acks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack_vs_seen_q |-> !inject_ack_vs_single && !inject_ack_vs_double);

  a_short_taps_clear_in_linear :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_valid && win.meta.linear |-> win.taps_short == '0);

  a_short_idle_in_linear :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue.linear |-> !issue_active[SHORT]);

  a_frame_start_at_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> issue.frame_start == (row == '0 && col == '0));

  a_short_black_of_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    active[SHORT][DECODE] |->
    black_short_q == (split_frame ? cfg_pipe.black_s : cfg_pipe.black_level));

  a_vshort_black_of_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    active[VSHORT][DECODE] |->
    black_vshort_q == (split_frame ? cfg_pipe.black_vs : cfg_pipe.black_level));
`endif

endmodule
