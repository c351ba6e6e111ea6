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

  // segment search
  logic [MSA_PWL_SEGS-1:0] segment_used;
  logic [MSA_PWL_SEGS-1:0] segment_hit;
  logic [SEG_INDEX_W-1:0] segment;
  logic segment_found;
  msa_dec_seg_t segment_entry;

  always_comb begin
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      segment_used[index] = index == 0 || index < nseg;
      segment_hit[index]  = segment_used[index] && pwl_table[index].start_code <= code;
    end
  end

  always_comb begin
    segment = '0;
    segment_found = 1'b0;
    for (int unsigned index = 0; index < MSA_PWL_SEGS; index++) begin
      if (segment_hit[index]) begin
        segment = SEG_INDEX_W'(index);
        segment_found = 1'b1;
      end
    end
  end

  assign segment_entry = pwl_table[segment];

  // segment fields
  msa_code_t s1_code;
  msa_code_t s1_start_code;
  msa_lin_t s1_start_value;
  logic [SHIFT_W-1:0] s1_shift;
  logic s1_found;
  logic [1:0] s1_channel;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_code        <= code;
      s1_start_code  <= segment_entry.start_code;
      s1_start_value <= segment_entry.start_value;
      s1_shift       <= segment_entry.shift;
      s1_found       <= segment_found;
      s1_channel     <= channel;
    end
  end

  // shift and add with saturation
  msa_code_t s1_diff;
  logic [SHIFTED_W-1:0] s1_shifted;
  logic [MSA_LIN_W:0] s1_sum;
  logic s1_overflow;
  msa_lin_t s1_value;

  assign s1_diff = s1_found ? s1_code - s1_start_code : '0;
  assign s1_shifted = SHIFTED_W'(s1_diff) << s1_shift;
  assign s1_sum = {1'b0, s1_start_value} + {1'b0, s1_shifted[MSA_LIN_W-1:0]};
  assign s1_overflow = s1_sum[MSA_LIN_W] || (|s1_shifted[SHIFTED_W-1:MSA_LIN_W]);
  assign s1_value = s1_overflow ? '1 : s1_sum[MSA_LIN_W-1:0];

  msa_lin_t s2_value;
  logic [1:0] s2_channel;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      s2_value   <= s1_value;
      s2_channel <= s1_channel;
    end
  end

  // black level
  msa_lin_t s2_black;
  msa_lin_t s3_lin;

  assign s2_black = black_level[s2_channel];

  always_ff @(posedge clk) begin
    if (valid_q[1]) s3_lin <= s2_value > s2_black ? s2_value - s2_black : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];
  assign lin = s3_lin;

`ifndef SYNTHESIS
  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(code));

  a_lin_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(lin));
`endif

endmodule
