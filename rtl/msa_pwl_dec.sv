module msa_pwl_dec
  import msa_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  msa_code_t                                     code,
    input  logic           [          1:0]                channel,
    input  msa_dec_table_t                                pwl_table,
    input  logic           [MSA_SEG_W-1:0]                nseg,
    input  logic           [          3:0][MSA_LIN_W-1:0] black_level,
    output logic                                          out_valid,
    output msa_lin_t                                      lin
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned SEG_INDEX_W = $clog2(MSA_PWL_SEGS);
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SHIFTED_W = MSA_CODE_W + (1 << SHIFT_W) - 1;

  logic [LATENCY-1:0] valid_q;

  // segment compare
  logic [MSA_PWL_SEGS-1:0] segment_hit;

  always_comb begin
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      segment_hit[index] = (index == 0 || index < nseg) && pwl_table[index].start_code <= code;
    end
  end

  logic [MSA_PWL_SEGS-1:0] s1_hit;
  msa_code_t s1_code;
  logic [1:0] s1_channel;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_hit     <= segment_hit;
      s1_code    <= code;
      s1_channel <= channel;
    end
  end

  // last hit and its fields
  logic [SEG_INDEX_W-1:0] s1_segment;
  msa_dec_seg_t s1_entry;

  always_comb begin
    s1_segment = '0;
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      if (s1_hit[index]) s1_segment = SEG_INDEX_W'(index);
    end
  end

  assign s1_entry = pwl_table[s1_segment];

  // Below the first segment the code itself stands in for the start code, so that the offset
  // comes out zero and the subtract needs no select after it.
  msa_code_t s2_code;
  msa_code_t s2_start_code;
  msa_lin_t s2_start_value;
  logic [SHIFT_W-1:0] s2_shift;
  logic [1:0] s2_channel;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_code        <= s1_code;
      s2_start_code  <= |s1_hit ? s1_entry.start_code : s1_code;
      s2_start_value <= s1_entry.start_value;
      s2_shift       <= s1_entry.shift;
      s2_channel     <= s1_channel;
    end
  end

  // offset into the segment, shifted, and the start value less the black level
  msa_code_t s2_diff;
  logic [SHIFTED_W-1:0] s2_shifted;

  assign s2_diff = s2_code - s2_start_code;
  assign s2_shifted = SHIFTED_W'(s2_diff) << s2_shift;

  msa_lin_t s3_shifted;
  logic s3_shifted_over;
  msa_lin_t s3_start_value;
  logic [MSA_LIN_W:0] s3_start_less_black;
  logic [1:0] s3_channel;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_shifted          <= s2_shifted[MSA_LIN_W-1:0];
      s3_shifted_over     <= |s2_shifted[SHIFTED_W-1:MSA_LIN_W];
      s3_start_value      <= s2_start_value;
      s3_start_less_black <= {1'b0, s2_start_value} - {1'b0, black_level[s2_channel]};
      s3_channel          <= s2_channel;
    end
  end

  // Saturation and the black level share the last stage, whose result leaves unregistered for
  // the caller to register. The sum that detects overflow and the sum less the black level are
  // formed side by side, and a saturated value less the black level is the complement of the
  // black level.
  logic [MSA_LIN_W:0] s3_sum;
  logic [MSA_LIN_W+1:0] s3_net;
  logic s3_overflow;

  assign s3_sum = {1'b0, s3_start_value} + {1'b0, s3_shifted};
  assign s3_net = {s3_start_less_black[MSA_LIN_W], s3_start_less_black} + {2'b0, s3_shifted};
  assign s3_overflow = s3_shifted_over || s3_sum[MSA_LIN_W];

  always_comb begin
    if (s3_overflow) lin = ~black_level[s3_channel];
    else if (s3_net[MSA_LIN_W+1]) lin = '0;
    else lin = s3_net[MSA_LIN_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];

`ifndef SYNTHESIS
  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(code));

  a_lin_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(lin));
`endif

endmodule
