module msa_pwl_enc
  import msa_pkg::*;
#(
    parameter int unsigned CODE_W = MSA_CODE_W,
    parameter int unsigned VALUE_W = MSA_OUT_W,
    parameter type table_t = msa_enc_table_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic   [  VALUE_W-1:0] value,
    input  table_t                 pwl_table,
    input  logic   [MSA_SEG_W-1:0] nseg,
    output logic                   out_valid,
    output logic   [   CODE_W-1:0] code
);

  localparam int unsigned LATENCY = 5;
  localparam int unsigned SEG_INDEX_W = $clog2(MSA_PWL_SEGS);
  localparam int unsigned SHIFT_W = 5;

  logic [LATENCY-1:0] valid_q;

  // compare with every start value
  logic [MSA_PWL_SEGS-1:0] segment_hit;

  always_comb begin
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      segment_hit[index] = (index == 0 || index < nseg) && pwl_table[index].start_value <= value;
    end
  end

  logic [MSA_PWL_SEGS-1:0] s1_hit;
  logic [VALUE_W-1:0] s1_value;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_hit   <= segment_hit;
      s1_value <= value;
    end
  end

  // highest hit and its fields
  logic [SEG_INDEX_W-1:0] s1_segment;

  always_comb begin
    s1_segment = '0;
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      if (s1_hit[index]) s1_segment = SEG_INDEX_W'(index);
    end
  end

  // Below the first segment the value itself stands in for the start value, so that the
  // difference comes out zero and the subtract needs no select after it.
  logic [VALUE_W-1:0] s2_value;
  logic [VALUE_W-1:0] s2_start_value;
  logic [CODE_W-1:0] s2_start_code;
  logic [SHIFT_W-1:0] s2_shift;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_value       <= s1_value;
      s2_start_value <= |s1_hit ? pwl_table[s1_segment].start_value : s1_value;
      s2_start_code  <= pwl_table[s1_segment].start_code;
      s2_shift       <= pwl_table[s1_segment].shift;
    end
  end

  // the full-width subtract stands alone
  logic [VALUE_W-1:0] s3_diff;
  logic [ CODE_W-1:0] s3_start_code;
  logic [SHIFT_W-1:0] s3_shift;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_diff       <= s2_value - s2_start_value;
      s3_start_code <= s2_start_code;
      s3_shift      <= s2_shift;
    end
  end

  // Rounding adds diff[shift - 1] after the shift, which equals (diff + half) >> shift and
  // keeps a wide add out of this stage.
  logic [VALUE_W:0] s3_shifted;
  logic s3_overflow;

  assign s3_shifted = {s3_diff, 1'b0} >> s3_shift;

  if (VALUE_W > CODE_W) begin : g_overflow
    assign s3_overflow = |s3_shifted[VALUE_W:CODE_W+1];
  end else begin : g_no_overflow
    assign s3_overflow = 1'b0;
  end

  logic [CODE_W-1:0] s4_quotient;
  logic s4_round;
  logic s4_overflow;
  logic [CODE_W-1:0] s4_start_code;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_quotient   <= s3_shifted[CODE_W:1];
      s4_round      <= s3_shifted[0];
      s4_overflow   <= s3_overflow;
      s4_start_code <= s3_start_code;
    end
  end

  // add and saturate
  logic [  CODE_W:0] s4_sum;
  logic [CODE_W-1:0] s5_code;

  assign s4_sum = {1'b0, s4_start_code} + {1'b0, s4_quotient} + (CODE_W + 1)'(s4_round);

  always_ff @(posedge clk) begin
    if (valid_q[3]) s5_code <= (s4_overflow || s4_sum[CODE_W]) ? '1 : s4_sum[CODE_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];
  assign code = s5_code;

`ifndef SYNTHESIS
  initial begin
    assert (CODE_W <= VALUE_W)
    else $error("msa_pwl_enc: CODE_W %0d exceeds VALUE_W %0d", CODE_W, VALUE_W);
    assert ($bits(pwl_table[0].start_value) == VALUE_W && $bits(pwl_table[0].start_code) == CODE_W)
    else $error("msa_pwl_enc: table fields do not match CODE_W and VALUE_W");
  end

  a_value_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(value));

  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(code));
`endif

endmodule
