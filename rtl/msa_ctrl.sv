module msa_ctrl
  import msa_pkg::*;
#(
    parameter type         apb_req_t = msa_apb_req_t,
    parameter type         apb_rsp_t = msa_apb_rsp_t,
    parameter logic [31:0] ID_VALUE  = MSA_ID_FRONT
) (
    input  logic                   clk,
    input  logic                   apb_rst_n,
    input  logic                   apb_rst_early_n,
    input  logic                   core_rst_n,
    input  logic                   core_rst_early_n,
    input  logic                   qch_rst_n,
    input  apb_req_t               apb_req_i,
    output apb_rsp_t               apb_rsp_o,
    output msa_cfg_t               cfg_pending,
    output msa_cfg_t               cfg_frame,
    output msa_cfg_t               cfg_pipe,
    input  logic                   commit,
    input  logic                   pipe_load,
    input  msa_events_t            events,
    input  msa_core_status_t       status,
    output msa_inject_t            inject,
    input  logic             [5:0] inject_ack,
    output msa_unit_en_t           run_en,
    output logic                   stopped,
    input  logic                   qreqn,
    output logic                   qacceptn,
    output logic                   qdeny,
    output logic                   qactive,
    input  logic                   s_axis_tvalid,
    input  logic                   quiescent,
    output msa_stats_req_t         stats_req,
    input  msa_stats_rsp_t         stats_rsp,
    output logic                   irq,
    output logic                   ref_key_same,
    output logic                   commit_disabled
);

  localparam int unsigned CLAMP_W = 4;

  // register reset values, also loaded into the frame and pipeline sets by a core reset
  function automatic msa_cfg_t reset_config();
    msa_cfg_t value;
    value             = '0;
    value.width       = MSA_COL_W'(MSA_MAX_WIDTH);
    value.height      = MSA_ROW_W'(2160);
    value.stagger     = 6'(MSA_MAX_STAGGER);
    value.ratio       = 16'h0800;
    value.clip_lo     = 16'hE000;
    value.clip_hi     = 16'hF000;
    value.clip_gain   = 16'd1;
    value.clip_shift  = 5'd4;
    value.clip2_lo    = 16'hE000;
    value.clip2_hi    = 16'hF000;
    value.clip2_gain  = 16'd1;
    value.clip2_shift = 5'd4;
    value.lean_level  = 16'h8000;
    value.k_min       = MSA_WEIGHT_W'(64);
    value.k_max       = MSA_WEIGHT_W'(256);
    value.ref_stride  = 24'h00_1E00;
    value.la_max      = 4'd8;
    value.wr_max      = 4'd8;
    value.zone_width  = MSA_COL_W'(480);
    value.zone_height = MSA_ROW_W'(270);
    value.stagger_vs  = 4'(MSA_MAX_STAGGER_VS);
    value.ratio_vs    = 16'h8000;
    value.lean_level2 = 24'h80_0000;
    value.lfm_min     = MSA_CONF_W'(16);
    value.dec_nseg    = MSA_SEG_W'(1);
    value.enc_nseg    = MSA_SEG_W'(1);
    value.ref_nseg    = MSA_SEG_W'(1);
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      value.dec[index].shift  = 4'd4;
      value.enc[index].shift  = 5'd12;
      value.refc[index].shift = 5'd12;
    end
    return value;
  endfunction

  localparam msa_cfg_t CFG_RESET = reset_config();

  msa_cfg_t               pending;
  logic                   shadow_hold;
  logic     [CLAMP_W-1:0] commit_clamps;
  logic                   q_deny_event;

  // registers, events and counters
  msa_ctrl_regs #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .ID_VALUE (ID_VALUE),
      .CFG_RESET(CFG_RESET)
  ) u_regs (
      .clk             (clk),
      .apb_rst_n       (apb_rst_n),
      .apb_rst_early_n (apb_rst_early_n),
      .core_rst_early_n(core_rst_early_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .pending         (pending),
      .shadow_hold     (shadow_hold),
      .commit          (commit),
      .commit_clamps   (commit_clamps),
      .events          (events),
      .status          (status),
      .inject          (inject),
      .inject_ack      (inject_ack),
      .stopped         (stopped),
      .q_deny          (q_deny_event),
      .stats_req       (stats_req),
      .stats_rsp       (stats_rsp),
      .irq             (irq)
  );

  assign cfg_pending = pending;

  // commit, configuration sets and run enables
  msa_ctrl_commit #(
      .ID_VALUE (ID_VALUE),
      .CFG_RESET(CFG_RESET)
  ) u_commit (
      .clk             (clk),
      .core_rst_n      (core_rst_n),
      .core_rst_early_n(core_rst_early_n),
      .apb_rst_early_n (apb_rst_early_n),
      .pending         (pending),
      .shadow_hold     (shadow_hold),
      .commit          (commit),
      .pipe_load       (pipe_load),
      .head_linear     (status.linear),
      .stopped         (stopped),
      .stats_request   (stats_req.valid),
      .cfg_frame       (cfg_frame),
      .cfg_pipe        (cfg_pipe),
      .commit_clamps   (commit_clamps),
      .ref_key_same    (ref_key_same),
      .commit_disabled (commit_disabled),
      .run_en          (run_en)
  );

  // q-channel
  msa_ctrl_qch u_qch (
      .clk         (clk),
      .rst_n       (qch_rst_n),
      .qreqn       (qreqn),
      .quiescent   (quiescent),
      .apb_busy    (apb_req_i.psel),
      .stream_valid(s_axis_tvalid),
      .stopped     (stopped),
      .qacceptn    (qacceptn),
      .qdeny       (qdeny),
      .qactive     (qactive),
      .deny_event  (q_deny_event)
  );

  // assertions
  // verilog_format: off
  a_apb_early_covers_reset :
  assert property (@(posedge clk) !apb_rst_n |-> !apb_rst_early_n);

  a_core_early_covers_reset :
  assert property (@(posedge clk) !core_rst_n |-> !core_rst_early_n);
  // verilog_format: on

endmodule
