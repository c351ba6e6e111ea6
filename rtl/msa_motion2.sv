module msa_motion2
  import msa_pkg::*;
  import msa_arith_pkg::*;
(
    input  logic         clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // lint_off: the unit reads only its own fields of the pipeline set
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_cfg_t     cfg_pipe,
    // the long taps belong to stage 1
    input  msa_window_t  win,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         in_valid,
    output logic         out_valid,
    output msa_motion2_t motion,
    output msa_meta_t    meta,
    output logic         busy
);

  localparam int unsigned LATENCY = 15;

  localparam int unsigned RATIO_W = 16;
  localparam int unsigned DIFF_W = MSA_OUT_W;
  localparam int unsigned HALF_W = 12;
  localparam int unsigned HALF_PRODUCT_W = 2 * HALF_W;
  localparam int unsigned MOT_A_FRAC_W = 8;
  localparam int unsigned MOT_B_W = 32;
  localparam int unsigned MOT_B_HALF_W = MOT_B_W / 2;
  localparam int unsigned NOISE_W = 41;
  localparam int unsigned CROSS_W = HALF_PRODUCT_W + 1;
  localparam int unsigned NOISE_LOW_W = HALF_PRODUCT_W - MOT_A_FRAC_W;
  localparam int unsigned LOW_W = NOISE_LOW_W + 2;
  localparam int unsigned NOISE_TOP_W = NOISE_W - NOISE_LOW_W;
  localparam int unsigned LOG_DIFF_W = $clog2(DIFF_W) + 4;
  localparam int unsigned LOG_NOISE_W = $clog2(NOISE_W) + 4;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned SHIFT_W = 4;
  localparam logic [RATIO_W-1:0] RATIO_MIN = 16'h0080;
  localparam logic [RATIO_W-1:0] RATIO_MAX = 16'h8000;

  typedef logic [DIFF_W-1:0] diff_t;
  typedef logic [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic [CROSS_W-1:0] cross_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [NOISE_W-1:0] noise_t;
  typedef logic [NOISE_TOP_W-1:0] noise_top_t;
  typedef logic [LOG_DIFF_W-1:0] log_diff_t;
  typedef logic [LOG_NOISE_W-1:0] log_noise_t;

  logic            [        LATENCY-1:0] valid_q;

  // local copies of the pipeline set
  logic            [        RATIO_W-1:0] ratio_q;
  logic            [        RATIO_W-1:0] ratio_vs_q;
  logic signed     [       OFFSET_W-1:0] offset_q;
  logic            [         GAIN_W-1:0] gain_q;
  logic            [        SHIFT_W-1:0] shift_q;
  logic                                  motion_en_q;
  logic                                  lfm_q;
  msa_conf_t                             lfm_min_q;

  // stage 1: row sums
  msa_row_sum_t    [MSA_KERNEL_TAPS-1:0] s1_rows_short;
  msa_row_sum_t    [MSA_KERNEL_TAPS-1:0] s1_rows_vshort;
  msa_meta_t                             s1_meta;

  // stage 2: local means
  msa_lin_t                              s2_mean_short;
  msa_lin_t                              s2_mean_vshort;
  msa_meta_t                             s2_meta;

  // stage 3: means times their ratios in pieces
  msa_pieces_t                           s3_short_pieces;
  msa_pieces_t                           s3_vshort_pieces;
  msa_meta_t                             s3_meta;

  // stage 4: pieces summed by rows
  msa_piece_rows_t                       s4_short_rows;
  msa_piece_rows_t                       s4_vshort_rows;
  msa_meta_t                             s4_meta;

  // stage 5: normalized means, noise model of the channel
  diff_t                                 s5_mean_short;
  diff_t                                 s5_mean_vshort;
  logic            [               23:0] s5_mot_a;
  logic            [        MOT_B_W-1:0] s5_mot_b;
  msa_meta_t                             s5_meta;

  // stage 6: differences, slope times short mean in four half products
  diff_t                          s6_diff_up;
  logic                           s6_diff_borrow;
  diff_t                          s6_diff_down;
  logic                           s6_diff_zero;
  logic          [NOISE_LOW_W-1:0] s6_low_low;
  half_product_t                  s6_low_high;
  half_product_t                  s6_high_low;
  half_product_t                  s6_high_high;
  logic          [   MOT_B_W-1:0] s6_mot_b;
  diff_t                          s6_mean_short;
  msa_meta_t                      s6_meta;

  // stage 7: absolute difference, cross sum, MOT2_B added to the outer products
  diff_t                                 s7_diff;
  logic                                  s7_diff_zero;
  logic                                  s7_below;
  cross_t                                s7_cross;
  low_t                                  s7_low;
  cross_t                                s7_high;
  diff_t                                 s7_mean_short;
  msa_meta_t                             s7_meta;

  // stage 8: cross sum added to both halves
  diff_t                                 s8_diff;
  logic                                  s8_diff_zero;
  logic                                  s8_below;
  low_t                                  s8_low;
  noise_top_t                            s8_high;
  diff_t                                 s8_mean_short;
  msa_meta_t                             s8_meta;

  // stage 9: noise variance
  diff_t                                 s9_diff;
  logic                                  s9_diff_zero;
  logic                                  s9_below;
  noise_t                                s9_noise;
  diff_t                                 s9_mean_short;
  msa_meta_t                             s9_meta;

  // stages 10 and 11: logarithms
  log_diff_t                             log_diff;
  log_noise_t                            log_noise;
  logic                                  log_diff_valid;
  logic                                  log_noise_valid;
  logic                                  s10_diff_zero;
  logic                                  s10_below;
  diff_t                                 s10_mean_short;
  msa_meta_t                             s10_meta;
  logic                                  s11_diff_zero;
  logic                                  s11_below;
  diff_t                                 s11_mean_short;
  msa_meta_t                             s11_meta;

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

  // local copies
  always_ff @(posedge clk) begin
    if (in_valid) begin
      ratio_q <= cfg_pipe.ratio;
      ratio_vs_q <= cfg_pipe.ratio_vs;
      offset_q <= cfg_pipe.mot_gain.offset;
      gain_q <= cfg_pipe.mot_gain.gain;
      shift_q <= cfg_pipe.mot_gain.shift;
      motion_en_q <= cfg_pipe.motion_en;
      lfm_q <= cfg_pipe.lfm;
      lfm_min_q <= cfg_pipe.lfm_min;
    end
  end

  // stage 1
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int row = 0; row < MSA_KERNEL_TAPS; row++) begin
        s1_rows_short[row]  <= weigh_row(win.taps_short[row]);
        s1_rows_vshort[row] <= weigh_row(win.taps_vshort[row]);
      end
      s1_meta <= win.meta;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_mean_short <= weigh_rows(s1_rows_short);
      s2_mean_vshort <= weigh_rows(s1_rows_vshort);
      s2_meta <= s1_meta;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_short_pieces <= multiply_pieces(s2_mean_short, ratio_q);
      s3_vshort_pieces <= multiply_pieces(s2_mean_vshort, ratio_vs_q);
      s3_meta <= s2_meta;
    end
  end

  // stage 4
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_short_rows <= sum_rows(s3_short_pieces, MSA_RATIO_HALF);
      s4_vshort_rows <= sum_rows(s3_vshort_pieces, MSA_RATIO_HALF);
      s4_meta <= s3_meta;
    end
  end

  // stage 5
  // Both ratios are clamped to 256 at commit, so the rounded means fit in 24 bits.
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s5_mean_short <= join_ratio_rows(s4_short_rows);
      s5_mean_vshort <= join_ratio_rows(s4_vshort_rows);
      s5_mot_a <= cfg_pipe.mot2_a[s4_meta.channel];
      s5_mot_b <= cfg_pipe.mot2_b[s4_meta.channel];
      s5_meta <= s4_meta;
    end
  end

  // stage 6
  // The 24 x 24 slope product is taken as four 12 x 12 products of the halves. Bits 7:0 of the
  // low product never carry into the shifted sum, so they are dropped at once.
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      {s6_diff_borrow, s6_diff_up} <= {1'b0, s5_mean_vshort} - {1'b0, s5_mean_short};
      s6_diff_down <= s5_mean_short - s5_mean_vshort;
      s6_diff_zero <= (s5_mean_vshort == s5_mean_short);
      s6_low_low <= NOISE_LOW_W'((half_product_t'(s5_mot_a[HALF_W-1:0]) *
                                  half_product_t'(s5_mean_short[HALF_W-1:0])) >> MOT_A_FRAC_W);
      s6_low_high <= s5_mot_a[HALF_W-1:0] * s5_mean_short[DIFF_W-1:HALF_W];
      s6_high_low <= s5_mot_a[23:HALF_W] * s5_mean_short[HALF_W-1:0];
      s6_high_high <= s5_mot_a[23:HALF_W] * s5_mean_short[DIFF_W-1:HALF_W];
      s6_mot_b <= s5_mot_b;
      s6_mean_short <= s5_mean_short;
      s6_meta <= s5_meta;
    end
  end

  // stages 7 to 9
  // MOT2_B is added at bit 8 of the product, where it lands after the shift, and the product is
  // split at bit 24. Each sum wider than 24 bits has a stage of its own.
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      s7_diff <= s6_diff_borrow ? s6_diff_down : s6_diff_up;
      s7_diff_zero <= s6_diff_zero;
      s7_below <= lfm_q & s6_diff_borrow;
      s7_cross <= cross_t'(s6_low_high) + cross_t'(s6_high_low);
      s7_low <= low_t'(s6_low_low) + low_t'(s6_mot_b[MOT_B_HALF_W-1:0]);
      s7_high <= cross_t'(s6_high_high) + cross_t'(s6_mot_b[MOT_B_W-1:MOT_B_HALF_W]);
      s7_mean_short <= s6_mean_short;
      s7_meta <= s6_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      s8_diff <= s7_diff;
      s8_diff_zero <= s7_diff_zero;
      s8_below <= s7_below;
      s8_low <= s7_low + low_t'({s7_cross[HALF_W-1:0], (HALF_W - MOT_A_FRAC_W)'(0)});
      s8_high <= noise_top_t'(s7_high) + noise_top_t'(s7_cross[CROSS_W-1:HALF_W]);
      s8_mean_short <= s7_mean_short;
      s8_meta <= s7_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      s9_diff <= s8_diff;
      s9_diff_zero <= s8_diff_zero;
      s9_below <= s8_below;
      s9_noise <= {
        s8_high + noise_top_t'(s8_low[LOW_W-1:NOISE_LOW_W]), s8_low[NOISE_LOW_W-1:0]
      };
      s9_mean_short <= s8_mean_short;
      s9_meta <= s8_meta;
    end
  end

  // stages 10 and 11
  msa_log2q4 #(
      .WIDTH(DIFF_W)
  ) u_log_diff (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[8]),
      .value    (s9_diff),
      .out_valid(log_diff_valid),
      .log      (log_diff)
  );

  msa_log2q4 #(
      .WIDTH(NOISE_W)
  ) u_log_noise (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[8]),
      .value    (s9_noise),
      .out_valid(log_noise_valid),
      .log      (log_noise)
  );

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      s10_diff_zero <= s9_diff_zero;
      s10_below <= s9_below;
      s10_mean_short <= s9_mean_short;
      s10_meta <= s9_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      s11_diff_zero <= s10_diff_zero;
      s11_below <= s10_below;
      s11_mean_short <= s10_mean_short;
      s11_meta <= s10_meta;
    end
  end

  // stages 12 to 15
  msa_motion_conf #(
      .LOG_DIFF_W (LOG_DIFF_W),
      .LOG_NOISE_W(LOG_NOISE_W),
      .MEAN_W     (DIFF_W),
      .TRIPLE_ONLY(1'b1)
  ) u_conf (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (valid_q[13:10]),
      .log_diff  (log_diff),
      .log_noise (log_noise),
      .diff_zero (s11_diff_zero),
      .below     (s11_below),
      .mean      (s11_mean_short),
      .meta      (s11_meta),
      .offset    (offset_q),
      .gain      (gain_q),
      .shift     (shift_q),
      .motion_en (motion_en_q),
      .lfm_min   (lfm_min_q),
      .confidence(motion.confidence),
      .out_mean  (motion.mean_short),
      .flicker   (motion.flicker),
      .out_meta  (meta)
  );

