module msa_blend2
  import msa_pkg::*;
  import msa_arith_pkg::*;
(
    input  logic         clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // lint_off: the unit reads only its own fields of the pipeline set, and only the stage-2
    // fields of the sat result
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_cfg_t     cfg_pipe,
    input  msa_sat_t     sat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         prime,
    input  logic         in_valid,
    input  msa_merged_t  stage1,
    input  msa_weight_t  weight1,
    input  msa_motion2_t motion,
    output logic         out_valid,
    output msa_merged_t  merged,
    output logic         busy
);

  localparam int unsigned LATENCY = 6;
  localparam int unsigned PRIME_LATENCY = 2;

  localparam int unsigned CONF_FRAC_W = 6;
  localparam int unsigned LEAN_PRODUCT_W = MSA_WEIGHT_W + MSA_CONF_W;
  localparam int unsigned WEIGHT_FRAC_W = 8;
  localparam int unsigned HALF_W = MSA_OUT_W / 2;
  localparam int unsigned HALF_PRODUCT_W = HALF_W + MSA_WEIGHT_W;
  localparam int unsigned HALF_SUM_W = HALF_PRODUCT_W + 1;
  localparam int unsigned TOP_W = MSA_OUT_W - (HALF_W - WEIGHT_FRAC_W);
  localparam int unsigned COMBINED_W = 2 * MSA_WEIGHT_W;
  localparam int unsigned SIDE_WEIGHT_W = 4;
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);
  localparam logic [HALF_SUM_W-1:0] ROUND_HALF = HALF_SUM_W'(128);

  typedef logic [LEAN_PRODUCT_W-1:0] lean_product_t;
  typedef logic [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic [HALF_SUM_W-1:0] half_sum_t;
  typedef logic [TOP_W-1:0] top_t;
  typedef logic [COMBINED_W-1:0] combined_t;

  logic            [      LATENCY-1:0] valid_q;
  logic            [PRIME_LATENCY-1:0] prime_q;

  // short floor F2 of the frame, loaded ahead of the first pixel
  msa_pieces_t                         floor_pieces;
  msa_piece_rows_t                     floor_rows;
  msa_out_t                            floor_q;

  // stage 1: lean direction and operand
  logic                                s1_lean_up;
  msa_weight_t                         s1_lean_operand;
  msa_conf_t                           s1_confidence;
  msa_weight_t                         s1_clip_weight;
  logic                                s1_clipped;
  logic                                s1_floor;
  logic                                s1_stage1_zero;
  msa_weight_t                         s1_weight1;
  msa_out_t                            s1_vshort_norm;
  msa_merged_t                         s1_stage1;

  // stage 2: lean product, floored very short
  logic                                s2_lean_up;
  lean_product_t                       s2_lean_product;
  msa_weight_t                         s2_clip_weight;
  logic                                s2_clipped;
  logic                                s2_motion;
  logic                                s2_stage1_zero;
  msa_weight_t                         s2_weight1;
  msa_out_t                            s2_vshort_norm;
  msa_merged_t                         s2_stage1;

  // stage 3: weights
  msa_weight_t                         s3_weight_vshort;
  msa_weight_t                         s3_weight_stage1;
  msa_weight_t                         s3_rest1;
  logic                                s3_motion;
  msa_out_t                            s3_vshort_norm;
  msa_merged_t                         s3_stage1;

  // stage 4: weight times each half of the values, product of the remaining weights
  half_product_t                       s4_stage1_low;
  half_product_t                       s4_stage1_high;
  half_product_t                       s4_vshort_low;
  half_product_t                       s4_vshort_high;
  combined_t                           s4_rest_product;
  logic                                s4_motion;
  logic            [              7:0] s4_side;
  msa_meta_t                           s4_meta;

  // stage 5: half sums, side byte
  half_sum_t                           s5_low_sum;
  half_sum_t                           s5_high_sum;
  logic            [              7:0] s5_side;
  msa_meta_t                           s5_meta;

  // valid pipes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      prime_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
      prime_q <= {prime_q[PRIME_LATENCY-2:0], prime};
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign busy = |{valid_q, prime_q};

  // F2 = (CLIP_HI x RATIO + 64) >> 7
  // The pipeline set is stable while pixels are in flight, so the floor computed from the first
  // window of the frame holds for every pixel that reaches this unit.
  always_ff @(posedge clk) begin
    if (prime) floor_pieces <= multiply_pieces(cfg_pipe.clip_hi, cfg_pipe.ratio);
  end

  always_ff @(posedge clk) begin
    if (prime_q[0]) floor_rows <= sum_rows(floor_pieces, MSA_RATIO_HALF);
  end

  always_ff @(posedge clk) begin
    if (prime_q[1]) floor_q <= join_ratio_rows(floor_rows);
  end

  // stage 1
  // The detector is stopped in split frames and presents a stale or unknown result, so m2, f2 and
  // the lean direction are forced there from the pipeline set.
  logic        split_frame;
  msa_conf_t   confidence;
  logic        flicker;
  logic        lean_up;
  msa_weight_t lean_operand;

  assign split_frame = msa_split_frame(cfg_pipe);

  always_comb begin
    confidence = split_frame ? '0 : motion.confidence;
    flicker = ~split_frame & motion.flicker;
    lean_up = ~split_frame & (motion.mean_short >= cfg_pipe.lean_level2) & ~flicker;
    lean_operand = lean_up ? (FULL_WEIGHT - sat.short_clip_weight) : sat.short_clip_weight;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_lean_up <= lean_up;
      s1_lean_operand <= lean_operand;
      s1_confidence <= confidence;
      s1_clip_weight <= sat.short_clip_weight;
      s1_clipped <= (sat.short_clip_weight == FULL_WEIGHT);
      s1_floor <= flicker & sat.short_at_clip;
      s1_stage1_zero <= (weight1 == '0);
      s1_weight1 <= weight1;
      s1_vshort_norm <= sat.vshort_norm;
      s1_stage1 <= stage1;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_lean_up <= s1_lean_up;
      s2_lean_product <= s1_lean_operand * s1_confidence;
      s2_clip_weight <= s1_clip_weight;
      s2_clipped <= s1_clipped;
      s2_motion <= (s1_confidence != '0);
      s2_stage1_zero <= s1_stage1_zero;
      s2_weight1 <= s1_weight1;
      // a flagged pixel with its own short value clipped takes the very short raised to F2
      s2_vshort_norm <= (s1_floor && s1_vshort_norm < floor_q) ? floor_q : s1_vshort_norm;
      s2_stage1 <= s1_stage1;
    end
  end

  // stage 3
  msa_weight_t lean_step;
  msa_weight_t weight_vshort;

  always_comb begin
    lean_step = msa_weight_t'(s2_lean_product >> CONF_FRAC_W);
    if (s2_stage1_zero) begin
      weight_vshort = '0;
    end else if (s2_clipped) begin
      weight_vshort = FULL_WEIGHT;
    end else if (s2_lean_up) begin
      weight_vshort = s2_clip_weight + lean_step;
    end else begin
      weight_vshort = s2_clip_weight - lean_step;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_weight_vshort <= weight_vshort;
      s3_weight_stage1 <= FULL_WEIGHT - weight_vshort;
      s3_rest1 <= FULL_WEIGHT - s2_weight1;
      s3_motion <= s2_motion;
      s3_vshort_norm <= s2_vshort_norm;
      s3_stage1 <= s2_stage1;
    end
  end

  // stage 4
  // As in stage 1, every product is a weight times 12 bits, so that the sums after it stay short.
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_stage1_low <= s3_weight_stage1 * s3_stage1.value[HALF_W-1:0];
      s4_stage1_high <= s3_weight_stage1 * s3_stage1.value[MSA_OUT_W-1:HALF_W];
      s4_vshort_low <= s3_weight_vshort * s3_vshort_norm[HALF_W-1:0];
      s4_vshort_high <= s3_weight_vshort * s3_vshort_norm[MSA_OUT_W-1:HALF_W];
      s4_rest_product <= s3_rest1 * s3_weight_stage1;
      s4_motion <= s3_motion;
      s4_side <= s3_stage1.side;
      s4_meta <= s3_stage1.meta;
    end
  end

  // stage 5
  msa_weight_t combined;
  logic [7:0] side;

  always_comb begin
    combined = FULL_WEIGHT - msa_weight_t'(s4_rest_product >> WEIGHT_FRAC_W);
    side = s4_side;
    if (!s4_meta.fill) begin
      side[SIDE_WEIGHT_W-1:0] = combined[MSA_WEIGHT_W-1] ? '1 :
          combined[SIDE_WEIGHT_W+SIDE_WEIGHT_W-1:SIDE_WEIGHT_W];
      side[MSA_SIDE_MOTION] = s4_side[MSA_SIDE_MOTION] | s4_motion;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s5_low_sum <= half_sum_t'(s4_stage1_low) + half_sum_t'(s4_vshort_low) + ROUND_HALF;
      s5_high_sum <= half_sum_t'(s4_stage1_high) + half_sum_t'(s4_vshort_high);
      s5_side <= side;
      s5_meta <= s4_meta;
    end
  end

  // stage 6
  // The merged value never exceeds the larger input, so the top bits of the sum are dropped.
  top_t top_sum;

  assign top_sum = top_t'(s5_high_sum) + top_t'(s5_low_sum >> HALF_W);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      merged.value <= {top_sum, s5_low_sum[HALF_W-1:WEIGHT_FRAC_W]};
      merged.side  <= s5_side;
      merged.meta  <= s5_meta;
    end
  end

`ifndef SYNTHESIS
  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid_q, prime_q}))
  else $error("msa_blend2: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> stage1.meta.triple && !$isunknown({weight1, sat.short_clip_weight}) &&
        (split_frame || !$isunknown(motion)))
  else $error("msa_blend2: stage-2 input unknown or not from a triple frame");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (weight1 <= FULL_WEIGHT) && (sat.short_clip_weight <= FULL_WEIGHT))
  else $error("msa_blend2: input weight above 256");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> floor_q == msa_out_t'((msa_product_t'(cfg_pipe.clip_hi) *
                                        msa_product_t'(cfg_pipe.ratio) +
                                        msa_product_t'(MSA_RATIO_HALF)) >> MSA_RATIO_FRAC_W))
  else $error("msa_blend2: short floor not loaded before the first pixel");

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[2] |-> (s3_weight_vshort <= FULL_WEIGHT) &&
        (s3_weight_vshort + s3_weight_stage1 == FULL_WEIGHT))
  else $error("msa_blend2: weights do not sum to 256");

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[4] |-> ((MSA_OUT_W + 1)'(s5_high_sum) + (MSA_OUT_W + 1)'(s5_low_sum >> HALF_W)) >> TOP_W == '0)
  else $error("msa_blend2: merged value overflows 24 bits");

  // busy comes from the valid and prime pipes, which the reset clears, so $stable never reaches
  // back across a reset
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(
      {cfg_pipe.clip_hi, cfg_pipe.ratio, cfg_pipe.lean_level2, split_frame}))
  else $error("msa_blend2: pipeline set changed with pixels in flight");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(merged))
  else $error("msa_blend2: unknown output with out_valid");

  // split frames
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && split_frame |-> (confidence == '0) && !flicker && !lean_up)
  else $error("msa_blend2: detector output used in a split frame");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && split_frame |-> !merged.side[MSA_SIDE_MOTION])
  else $error("msa_blend2: MOTION set in a split frame");
`endif

endmodule
