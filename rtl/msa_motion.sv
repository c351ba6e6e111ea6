module msa_motion
  import msa_pkg::*;
  import msa_arith_pkg::*;
(
    input  logic        clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // lint_off: the unit reads only its own fields of the pipeline set
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_cfg_t    cfg_pipe,
    // the very-short taps belong to stage 2
    input  msa_window_t win,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        in_valid,
    output logic        out_valid,
    output msa_motion_t motion,
    output msa_meta_t   meta,
    output logic        busy
);

  localparam int unsigned LATENCY = 13;

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned PIECE_W = BYTE_W + NIBBLE_W;
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned MEAN_BYTES = MSA_LIN_W / BYTE_W;
  localparam int unsigned SCALE_PIECES = MEAN_BYTES * BYTE_W / NIBBLE_W;
  localparam int unsigned DIFF_W = MSA_OUT_W;
  localparam int unsigned MOT_A_W = 24;
  localparam int unsigned MOT_A_FRAC_W = 8;
  localparam int unsigned MOT_A_BYTES = MOT_A_W / BYTE_W;
  localparam int unsigned SCALE_ROW_W = BYTE_W + MSA_LIN_W;
  localparam int unsigned SCALE_PAIR_W = SCALE_ROW_W + BYTE_W;
  localparam int unsigned MOT_B_W = 32;
  localparam int unsigned NOISE_W = MOT_B_W + 1;
  localparam int unsigned NOISE_LOW_W = 16;
  localparam int unsigned NOISE_HIGH_W = MOT_B_W - NOISE_LOW_W;
  localparam int unsigned NOISE_TOP_W = NOISE_W - NOISE_LOW_W;
  localparam int unsigned LOG_DIFF_W = $clog2(DIFF_W) + 4;
  localparam int unsigned LOG_NOISE_W = $clog2(NOISE_W) + 4;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned SHIFT_W = 4;
  localparam logic [RATIO_W-1:0] RATIO_MIN = 16'h0080;
  localparam logic [RATIO_W-1:0] RATIO_MAX = 16'h8000;

  typedef logic [PIECE_W-1:0] piece_t;
  typedef logic [DIFF_W-1:0] diff_t;
  typedef logic [MOT_A_W-1:0] mot_a_t;
  typedef logic [SCALE_ROW_W-1:0] scale_row_t;
  typedef logic [SCALE_PAIR_W-1:0] scale_pair_t;
  typedef logic [MOT_B_W-1:0] mot_b_t;
  typedef logic [NOISE_W-1:0] noise_t;
  typedef logic [NOISE_TOP_W-1:0] noise_top_t;
  typedef logic [LOG_DIFF_W-1:0] log_diff_t;
  typedef logic [LOG_NOISE_W-1:0] log_noise_t;

  logic            [        LATENCY-1:0]                   valid_q;

  // local copies of the pipeline set
  logic            [        RATIO_W-1:0]                   ratio_q;
  logic signed     [       OFFSET_W-1:0]                   offset_q;
  logic            [         GAIN_W-1:0]                   gain_q;
  logic            [        SHIFT_W-1:0]                   shift_q;
  logic                                                    motion_en_q;
  logic                                                    lfm_q;
  msa_conf_t                                               lfm_min_q;

  // stage 1: row sums, noise slope of the channel
  msa_row_sum_t    [MSA_KERNEL_TAPS-1:0]                   s1_rows_long;
  msa_row_sum_t    [MSA_KERNEL_TAPS-1:0]                   s1_rows_short;
  mot_a_t                                                  s1_mot_a;
  msa_meta_t                                               s1_meta;

  // stage 2: local means
  msa_lin_t                                                s2_mean_long;
  msa_lin_t                                                s2_mean_short;
  mot_a_t                                                  s2_mot_a;
  msa_meta_t                                               s2_meta;

  // stage 3: short mean times ratio and long mean times slope, in byte times nibble pieces
  msa_pieces_t                                         s3_norm_pieces;
  piece_t        [ MOT_A_BYTES-1:0][ SCALE_PIECES-1:0] s3_scale_pieces;
  msa_lin_t                                            s3_mean_long;
  msa_meta_t                                           s3_meta;

  // stage 4: pieces summed by rows
  msa_piece_rows_t                                         s4_norm_rows;
  scale_row_t      [    MOT_A_BYTES-1:0]                   s4_scale_rows;
  msa_lin_t                                                s4_mean_long;
  msa_meta_t                                               s4_meta;

  // stage 5: normalized short mean, lower slope rows joined
  diff_t                                               s5_mean_norm;
  scale_pair_t                                         s5_scale_pair;
  scale_row_t                                          s5_scale_top;
  mot_b_t                                              s5_mot_b;
  msa_lin_t                                            s5_mean_long;
  msa_meta_t                                           s5_meta;

  // stage 6: both differences, lower half of the noise variance
  diff_t                                               s6_diff_up;
  logic                                                s6_diff_borrow;
  diff_t                                               s6_diff_down;
  logic                                                s6_diff_zero;
  logic          [ NOISE_LOW_W+1:0]                    s6_noise_low;
  noise_top_t                                          s6_scale_high;
  logic          [NOISE_HIGH_W-1:0]                    s6_mot_b_high;
  msa_lin_t                                            s6_mean_long;
  msa_meta_t                                           s6_meta;

  // stage 7: absolute difference and noise variance
  diff_t                                                   s7_diff;
  logic                                                    s7_diff_zero;
  noise_t                                                  s7_noise;
  msa_lin_t                                                s7_mean_long;
  msa_meta_t                                               s7_meta;
  logic                                                    s7_below;

  // stages 8 and 9: logarithms, in the two detectors
  log_diff_t                                               log_diff;
  log_noise_t                                              log_noise;
  logic                                                    log_diff_valid;
  logic                                                    log_noise_valid;
  logic                                                    s8_diff_zero;
  msa_lin_t                                                s8_mean_long;
  msa_meta_t                                               s8_meta;
  logic                                                    s8_below;
  logic                                                    s9_diff_zero;
  msa_lin_t                                                s9_mean_long;
  msa_meta_t                                               s9_meta;
  logic                                                    s9_below;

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

  // stages 10 to 13
  // They stand ahead of the local copies, whose enable planted fault M20 finds by its line number
  // (stage 1 has the same text), so a change above that line must move the row of M20 as well.
  msa_motion_conf #(
      .LOG_DIFF_W (LOG_DIFF_W),
      .LOG_NOISE_W(LOG_NOISE_W),
      .MEAN_W     (MSA_LIN_W),
      .TRIPLE_ONLY(1'b0)
  ) u_conf (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (valid_q[11:8]),
      .log_diff  (log_diff),
      .log_noise (log_noise),
      .diff_zero (s9_diff_zero),
      .below     (s9_below),
      .mean      (s9_mean_long),
      .meta      (s9_meta),
      .offset    (offset_q),
      .gain      (gain_q),
      .shift     (shift_q),
      .motion_en (motion_en_q),
      .lfm_min   (lfm_min_q),
      .confidence(motion.confidence),
      .out_mean  (motion.mean_long),
      .flicker   (motion.flicker),
      .out_meta  (meta)
  );

  // local copies
  // The pipeline set changes only while the unit is empty, so a copy taken with each input pixel
  // holds the frame's value for every later stage, and the multipliers start at flops of this unit.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      ratio_q <= cfg_pipe.ratio;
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
        s1_rows_long[row]  <= weigh_row(win.taps_long[row]);
        s1_rows_short[row] <= weigh_row(win.taps_short[row]);
      end
      s1_mot_a <= cfg_pipe.mot_a[win.meta.channel];
      s1_meta  <= win.meta;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_mean_long <= weigh_rows(s1_rows_long);
      s2_mean_short <= weigh_rows(s1_rows_short);
      s2_mot_a <= s1_mot_a;
      s2_meta <= s1_meta;
    end
  end

  // stage 3
  // Both products are taken as byte times nibble pieces, summed by rows of one byte and then
  // joined, one step a stage, so that no carry chain in a stage is longer than 24 bits. The nibbles
  // come from the ratio and the slope, which reach fewer multipliers than a nibble of a mean would.
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_norm_pieces <= multiply_pieces(s2_mean_short, ratio_q);
      for (int row = 0; row < MOT_A_BYTES; row++) begin
        for (int column = 0; column < SCALE_PIECES; column++) begin
          s3_scale_pieces[row][column] <= s2_mean_long[(column/2)*BYTE_W+:BYTE_W] *
              s2_mot_a[row*BYTE_W+(column%2)*NIBBLE_W+:NIBBLE_W];
        end
      end
      s3_mean_long <= s2_mean_long;
      s3_meta <= s2_meta;
    end
  end

  // stage 4
  scale_row_t [MOT_A_BYTES-1:0] scale_rows;

  always_comb begin
    for (int row = 0; row < MOT_A_BYTES; row++) begin
      scale_rows[row] = '0;
      for (int column = 0; column < SCALE_PIECES; column++) begin
        scale_rows[row] = scale_rows[row] +
            (scale_row_t'(s3_scale_pieces[row][column]) << (column * NIBBLE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_norm_rows <= sum_rows(s3_norm_pieces, MSA_RATIO_HALF);
      s4_scale_rows <= scale_rows;
      s4_mean_long <= s3_mean_long;
      s4_meta <= s3_meta;
    end
  end

  // stage 5
  // The ratio is clamped to 256 at commit, so the rounded short mean fits in 24 bits.
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s5_mean_norm <= join_ratio_rows(s4_norm_rows);
      s5_scale_pair <= scale_pair_t'(s4_scale_rows[0]) + (scale_pair_t'(s4_scale_rows[1]) << BYTE_W);
      s5_scale_top <= s4_scale_rows[2];
      s5_mot_b <= cfg_pipe.mot_b[s4_meta.channel];
      s5_mean_long <= s4_mean_long;
      s5_meta <= s4_meta;
    end
  end

  // stage 6
  // The slope term is the pair above shifted down by the slope's fraction, plus the top row one
  // byte up. The noise sum is split at bit 16 and the carry of the lower half is registered.
  diff_t mean_long_wide;

  assign mean_long_wide = diff_t'(s5_mean_long);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      {s6_diff_borrow, s6_diff_up} <= {1'b0, s5_mean_norm} - {1'b0, mean_long_wide};
      s6_diff_down <= mean_long_wide - s5_mean_norm;
      s6_diff_zero <= (s5_mean_norm == mean_long_wide);
      s6_noise_low <= (NOISE_LOW_W + 2)'(s5_scale_pair[MOT_A_FRAC_W+:NOISE_LOW_W]) +
          (NOISE_LOW_W + 2)'({s5_scale_top[BYTE_W-1:0], BYTE_W'(0)}) +
          (NOISE_LOW_W + 2)'(s5_mot_b[NOISE_LOW_W-1:0]);
      s6_scale_high <= noise_top_t'(s5_scale_pair >> (MOT_A_FRAC_W + NOISE_LOW_W)) +
          noise_top_t'(s5_scale_top >> BYTE_W);
      s6_mot_b_high <= s5_mot_b[MOT_B_W-1:NOISE_LOW_W];
      s6_mean_long <= s5_mean_long;
      s6_meta <= s5_meta;
    end
  end

  // stage 7
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      s7_diff <= s6_diff_borrow ? s6_diff_down : s6_diff_up;
      s7_diff_zero <= s6_diff_zero;
      s7_noise <= {
        s6_scale_high + noise_top_t'(s6_mot_b_high) + noise_top_t'(s6_noise_low[NOISE_LOW_W+:2]),
        s6_noise_low[NOISE_LOW_W-1:0]
      };
      s7_mean_long <= s6_mean_long;
      s7_meta <= s6_meta;
      s7_below <= lfm_q & s6_diff_borrow;
    end
  end

  // stages 8 and 9
  msa_log2q4 #(
      .WIDTH(DIFF_W)
  ) u_log_diff (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[6]),
      .value    (s7_diff),
      .out_valid(log_diff_valid),
      .log      (log_diff)
  );

  msa_log2q4 #(
      .WIDTH(NOISE_W)
  ) u_log_noise (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[6]),
      .value    (s7_noise),
      .out_valid(log_noise_valid),
      .log      (log_noise)
  );

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      s8_diff_zero <= s7_diff_zero;
      s8_mean_long <= s7_mean_long;
      s8_meta <= s7_meta;
      s8_below <= s7_below;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      s9_diff_zero <= s8_diff_zero;
      s9_mean_long <= s8_mean_long;
      s9_meta <= s8_meta;
      s9_below <= s8_below;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_motion: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    (log_diff_valid == valid_q[8]) &&
    (log_noise_valid == valid_q[8]))
  else $error("msa_motion: logarithm latency differs from the stage count");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (cfg_pipe.ratio >= RATIO_MIN) && (cfg_pipe.ratio <= RATIO_MAX))
  else $error("msa_motion: ratio outside 0x0080 to 0x8000");

  // Every stage reads the pipeline set live, so it may change only while the unit is empty. busy
  // comes from the valid pipe, which the reset clears, so $stable never reaches back across a reset.
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(
      {cfg_pipe.motion_en, cfg_pipe.ratio, cfg_pipe.mot_a, cfg_pipe.mot_b, cfg_pipe.mot_gain,
       cfg_pipe.lfm, cfg_pipe.lfm_min}
  ))
  else $error("msa_motion: pipeline set changed with pixels in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && (meta.linear || meta.fill || !cfg_pipe.motion_en) |-> motion.confidence == '0)
  else $error("msa_motion: confidence set for a pixel without motion detection");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && motion.flicker |-> cfg_pipe.lfm && (motion.confidence != '0))
  else $error("msa_motion: flicker flag without flicker mitigation or confidence");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown({motion, meta}))
  else $error("msa_motion: unknown output with out_valid");

endmodule
