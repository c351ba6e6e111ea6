module msa_core
  import msa_pkg::*;
#(
    parameter type                apb_req_t = msa_apb_req_t,
    parameter type                apb_rsp_t = msa_apb_rsp_t,
    parameter logic        [31:0] ID_VALUE  = MSA_ID_FRONT,
    parameter int unsigned        CREDITS   = 64
) (
    input logic clk,
    // lint_off: the assertions read the core reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic core_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic core_rst_early_n,
    input logic apb_rst_n,
    input logic apb_rst_early_n,
    input logic qch_rst_n,

    input  logic [MSA_IN_DATA_W-1:0] s_axis_tdata,
    input  logic [MSA_IN_USER_W-1:0] s_axis_tuser,
    input  logic                     s_axis_tlast,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,
    output logic irq,

    output msa_cfg_t     cfg_pipe,
    output msa_unit_en_t run_en,
    output logic         pipe_start,
    output logic         ref_key_same,
    output logic         commit_disabled,
    output logic         frame_bad_event,
    output logic         out_valid,
    output msa_merged_t  out,
    input  logic         out_busy,
    output logic         out_clk,
    input  logic         credit_return,
    input  logic         frame_done,

    // back end
    output logic        head_bad,
    output logic        head_end,
    output logic        head_take,
    output logic        head_take_filter,
    input  logic        back_filter,
    input  logic        back_ref_ready,
    input  logic        back_wr_ready,
    input  logic        back_drained,
    input  msa_events_t back_events,
    input  logic        back_ref_valid,
    input  logic        back_ref_buffer,
    input  logic        back_busy
);

  // control
  msa_cfg_t                               cfg_pending;
  msa_cfg_t                               cfg_frame;
  // lint_off: kept whole for the power checks, the filter and DMA gates sit in the front top
  /* verilator lint_off UNUSEDSIGNAL */
  msa_unit_en_t                           gate_en;
  /* verilator lint_on UNUSEDSIGNAL */
  msa_events_t                            events;
  msa_core_status_t                       status;
  msa_core_status_t                       stagger_status;
  msa_inject_t                            inject;
  msa_stats_req_t                         stats_req;
  msa_stats_rsp_t                         stats_rsp;
  logic                                   stopped;
  logic                                   commit;
  logic                                   pipe_load;
  logic                                   quiescent;

  // unit clocks
  logic                                   rx_clk;
  logic                                   stagger_clk;
  logic                                   lbuf_clk;
  logic                                   stats_clk;
  logic                                   stats_busy;
  logic                                   stats_window_busy;
  logic                                   head_active_q;
  logic                                   pipe_start_q;

  // rx to stagger
  logic                                   sof_pending;
  logic                                   frame_start;
  logic                                   frame_enable;
  logic                                   frame_linear;
  logic                                   frame_triple;
  logic                                   frame_split;
  logic             [                3:0] frame_stagger_vs;
  msa_col_idx_t                           frame_width;
  msa_row_idx_t                           frame_height;
  logic             [                5:0] frame_stagger;
  logic             [               19:0] frame_gap_max;
  logic                                   line_start;
  msa_exposure_e                          line_exposure;
  logic                                   line_end;
  logic                                   line_abort;
  logic                                   line_fault;
  logic                                   word_valid;
  logic             [MSA_WORD_DATA_W-1:0] word_data;
  msa_events_t                            rx_events;
  logic                                   rx_busy;
  logic                                   stagger_wake;

  // head
  logic                                   issue_valid;
  msa_issue_t                             issue;
  logic                                   sleep;
  msa_events_t                            stagger_events;
  logic                                   stagger_busy;
  logic                                   stagger_ack_single;
  logic                                   stagger_ack_double;

  // line buffers
  logic                                   win_valid;
  msa_window_t                            win;
  msa_events_t                            lbuf_events;
  logic                                   lbuf_busy_long;
  logic                                   lbuf_busy_short;
  logic                                   lbuf_busy_vshort;
  logic                                   lbuf_ack_single;
  logic                                   lbuf_ack_double;
  logic                                   lbuf_ack_vs_single;
  logic                                   lbuf_ack_vs_double;

  // merge
  logic                                   sat_valid;
  msa_sat_t                               sat;
  logic                                   merge_busy;

  msa_ctrl #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .ID_VALUE (ID_VALUE)
  ) u_ctrl (
      .clk             (clk),
      .apb_rst_n       (apb_rst_n),
      .apb_rst_early_n (apb_rst_early_n),
      .core_rst_n      (core_rst_n),
      .core_rst_early_n(core_rst_early_n),
      .qch_rst_n       (qch_rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .cfg_pending     (cfg_pending),
      .cfg_frame       (cfg_frame),
      .cfg_pipe        (cfg_pipe),
      .commit          (commit),
      .pipe_load       (pipe_load),
      .ref_key_same    (ref_key_same),
      .commit_disabled (commit_disabled),
      .events          (events),
      .status          (status),
      .inject          (inject),
      .inject_ack      ({stagger_ack_single, stagger_ack_double, lbuf_ack_single, lbuf_ack_double,
                         lbuf_ack_vs_single, lbuf_ack_vs_double}),
      .run_en          (run_en),
      .stopped         (stopped),
      .qreqn           (qreqn),
      .qacceptn        (qacceptn),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .s_axis_tvalid   (s_axis_tvalid),
      .quiescent       (quiescent),
      .stats_req       (stats_req),
      .stats_rsp       (stats_rsp),
      .irq             (irq)
  );

  // clock gates
  always_comb begin
    gate_en           = '0;
    // the input watch stays clocked while stopped, so that a lost beat is seen
    gate_en.rx        = (run_en.rx | stopped) & (s_axis_tvalid | rx_busy);
    gate_en.stagger   = run_en.stagger & (stagger_wake | stagger_busy | credit_return | frame_done);
    gate_en.lbuf_long = run_en.lbuf_long & (issue_valid | lbuf_busy_long);
    // the short and very-short planes, the merge and stage 2 have their own gates inside units
    gate_en.out       = run_en.out & (out_valid | out_busy);
    // a dropped window read retires on clocks of its own, also once the run enable has fallen
    gate_en.stats     = (run_en.stats & (sat_valid | stats_busy | frame_done)) | stats_window_busy;
  end

  msa_clk_gate u_rx_gate (
      .clk    (clk),
      .en     (gate_en.rx),
      .test_en(1'b0),
      .gclk   (rx_clk)
  );

  msa_clk_gate u_stagger_gate (
      .clk    (clk),
      .en     (gate_en.stagger),
      .test_en(1'b0),
      .gclk   (stagger_clk)
  );

  msa_clk_gate u_lbuf_gate (
      .clk    (clk),
      .en     (gate_en.lbuf_long),
      .test_en(1'b0),
      .gclk   (lbuf_clk)
  );

  msa_clk_gate u_stats_gate (
      .clk    (clk),
      .en     (gate_en.stats),
      .test_en(1'b0),
      .gclk   (stats_clk)
  );

  msa_clk_gate u_out_gate (
      .clk    (clk),
      .en     (gate_en.out),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  // intake
  msa_rx u_rx (
      .clk          (rx_clk),
      .rst_n        (core_rst_n),
      .cfg_frame    (cfg_frame),
      .cfg_pending  (cfg_pending),
      .stopped      (stopped),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .commit       (commit),
      .sof_pending  (sof_pending),
      .frame_start  (frame_start),
      .frame_enable (frame_enable),
      .frame_linear (frame_linear),
      .frame_triple (frame_triple),
      .frame_split  (frame_split),
      .frame_width  (frame_width),
      .frame_height (frame_height),
      .frame_stagger(frame_stagger),
      .frame_stagger_vs(frame_stagger_vs),
      .frame_gap_max(frame_gap_max),
      .line_start   (line_start),
      .line_exposure(line_exposure),
      .line_end     (line_end),
      .line_abort   (line_abort),
      .line_fault   (line_fault),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .events       (rx_events),
      .stagger_wake (stagger_wake),
      .busy         (rx_busy)
  );

  // stagger buffer and head
  msa_stagger #(
      .CREDITS(CREDITS)
  ) u_stagger (
      .clk              (stagger_clk),
      .rst_n            (core_rst_n),
      .cfg_frame        (cfg_frame),
      .sof_pending      (sof_pending),
      .frame_start      (frame_start),
      .frame_enable     (frame_enable),
      .frame_linear     (frame_linear),
      .frame_triple     (frame_triple),
      .frame_split      (frame_split),
      .frame_width      (frame_width),
      .frame_height     (frame_height),
      .frame_stagger    (frame_stagger),
      .frame_stagger_vs (frame_stagger_vs),
      .frame_gap_max    (frame_gap_max),
      .line_start       (line_start),
      .line_exposure    (line_exposure),
      .line_end         (line_end),
      .line_abort       (line_abort),
      .line_fault       (line_fault),
      .word_valid       (word_valid),
      .word_data        (word_data),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .credit_return    (credit_return),
      .frame_done       (frame_done),
      .pipe_load        (pipe_load),
      .back_filter      (back_filter),
      .back_ref_ready   (back_ref_ready),
      .back_wr_ready    (back_wr_ready),
      .back_drained     (back_drained),
      .head_bad         (head_bad),
      .head_take        (head_take),
      .head_take_filter (head_take_filter),
      .inject           (inject),
      .inject_ack_single(stagger_ack_single),
      .inject_ack_double(stagger_ack_double),
      .events           (stagger_events),
      .status           (stagger_status),
      .sleep            (sleep),
      .busy             (stagger_busy)
  );

  // line buffers and windows
  msa_lbuf u_lbuf (
      .clk              (lbuf_clk),
      .rst_n            (core_rst_n),
      .cfg_pipe         (cfg_pipe),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .sleep            (sleep),
      .win_valid        (win_valid),
      .win              (win),
      .inject           (inject),
      .inject_ack_single(lbuf_ack_single),
      .inject_ack_double(lbuf_ack_double),
      .inject_ack_vs_single(lbuf_ack_vs_single),
      .inject_ack_vs_double(lbuf_ack_vs_double),
      .events           (lbuf_events),
      .busy_long        (lbuf_busy_long),
      .busy_short       (lbuf_busy_short),
      .busy_vshort      (lbuf_busy_vshort)
  );

  // merge, with its own clock gates
  msa_merge u_merge (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .cfg_pipe (cfg_pipe),
      .run_en   (run_en),
      .win_valid(win_valid),
      .win      (win),
      .sat_valid(sat_valid),
      .sat      (sat),
      .out_valid(out_valid),
      .out      (out),
      .busy     (merge_busy)
  );

  // frame boundaries
  // The head's frame ends when it goes idle, also for a bad frame that ended without frame_done.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_active_q <= 1'b0;
      pipe_start_q  <= 1'b0;
    end else begin
      head_active_q <= status.head_active;
      pipe_start_q  <= pipe_load;
    end
  end

  assign head_end   = head_active_q & ~status.head_active;
  assign pipe_start = pipe_start_q;

  // statistics
  // A bad frame in the pipeline shows as its fill pixels, which mark the running bank invalid.
  msa_stats u_stats (
      .clk        (stats_clk),
      .rst_n      (core_rst_n),
      .cfg_pipe   (cfg_pipe),
      .in_valid   (sat_valid),
      .sat        (sat),
      .short_px   (sat.short_px),
      .frame_done (frame_done),
      .frame_end  (head_end),
      .frame_bad  (sat_valid & sat.meta.fill),
      .sleep      (sleep),
      .stats_req  (stats_req),
      .stats_rsp  (stats_rsp),
      .busy       (stats_busy),
      .window_busy(stats_window_busy)
  );

  // events and status
  always_comb begin
    events            = rx_events | stagger_events | lbuf_events | back_events;
    events.frame_done = frame_done;
  end

  assign frame_bad_event = events.frame_bad;

  always_comb begin
    status            = stagger_status;
    status.ref_valid  = back_ref_valid;
    status.ref_buffer = back_ref_buffer;
  end

  // quiescence
  // The intake is included because a start of frame takes a few clocks to reach the stagger
  // buffer's input status, and a request must not be accepted in between.
  assign quiescent = status.blanking & ~status.input_active & ~rx_busy & ~stagger_busy &
      ~lbuf_busy_long & ~lbuf_busy_short & ~lbuf_busy_vshort & ~merge_busy & ~out_busy &
      ~stats_busy & ~back_busy;

`ifndef SYNTHESIS
  // assertions
  a_events_disjoint :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      ((rx_events & stagger_events) == '0) && ((rx_events & lbuf_events) == '0) &&
      ((stagger_events & lbuf_events) == '0) &&
      (((rx_events | stagger_events | lbuf_events) & back_events) == '0) &&
      !rx_events.frame_done && !stagger_events.frame_done && !lbuf_events.frame_done &&
      !back_events.frame_done)
  else $error("msa_core: two units drive one event field");

  // the intake reports lost and stray beats only while no frame is taking lines
  a_stray_outside_input :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      rx_events.frame_bad |-> !stagger_status.input_active)
  else $error("msa_core: stray beat reported while a frame takes lines");

  a_no_issue_in_blanking :
  assert property (@(posedge clk) disable iff (!core_rst_n) issue_valid |-> !status.blanking)
  else $error("msa_core: head issue during blanking");

  a_merge_enabled_with_data :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      win_valid || merge_busy |-> run_en.merge)
  else $error("msa_core: merge stopped with pixels in flight");

  a_line_buffers_run_with_data :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      issue_valid || lbuf_busy_long |-> gate_en.lbuf_long)
  else $error("msa_core: line buffer clock stopped with columns in flight");

  a_stats_runs_while_busy :
  assert property (@(posedge clk) disable iff (!core_rst_n) stats_busy |-> gate_en.stats)
  else $error("msa_core: statistics clock stopped with work or a window read held");

  msa_events_t back_other;

  always_comb begin
    back_other             = back_events;
    back_other.axi_rd_err  = 1'b0;
    back_other.axi_wr_err  = 1'b0;
    back_other.ref_fmt_err = 1'b0;
  end

  a_back_events_reference_only :
  assert property (@(posedge clk) disable iff (!core_rst_n) back_other == '0)
  else $error("msa_core: the back end drives an event other than its AXI and format errors");

  a_take_in_frame :
  assert property (@(posedge clk) disable iff (!core_rst_n) head_take |-> status.head_active)
  else $error("msa_core: pixel taken with the head idle");

  a_stagger_runs_when_busy :
  assert property (@(posedge clk) disable iff (!core_rst_n) stagger_busy |-> run_en.stagger)
  else $error("msa_core: stagger buffer clock stopped while busy");

  a_stagger_sees_enabled_start :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      frame_start && frame_enable |-> gate_en.stagger)
  else $error("msa_core: enabled start of frame reached a stopped stagger buffer");

  a_vshort_only_triple :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      issue_valid && issue.triple |-> run_en.lbuf_vshort && run_en.stage2)
  else $error("msa_core: triple column issued with the very-short units stopped");
`endif

endmodule
