module msa_ctrl_event
  import msa_pkg::*;
#(
    localparam int unsigned INC_W   = 4,
    localparam int unsigned CLAMP_W = 4
) (
    input  logic                                              clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                              capture_en,
    input  msa_events_t                                       events,
    input  logic                                              frame_start,
    input  logic        [         CLAMP_W-1:0]                clamp_count,
    input  logic                                              q_deny,
    input  logic        [  MSA_NUM_EVENTS-1:0]                event_clear,
    input  logic                                              irq_enable_load,
    input  logic        [  MSA_NUM_EVENTS-1:0]                irq_enable_value,
    input  logic        [MSA_NUM_COUNTERS-1:0]                counter_clear,
    output logic        [  MSA_NUM_EVENTS-1:0]                event_status,
    output logic        [  MSA_NUM_EVENTS-1:0]                irq_enable,
    output logic        [MSA_NUM_COUNTERS-1:0][MSA_CNT_W-1:0] counters,
    output logic                                              irq
);

  typedef logic [INC_W-1:0] increment_t;

  logic       [  MSA_NUM_EVENTS-1:0]                event_raw;
  logic       [  MSA_NUM_EVENTS-1:0]                event_set;
  logic       [  MSA_NUM_EVENTS-1:0]                event_q;
  logic       [  MSA_NUM_EVENTS-1:0]                irq_enable_q;
  logic                                             irq_q;
  increment_t [MSA_NUM_COUNTERS-1:0]                increment_raw;
  increment_t [MSA_NUM_COUNTERS-1:0]                increment;
  logic       [MSA_NUM_COUNTERS-1:0][MSA_CNT_W-1:0] counter_q;

  // event sources
  always_comb begin
    event_raw                     = '0;
    event_raw[MSA_EV_FRAME_START] = frame_start | events.frame_start;
    event_raw[MSA_EV_FRAME_DONE]  = events.frame_done;
    event_raw[MSA_EV_FRAME_BAD]   = events.frame_bad;
    event_raw[MSA_EV_TRUNC_LINE]  = events.trunc_line;
    event_raw[MSA_EV_LONG_LINE]   = events.long_line;
    event_raw[MSA_EV_SOF_ERR]     = events.sof_err;
    event_raw[MSA_EV_ORDER_ERR]   = events.order_err;
    event_raw[MSA_EV_GAP_ERR]     = events.gap_err;
    event_raw[MSA_EV_OVERFLOW]    = events.overflow;
    event_raw[MSA_EV_ECC_SEC]     = |{events.stg_sec, events.lbuf_sec};
    event_raw[MSA_EV_ECC_DED]     = |{events.stg_ded, events.lbuf_ded};
    event_raw[MSA_EV_AXI_ERR]     = events.axi_rd_err | events.axi_wr_err;
    event_raw[MSA_EV_CFG_ERR]     = |clamp_count;
    event_raw[MSA_EV_LINEAR]      = events.linear_auto;
    event_raw[MSA_EV_DUAL]        = events.dual_auto;
    event_raw[MSA_EV_REF_FMT]     = events.ref_fmt_err;
  end

  // counter increments
  always_comb begin
    increment_raw                    = '0;
    increment_raw[MSA_CNT_FRAME]     = INC_W'(events.frame_done);
    increment_raw[MSA_CNT_BAD_FRAME] = INC_W'(events.frame_bad);
    increment_raw[MSA_CNT_TRUNC]     = INC_W'(events.trunc_line);
    increment_raw[MSA_CNT_LONG]      = INC_W'(events.long_line);
    increment_raw[MSA_CNT_SOF_ERR]   = INC_W'(events.sof_err);
    increment_raw[MSA_CNT_ORDER]     = INC_W'(events.order_err);
    increment_raw[MSA_CNT_GAP]       = INC_W'(events.gap_err);
    increment_raw[MSA_CNT_OVERFLOW]  = INC_W'(events.overflow);
    increment_raw[MSA_CNT_STG_SEC]   = INC_W'(events.stg_sec);
    increment_raw[MSA_CNT_STG_DED]   = INC_W'(events.stg_ded);
    increment_raw[MSA_CNT_LBUF_SEC]  = events.lbuf_sec;
    increment_raw[MSA_CNT_LBUF_DED]  = events.lbuf_ded;
    increment_raw[MSA_CNT_AXI_RD]    = INC_W'(events.axi_rd_err);
    increment_raw[MSA_CNT_AXI_WR]    = INC_W'(events.axi_wr_err);
    increment_raw[MSA_CNT_CFG]       = clamp_count;
    increment_raw[MSA_CNT_REF_FMT]   = INC_W'(events.ref_fmt_err);
  end

  // The core's pulses are not captured from the clock before its reset until the release, because
  // they are not trustworthy while it enters reset. The Q-channel is reset only with both pins, so
  // its denial is captured through a core reset.
  always_comb begin
    event_set                = capture_en ? event_raw : '0;
    event_set[MSA_EV_Q_DENY] = q_deny;
  end

  assign increment = capture_en ? increment_raw : '0;

  // event and enable registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (|{event_set, event_clear}) begin
      event_q <= (event_q & ~event_clear) | event_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_load) begin
      irq_enable_q <= irq_enable_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(event_q & irq_enable_q);
    end
  end

  // saturating counters
  // The clear selects after the adder, so the register decode does not wait for the sum.
  for (genvar index = 0; index < MSA_NUM_COUNTERS; index++) begin : g_counter
    logic [MSA_CNT_W:0] sum;

    assign sum = {1'b0, counter_q[index]} + (MSA_CNT_W + 1)'(increment[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[index] <= '0;
      end else if (counter_clear[index]) begin
        counter_q[index] <= MSA_CNT_W'(increment[index]);
      end else if (increment[index] != '0) begin
        counter_q[index] <= sum[MSA_CNT_W] ? '1 : sum[MSA_CNT_W-1:0];
      end
    end
  end

  assign event_status = event_q;
  assign irq_enable   = irq_enable_q;
  assign counters     = counter_q;
  assign irq          = irq_q;

  // assertions
  // Antecedents also carry the sampled reset, because disable iff sees the reset after the edge
  // that releases it.
  // verilog_format: off
  // rst_n comes from a synchronizer on clk, so a reset never passes between two edges of clk
  a_event_set_wins :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n |=> (event_q & $past(event_set)) == $past(event_set));
  // rst_n comes from a synchronizer on clk, so a reset never passes between two edges of clk

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n |=> irq_q == $past(|(event_q & irq_enable_q)));

  for (genvar index = 0; index < MSA_NUM_COUNTERS; index++) begin : g_counter_check
    // rst_n comes from a synchronizer on clk, so a reset never passes between two edges of clk
    a_counter_monotone :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rst_n && !counter_clear[index] |=> counter_q[index] >= $past(counter_q[index]));
  end
  // verilog_format: on

endmodule
