module msa_sat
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
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        in_valid,
    input  msa_window_t win,
    output logic        out_valid,
    output msa_sat_t    sat,
    output logic        busy
);

  localparam int unsigned LATENCY = 7;

  localparam int unsigned RATIO_W = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned TAP_ROWS = 3;
  localparam int unsigned CENTRE = 1;
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);

  // all three compares side by side, so that the maximum takes one compare and one choice
  function automatic msa_lin_t max_of_three(input msa_lin_t a, input msa_lin_t b,
                                            input msa_lin_t c);
    logic a_over_b;
    logic a_over_c;
    logic b_over_c;
    a_over_b = a > b;
    a_over_c = a > c;
    b_over_c = b > c;
    if (a_over_b && a_over_c) return a;
    else if (!a_over_b && b_over_c) return b;
    else return c;
  endfunction

  logic            [ LATENCY-1:0] valid_q;

  // local copies of the pipeline set
  logic            [ RATIO_W-1:0] ratio_q;
  msa_lin_t                       clip_lo_q;
  msa_lin_t                       clip_hi_q;
  logic            [  GAIN_W-1:0] clip_gain_q;
  logic            [ SHIFT_W-1:0] clip_shift_q;
  logic            [ RATIO_W-1:0] ratio_vs_q;
  logic                           lfm_q;

  // thresholds of c2, chosen for the frame
  logic                           split_frame;
  msa_lin_t                       clip2_lo_q;
  msa_lin_t                       clip2_hi_q;
  logic            [  GAIN_W-1:0] clip2_gain_q;
  logic            [ SHIFT_W-1:0] clip2_shift_q;

  // stage 1: row maxima
  msa_lin_t        [TAP_ROWS-1:0] s1_row_max;
  msa_lin_t                       s1_long;
  msa_lin_t                       s1_short;
  msa_meta_t                      s1_meta;
  logic                           s1_long_at_clip;

  // stage 2: window maximum, short times ratio in pieces
  msa_lin_t                       s2_window_max;
  msa_pieces_t                    s2_norm_pieces;
  msa_lin_t                       s2_long;
  msa_lin_t                       s2_short;
  msa_meta_t                      s2_meta;
  logic                           s2_long_at_clip;

  // stage 3: thresholds, norm rows
  logic                           s3_at_high;
  logic                           s3_at_low;
  msa_lin_t                       s3_excess;
  msa_piece_rows_t                s3_norm_rows;
  msa_lin_t                       s3_long;
  msa_lin_t                       s3_short;
  msa_meta_t                      s3_meta;
  logic                           s3_long_at_clip;

  // stage 4: ramp pieces, normalized short
  logic                           s4_at_high;
  logic                           s4_at_low;
  msa_pieces_t                    s4_ramp_pieces;
  msa_out_t                       s4_short_norm;
  msa_lin_t                       s4_long;
  msa_lin_t                       s4_short;
  msa_meta_t                      s4_meta;
  logic                           s4_long_at_clip;

  // stage 5: ramp rows
  logic                           s5_at_high;
  logic                           s5_at_low;
  msa_piece_rows_t                s5_ramp_rows;
  msa_out_t                       s5_short_norm;
  msa_lin_t                       s5_long;
  msa_lin_t                       s5_short;
  msa_meta_t                      s5_meta;
  logic                           s5_long_at_clip;

  // stage 6: ramp product
  logic                           s6_at_high;
  logic                           s6_at_low;
  msa_product_t                   s6_ramp_product;
  msa_out_t                       s6_short_norm;
  msa_lin_t                       s6_long;
  msa_lin_t                       s6_short;
  msa_meta_t                      s6_meta;
  logic                           s6_long_at_clip;

  // stage 2 of the merge, loaded for triple pixels only: short clip map and very short times
  // RATIO_VS, in the same steps as above
  msa_lin_t        [TAP_ROWS-1:0] t1_row_max;
  msa_lin_t                       t1_vshort;
  logic                           t1_short_at_clip;
  msa_lin_t                       t2_window_max;
  msa_pieces_t                    t2_norm_pieces;
  msa_lin_t                       t2_vshort;
  logic                           t2_short_at_clip;
  logic                           t3_at_high;
  logic                           t3_at_low;
  msa_lin_t                       t3_excess;
  msa_piece_rows_t                t3_norm_rows;
  msa_lin_t                       t3_vshort;
  logic                           t3_short_at_clip;
  logic                           t4_at_high;
  logic                           t4_at_low;
  msa_pieces_t                    t4_ramp_pieces;
  msa_out_t                       t4_vshort_norm;
  msa_lin_t                       t4_vshort;
  logic                           t4_short_at_clip;
  logic                           t5_at_high;
  logic                           t5_at_low;
  msa_piece_rows_t                t5_ramp_rows;
  msa_out_t                       t5_vshort_norm;
  msa_lin_t                       t5_vshort;
  logic                           t5_short_at_clip;
  logic                           t6_at_high;
  logic                           t6_at_low;
  msa_product_t                   t6_ramp_product;
  msa_out_t                       t6_vshort_norm;
  msa_lin_t                       t6_vshort;
  logic                           t6_short_at_clip;

  // clip weight from the thresholds and the shifted ramp
  function automatic msa_weight_t limit_ramp(input logic at_high, input logic at_low,
                                             input msa_product_t ramp_shifted);
    if (at_high) return FULL_WEIGHT;
    else if (at_low) return '0;
    else if (ramp_shifted >= MSA_PRODUCT_W'(FULL_WEIGHT)) return FULL_WEIGHT;
    else return msa_weight_t'(ramp_shifted);
  endfunction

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
  // The pipeline set changes only while the unit is empty, so a copy taken with each input pixel
  // holds the frame's value for every later stage. The multipliers then start at flops of this
  // unit instead of the control block's wide register.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      ratio_q <= cfg_pipe.ratio;
      clip_lo_q <= cfg_pipe.clip_lo;
      clip_hi_q <= cfg_pipe.clip_hi;
      clip_gain_q <= cfg_pipe.clip_gain;
      clip_shift_q <= cfg_pipe.clip_shift;
      ratio_vs_q <= cfg_pipe.ratio_vs;
      lfm_q <= cfg_pipe.lfm;
    end
  end

  // A split frame takes c2 from its own thresholds. The choice is made here, on the way into the
  // copies, so that the compares of stage 3 start at a flop.
  assign split_frame = msa_split_frame(cfg_pipe);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      clip2_lo_q <= split_frame ? cfg_pipe.clip2_lo : cfg_pipe.clip_lo;
      clip2_hi_q <= split_frame ? cfg_pipe.clip2_hi : cfg_pipe.clip_hi;
      clip2_gain_q <= split_frame ? cfg_pipe.clip2_gain : cfg_pipe.clip_gain;
      clip2_shift_q <= split_frame ? cfg_pipe.clip2_shift : cfg_pipe.clip_shift;
    end
  end

  // stage 1
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int row = 0; row < TAP_ROWS; row++) begin
        s1_row_max[row] <=
            max_of_three(win.taps_long[row][0], win.taps_long[row][1], win.taps_long[row][2]);
      end
      s1_long  <= win.taps_long[CENTRE][CENTRE];
      s1_short <= win.taps_short[CENTRE][CENTRE];
      s1_meta  <= win.meta;
      s1_long_at_clip <= cfg_pipe.lfm & (win.taps_long[CENTRE][CENTRE] >= cfg_pipe.clip_hi);
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_window_max <= max_of_three(s1_row_max[0], s1_row_max[1], s1_row_max[2]);
      s2_norm_pieces <= multiply_pieces(s1_short, ratio_q);
      s2_long <= s1_long;
      s2_short <= s1_short;
      s2_meta <= s1_meta;
      s2_long_at_clip <= s1_long_at_clip;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_at_high <= (s2_window_max >= clip_hi_q);
      s3_at_low <= (s2_window_max <= clip_lo_q);
      s3_excess <= s2_window_max - clip_lo_q;
      s3_norm_rows <= sum_rows(s2_norm_pieces, MSA_RATIO_HALF);
      s3_long <= s2_long;
      s3_short <= s2_short;
      s3_meta <= s2_meta;
      s3_long_at_clip <= s2_long_at_clip;
    end
  end

  // stage 4
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_at_high <= s3_at_high;
      s4_at_low <= s3_at_low;
      s4_ramp_pieces <= multiply_pieces(s3_excess, clip_gain_q);
      s4_short_norm <= join_ratio_rows(s3_norm_rows);
      s4_long <= s3_long;
      s4_short <= s3_short;
      s4_meta <= s3_meta;
      s4_long_at_clip <= s3_long_at_clip;
    end
  end

  // stage 5
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s5_at_high <= s4_at_high;
      s5_at_low <= s4_at_low;
      s5_ramp_rows <= sum_rows(s4_ramp_pieces, '0);
      s5_short_norm <= s4_short_norm;
      s5_long <= s4_long;
      s5_short <= s4_short;
      s5_meta <= s4_meta;
      s5_long_at_clip <= s4_long_at_clip;
    end
  end

  // stage 6
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      s6_at_high <= s5_at_high;
      s6_at_low <= s5_at_low;
      s6_ramp_product <= join_rows(s5_ramp_rows);
      s6_short_norm <= s5_short_norm;
      s6_long <= s5_long;
      s6_short <= s5_short;
      s6_meta <= s5_meta;
      s6_long_at_clip <= s5_long_at_clip;
    end
  end

  // stage 1 to 6 of the short clip map and the very short
  logic [LATENCY-2:0] triple_q;

  assign triple_q = valid_q[LATENCY-2:0] & {s6_meta.triple, s5_meta.triple, s4_meta.triple,
                                            s3_meta.triple, s2_meta.triple, s1_meta.triple};

  always_ff @(posedge clk) begin
    if (in_valid && win.meta.triple) begin
      for (int row = 0; row < TAP_ROWS; row++) begin
        t1_row_max[row] <=
            max_of_three(win.taps_short[row][0], win.taps_short[row][1], win.taps_short[row][2]);
      end
      t1_vshort <= win.taps_vshort[CENTRE][CENTRE];
      t1_short_at_clip <= (win.taps_short[CENTRE][CENTRE] >= cfg_pipe.clip_hi);
    end
  end

  always_ff @(posedge clk) begin
    if (triple_q[0]) begin
      t2_window_max <= max_of_three(t1_row_max[0], t1_row_max[1], t1_row_max[2]);
      t2_norm_pieces <= multiply_pieces(t1_vshort, ratio_vs_q);
      t2_vshort <= t1_vshort;
      t2_short_at_clip <= t1_short_at_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (triple_q[1]) begin
      t3_at_high <= (t2_window_max >= clip2_hi_q);
      t3_at_low <= (t2_window_max <= clip2_lo_q);
      t3_excess <= t2_window_max - clip2_lo_q;
      t3_norm_rows <= sum_rows(t2_norm_pieces, MSA_RATIO_HALF);
      t3_vshort <= t2_vshort;
      t3_short_at_clip <= t2_short_at_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (triple_q[2]) begin
      t4_at_high <= t3_at_high;
      t4_at_low <= t3_at_low;
      t4_ramp_pieces <= multiply_pieces(t3_excess, clip2_gain_q);
      t4_vshort_norm <= join_ratio_rows(t3_norm_rows);
      t4_vshort <= t3_vshort;
      t4_short_at_clip <= t3_short_at_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (triple_q[3]) begin
      t5_at_high <= t4_at_high;
      t5_at_low <= t4_at_low;
      t5_ramp_rows <= sum_rows(t4_ramp_pieces, '0);
      t5_vshort_norm <= t4_vshort_norm;
      t5_vshort <= t4_vshort;
      t5_short_at_clip <= t4_short_at_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (triple_q[4]) begin
      t6_at_high <= t5_at_high;
      t6_at_low <= t5_at_low;
      t6_ramp_product <= join_rows(t5_ramp_rows);
      t6_vshort_norm <= t5_vshort_norm;
      t6_vshort <= t5_vshort;
      t6_short_at_clip <= t5_short_at_clip;
    end
  end

  // stage 7: shift and limit
  msa_weight_t clip_weight;
  msa_weight_t short_clip_weight;

  assign clip_weight = limit_ramp(s6_at_high, s6_at_low, s6_ramp_product >> clip_shift_q);
  assign short_clip_weight = limit_ramp(t6_at_high, t6_at_low, t6_ramp_product >> clip2_shift_q);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      sat.meta <= s6_meta;
      sat.long_px <= s6_long;
      sat.short_px <= s6_short;
      sat.short_norm <= s6_short_norm;
      sat.clip_weight <= clip_weight;
      sat.clipped <= (clip_weight == FULL_WEIGHT);
      sat.long_at_clip <= s6_long_at_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (triple_q[5]) begin
      sat.vshort_px <= t6_vshort;
      sat.vshort_norm <= t6_vshort_norm;
      sat.short_clip_weight <= short_clip_weight;
      sat.short_at_clip <= t6_short_at_clip;
    end
  end

`ifndef SYNTHESIS
  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_sat: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    |valid_q[LATENCY-2:0] |->
        {ratio_q, clip_lo_q, clip_hi_q, clip_gain_q, clip_shift_q, ratio_vs_q, lfm_q} ==
        {cfg_pipe.ratio, cfg_pipe.clip_lo, cfg_pipe.clip_hi, cfg_pipe.clip_gain, cfg_pipe.clip_shift,
         cfg_pipe.ratio_vs, cfg_pipe.lfm})
  else $error("msa_sat: pipeline set changed with pixels in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
    |valid_q[LATENCY-2:0] |->
        {clip2_lo_q, clip2_hi_q, clip2_gain_q, clip2_shift_q} == (split_frame ?
        {cfg_pipe.clip2_lo, cfg_pipe.clip2_hi, cfg_pipe.clip2_gain, cfg_pipe.clip2_shift} :
        {cfg_pipe.clip_lo, cfg_pipe.clip_hi, cfg_pipe.clip_gain, cfg_pipe.clip_shift}))
  else $error("msa_sat: c2 thresholds differ from the frame's set");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> sat.clip_weight <= FULL_WEIGHT)
  else $error("msa_sat: clip weight above 256");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (sat.clipped == (sat.clip_weight == FULL_WEIGHT)))
  else $error("msa_sat: clipped flag disagrees with the clip weight");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> !$isunknown({sat.meta, sat.long_px, sat.short_px, sat.short_norm, sat.clip_weight,
                               sat.clipped, sat.long_at_clip}))
  else $error("msa_sat: unknown output with out_valid");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && sat.meta.triple |->
        !$isunknown({sat.vshort_px, sat.vshort_norm, sat.short_clip_weight, sat.short_at_clip}))
  else $error("msa_sat: unknown stage-2 output with a triple pixel");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && sat.meta.triple |-> sat.short_clip_weight <= FULL_WEIGHT)
  else $error("msa_sat: short clip weight above 256");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !lfm_q |-> !sat.long_at_clip)
  else $error("msa_sat: long clip flag set with flicker mitigation off");
`endif

endmodule
