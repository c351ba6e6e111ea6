module msa_companion_top
  import msa_pkg::*;
#(
    parameter type apb_req_t = msa_apb_req_t,
    parameter type apb_rsp_t = msa_apb_rsp_t
) (
    input logic aclk,
    input logic aresetn,
    input logic presetn,

    input  logic [MSA_IN_DATA_W-1:0] s_axis_tdata,
    input  logic [MSA_IN_USER_W-1:0] s_axis_tuser,
    input  logic                     s_axis_tlast,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,

    output logic [MSA_COMP_OUT_W-1:0] m_axis_tdata,
    output logic                      m_axis_tuser,
    output logic                      m_axis_tlast,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,
    output logic irq
);

  // The head takes a credit one clock before its issue, and the pixel reaches the FIFO after 8
  // line buffer clocks, the merge latency of the slowest mode and the encoder.
  localparam int unsigned LBUF_LATENCY = 8;
  localparam int unsigned ENC_LATENCY = 5;
  localparam int unsigned HEAD_TO_FIFO = 1 + LBUF_LATENCY + MSA_MERGE_LATENCY + ENC_LATENCY;
  localparam int unsigned FIFO_MARGIN = 16;
  localparam int unsigned OUT_DEPTH = HEAD_TO_FIFO + FIFO_MARGIN;
  localparam int unsigned FLAGS_W = 4;

  typedef struct packed {
    logic [FLAGS_W-1:0] flags;
    msa_meta_t          meta;
  } carried_t;

  logic                           core_rst_n;
  logic                           core_rst_early_n;
  logic                           apb_rst_n;
  logic                           apb_rst_early_n;
  logic                           qch_rst_pin_n;
  logic                           qch_rst_n;

  // lint_off: only the encoder table of the pipeline set is read here
  /* verilator lint_off UNUSEDSIGNAL */
  msa_cfg_t                       cfg_pipe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           out_valid;
  msa_merged_t                    out;
  logic                           out_busy;
  logic                           stage_busy;
  logic                           out_clk;
  logic                           credit_return;
  logic                           frame_done;

  // back end, absent in this variant
  msa_unit_en_t                   run_en;
  logic                           pipe_start;
  logic                           ref_key_same;
  logic                           commit_disabled;
  logic                           frame_bad_event;
  logic                           head_bad;
  logic                           head_end;
  logic                           head_take;
  logic                           head_take_filter;
  logic                           unused_back;

  logic                           code_valid;
  msa_code_t                      code;
  logic         [ENC_LATENCY-1:0] carried_valid;
  carried_t                       carried          [ENC_LATENCY];
  carried_t                       carried_out;
  msa_code_t                      out_code;

  // resets
  msa_reset_sync u_core_reset (
      .clk        (aclk),
      .rst_pin_n  (aresetn),
      .rst_n      (core_rst_n),
      .rst_early_n(core_rst_early_n)
  );

  msa_reset_sync u_apb_reset (
      .clk        (aclk),
      .rst_pin_n  (presetn),
      .rst_n      (apb_rst_n),
      .rst_early_n(apb_rst_early_n)
  );

  // The Q-channel is reset only while both pins are low, so that a reset of one domain leaves a
  // stopped block stopped until qreqn rises.
  assign qch_rst_pin_n = aresetn | presetn;

  msa_reset_sync u_qch_reset (
      .clk        (aclk),
      .rst_pin_n  (qch_rst_pin_n),
      .rst_n      (qch_rst_n),
      // lint_off: no transfer crosses into the q-channel's reset domain
      /* verilator lint_off PINCONNECTEMPTY */
      .rst_early_n()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  msa_core #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .ID_VALUE (MSA_ID_COMPANION),
      .CREDITS  (OUT_DEPTH)
  ) u_core (
      .clk             (aclk),
      .core_rst_n      (core_rst_n),
      .core_rst_early_n(core_rst_early_n),
      .apb_rst_n       (apb_rst_n),
      .apb_rst_early_n (apb_rst_early_n),
      .qch_rst_n       (qch_rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .qreqn           (qreqn),
      .qacceptn        (qacceptn),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .irq             (irq),
      .cfg_pipe        (cfg_pipe),
      .out_valid       (out_valid),
      .out             (out),
      .out_busy        (out_busy),
      .out_clk         (out_clk),
      .credit_return   (credit_return),
      .frame_done      (frame_done),
      .run_en          (run_en),
      .pipe_start      (pipe_start),
      .ref_key_same    (ref_key_same),
      .commit_disabled (commit_disabled),
      .frame_bad_event (frame_bad_event),
      .head_bad        (head_bad),
      .head_end        (head_end),
      .head_take       (head_take),
      .head_take_filter(head_take_filter),
      .back_filter     (1'b0),
      .back_ref_ready  (1'b1),
      .back_wr_ready   (1'b1),
      .back_drained    (1'b1),
      .back_events     ('0),
      .back_ref_valid  (1'b0),
      .back_ref_buffer (1'b0),
      .back_busy       (1'b0)
  );

  // pwl encode
  msa_pwl_enc #(
      .CODE_W (MSA_CODE_W),
      .VALUE_W(MSA_OUT_W),
      .table_t(msa_enc_table_t)
  ) u_enc (
      .clk      (out_clk),
      .rst_n    (core_rst_n),
      .in_valid (out_valid),
      .value    (out.value),
      .pwl_table(cfg_pipe.enc),
      .nseg     (cfg_pipe.enc_nseg),
      .out_valid(code_valid),
      .code     (code)
  );

  // flags and position beside the encoder
  always_ff @(posedge out_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      carried_valid <= '0;
    end else begin
      carried_valid <= {carried_valid[ENC_LATENCY-2:0], out_valid};
    end
  end

  always_ff @(posedge out_clk) begin
    if (out_valid) begin
      carried[0].flags <= out.side[7:8-FLAGS_W];
      carried[0].meta  <= out.meta;
    end
    for (int stage = 1; stage < ENC_LATENCY; stage++) begin
      if (carried_valid[stage-1]) carried[stage] <= carried[stage-1];
    end
  end

  assign carried_out = carried[ENC_LATENCY-1];
  assign out_code = carried_out.meta.fill ? '0 : code;

  msa_out_stage #(
      .DATA_W(MSA_COMP_OUT_W),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk          (out_clk),
      .rst_n        (core_rst_n),
      .in_valid     (code_valid),
      .in_data      ({carried_out.flags, out_code}),
      .in_meta      (carried_out.meta),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .credit_return(credit_return),
      .frame_done   (frame_done),
      .busy         (stage_busy)
  );

  assign out_busy = stage_busy | (|carried_valid);

  assign unused_back = ^{run_en, pipe_start, ref_key_same, commit_disabled, frame_bad_event, head_bad,
                         head_end, head_take, head_take_filter};

`ifndef SYNTHESIS
  // assertions
  a_encoder_aligned :
  assert property (@(posedge out_clk) disable iff (!core_rst_n) code_valid == carried_valid[ENC_LATENCY-1])
  else $error("msa_companion_top: encoder latency differs from the carried flags");
`endif

endmodule
