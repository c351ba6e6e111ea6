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
    input  logic [MSA_IN_USER_W-1:0] s_axis_tuser,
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
    input  axi_rsp_t axi_rsp_i,

    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,
    output logic irq
);

  // output fifo depth
  // The head takes a credit one clock before its issue. The merge delivers the pixel 8 line
  // buffer clocks and MSA_MERGE_LATENCY clocks after the issue, the latency of its slowest mode,
  // and the filter adds TNR_LATENCY, so the FIFO holds the clocks from credit to FIFO plus 16
  // entries and hands out as many credits. The filter refuses to elaborate when TNR_LATENCY
  // differs from its own stages.
  localparam int unsigned LBUF_LATENCY = 8;
  localparam int unsigned TNR_LATENCY = 24;
  localparam int unsigned HEAD_TO_MERGE = 1 + LBUF_LATENCY + MSA_MERGE_LATENCY;
  localparam int unsigned HEAD_TO_FIFO = HEAD_TO_MERGE + TNR_LATENCY;
  localparam int unsigned FIFO_MARGIN = 16;
  localparam int unsigned OUT_DEPTH = HEAD_TO_FIFO + FIFO_MARGIN;

  logic                              core_rst_n;
  logic                              core_rst_early_n;
  logic                              apb_rst_n;
  logic                              apb_rst_early_n;
  logic                              qch_rst_pin_n;
  logic                              qch_rst_n;

  // core
  msa_cfg_t                          cfg_pipe;
  // lint_off: the top reads only the run enables of the filter, the DMA and its codec
  /* verilator lint_off UNUSEDSIGNAL */
  msa_unit_en_t                      run_en;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              pipe_start;
  logic                              ref_key_same;
  logic                              commit_disabled;
  logic                              frame_bad_event;
  logic                              merge_valid;
  msa_merged_t                       merged;
  logic                              out_busy;
  logic                              out_clk;
  logic                              credit_return;
  logic                              frame_done;
  logic                              head_bad;
  logic                              head_end;
  logic                              head_take;
  logic                              head_take_filter;

  // back end
  logic                              tnr_pipe;
  logic                              back_filter;
  logic                              back_ref_ready;
  logic                              back_wr_ready;
  logic                              back_drained;
  msa_events_t                       back_events;
  logic                              back_ref_valid;
  logic                              back_busy;

  // temporal filter
  logic                              tnr_clk;
  logic                              tnr_en;
  logic                              tnr_in_valid;
  logic                              tnr_out_valid;
  msa_merged_t                       tnr_out;
  logic                              tnr_busy;
  logic                              ref_pop;
  logic         [MSA_REF_CODE_W-1:0] ref_code;
  logic                              wr_valid;
  logic         [MSA_REF_CODE_W-1:0] wr_code;
  logic                              wr_row_end;

  // reference dma
  logic                              refdma_clk;
  logic                              refdma_en;
  logic                              refdma_start;
  logic                              frame_filters;
  logic                              refdma_filter;
  logic                              refdma_ref_ready;
  logic                              refdma_wr_ready;
  logic                              refdma_frame_done;
  logic                              refdma_drained;
  logic                              refdma_busy;
  logic                              refdma_ref_buffer;
  logic                              rd_error;
  logic                              wr_error;
  logic                              fmt_error;

  // output stage
  logic                              push_valid;
  msa_merged_t                       push;
  logic                              stage_busy;
  logic                              stage_frame_done;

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
      .ID_VALUE (MSA_ID_FRONT),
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
      .run_en          (run_en),
      .pipe_start      (pipe_start),
      .ref_key_same    (ref_key_same),
      .commit_disabled (commit_disabled),
      .frame_bad_event (frame_bad_event),
      .out_valid       (merge_valid),
      .out             (merged),
      .out_busy        (out_busy),
      .out_clk         (out_clk),
      .credit_return   (credit_return),
      .frame_done      (frame_done),
      .head_bad        (head_bad),
      .head_end        (head_end),
      .head_take       (head_take),
      .head_take_filter(head_take_filter),
      .back_filter     (back_filter),
      .back_ref_ready  (back_ref_ready),
      .back_wr_ready   (back_wr_ready),
      .back_drained    (back_drained),
      .back_events     (back_events),
      .back_ref_valid  (back_ref_valid),
      .back_ref_buffer (refdma_ref_buffer),
      .back_busy       (back_busy)
  );

  // back end of the head
  // A frame without the filter makes no access, so the head sees a back end that is always
  // ready and never filters.
  assign tnr_pipe       = cfg_pipe.enable & cfg_pipe.tnr_en;
  assign back_filter    = tnr_pipe & refdma_filter;
  assign back_ref_ready = ~tnr_pipe | refdma_ref_ready;
  assign back_wr_ready  = ~tnr_pipe | refdma_wr_ready;
  assign back_drained   = ~tnr_pipe | refdma_drained;
  assign back_busy      = tnr_busy | refdma_busy;
  assign frame_done     = tnr_pipe ? refdma_frame_done : stage_frame_done;

  always_comb begin
    back_events             = '0;
    back_events.axi_rd_err  = rd_error;
    back_events.axi_wr_err  = wr_error;
    back_events.ref_fmt_err = fmt_error;
  end

  // temporal filter
  assign tnr_in_valid = merge_valid & tnr_pipe;
  assign tnr_en       = run_en.tnr & (tnr_in_valid | tnr_busy);

  msa_clk_gate u_tnr_gate (
      .clk    (aclk),
      .en     (tnr_en),
      .test_en(1'b0),
      .gclk   (tnr_clk)
  );

  msa_tnr #(
      .TNR_LATENCY(TNR_LATENCY)
  ) u_tnr (
      .clk       (tnr_clk),
      .rst_n     (core_rst_n),
      .cfg_pipe  (cfg_pipe),
      .in_valid  (tnr_in_valid),
      .in        (merged),
      .ref_pop   (ref_pop),
      .ref_code  (ref_code),
      .out_valid (tnr_out_valid),
      .out       (tnr_out),
      .wr_valid  (wr_valid),
      .wr_code   (wr_code),
      .wr_row_end(wr_row_end),
      .busy      (tnr_busy)
  );

  // reference dma
  assign refdma_start = pipe_start & tnr_pipe;
  assign refdma_en    = run_en.refdma & (refdma_start | refdma_busy);

  msa_clk_gate u_refdma_gate (
      .clk    (aclk),
      .en     (refdma_en),
      .test_en(1'b0),
      .gclk   (refdma_clk)
  );

  msa_refdma #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_refdma (
      .clk          (refdma_clk),
      .rst_n        (core_rst_n),
      .cfg_pipe     (cfg_pipe),
      .frame_start  (refdma_start),
      .frame_filters(frame_filters),
      .frame_bad    (head_bad),
      .frame_end    (stage_frame_done),
      .frame_done   (refdma_frame_done),
      .head_end     (head_end),
      .filter       (refdma_filter),
      .ref_ready    (refdma_ref_ready),
      .wr_ready     (refdma_wr_ready),
      .take         (head_take),
      .take_filter  (head_take_filter),
      .enc_run      (run_en.ref_enc),
      .dec_run      (run_en.ref_dec),
      .ref_pop      (ref_pop),
      .ref_code     (ref_code),
      .wr_valid     (wr_valid),
      .wr_code      (wr_code),
      .wr_row_end   (wr_row_end),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i),
      .rd_error     (rd_error),
      .wr_error     (wr_error),
      .fmt_error    (fmt_error),
      .drained      (refdma_drained),
      .busy         (refdma_busy),
      .ref_buffer   (refdma_ref_buffer)
  );

  msa_refdma_valid u_refdma_valid (
      .clk            (aclk),
      .rst_n          (core_rst_n),
      .frame_start    (pipe_start),
      .frame_tnr      (tnr_pipe),
      .key_same       (ref_key_same),
      .frame_bad      (head_bad),
      .frame_done     (frame_done),
      .frame_end      (head_end),
      .frame_bad_event(frame_bad_event),
      .commit_disabled(commit_disabled),
      .wr_error       (wr_error),
      .ref_valid      (back_ref_valid),
      .frame_filters  (frame_filters)
  );

  // output stage
  // A frame without the filter passes the merge straight to the FIFO and carries BYPASS.
  always_comb begin
    if (tnr_pipe) begin
      push_valid = tnr_out_valid;
      push       = tnr_out;
    end else begin
      push_valid                 = merge_valid;
      push                       = merged;
      push.side[MSA_SIDE_BYPASS] = 1'b1;
    end
  end

  msa_out_stage #(
      .DATA_W(MSA_FRONT_OUT_W),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk          (out_clk),
      .rst_n        (core_rst_n),
      .in_valid     (push_valid),
      .in_data      ({push.side, push.value}),
      .in_meta      (push.meta),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .credit_return(credit_return),
      .frame_done   (stage_frame_done),
      .busy         (stage_busy)
  );

  // The output clock also runs while pixels are inside the filter, so that the last of them
  // is pushed after the merge has gone quiet.
  assign out_busy = stage_busy | tnr_busy | tnr_out_valid;

