module msa_front_top
  import msa_pkg::*;
#(
    parameter type apb_req_t = msa_apb_req_t,
    parameter type apb_rsp_t = msa_apb_rsp_t,
    parameter type axi_req_t = msa_axi_req_t,
    parameter type axi_rsp_t = msa_axi_rsp_t
) (
    input logic aclk,
    input logic aresetn,
    input logic presetn,

    input  logic [MSA_IN_DATA_W-1:0] s_axis_tdata,
    input  logic [              1:0] s_axis_tuser,
    input  logic                     s_axis_tlast,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,

    output logic [MSA_FRONT_OUT_W-1:0] m_axis_tdata,
    output logic                       m_axis_tuser,
    output logic                       m_axis_tlast,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output axi_req_t axi_req_o,
    // lint_off: the reference DMA is not built, so no response is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rsp_t axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,
    output logic irq
);

  // The head takes a credit one clock before its issue, and the pixel reaches the FIFO 28 clocks
  // after the issue (8 line buffer, 13 motion with sat beside it, 7 blend).
  localparam int unsigned HEAD_TO_FIFO = 29;
  localparam int unsigned FIFO_MARGIN = 16;
  localparam int unsigned OUT_DEPTH = HEAD_TO_FIFO + FIFO_MARGIN;

  logic                        core_rst_n;
  logic                        core_rst_early_n;
  logic                        apb_rst_n;
  logic                        apb_rst_early_n;

  msa_cfg_t                    cfg_pipe;
  logic                        out_valid;
  msa_merged_t                 out;
  logic                        out_busy;
  logic                        out_clk;
  logic                        credit_return;
  logic                        frame_done;
  logic        [MSA_OUT_W-1:0] out_value;
  logic        [          7:0] out_side;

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

  msa_core #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .ID_VALUE (MSA_ID_FRONT),
      .CREDITS  (OUT_DEPTH)
  ) u_core (
      .clk             (aclk),
      .core_rst_n      (core_rst_n),
      .core_rst_early_n(core_rst_early_n),
      .apb_rst_n       (apb_rst_n),
      .apb_rst_early_n (apb_rst_early_n),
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
      .back_ready      (1'b1)
  );

  // no temporal filter yet, so every pixel is bypassed
  always_comb begin
    out_value                 = out.value;
    out_side                  = out.side;
    out_side[MSA_SIDE_BYPASS] = 1'b1;
  end

  msa_out_stage #(
      .DATA_W(MSA_FRONT_OUT_W),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk          (out_clk),
      .rst_n        (core_rst_n),
      .in_valid     (out_valid),
      .in_data      ({out_side, out_value}),
      .in_meta      (out.meta),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .credit_return(credit_return),
      .frame_done   (frame_done),
      .busy         (out_busy)
  );

  // the reference DMA is not built, so the master stays idle
  assign axi_req_o = '0;

  // the encoder tables of the pipeline set serve the companion output only
  logic unused_cfg;
  assign unused_cfg = ^cfg_pipe;

endmodule
