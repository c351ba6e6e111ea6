module msa_log2q4 #(
    parameter  int unsigned WIDTH      = 33,
    localparam int unsigned POSITION_W = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int unsigned LOG_W      = POSITION_W + 4
) (
    input  logic             clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             in_valid,
    input  logic [WIDTH-1:0] value,
    output logic             out_valid,
    output logic [LOG_W-1:0] log
);

  localparam int unsigned LATENCY = 2;

  localparam int unsigned MANTISSA_W = 4;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUP_POSITION_W = 3;
  localparam int unsigned GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PADDED_W = GROUPS * GROUP_W;

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [GROUP_POSITION_W-1:0] group_position_t;

  function automatic group_position_t leading_one_in_group(input logic [GROUP_W-1:0] bits);
    group_position_t found;
    found = '0;
    for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
      if (bits[bit_index]) found = group_position_t'(bit_index);
    end
    return found;
  endfunction

  logic            [   LATENCY-1:0] valid_q;

  // stage 1: leading-one position, one group of eight bits at a time
  logic            [  PADDED_W-1:0] padded;
  logic            [    GROUPS-1:0] group_any;
  group_position_t [    GROUPS-1:0] group_position;
  position_t                        position;
  position_t                        s1_position;
  logic            [     WIDTH-1:0] s1_value;

  // stage 2: the four bits below the leading one
  logic            [MANTISSA_W-1:0] mantissa;

  // valid pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // stage 1
  always_comb begin
    padded = '0;
    padded[WIDTH-1:0] = value;
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |padded[group*GROUP_W+:GROUP_W];
      group_position[group] = leading_one_in_group(padded[group*GROUP_W+:GROUP_W]);
    end
  end

  always_comb begin
    position = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_any[group]) begin
        position = position_t'(group * GROUP_W) | position_t'(group_position[group]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_position <= position;
      s1_value <= value;
    end
  end

  // stage 2
  assign mantissa = MANTISSA_W'({s1_value, MANTISSA_W'(0)} >> s1_position);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      log <= {s1_position, mantissa};
    end
  end

`ifndef SYNTHESIS
  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_q))
  else $error("msa_log2q4: valid pipe unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[0] |-> ((s1_value == '0) ? (s1_position == '0) : ((s1_value >> s1_position) == 1)))
  else $error("msa_log2q4: position is not the leading one");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(log))
  else $error("msa_log2q4: unknown result with out_valid");

`endif

endmodule
