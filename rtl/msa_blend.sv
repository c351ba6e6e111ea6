module msa_blend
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
    // lint_off: the short centre is carried for the statistics only
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_sat_t    sat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msa_motion_t motion,
    output logic        out_valid,
    output msa_merged_t merged,
    output msa_weight_t weight,
    output logic        busy
);

  localparam int unsigned LATENCY = 7;

  localparam int unsigned CONF_FRAC_W = 6;
  localparam int unsigned LEAN_PRODUCT_W = MSA_WEIGHT_W + MSA_CONF_W;
  localparam int unsigned WEIGHT_FRAC_W = 8;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned LONG_NIBBLES = MSA_LIN_W / NIBBLE_W;
  localparam int unsigned SHORT_NIBBLES = MSA_OUT_W / NIBBLE_W;
  localparam int unsigned PIECE_W = MSA_WEIGHT_W + NIBBLE_W;
  localparam int unsigned BYTE_SUM_W = MSA_WEIGHT_W + BYTE_W + 1;
  localparam int unsigned TOP_PRODUCT_W = MSA_WEIGHT_W + BYTE_W;
  localparam int unsigned LOW_KEPT_W = BYTE_SUM_W - WEIGHT_FRAC_W;
  localparam int unsigned MID_SUM_W = BYTE_SUM_W + 1;
  localparam int unsigned TOP_W = MSA_OUT_W - BYTE_W;
  localparam int unsigned SIDE_WEIGHT_W = 4;
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);
  localparam logic [BYTE_SUM_W-1:0] ROUND_HALF = BYTE_SUM_W'(128);

  typedef logic [LEAN_PRODUCT_W-1:0] lean_product_t;
  typedef logic [PIECE_W-1:0] piece_t;
  typedef logic [TOP_PRODUCT_W-1:0] top_product_t;
  typedef logic [BYTE_SUM_W-1:0] byte_sum_t;
  typedef logic [MID_SUM_W-1:0] mid_sum_t;
  typedef logic [TOP_W-1:0] top_t;

  // two weighted nibbles of one byte
  function automatic byte_sum_t byte_pieces(input piece_t low, input piece_t high);
    return byte_sum_t'(low) + (byte_sum_t'(high) << NIBBLE_W);
  endfunction

  logic          [      LATENCY-1:0] valid_q;

  // stage 1: lean direction and operand
  msa_conf_t                         confidence;
  logic                              lean_up;
  msa_weight_t                       lean_operand;

  logic                              s1_lean_up;
  logic                              s1_floor;
  msa_weight_t                       s1_lean_operand;
  msa_conf_t                         s1_confidence;
  msa_weight_t                       s1_clip_weight;
  logic                              s1_clipped;
  msa_lin_t                          s1_long;
  msa_out_t                          s1_short_norm;
  msa_meta_t                         s1_meta;

  // stage 2: lean product
  logic                              s2_lean_up;
  lean_product_t                     s2_lean_product;
  msa_weight_t                       s2_clip_weight;
  logic                              s2_clipped;
  logic                              s2_motion;
  msa_lin_t                          s2_long;
  msa_out_t                          s2_short_norm;
  msa_meta_t                         s2_meta;

  // stage 3: weights
  msa_weight_t                       s3_weight_short;
  msa_weight_t                       s3_weight_long;
  logic          [              7:0] s3_side;
  msa_lin_t                          s3_long;
  msa_out_t                          s3_short_norm;
  msa_meta_t                         s3_meta;

  // stage 4: weight times each nibble of the pixels
  piece_t        [ LONG_NIBBLES-1:0] s4_long_pieces;
  piece_t        [SHORT_NIBBLES-1:0] s4_short_pieces;
  logic          [              7:0] s4_side;
  msa_meta_t                         s4_meta;

  // stage 5: byte sums
  logic          [   LOW_KEPT_W-1:0] s5_low_kept;
  byte_sum_t                         s5_mid_sum;
  top_product_t                      s5_top_product;
  logic          [              7:0] s5_side;
  msa_meta_t                         s5_meta;

  // stage 6: low and middle bytes joined
  mid_sum_t                          s6_mid_sum;
  top_product_t                      s6_top_product;
  logic          [              7:0] s6_side;
  msa_meta_t                         s6_meta;

  // short weight for stage 2, carried by triple pixels only
  msa_weight_t                       s4_weight;
  msa_weight_t                       s5_weight;
  msa_weight_t                       s6_weight;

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
  // Force m to 0 here rather than trusting the motion unit, because that unit is clock-gated in
  // linear mode, with motion off and in split frames, so its output register is stale there, or
  // unknown after reset. The lean direction is forced too, so that no detector bit reaches w.
  logic split_frame;
  logic detector_used;
  logic flicker;

  assign split_frame = msa_split_frame(cfg_pipe);

  always_comb begin
    detector_used = cfg_pipe.motion_en & ~sat.meta.linear & ~split_frame;
    confidence = detector_used ? motion.confidence : '0;
    flicker = detector_used & motion.flicker;
    lean_up = detector_used & (motion.mean_long >= cfg_pipe.lean_level) & ~flicker;
    lean_operand = lean_up ? (FULL_WEIGHT - sat.clip_weight) : sat.clip_weight;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_lean_up <= lean_up;
      s1_floor <= flicker & sat.long_at_clip;
      s1_lean_operand <= lean_operand;
      s1_confidence <= confidence;
      s1_clip_weight <= sat.clip_weight;
      s1_clipped <= sat.clipped;
      s1_long <= sat.long_px;
      s1_short_norm <= sat.short_norm;
      s1_meta <= sat.meta;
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
      s2_long <= s1_long;
      // a flagged pixel with its own long value clipped takes the short raised to CLIP_HI
      s2_short_norm <= (s1_floor && s1_short_norm < msa_out_t'(cfg_pipe.clip_hi)) ?
          msa_out_t'(cfg_pipe.clip_hi) : s1_short_norm;
      s2_meta <= s1_meta;
    end
  end

  // stage 3
  msa_weight_t lean_step;
  msa_weight_t weight_short;
  msa_weight_t weight_long;
  logic [7:0] side;

  always_comb begin
    lean_step = msa_weight_t'(s2_lean_product >> CONF_FRAC_W);
    if (s2_meta.fill || s2_meta.linear) begin
      weight_short = '0;
    end else if (s2_clipped) begin
      weight_short = FULL_WEIGHT;
    end else if (s2_lean_up) begin
      weight_short = s2_clip_weight + lean_step;
    end else begin
      weight_short = s2_clip_weight - lean_step;
    end

    // fill pixels take zero from both products
    weight_long = s2_meta.fill ? '0 : FULL_WEIGHT - weight_short;

    side = '0;
    if (s2_meta.fill) begin
      side[MSA_SIDE_ERROR] = 1'b1;
    end else begin
      side[SIDE_WEIGHT_W-1:0] = weight_short[MSA_WEIGHT_W-1] ? '1 :
          weight_short[SIDE_WEIGHT_W+SIDE_WEIGHT_W-1:SIDE_WEIGHT_W];
      side[MSA_SIDE_CLIPPED] = s2_clipped;
      side[MSA_SIDE_MOTION] = s2_motion;
      side[MSA_SIDE_ERROR] = s2_meta.err;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_weight_short <= weight_short;
      s3_weight_long <= weight_long;
      s3_side <= side;
      s3_long <= s2_long;
      s3_short_norm <= s2_short_norm;
      s3_meta <= s2_meta;
    end
  end

  // stage 4
  // Both products are taken as the weight times each nibble of the pixel, so that every multiplier
  // is 9 x 4 and the sums after it stay short. A weight of 256 is an ordinary multiplier value here.
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int index = 0; index < LONG_NIBBLES; index++) begin
        s4_long_pieces[index] <= s3_weight_long * s3_long[index*NIBBLE_W+:NIBBLE_W];
      end
      for (int index = 0; index < SHORT_NIBBLES; index++) begin
        s4_short_pieces[index] <= s3_weight_short * s3_short_norm[index*NIBBLE_W+:NIBBLE_W];
      end
      s4_side <= s3_side;
      s4_meta <= s3_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2] && s3_meta.triple) s4_weight <= s3_weight_short;
    if (valid_q[3] && s4_meta.triple) s5_weight <= s4_weight;
    if (valid_q[4] && s5_meta.triple) s6_weight <= s5_weight;
    if (valid_q[5] && s6_meta.triple) weight <= s6_weight;
  end

  // stage 5
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s5_low_kept <= LOW_KEPT_W'((byte_pieces(
          s4_long_pieces[0], s4_long_pieces[1]
      ) + byte_pieces(
          s4_short_pieces[0], s4_short_pieces[1]
      ) + ROUND_HALF) >> WEIGHT_FRAC_W);
      s5_mid_sum <= byte_pieces(
          s4_long_pieces[2], s4_long_pieces[3]
      ) + byte_pieces(
          s4_short_pieces[2], s4_short_pieces[3]
      );
      s5_top_product <= top_product_t'(byte_pieces(s4_short_pieces[4], s4_short_pieces[5]));
      s5_side <= s4_side;
      s5_meta <= s4_meta;
    end
  end

  // stage 6
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      s6_mid_sum <= mid_sum_t'(s5_low_kept) + mid_sum_t'(s5_mid_sum);
      s6_top_product <= s5_top_product;
      s6_side <= s5_side;
      s6_meta <= s5_meta;
    end
  end

  // stage 7: top byte
  // The merged value never exceeds max(L, Sn), so the top bits of the sum are dropped.
  top_t top_sum;

  assign top_sum = top_t'(s6_mid_sum >> BYTE_W) + top_t'(s6_top_product);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      merged.value <= {top_sum, s6_mid_sum[BYTE_W-1:0]};
      merged.side  <= s6_side;
      merged.meta  <= s6_meta;
    end
  end

