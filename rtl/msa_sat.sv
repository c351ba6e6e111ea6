module msa_sat
  import msa_pkg::*;
(
    input  logic        clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // lint_off: the unit reads only its own fields of the pipeline set
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_cfg_t    cfg_pipe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        in_valid,
    input  msa_window_t win,
    output logic        out_valid,
    output msa_sat_t    sat,
    output logic        busy
);

  localparam int unsigned LATENCY = 5;

  localparam int unsigned RATIO_W = 16;
  localparam int unsigned RATIO_FRAC_W = 7;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SPLIT_W = 8;
  localparam int unsigned PARTIAL_W = MSA_LIN_W + SPLIT_W;
  localparam int unsigned PRODUCT_W = MSA_LIN_W + RATIO_W;
  localparam int unsigned TAP_ROWS = 3;
  localparam int unsigned CENTRE = 1;
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);
  localparam logic [PRODUCT_W-1:0] NORM_HALF = 1 << (RATIO_FRAC_W - 1);

  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  function automatic msa_lin_t max_of_two(input msa_lin_t a, input msa_lin_t b);
    return (a > b) ? a : b;
  endfunction

  // both products are taken as two 16 x 8 halves, and each sum stands alone in the next stage
  function automatic product_t join_halves(input partial_t low, input partial_t high);
    return product_t'(low) + (product_t'(high) << SPLIT_W);
  endfunction

  logic      [ LATENCY-1:0] valid_q;

  // stage 1: row maxima, short times ratio
  msa_lin_t  [TAP_ROWS-1:0] s1_row_max;
  partial_t                 s1_norm_low;
  partial_t                 s1_norm_high;
  msa_lin_t                 s1_long;
  msa_lin_t                 s1_short;
  msa_meta_t                s1_meta;

  // stage 2: window maximum against the thresholds, normalized short
  logic                     s2_at_high;
  logic                     s2_at_low;
  msa_lin_t                 s2_excess;
  msa_out_t                 s2_short_norm;
  msa_lin_t                 s2_long;
  msa_lin_t                 s2_short;
  msa_meta_t                s2_meta;

  // stage 3: ramp product halves
  logic                     s3_at_high;
  logic                     s3_at_low;
  partial_t                 s3_ramp_low;
  partial_t                 s3_ramp_high;
  msa_out_t                 s3_short_norm;
  msa_lin_t                 s3_long;
  msa_lin_t                 s3_short;
  msa_meta_t                s3_meta;

  // stage 4: ramp product
  logic                     s4_at_high;
  logic                     s4_at_low;
  product_t                 s4_ramp_product;
  msa_out_t                 s4_short_norm;
  msa_lin_t                 s4_long;
  msa_lin_t                 s4_short;
  msa_meta_t                s4_meta;

  // valid pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign busy = |valid_q;

  // stage 1
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int row = 0; row < TAP_ROWS; row++) begin
        s1_row_max[row] <= max_of_two(max_of_two(win.taps_long[row][0], win.taps_long[row][1]),
                                      win.taps_long[row][2]);
      end
      s1_norm_low <= win.taps_short[CENTRE][CENTRE] * cfg_pipe.ratio[SPLIT_W-1:0];
      s1_norm_high <= win.taps_short[CENTRE][CENTRE] * cfg_pipe.ratio[RATIO_W-1:SPLIT_W];
      s1_long <= win.taps_long[CENTRE][CENTRE];
      s1_short <= win.taps_short[CENTRE][CENTRE];
      s1_meta <= win.meta;
    end
  end

  // stage 2
  msa_lin_t window_max;
  product_t norm_product;

  always_comb begin
    window_max   = max_of_two(max_of_two(s1_row_max[0], s1_row_max[1]), s1_row_max[2]);
    norm_product = join_halves(s1_norm_low, s1_norm_high) + NORM_HALF;
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_at_high <= (window_max >= cfg_pipe.clip_hi);
      s2_at_low <= (window_max <= cfg_pipe.clip_lo);
      s2_excess <= window_max - cfg_pipe.clip_lo;
      s2_short_norm <= msa_out_t'(norm_product >> RATIO_FRAC_W);
      s2_long <= s1_long;
      s2_short <= s1_short;
      s2_meta <= s1_meta;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_at_high <= s2_at_high;
      s3_at_low <= s2_at_low;
      s3_ramp_low <= s2_excess * cfg_pipe.clip_gain[SPLIT_W-1:0];
      s3_ramp_high <= s2_excess * cfg_pipe.clip_gain[GAIN_W-1:SPLIT_W];
      s3_short_norm <= s2_short_norm;
      s3_long <= s2_long;
      s3_short <= s2_short;
      s3_meta <= s2_meta;
    end
  end

  // stage 4
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_at_high <= s3_at_high;
      s4_at_low <= s3_at_low;
      s4_ramp_product <= join_halves(s3_ramp_low, s3_ramp_high);
      s4_short_norm <= s3_short_norm;
      s4_long <= s3_long;
      s4_short <= s3_short;
      s4_meta <= s3_meta;
    end
  end

  // stage 5: shift and limit
  product_t    ramp_shifted;
  msa_weight_t clip_weight;

  always_comb begin
    ramp_shifted = s4_ramp_product >> cfg_pipe.clip_shift;
    if (s4_at_high) begin
      clip_weight = FULL_WEIGHT;
    end else if (s4_at_low) begin
      clip_weight = '0;
    end else if (ramp_shifted >= PRODUCT_W'(FULL_WEIGHT)) begin
      clip_weight = FULL_WEIGHT;
    end else begin
      clip_weight = msa_weight_t'(ramp_shifted);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      sat.meta <= s4_meta;
      sat.long_px <= s4_long;
      sat.short_px <= s4_short;
      sat.short_norm <= s4_short_norm;
      sat.clip_weight <= clip_weight;
      sat.clipped <= (clip_weight == FULL_WEIGHT);
    end
  end

`ifndef SYNTHESIS
  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_sat: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> sat.clip_weight <= FULL_WEIGHT)
  else $error("msa_sat: clip weight above 256");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (sat.clipped == (sat.clip_weight == FULL_WEIGHT)))
  else $error("msa_sat: clipped flag disagrees with the clip weight");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(sat))
  else $error("msa_sat: unknown output with out_valid");
`endif

endmodule