`ifndef SYNTHESIS
  // assertions
  a_filter_runs_with_data :
  assert property (@(posedge aclk) disable iff (!core_rst_n) tnr_in_valid || tnr_busy |-> tnr_en)
  else $error("msa_front_top: filter clock stopped with pixels in flight");

  a_refdma_runs_when_busy :
  assert property (@(posedge aclk) disable iff (!core_rst_n) refdma_busy |-> refdma_en)
  else $error("msa_front_top: DMA clock stopped while busy");

  a_output_runs_with_data :
  assert property (@(posedge aclk) disable iff (!core_rst_n) push_valid |-> run_en.out)
  else $error("msa_front_top: pixel pushed with the output stage stopped");

  a_no_back_end_without_filter :
  assert property (@(posedge aclk) disable iff (!core_rst_n)
      !tnr_pipe |-> !tnr_out_valid && !ref_pop && !wr_valid)
  else $error("msa_front_top: filter active in a frame without TNR_EN");

  a_filtered_pixel_pops :
  assert property (@(posedge aclk) disable iff (!core_rst_n)
      tnr_in_valid |-> ref_pop == (merged.meta.filter && !merged.meta.fill))
  else $error("msa_front_top: reference pop does not follow the filter bit");

  a_no_access_without_filter :
  assert property (@(posedge aclk) disable iff (!core_rst_n)
      !tnr_pipe && !refdma_busy |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid &&
      !axi_req_o.w_valid)
  else $error("msa_front_top: AXI request in a frame without TNR_EN");
`endif

endmodule
