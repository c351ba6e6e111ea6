module msa_motion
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
    output msa_motion_t motion,
    output msa_meta_t   meta,
    output logic        busy
);

  localparam int unsigned LATENCY = 10;

  localparam int unsigned TAPS = 3;
  localparam int unsigned ROW_SUM_W = MSA_LIN_W + 2;
  localparam int unsigned KERNEL_SUM_W = MSA_LIN_W + 4;
  localparam int unsigned KERNEL_SHIFT = 4;
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned RATIO_FRAC_W = 7;
  localparam int unsigned NORM_PRODUCT_W = MSA_LIN_W + RATIO_W;
  localparam int unsigned DIFF_W = MSA_OUT_W;
  localparam int unsigned MOT_A_W = 24;
  localparam int unsigned MOT_A_FRAC_W = 8;
  localparam int unsigned HALF_W = MOT_A_W / 2;
  localparam int unsigned HALF_PRODUCT_W = HALF_W + MSA_LIN_W;
  localparam int unsigned SCALE_PRODUCT_W = MOT_A_W + MSA_LIN_W;
  localparam int unsigned SCALE_W = SCALE_PRODUCT_W - MOT_A_FRAC_W;
  localparam int unsigned MOT_B_W = 32;
  localparam int unsigned NOISE_W = MOT_B_W + 1;
  localparam int unsigned LOG_DIFF_W = $clog2(DIFF_W) + 4;
  localparam int unsigned LOG_NOISE_W = $clog2(NOISE_W) + 4;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned EXCESS_W = OFFSET_W + 1;
  localparam int unsigned SCALED_W = EXCESS_W + GAIN_W + 1;
  localparam int signed CONF_MAX = (1 << MSA_CONF_W) - 1;
  localparam logic [RATIO_W-1:0] RATIO_MIN = 16'h0080;
  localparam logic [RATIO_W-1:0] RATIO_MAX = 16'h8000;

  typedef logic [ROW_SUM_W-1:0] row_sum_t;
  typedef logic [KERNEL_SUM_W-1:0] kernel_sum_t;
  typedef logic [NORM_PRODUCT_W-1:0] norm_product_t;
  typedef logic [DIFF_W-1:0] diff_t;
  typedef logic [MOT_A_W-1:0] mot_a_t;
  typedef logic [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic [SCALE_PRODUCT_W-1:0] scale_product_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [MOT_B_W-1:0] mot_b_t;
  typedef logic [NOISE_W-1:0] noise_t;
  typedef logic [LOG_DIFF_W-1:0] log_diff_t;
  typedef logic [LOG_NOISE_W-1:0] log_noise_t;
  typedef logic signed [EXCESS_W-1:0] excess_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  // a + 2b + c along one row of taps
  function automatic row_sum_t weigh_row(input msa_lin_t [TAPS-1:0] taps);
    return row_sum_t'(taps[0]) + (row_sum_t'(taps[1]) << 1) + row_sum_t'(taps[2]);
  endfunction

  // rows weighted the same way, then rounded to the mean
  function automatic msa_lin_t weigh_rows(input row_sum_t [TAPS-1:0] rows);
    kernel_sum_t sum;
    sum = kernel_sum_t'(rows[0]) + (kernel_sum_t'(rows[1]) << 1) + kernel_sum_t'(rows[2]) +
        kernel_sum_t'(1 << (KERNEL_SHIFT - 1));
    return msa_lin_t'(sum >> KERNEL_SHIFT);
  endfunction

  logic          [LATENCY-1:0] valid_q;

  // stage 1: row sums, noise slope of the channel
  row_sum_t      [   TAPS-1:0] s1_rows_long;
  row_sum_t      [   TAPS-1:0] s1_rows_short;
  mot_a_t                      s1_mot_a;
  msa_meta_t                   s1_meta;

  // stage 2: local means
  msa_lin_t                    s2_mean_long;
  msa_lin_t                    s2_mean_short;
  mot_a_t                      s2_mot_a;
  logic          [RATIO_W-1:0] s2_ratio;
  msa_meta_t                   s2_meta;

  // stage 3: short times ratio, slope times mean in two halves
  norm_product_t               s3_norm_product;
  half_product_t               s3_scale_low;
  half_product_t               s3_scale_high;
  msa_lin_t                    s3_mean_long;
  msa_meta_t                   s3_meta;

  // stage 4: normalized short mean, slope term
  diff_t                       s4_mean_norm;
  scale_t                      s4_scale;
  mot_b_t                      s4_mot_b;
  msa_lin_t                    s4_mean_long;
  msa_meta_t                   s4_meta;

  // stage 5: difference and noise variance
  diff_t                       s5_diff;
  logic                        s5_diff_zero;
  noise_t                      s5_noise;
  msa_lin_t                    s5_mean_long;
  msa_meta_t                   s5_meta;

  // stages 6 and 7: logarithms, in the two detectors
  log_diff_t                   log_diff;
  log_noise_t                  log_noise;
  logic                        log_diff_valid;
  logic                        log_noise_valid;
  logic                        s6_diff_zero;
  msa_lin_t                    s6_mean_long;
  msa_meta_t                   s6_meta;
  logic                        s7_diff_zero;
  msa_lin_t                    s7_mean_long;
  msa_meta_t                   s7_meta;

  // stage 8: log ratio less the offset
  excess_t                     s8_excess;
  logic signed   [   GAIN_W:0] s8_gain;
  logic                        s8_diff_zero;
  msa_lin_t                    s8_mean_long;
  msa_meta_t                   s8_meta;

  // stage 9: gain
  scaled_t                     s9_scaled;
  logic                        s9_diff_zero;
  msa_lin_t                    s9_mean_long;
  msa_meta_t                   s9_meta;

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
      for (int row = 0; row < TAPS; row++) begin
        s1_rows_long[row]  <= weigh_row(win.taps_long[row]);
        s1_rows_short[row] <= weigh_row(win.taps_short[row]);
      end
      s1_mot_a <= cfg_pipe.mot_a[win.meta.channel];
      s1_meta  <= win.meta;
    end
  end

  // stage 2
  // The ratio and the gain are registered beside the pixel so that every multiplier starts at a flop
  // of this unit rather than at the wide pipeline set.
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_mean_long <= weigh_rows(s1_rows_long);
      s2_mean_short <= weigh_rows(s1_rows_short);
      s2_mot_a <= s1_mot_a;
      s2_ratio <= cfg_pipe.ratio;
      s2_meta <= s1_meta;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_norm_product <= s2_mean_short * s2_ratio;
      s3_scale_low <= s2_mot_a[HALF_W-1:0] * s2_mean_long;
      s3_scale_high <= s2_mot_a[MOT_A_W-1:HALF_W] * s2_mean_long;
      s3_mean_long <= s2_mean_long;
      s3_meta <= s2_meta;
    end
  end

  // stage 4
  norm_product_t  norm_rounded;
  scale_product_t scale_product;

  // The ratio is clamped to 256 at commit, so the rounded short mean fits in 24 bits.
  assign norm_rounded = s3_norm_product + norm_product_t'(1 << (RATIO_FRAC_W - 1));
  assign scale_product = (scale_product_t'(s3_scale_high) << HALF_W) +
      scale_product_t'(s3_scale_low);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_mean_norm <= diff_t'(norm_rounded >> RATIO_FRAC_W);
      s4_scale <= scale_t'(scale_product >> MOT_A_FRAC_W);
      s4_mot_b <= cfg_pipe.mot_b[s3_meta.channel];
      s4_mean_long <= s3_mean_long;
      s4_meta <= s3_meta;
    end
  end

  // stage 5
  diff_t mean_long_wide;
  diff_t diff_up;
  diff_t diff_down;

  assign mean_long_wide = diff_t'(s4_mean_long);
  assign diff_up = s4_mean_norm - mean_long_wide;
  assign diff_down = mean_long_wide - s4_mean_norm;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s5_diff <= (s4_mean_norm >= mean_long_wide) ? diff_up : diff_down;
      s5_diff_zero <= (s4_mean_norm == mean_long_wide);
      s5_noise <= noise_t'(s4_scale) + noise_t'(s4_mot_b);
      s5_mean_long <= s4_mean_long;
      s5_meta <= s4_meta;
    end
  end

  // stages 6 and 7
  msa_log2q4 #(
      .WIDTH(DIFF_W)
  ) u_log_diff (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[4]),
      .value    (s5_diff),
      .out_valid(log_diff_valid),
      .log      (log_diff)
  );

  msa_log2q4 #(
      .WIDTH(NOISE_W)
  ) u_log_noise (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[4]),
      .value    (s5_noise),
      .out_valid(log_noise_valid),
      .log      (log_noise)
  );

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      s6_diff_zero <= s5_diff_zero;
      s6_mean_long <= s5_mean_long;
      s6_meta <= s5_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      s7_diff_zero <= s6_diff_zero;
      s7_mean_long <= s6_mean_long;
      s7_meta <= s6_meta;
    end
  end

  // stage 8
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      s8_excess <= (excess_t'(log_diff) <<< 1) - excess_t'(log_noise) -
          excess_t'(cfg_pipe.mot_gain.offset);
      s8_gain <= {1'b0, cfg_pipe.mot_gain.gain};
      s8_diff_zero <= s7_diff_zero;
      s8_mean_long <= s7_mean_long;
      s8_meta <= s7_meta;
    end
  end

  // stage 9
  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      s9_scaled <= s8_excess * s8_gain;
      s9_diff_zero <= s8_diff_zero;
      s9_mean_long <= s8_mean_long;
      s9_meta <= s8_meta;
    end
  end

  // stage 10: shift, limit and the cases without motion
  scaled_t   shifted;
  msa_conf_t confidence;
  logic      no_motion;

  always_comb begin
    shifted   = s9_scaled >>> cfg_pipe.mot_gain.shift;
    no_motion = s9_diff_zero | ~cfg_pipe.motion_en | s9_meta.linear | s9_meta.fill;
    if (no_motion || shifted < 0) begin
      confidence = '0;
    end else if (shifted > scaled_t'(CONF_MAX)) begin
      confidence = msa_conf_t'(CONF_MAX);
    end else begin
      confidence = msa_conf_t'(shifted);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LATENCY-2]) begin
      motion.confidence <= confidence;
      motion.mean_long <= s9_mean_long;
      meta <= s9_meta;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_motion: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    (log_diff_valid == valid_q[6]) &&
    (log_noise_valid == valid_q[6]))
  else $error("msa_motion: logarithm latency differs from the stage count");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (cfg_pipe.ratio >= RATIO_MIN) && (cfg_pipe.ratio <= RATIO_MAX))
  else $error("msa_motion: ratio outside 0x0080 to 0x8000");

  // every stage reads the pipeline set live, so it may change only while the unit is empty
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(
      {cfg_pipe.motion_en, cfg_pipe.ratio, cfg_pipe.mot_a, cfg_pipe.mot_b, cfg_pipe.mot_gain}
  ))
  else $error("msa_motion: pipeline set changed with pixels in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && (meta.linear || meta.fill || !cfg_pipe.motion_en) |-> motion.confidence == '0)
  else $error("msa_motion: confidence set for a pixel without motion detection");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown({motion, meta}))
  else $error("msa_motion: unknown output with out_valid");

endmodule