`ifndef SYNTHESIS
  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_blend: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (sat.clip_weight <= FULL_WEIGHT) && (sat.clipped == (sat.clip_weight == FULL_WEIGHT)))
  else $error("msa_blend: clip weight and clipped flag inconsistent");

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[2] |-> (s3_weight_short <= FULL_WEIGHT) &&
        (s3_meta.fill || (s3_weight_short + s3_weight_long == FULL_WEIGHT)))
  else $error("msa_blend: weights do not sum to 256");

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[5] |-> ((MSA_OUT_W + 1)'(s6_mid_sum >> BYTE_W) + (MSA_OUT_W + 1)'(s6_top_product)) >> TOP_W == '0)
  else $error("msa_blend: merged value overflows 24 bits");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(merged))
  else $error("msa_blend: unknown output with out_valid");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && merged.meta.triple |-> !$isunknown(weight) && (weight <= FULL_WEIGHT))
  else $error("msa_blend: short weight of a triple pixel unknown or above 256");

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[0] && s1_floor |-> !s1_lean_up && !s1_meta.linear)
  else $error("msa_blend: clip floor on a pixel not flagged as flicker");

  // split frames
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && split_frame |-> (confidence == '0) && !flicker && !lean_up)
  else $error("msa_blend: detector output used in a split frame");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && split_frame |-> !merged.side[MSA_SIDE_MOTION])
  else $error("msa_blend: MOTION set in a split frame");
`endif

endmodule
