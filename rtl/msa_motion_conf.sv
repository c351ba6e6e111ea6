module msa_motion_conf
  import msa_pkg::*;
#(
    parameter int unsigned LOG_DIFF_W  = 9,
    parameter int unsigned LOG_NOISE_W = 10,
    parameter int unsigned MEAN_W      = MSA_LIN_W,
    parameter bit          TRIPLE_ONLY = 1'b0
) (
    input  logic                          clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [            3:0] enable,
    input  logic        [ LOG_DIFF_W-1:0] log_diff,
    input  logic        [LOG_NOISE_W-1:0] log_noise,
    input  logic                          diff_zero,
    input  logic                          below,
    input  logic        [     MEAN_W-1:0] mean,
    input  msa_meta_t                     meta,
    input  logic signed [           11:0] offset,
    input  logic        [            7:0] gain,
    input  logic        [            3:0] shift,
    input  logic                          motion_en,
    input  msa_conf_t                     lfm_min,
    output msa_conf_t                     confidence,
    output logic        [     MEAN_W-1:0] out_mean,
    output logic                          flicker,
    output msa_meta_t                     out_meta
);

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned EXCESS_W = OFFSET_W + 1;
  localparam int unsigned SCALED_W = EXCESS_W + GAIN_W + 1;
  localparam int unsigned SCALED_PIECE_W = EXCESS_W + NIBBLE_W + 1;
  localparam int signed CONF_MAX = (1 << MSA_CONF_W) - 1;

  typedef logic signed [EXCESS_W-1:0] excess_t;
  typedef logic signed [SCALED_PIECE_W-1:0] scaled_piece_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  // stage 1: log ratio less the offset
  excess_t                    s1_excess;
  logic                       s1_diff_zero;
  logic                       s1_below;
  logic          [MEAN_W-1:0] s1_mean;
  msa_meta_t                  s1_meta;

  // stage 2: gain in two nibbles
  scaled_piece_t              s2_scaled_low;
  scaled_piece_t              s2_scaled_high;
  logic                       s2_diff_zero;
  logic                       s2_below;
  logic          [MEAN_W-1:0] s2_mean;
  msa_meta_t                  s2_meta;

  // stage 3: gain
  scaled_t                    s3_scaled;
  logic                       s3_diff_zero;
  logic                       s3_below;
  logic          [MEAN_W-1:0] s3_mean;
  msa_meta_t                  s3_meta;

  // stage 1
  always_ff @(posedge clk) begin
    if (enable[0]) begin
      s1_excess <= (excess_t'(log_diff) <<< 1) - excess_t'(log_noise) - excess_t'(offset);
      s1_diff_zero <= diff_zero;
      s1_below <= below;
      s1_mean <= mean;
      s1_meta <= meta;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (enable[1]) begin
      s2_scaled_low <= s1_excess * $signed({1'b0, gain[NIBBLE_W-1:0]});
      s2_scaled_high <= s1_excess * $signed({1'b0, gain[GAIN_W-1:NIBBLE_W]});
      s2_diff_zero <= s1_diff_zero;
      s2_below <= s1_below;
      s2_mean <= s1_mean;
      s2_meta <= s1_meta;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (enable[2]) begin
      s3_scaled <= scaled_t'(s2_scaled_low) + (scaled_t'(s2_scaled_high) <<< NIBBLE_W);
      s3_diff_zero <= s2_diff_zero;
      s3_below <= s2_below;
      s3_mean <= s2_mean;
      s3_meta <= s2_meta;
    end
  end

  // stage 4: shift, limit, the cases without motion and the flicker flag
  scaled_t   shifted;
  msa_conf_t limited;
  logic      no_motion;
  logic      flickering;

  always_comb begin
    shifted = s3_scaled >>> shift;
    no_motion = s3_diff_zero | ~motion_en | (TRIPLE_ONLY & ~s3_meta.triple) | s3_meta.linear |
        s3_meta.fill;
    if (no_motion || shifted < 0) begin
      limited = '0;
    end else if (shifted > scaled_t'(CONF_MAX)) begin
      limited = msa_conf_t'(CONF_MAX);
    end else begin
      limited = msa_conf_t'(shifted);
    end
    // the darker mean is the shorter exposure and the confidence reaches max(LFM_MIN, 1)
    flickering = s3_below & (limited != '0) & (limited >= lfm_min);
  end

  always_ff @(posedge clk) begin
    if (enable[3]) begin
      confidence <= limited;
      out_mean <= s3_mean;
      flicker <= flickering;
      out_meta <= s3_meta;
    end
  end

`ifndef SYNTHESIS
  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(enable))
  else $error("msa_motion_conf: stage enables unknown");

  // The output checks start from registered antecedents, which the reset clears, because the
  // detector's clock is gated off while it is empty, a core reset can fall between two of its
  // edges, and a simulator that samples disable iff only at the clock would keep an attempt from
  // before the reset.
  logic loaded_q;
  logic loaded_without_motion_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q                <= 1'b0;
      loaded_without_motion_q <= 1'b0;
    end else begin
      loaded_q                <= enable[3];
      loaded_without_motion_q <= enable[3] && (s3_meta.linear || s3_meta.fill || !motion_en);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) loaded_without_motion_q |-> confidence == '0)
  else $error("msa_motion_conf: confidence set for a pixel without motion detection");

  assert property (@(posedge clk) disable iff (!rst_n)
    loaded_q |-> !flicker || ((confidence != '0) && (confidence >= lfm_min)))
  else $error("msa_motion_conf: flicker flag below the flicker threshold");
`endif

endmodule