`ifndef SYNTHESIS
  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_motion2: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    (log_diff_valid == valid_q[10]) && (log_noise_valid == valid_q[10]))
  else $error("msa_motion2: logarithm latency differs from the stage count");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> win.meta.triple)
  else $error("msa_motion2: pixel of a dual or linear frame in stage 2");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (cfg_pipe.ratio >= RATIO_MIN) && (cfg_pipe.ratio_vs >= cfg_pipe.ratio) &&
        (cfg_pipe.ratio_vs <= RATIO_MAX))
  else $error("msa_motion2: ratios outside RATIO_MIN <= RATIO <= RATIO_VS <= 0x8000");

  // busy comes from the valid pipe, which the reset clears, so $stable never reaches back across a
  // reset
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(
      {cfg_pipe.motion_en, cfg_pipe.ratio, cfg_pipe.ratio_vs, cfg_pipe.mot2_a, cfg_pipe.mot2_b,
       cfg_pipe.mot_gain, cfg_pipe.lfm, cfg_pipe.lfm_min}
  ))
  else $error("msa_motion2: pipeline set changed with pixels in flight");

  // the noise sum is exact to 41 bits
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[8] |-> s9_noise < (noise_t'(1) << (NOISE_W - 1)) + (noise_t'(1) << MOT_B_W))
  else $error("msa_motion2: noise variance beyond its range");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && motion.flicker |-> cfg_pipe.lfm && (motion.confidence != '0))
  else $error("msa_motion2: flicker flag without flicker mitigation or confidence");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown({motion, meta}))
  else $error("msa_motion2: unknown output with out_valid");
`endif

endmodule
