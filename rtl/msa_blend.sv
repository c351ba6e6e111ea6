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
    output logic        busy
);

  localparam int unsigned LATENCY = 5;

  localparam int unsigned CONF_FRAC_W = 6;
  localparam int unsigned LEAN_PRODUCT_W = MSA_WEIGHT_W + MSA_CONF_W;
  localparam int unsigned WEIGHT_FRAC_W = 8;
  localparam int unsigned HALF_W = MSA_OUT_W / 2;
  localparam int unsigned LONG_PRODUCT_W = MSA_WEIGHT_W + MSA_LIN_W;
  localparam int unsigned HALF_PRODUCT_W = MSA_WEIGHT_W + HALF_W;
  localparam int unsigned LOW_SUM_W = LONG_PRODUCT_W;
  localparam int unsigned LOW_KEPT_W = LOW_SUM_W - WEIGHT_FRAC_W;
  localparam int unsigned VALUE_HIGH_W = MSA_OUT_W - (HALF_W - WEIGHT_FRAC_W);
  localparam int unsigned HIGH_SUM_W = HALF_PRODUCT_W;
  localparam int unsigned SIDE_WEIGHT_W = 4;
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);
  localparam logic [LOW_SUM_W-1:0] ROUND_HALF = LOW_SUM_W'(128);

  typedef logic [LEAN_PRODUCT_W-1:0] lean_product_t;
  typedef logic [LONG_PRODUCT_W-1:0] long_product_t;
  typedef logic [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic [HALF_W-1:0] half_t;

  // A weight of 256 has no other bit set, so it selects a shift and the multiplier stays 8 bits
  // wide on the weight side.
  function automatic long_product_t weigh_long(input msa_weight_t weight, input msa_lin_t value);
    long_product_t product;
    if (weight[MSA_WEIGHT_W-1]) product = long_product_t'(value) << WEIGHT_FRAC_W;
    else product = weight[WEIGHT_FRAC_W-1:0] * value;
    return product;
  endfunction

  function automatic half_product_t weigh_half(input msa_weight_t weight, input half_t value);
    half_product_t product;
    if (weight[MSA_WEIGHT_W-1]) product = half_product_t'(value) << WEIGHT_FRAC_W;
    else product = weight[WEIGHT_FRAC_W-1:0] * value;
    return product;
  endfunction

  logic          [   LATENCY-1:0] valid_q;

  // stage 1: lean product
  msa_conf_t                      confidence;
  logic                           lean_up;
  msa_weight_t                    lean_operand;

  logic                           s1_lean_up;
  lean_product_t                  s1_lean_product;
  msa_weight_t                    s1_clip_weight;
  logic                           s1_clipped;
  logic                           s1_motion;
  msa_lin_t                       s1_long;
  msa_out_t                       s1_short_norm;
  msa_meta_t                      s1_meta;

  // stage 2: short weight
  msa_weight_t                    s2_weight_short;
  msa_weight_t                    s2_weight_long;
  logic          [           7:0] s2_side;
  msa_lin_t                       s2_long;
  msa_out_t                       s2_short_norm;
  msa_meta_t                      s2_meta;

  // stage 3: products
  long_product_t                  s3_long_product;
  half_product_t                  s3_short_low_product;
  half_product_t                  s3_short_high_product;
  logic          [           7:0] s3_side;
  msa_meta_t                      s3_meta;

  // stage 4: low sum
  logic          [LOW_KEPT_W-1:0] s4_low_sum;
  half_product_t                  s4_short_high_product;
  logic          [           7:0] s4_side;
  msa_meta_t                      s4_meta;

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
  // linear mode and with motion off, so its output register is stale there.
  always_comb begin
    confidence = (cfg_pipe.motion_en && !sat.meta.linear) ? motion.confidence : '0;
    lean_up = (motion.mean_long >= cfg_pipe.lean_level);
    lean_operand = lean_up ? (FULL_WEIGHT - sat.clip_weight) : sat.clip_weight;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_lean_up <= lean_up;
      s1_lean_product <= lean_operand * confidence;
      s1_clip_weight <= sat.clip_weight;
      s1_clipped <= sat.clipped;
      s1_motion <= (confidence != '0);
      s1_long <= sat.long_px;
      s1_short_norm <= sat.short_norm;
      s1_meta <= sat.meta;
    end
  end

  // stage 2
  msa_weight_t lean_step;
  msa_weight_t weight_short;
  msa_weight_t weight_long;
  logic [7:0] side;

  always_comb begin
    lean_step = msa_weight_t'(s1_lean_product >> CONF_FRAC_W);
    if (s1_meta.fill || s1_meta.linear) begin
      weight_short = '0;
    end else if (s1_clipped) begin
      weight_short = FULL_WEIGHT;
    end else if (s1_lean_up) begin
      weight_short = s1_clip_weight + lean_step;
    end else begin
      weight_short = s1_clip_weight - lean_step;
    end

    // fill pixels take zero from both products
    weight_long = s1_meta.fill ? '0 : FULL_WEIGHT - weight_short;

    side = '0;
    if (s1_meta.fill) begin
      side[MSA_SIDE_ERROR] = 1'b1;
    end else begin
      side[SIDE_WEIGHT_W-1:0] = weight_short[MSA_WEIGHT_W-1] ? '1 :
          weight_short[SIDE_WEIGHT_W+SIDE_WEIGHT_W-1:SIDE_WEIGHT_W];
      side[MSA_SIDE_CLIPPED] = s1_clipped;
      side[MSA_SIDE_MOTION] = s1_motion;
      side[MSA_SIDE_ERROR] = s1_meta.err;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_weight_short <= weight_short;
      s2_weight_long <= weight_long;
      s2_side <= side;
      s2_long <= s1_long;
      s2_short_norm <= s1_short_norm;
      s2_meta <= s1_meta;
    end
  end

  // stage 3
  // the short product is taken as two 12-bit halves of the normalized short
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_long_product <= weigh_long(s2_weight_long, s2_long);
      s3_short_low_product <= weigh_half(s2_weight_short, s2_short_norm[HALF_W-1:0]);
      s3_short_high_product <= weigh_half(s2_weight_short, s2_short_norm[MSA_OUT_W-1:HALF_W]);
      s3_side <= s2_side;
      s3_meta <= s2_meta;
    end
  end

  // stage 4
  logic [LOW_KEPT_W-1:0] low_sum;

  assign low_sum = LOW_KEPT_W'((s3_long_product + LOW_SUM_W'(s3_short_low_product) + ROUND_HALF) >>
                               WEIGHT_FRAC_W);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_low_sum <= low_sum;
      s4_short_high_product <= s3_short_high_product;
      s4_side <= s3_side;
      s4_meta <= s3_meta;
    end
  end

  // stage 5: high sum
  // The merged value never exceeds max(L, Sn), so the top bits of the sum are dropped.
  half_product_t high_sum;

  assign high_sum = s4_short_high_product +
      HIGH_SUM_W'(s4_low_sum[LOW_KEPT_W-1:HALF_W-WEIGHT_FRAC_W]);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      merged.value <= {high_sum[VALUE_HIGH_W-1:0], s4_low_sum[HALF_W-WEIGHT_FRAC_W-1:0]};
      merged.side  <= s4_side;
      merged.meta  <= s4_meta;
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
    valid_q[1] |-> (s2_weight_short <= FULL_WEIGHT) && (s2_meta.fill || (s2_weight_short + s2_weight_long == FULL_WEIGHT)))
  else $error("msa_blend: weights do not sum to 256");

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[3] |-> (high_sum >> VALUE_HIGH_W) == '0)
  else $error("msa_blend: merged value overflows 24 bits");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(merged))
  else $error("msa_blend: unknown output with out_valid");
`endif

endmodule
