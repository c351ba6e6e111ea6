module msa_tnr
  import msa_pkg::*;
#(
    parameter int unsigned TNR_LATENCY = 24
) (
    input  logic                             clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // lint_off: the unit reads only its own fields of the pipeline set
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_cfg_t                         cfg_pipe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             in_valid,
    input  msa_merged_t                      in,
    output logic                             ref_pop,
    input  logic        [MSA_REF_CODE_W-1:0] ref_code,
    output logic                             out_valid,
    output msa_merged_t                      out,
    output logic                             wr_valid,
    output logic        [MSA_REF_CODE_W-1:0] wr_code,
    output logic                             wr_row_end,
    output logic                             busy
);

  localparam int unsigned DEC_LATENCY = 5;
  localparam int unsigned LOG_LATENCY = 2;
  localparam int unsigned ENC_LATENCY = 5;

  // stage numbers: the registers of stage n load with valid[n - 1]
  localparam int unsigned STAGE_PREV = DEC_LATENCY;
  localparam int unsigned STAGE_DIFF = STAGE_PREV + 1;
  localparam int unsigned STAGE_ABS = STAGE_DIFF + 1;
  localparam int unsigned STAGE_NOISE = STAGE_ABS + 1;
  localparam int unsigned STAGE_LOG_DIFF = STAGE_ABS + LOG_LATENCY;
  localparam int unsigned STAGE_LOG_NOISE = STAGE_NOISE + LOG_LATENCY;
  localparam int unsigned STAGE_EXCESS = STAGE_LOG_NOISE + 1;
  localparam int unsigned STAGE_SCALED = STAGE_EXCESS + 1;
  localparam int unsigned STAGE_GAIN = STAGE_SCALED + 1;
  localparam int unsigned STAGE_WEIGHT = STAGE_GAIN + 1;
  localparam int unsigned STAGE_PRODUCT = STAGE_WEIGHT + 1;
  localparam int unsigned STAGE_HALF = STAGE_PRODUCT + 1;
  localparam int unsigned STAGE_PARTIAL = STAGE_HALF + 1;
  localparam int unsigned STAGE_BLEND = STAGE_PARTIAL + 1;
  localparam int unsigned STAGE_ROUND = STAGE_BLEND + 1;
  localparam int unsigned STAGES = STAGE_ROUND + ENC_LATENCY;

  localparam int unsigned FRAC_W = MSA_REF_LIN_W - MSA_OUT_W;
  localparam int unsigned WORD_W = 24;
  localparam int unsigned HALVES = 2;
  localparam int unsigned QUARTERS = 2 * HALVES;
  localparam int unsigned DIFF_W = MSA_OUT_W;
  localparam int unsigned TNR_A_W = 24;
  localparam int unsigned TNR_A_FRAC_W = 8;
  localparam int unsigned TNR_B_W = 32;
  localparam int unsigned NOISE_HALF_W = DIFF_W / HALVES;
  localparam int unsigned NOISE_PIECE_W = 2 * NOISE_HALF_W;
  localparam int unsigned NOISE_SUM_W = TNR_A_W + DIFF_W + 1;
  localparam int unsigned NOISE_LOW_W = WORD_W + 2;
  localparam int unsigned NOISE_HIGH_W = NOISE_SUM_W - WORD_W;
  localparam int unsigned NOISE_W = NOISE_SUM_W - TNR_A_FRAC_W;
  localparam int unsigned LOG_DIFF_W = $clog2(DIFF_W) + 4;
  localparam int unsigned LOG_NOISE_W = $clog2(NOISE_W) + 4;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned EXCESS_W = OFFSET_W + 1;
  localparam int unsigned SCALED_W = EXCESS_W + GAIN_W;
  localparam int unsigned PREV_PIECE_W = MSA_REF_LIN_W / HALVES;
  localparam int unsigned CUR_PIECE_W = MSA_OUT_W / HALVES;
  localparam int unsigned PREV_QUARTER_W = MSA_REF_LIN_W / QUARTERS;
  localparam int unsigned CUR_QUARTER_W = MSA_OUT_W / QUARTERS;
  localparam int unsigned BLEND_W = MSA_WEIGHT_W - 1 + MSA_REF_LIN_W;
  localparam int unsigned BLEND_LOW_W = WORD_W + 2;
  localparam int unsigned BLEND_HIGH_W = BLEND_W - WORD_W;
  localparam int unsigned REF_SHIFT = MSA_WEIGHT_W - 1;
  localparam int unsigned OUT_SHIFT = REF_SHIFT + FRAC_W;
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);

  typedef struct packed {
    msa_meta_t  meta;
    logic [7:0] side;
  } tag_t;

  typedef logic [MSA_REF_LIN_W-1:0] prev_t;
  typedef logic [DIFF_W-1:0] diff_t;
  typedef logic [NOISE_PIECE_W-1:0] noise_piece_t;
  typedef logic [NOISE_SUM_W-1:0] noise_sum_t;
  typedef logic [NOISE_LOW_W-1:0] noise_low_t;
  typedef logic [NOISE_HIGH_W-1:0] noise_high_t;
  typedef logic [NOISE_W-1:0] noise_t;
  typedef logic [LOG_DIFF_W-1:0] log_diff_t;
  typedef logic [LOG_NOISE_W-1:0] log_noise_t;
  typedef logic signed [EXCESS_W-1:0] excess_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [PREV_QUARTER_W+MSA_WEIGHT_W-1:0] prev_part_t;
  typedef logic [CUR_QUARTER_W+MSA_WEIGHT_W-1:0] cur_part_t;
  typedef logic [PREV_PIECE_W+MSA_WEIGHT_W-1:0] prev_piece_t;
  typedef logic [CUR_PIECE_W+MSA_WEIGHT_W-1:0] cur_piece_t;
  typedef logic [BLEND_W-1:0] blend_t;
  typedef logic [BLEND_LOW_W-1:0] blend_low_t;
  typedef logic [BLEND_HIGH_W-1:0] blend_high_t;

  logic         [                STAGES:1]             valid_q;
  logic         [                STAGES:0]             valid;

  // local copies of the pipeline set
  logic         [             TNR_A_W-1:0]             tnr_a_q;
  logic         [             TNR_B_W-1:0]             tnr_b_q;
  logic signed  [            OFFSET_W-1:0]             offset_q;
  logic         [              GAIN_W-1:0]             gain_q;
  logic         [             SHIFT_W-1:0]             shift_q;
  msa_weight_t                                         k_floor_q;
  msa_weight_t                                         k_cap_q;

  // fields carried along the stages
  tag_t         [                STAGES:1]             tag_q;
  msa_out_t     [          STAGE_WEIGHT:1]             value_q;
  prev_t        [ STAGE_WEIGHT:STAGE_DIFF]             prev_q;
  logic         [STAGE_GAIN:STAGE_NOISE+1]             diff_zero_q;
  msa_out_t     [    STAGES:STAGE_ROUND+1]             out_value_q;

  // stages 1 to 5: reference decode
  prev_t                                               prev;
  logic                                                prev_valid;

  // stage 6: both differences, slope times reference in 12 x 12 pieces
  diff_t                                               s6_diff_up;
  diff_t                                               s6_diff_down;
  logic                                                s6_diff_borrow;
  noise_piece_t [              HALVES-1:0][HALVES-1:0] s6_noise_pieces;

  // stage 7: absolute difference, noise variance in two words
  diff_t                                               s7_diff;
  noise_low_t                                          s7_noise_low;
  noise_high_t                                         s7_noise_high;

  // stage 8: noise variance, zero difference
  noise_t                                              s8_noise;
  logic                                                s8_diff_zero;

  // stages 8 to 10: logarithms
  log_diff_t                                           log_diff;
  log_noise_t                                          log_noise;
  logic                                                log_diff_valid;
  logic                                                log_noise_valid;
  log_diff_t                                           s10_log_diff;

  // stages 11 to 13: log ratio less the offset, gain, shift
  excess_t                                             s11_excess;
  scaled_t                                             s12_scaled;
  scaled_t                                             s13_gain;

  // stage 14: weights of the current pixel and the reference
  msa_weight_t                                         s14_weight_cur;
  msa_weight_t                                         s14_weight_prev;

  // stage 15: weight times each quarter of the reference and the pixel
  prev_part_t   [            QUARTERS-1:0]             s15_prev_parts;
  cur_part_t    [            QUARTERS-1:0]             s15_cur_parts;

  // stage 16: quarter products joined into halves
  prev_piece_t  [              HALVES-1:0]             s16_prev_pieces;
  cur_piece_t   [              HALVES-1:0]             s16_cur_pieces;

  // stages 17 and 18: blend in two words, then joined
  blend_low_t                                          s17_blend_low;
  blend_high_t                                         s17_blend_high;
  blend_t                                              s18_blend;

  // stage 19: both roundings
  prev_t                                               s19_out4;
  msa_out_t                                            s19_out;

  // stages 20 to 24: reference encode
  logic                                                code_valid;

  // valid pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], in_valid};
    end
  end

  assign valid = {valid_q, in_valid};
  assign busy = |valid_q;
  assign out_valid = valid[STAGES];

  // intake
  logic filter_in;
  tag_t tag_in;
  logic [MSA_REF_CODE_W-1:0] prev_code;
  msa_weight_t k_cap;
  msa_weight_t k_floor;

  assign filter_in = in.meta.filter && !in.meta.fill;
  assign ref_pop   = in_valid && filter_in;

  // The code is forced to zero for a pixel that is not filtered, because ref_code is undefined
  // then and the reference path still runs for it.
  assign prev_code = filter_in ? ref_code : '0;

  always_comb begin
    tag_in = '{meta: in.meta, side: in.side};
    tag_in.side[MSA_SIDE_BYPASS] = !filter_in;
  end

  // K_MAX and 256 win over K_MIN, which also serves as the floor for d = 0
  always_comb begin
    k_cap   = (cfg_pipe.k_max > FULL_WEIGHT) ? FULL_WEIGHT : cfg_pipe.k_max;
    k_floor = (cfg_pipe.k_min > k_cap) ? k_cap : cfg_pipe.k_min;
  end

  // local copies
  // The pipeline set changes only while the unit is empty, so a copy taken with each input pixel
  // holds the frame's value for every later stage.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      tnr_a_q <= cfg_pipe.tnr_a;
      tnr_b_q <= cfg_pipe.tnr_b;
      offset_q <= cfg_pipe.tnr_gain.offset;
      gain_q <= cfg_pipe.tnr_gain.gain;
      shift_q <= cfg_pipe.tnr_gain.shift;
      k_floor_q <= k_floor;
      k_cap_q <= k_cap;
    end
  end

  // carried fields
  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_q[1]   <= tag_in;
      value_q[1] <= in.value;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (valid[stage-1]) tag_q[stage] <= tag_q[stage-1];
    end
    for (int stage = 2; stage <= STAGE_WEIGHT; stage++) begin
      if (valid[stage-1]) value_q[stage] <= value_q[stage-1];
    end
    if (valid[STAGE_PREV]) prev_q[STAGE_DIFF] <= prev;
    for (int stage = STAGE_DIFF + 1; stage <= STAGE_WEIGHT; stage++) begin
      if (valid[stage-1]) prev_q[stage] <= prev_q[stage-1];
    end
    if (valid[STAGE_NOISE]) diff_zero_q[STAGE_NOISE+1] <= s8_diff_zero;
    for (int stage = STAGE_NOISE + 2; stage <= STAGE_GAIN; stage++) begin
      if (valid[stage-1]) diff_zero_q[stage] <= diff_zero_q[stage-1];
    end
    if (valid[STAGE_ROUND]) out_value_q[STAGE_ROUND+1] <= s19_out;
    for (int stage = STAGE_ROUND + 2; stage <= STAGES; stage++) begin
      if (valid[stage-1]) out_value_q[stage] <= out_value_q[stage-1];
    end
  end

  // stages 1 to 5
  msa_tnr_ref_dec u_ref_dec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .code     (prev_code),
      .pwl_table(cfg_pipe.refc),
      .nseg     (cfg_pipe.ref_nseg),
      .out_valid(prev_valid),
      .value    (prev)
  );

  // stage 6
  // The current pixel has no fraction bits, so abs(cur4 - prev) >> 4 is formed on 24 bits: the
  // reference mean less the pixel, or the pixel less the reference mean less one when the
  // reference fraction is not zero.
  diff_t prev_mean;
  logic  prev_fraction;

  assign prev_mean = prev[MSA_REF_LIN_W-1:FRAC_W];
  assign prev_fraction = |prev[FRAC_W-1:0];

  always_ff @(posedge clk) begin
    if (valid[STAGE_PREV]) begin
      {s6_diff_borrow, s6_diff_down} <= {1'b0, prev_mean} - {1'b0, value_q[STAGE_PREV]};
      s6_diff_up <= value_q[STAGE_PREV] - prev_mean - diff_t'(prev_fraction);
      for (int row = 0; row < HALVES; row++) begin
        for (int column = 0; column < HALVES; column++) begin
          s6_noise_pieces[row][column] <= tnr_a_q[row*NOISE_HALF_W+:NOISE_HALF_W] *
              prev_mean[column*NOISE_HALF_W+:NOISE_HALF_W];
        end
      end
    end
  end

  // stage 7
  // TNR_B enters eight places up, ahead of the shift by the slope's fraction, which gives the
  // same v because the term has no bits below the shift.
  noise_sum_t  noise_term;
  noise_low_t  noise_low;
  noise_high_t noise_high;

  always_comb begin
    noise_term = noise_sum_t'(tnr_b_q) << TNR_A_FRAC_W;
    noise_low  = noise_low_t'(noise_term[WORD_W-1:0]);
    noise_high = noise_high_t'(noise_term >> WORD_W);
    for (int row = 0; row < HALVES; row++) begin
      for (int column = 0; column < HALVES; column++) begin
        noise_term = noise_sum_t'(s6_noise_pieces[row][column]) << ((row + column) * NOISE_HALF_W);
        noise_low  = noise_low + noise_low_t'(noise_term[WORD_W-1:0]);
        noise_high = noise_high + noise_high_t'(noise_term >> WORD_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid[STAGE_DIFF]) begin
      s7_diff <= s6_diff_borrow ? s6_diff_up : s6_diff_down;
      s7_noise_low <= noise_low;
      s7_noise_high <= noise_high;
    end
  end

  // stage 8: the upper word and the carry of the lower one
  always_ff @(posedge clk) begin
    if (valid[STAGE_ABS]) begin
      s8_noise <= noise_t'({s7_noise_high + noise_high_t'(s7_noise_low >> WORD_W),
                            s7_noise_low[WORD_W-1:0]} >> TNR_A_FRAC_W);
      s8_diff_zero <= (s7_diff == '0);
    end
  end

  // stages 8 to 10
  msa_log2q4 #(
      .WIDTH(DIFF_W)
  ) u_log_diff (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[STAGE_ABS]),
      .value    (s7_diff),
      .out_valid(log_diff_valid),
      .log      (log_diff)
  );

  msa_log2q4 #(
      .WIDTH(NOISE_W)
  ) u_log_noise (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[STAGE_NOISE]),
      .value    (s8_noise),
      .out_valid(log_noise_valid),
      .log      (log_noise)
  );

  always_ff @(posedge clk) begin
    if (valid[STAGE_LOG_DIFF]) s10_log_diff <= log_diff;
  end

  // stage 11
  always_ff @(posedge clk) begin
    if (valid[STAGE_LOG_NOISE]) begin
      s11_excess <= (excess_t'(s10_log_diff) <<< 1) - excess_t'(log_noise) - excess_t'(offset_q);
    end
  end

  // stage 12
  always_ff @(posedge clk) begin
    if (valid[STAGE_EXCESS]) s12_scaled <= s11_excess * $signed({1'b0, gain_q});
  end

  // stage 13
  always_ff @(posedge clk) begin
    if (valid[STAGE_SCALED]) s13_gain <= s12_scaled >>> shift_q;
  end

  // stage 14: clamp, and 256 for a pixel that is not filtered
  msa_weight_t weight;

  always_comb begin
    if (tag_q[STAGE_GAIN].side[MSA_SIDE_BYPASS]) begin
      weight = FULL_WEIGHT;
    end else if (diff_zero_q[STAGE_GAIN] || s13_gain < scaled_t'({1'b0, k_floor_q})) begin
      weight = k_floor_q;
    end else if (s13_gain > scaled_t'({1'b0, k_cap_q})) begin
      weight = k_cap_q;
    end else begin
      weight = msa_weight_t'(s13_gain);
    end
  end

  always_ff @(posedge clk) begin
    if (valid[STAGE_GAIN]) begin
      s14_weight_cur  <= weight;
      s14_weight_prev <= FULL_WEIGHT - weight;
    end
  end

  // stage 15
  always_ff @(posedge clk) begin
    if (valid[STAGE_WEIGHT]) begin
      for (int index = 0; index < QUARTERS; index++) begin
        s15_prev_parts[index] <= s14_weight_prev *
            prev_q[STAGE_WEIGHT][index*PREV_QUARTER_W+:PREV_QUARTER_W];
        s15_cur_parts[index] <= s14_weight_cur *
            value_q[STAGE_WEIGHT][index*CUR_QUARTER_W+:CUR_QUARTER_W];
      end
    end
  end

  // stage 16
  always_ff @(posedge clk) begin
    if (valid[STAGE_PRODUCT]) begin
      for (int index = 0; index < HALVES; index++) begin
        s16_prev_pieces[index] <= prev_piece_t'(s15_prev_parts[2*index]) +
            (prev_piece_t'(s15_prev_parts[2*index+1]) << PREV_QUARTER_W);
        s16_cur_pieces[index] <= cur_piece_t'(s15_cur_parts[2*index]) +
            (cur_piece_t'(s15_cur_parts[2*index+1]) << CUR_QUARTER_W);
      end
    end
  end

  // stage 17
  blend_t blend_term;
  blend_low_t blend_low;
  blend_high_t blend_high;

  always_comb begin
    blend_low  = '0;
    blend_high = '0;
    for (int index = 0; index < HALVES; index++) begin
      blend_term = blend_t'(s16_prev_pieces[index]) << (index * PREV_PIECE_W);
      blend_low  = blend_low + blend_low_t'(blend_term[WORD_W-1:0]);
      blend_high = blend_high + blend_high_t'(blend_term >> WORD_W);
      blend_term = blend_t'(s16_cur_pieces[index]) << (FRAC_W + index * CUR_PIECE_W);
      blend_low  = blend_low + blend_low_t'(blend_term[WORD_W-1:0]);
      blend_high = blend_high + blend_high_t'(blend_term >> WORD_W);
    end
  end

  always_ff @(posedge clk) begin
    if (valid[STAGE_HALF]) begin
      s17_blend_low  <= blend_low;
      s17_blend_high <= blend_high;
    end
  end

  // stage 18
  always_ff @(posedge clk) begin
    if (valid[STAGE_PARTIAL]) begin
      s18_blend <= {
        s17_blend_high + blend_high_t'(s17_blend_low >> WORD_W), s17_blend_low[WORD_W-1:0]
      };
    end
  end

  // stage 19: half up for the reference, half to even for the stream
  logic round_even;
  logic [MSA_OUT_W:0] out_rounded;

  assign round_even = s18_blend[OUT_SHIFT-1] &&
      (s18_blend[OUT_SHIFT] || (s18_blend[OUT_SHIFT-2:0] != '0));
  assign out_rounded = {1'b0, s18_blend[BLEND_W-1:OUT_SHIFT]} + (MSA_OUT_W + 1)'(round_even);

  always_ff @(posedge clk) begin
    if (valid[STAGE_BLEND]) begin
      s19_out4 <= s18_blend[BLEND_W-1:REF_SHIFT] + prev_t'(s18_blend[REF_SHIFT-1]);
      s19_out  <= out_rounded[MSA_OUT_W] ? '1 : out_rounded[MSA_OUT_W-1:0];
    end
  end

  // stages 20 to 24
  msa_pwl_enc #(
      .CODE_W (MSA_REF_CODE_W),
      .VALUE_W(MSA_REF_LIN_W),
      .table_t(msa_ref_table_t)
  ) u_ref_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[STAGE_ROUND]),
      .value    (s19_out4),
      .pwl_table(cfg_pipe.refc),
      .nseg     (cfg_pipe.ref_nseg),
      .out_valid(code_valid),
      .code     (wr_code)
  );

  // outputs
  always_comb begin
    out.meta  = tag_q[STAGES].meta;
    out.value = out_value_q[STAGES];
    out.side  = tag_q[STAGES].side;
  end

  assign wr_valid   = out_valid;
  assign wr_row_end = tag_q[STAGES].meta.eol;

  if (TNR_LATENCY != STAGES) begin : g_latency_mismatch
    $error("msa_tnr: TNR_LATENCY %0d differs from the %0d stages of the unit", TNR_LATENCY, STAGES);
  end

`ifndef SYNTHESIS
  // assertions
  int unsigned pixels_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pixels_in_flight <= 0;
    else pixels_in_flight <= pixels_in_flight + int'(in_valid) - int'(wr_valid);
  end

  // lint_off: the checks compare each output with its own input, TNR_LATENCY clocks before
  /* verilator lint_off TICKCOUNT */

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_tnr: valid pipe unknown");

  // The forward latency check reads a history of inputs that the reset clears, because the gated
  // clock can stop across a core reset, and a simulator that samples disable iff only at the clock
  // would keep an attempt from before the reset.
  logic [TNR_LATENCY-1:0] in_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_history_q <= '0;
    else in_history_q <= {in_history_q[TNR_LATENCY-2:0], in_valid};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_history_q[TNR_LATENCY-1] |-> out_valid)
  else $error("msa_tnr: no output %0d clocks after an input pixel", TNR_LATENCY);

  // The backward checks need no such history. out_valid comes from the valid pipe, which the reset
  // clears, so every input that $past reads for an output pixel came after the last reset.
  a_latency_back :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, TNR_LATENCY))
  else $error("msa_tnr: output without an input pixel %0d clocks before", TNR_LATENCY);

  a_submodule_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prev_valid == valid[STAGE_PREV]) && (log_diff_valid == valid[STAGE_LOG_DIFF]) &&
    (log_noise_valid == valid[STAGE_LOG_NOISE]) && (code_valid == valid[STAGES]))
  else $error("msa_tnr: submodule latency differs from the stage count");

  a_ref_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_pop |-> in_valid && in.meta.filter && !in.meta.fill && !$isunknown(
      ref_code
  ))
  else $error("msa_tnr: reference popped for a pixel that is not filtered, or unknown");

  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[STAGE_WEIGHT] |->
        ((MSA_WEIGHT_W + 1)'(s14_weight_cur) + (MSA_WEIGHT_W + 1)'(s14_weight_prev) == 256) &&
        (tag_q[STAGE_WEIGHT].side[MSA_SIDE_BYPASS] ? (s14_weight_cur == FULL_WEIGHT) :
            (s14_weight_cur >= k_floor_q && s14_weight_cur <= k_cap_q && k_cap_q <= FULL_WEIGHT)))
  else $error("msa_tnr: k %0d outside its clamp", s14_weight_cur);

  a_noise_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[STAGE_ABS] |->
        (NOISE_HIGH_W + 1)'(s7_noise_high) + (NOISE_HIGH_W + 1)'(s7_noise_low >> WORD_W) <
        (1 << NOISE_HIGH_W))
  else $error("msa_tnr: noise variance overflows %0d bits", NOISE_W);

  a_blend_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[STAGE_PARTIAL] |->
        (BLEND_HIGH_W + 1)'(s17_blend_high) + (BLEND_HIGH_W + 1)'(s17_blend_low >> WORD_W) <
        (1 << BLEND_HIGH_W))
  else $error("msa_tnr: blend overflows %0d bits", BLEND_W);

  a_bypass_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out.side[MSA_SIDE_BYPASS] == !(out.meta.filter && !out.meta.fill))
  else $error("msa_tnr: BYPASS does not match the filter and fill bits");

  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out.meta == $past(
      in.meta, TNR_LATENCY
  )) && ((out.side ^ $past(
      in.side, TNR_LATENCY
  )) & ~(8'(1) << MSA_SIDE_BYPASS)) == '0)
  else $error("msa_tnr: meta or side changed on the way through");

  a_bypass_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out.side[MSA_SIDE_BYPASS] |-> out.value == $past(
      in.value, TNR_LATENCY
  ))
  else $error("msa_tnr: bypassed pixel changed its value");

  /* verilator lint_on TICKCOUNT */

  a_write_per_pixel :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> pixels_in_flight != 0)
  else $error("msa_tnr: reference write without a pixel in flight");

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> pixels_in_flight == 0)
  else $error("msa_tnr: %0d pixels entered the unit without a reference write", pixels_in_flight);

  a_row_end :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_row_end == out.meta.eol)
  else $error("msa_tnr: row end of the reference write differs from the pixel");

  // Every stage reads the pipeline set or a copy of it, so it may change only while the unit is
  // empty. busy comes from the valid pipe, which the reset clears, so $stable never reaches back
  // across a reset.
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(
      {
        cfg_pipe.refc,
        cfg_pipe.ref_nseg,
        cfg_pipe.tnr_a,
        cfg_pipe.tnr_b,
        cfg_pipe.tnr_gain,
        cfg_pipe.k_min,
        cfg_pipe.k_max
      }
  ))
  else $error("msa_tnr: pipeline set changed with pixels in flight");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out, wr_code, wr_row_end}
  ))
  else $error("msa_tnr: unknown output with out_valid");
`endif

endmodule
