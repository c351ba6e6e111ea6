module msa_tnr_ref_dec
  import msa_pkg::*;
(
    input  logic                                clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                in_valid,
    input  logic           [MSA_REF_CODE_W-1:0] code,
    input  msa_ref_table_t                      pwl_table,
    input  logic           [     MSA_SEG_W-1:0] nseg,
    output logic                                out_valid,
    output logic           [ MSA_REF_LIN_W-1:0] value
);

  localparam int unsigned LATENCY = 5;

  localparam int unsigned SEG_INDEX_W = $clog2(MSA_PWL_SEGS);
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SHIFTED_W = MSA_REF_CODE_W + (1 << SHIFT_W) - 1;
  localparam int unsigned LOW_W = MSA_REF_LIN_W / 2;
  localparam int unsigned HIGH_W = MSA_REF_LIN_W - LOW_W;

  typedef logic [MSA_REF_CODE_W-1:0] code_t;
  typedef logic [MSA_REF_LIN_W-1:0] value_t;

  logic [LATENCY-1:0] valid_q;

  // segment compare
  logic [MSA_PWL_SEGS-1:0] segment_hit;

  always_comb begin
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      segment_hit[index] = (index == 0 || index < nseg) && pwl_table[index].start_code <= code;
    end
  end

  logic [MSA_PWL_SEGS-1:0] s1_hit;
  code_t s1_code;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_hit  <= segment_hit;
      s1_code <= code;
    end
  end

  // last hit and its fields
  logic [SEG_INDEX_W-1:0] s1_segment;
  msa_ref_seg_t s1_entry;

  always_comb begin
    s1_segment = '0;
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      if (s1_hit[index]) s1_segment = SEG_INDEX_W'(index);
    end
  end

  assign s1_entry = pwl_table[s1_segment];

  // Below the first segment the code itself stands in for the start code, so that the offset
  // comes out zero without a select after the subtract.
  code_t s2_code;
  code_t s2_start_code;
  value_t s2_start_value;
  logic [SHIFT_W-1:0] s2_shift;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_code        <= s1_code;
      s2_start_code  <= |s1_hit ? s1_entry.start_code : s1_code;
      s2_start_value <= s1_entry.start_value;
      s2_shift       <= s1_entry.shift;
    end
  end

  // offset into the segment, shifted
  code_t s2_offset;
  logic [SHIFTED_W-1:0] s2_shifted;

  assign s2_offset  = s2_code - s2_start_code;
  assign s2_shifted = SHIFTED_W'(s2_offset) << s2_shift;

  value_t s3_shifted;
  logic   s3_shifted_over;
  value_t s3_start_value;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s3_shifted      <= s2_shifted[MSA_REF_LIN_W-1:0];
      s3_shifted_over <= |s2_shifted[SHIFTED_W-1:MSA_REF_LIN_W];
      s3_start_value  <= s2_start_value;
    end
  end

  // lower half of the sum, carry registered
  logic [LOW_W:0] s4_low;
  logic [HIGH_W-1:0] s4_start_high;
  logic [HIGH_W-1:0] s4_shifted_high;
  logic s4_shifted_over;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s4_low          <= {1'b0, s3_start_value[LOW_W-1:0]} + {1'b0, s3_shifted[LOW_W-1:0]};
      s4_start_high   <= s3_start_value[MSA_REF_LIN_W-1:LOW_W];
      s4_shifted_high <= s3_shifted[MSA_REF_LIN_W-1:LOW_W];
      s4_shifted_over <= s3_shifted_over;
    end
  end

  // upper half and saturation
  logic [HIGH_W:0] s4_high;

  assign s4_high = {1'b0, s4_start_high} + {1'b0, s4_shifted_high} + (HIGH_W + 1)'(s4_low[LOW_W]);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      value <= (s4_shifted_over || s4_high[HIGH_W]) ? '1 : {s4_high[HIGH_W-1:0], s4_low[LOW_W-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];

`ifndef SYNTHESIS
  // assertions
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_tnr_ref_dec: valid pipe unknown");

  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(code))
  else $error("msa_tnr_ref_dec: unknown code with in_valid");

  a_value_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(value))
  else $error("msa_tnr_ref_dec: unknown value with out_valid");
`endif

endmodule
