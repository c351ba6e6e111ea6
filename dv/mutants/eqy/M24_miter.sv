// miter of the intake and its m24 copy (module msa_rx_gate): shared inputs, the frame set changing
// only in the clock after a commit or while reset is asserted, and every output compared
module msa_rx_m24_miter
  import msa_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input msa_cfg_t                 cfg_frame,
    input msa_cfg_t                 cfg_pending,
    input logic                     stopped,
    input logic [MSA_IN_DATA_W-1:0] s_axis_tdata,
    input logic [MSA_IN_USER_W-1:0] s_axis_tuser,
    input logic                     s_axis_tlast,
    input logic                     s_axis_tvalid
);

  logic                       gold_s_axis_tready, gate_s_axis_tready;
  logic                       gold_commit, gate_commit;
  logic                       gold_sof_pending, gate_sof_pending;
  logic                       gold_frame_start, gate_frame_start;
  logic                       gold_frame_enable, gate_frame_enable;
  logic                       gold_frame_linear, gate_frame_linear;
  msa_col_idx_t               gold_frame_width, gate_frame_width;
  msa_row_idx_t               gold_frame_height, gate_frame_height;
  logic [                5:0] gold_frame_stagger, gate_frame_stagger;
  logic [               19:0] gold_frame_gap_max, gate_frame_gap_max;
  logic                       gold_frame_triple, gate_frame_triple;
  logic [                3:0] gold_frame_stagger_vs, gate_frame_stagger_vs;
  logic                       gold_line_start, gate_line_start;
  msa_exposure_e              gold_line_exposure, gate_line_exposure;
  logic                       gold_line_end, gate_line_end;
  logic                       gold_line_abort, gate_line_abort;
  logic                       gold_line_fault, gate_line_fault;
  logic                       gold_word_valid, gate_word_valid;
  logic [MSA_WORD_DATA_W-1:0] gold_word_data, gate_word_data;
  logic                       gold_stagger_wake, gate_stagger_wake;
  msa_events_t                gold_events, gate_events;
  logic                       gold_busy, gate_busy;

  msa_rx u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_frame    (cfg_frame),
      .cfg_pending  (cfg_pending),
      .stopped      (stopped),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(gold_s_axis_tready),
      .commit       (gold_commit),
      .sof_pending  (gold_sof_pending),
      .frame_start  (gold_frame_start),
      .frame_enable (gold_frame_enable),
      .frame_linear (gold_frame_linear),
      .frame_width  (gold_frame_width),
      .frame_height (gold_frame_height),
      .frame_stagger(gold_frame_stagger),
      .frame_gap_max(gold_frame_gap_max),
      .frame_triple (gold_frame_triple),
      .frame_stagger_vs(gold_frame_stagger_vs),
      .line_start   (gold_line_start),
      .line_exposure(gold_line_exposure),
      .line_end     (gold_line_end),
      .line_abort   (gold_line_abort),
      .line_fault   (gold_line_fault),
      .word_valid   (gold_word_valid),
      .word_data    (gold_word_data),
      .stagger_wake (gold_stagger_wake),
      .events       (gold_events),
      .busy         (gold_busy)
  );

  msa_rx_gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_frame    (cfg_frame),
      .cfg_pending  (cfg_pending),
      .stopped      (stopped),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(gate_s_axis_tready),
      .commit       (gate_commit),
      .sof_pending  (gate_sof_pending),
      .frame_start  (gate_frame_start),
      .frame_enable (gate_frame_enable),
      .frame_linear (gate_frame_linear),
      .frame_width  (gate_frame_width),
      .frame_height (gate_frame_height),
      .frame_stagger(gate_frame_stagger),
      .frame_gap_max(gate_frame_gap_max),
      .frame_triple (gate_frame_triple),
      .frame_stagger_vs(gate_frame_stagger_vs),
      .line_start   (gate_line_start),
      .line_exposure(gate_line_exposure),
      .line_end     (gate_line_end),
      .line_abort   (gate_line_abort),
      .line_fault   (gate_line_fault),
      .word_valid   (gate_word_valid),
      .word_data    (gate_word_data),
      .stagger_wake (gate_stagger_wake),
      .events       (gate_events),
      .busy         (gate_busy)
  );

  // previous values
  logic     first_q = 1'b1;
  logic     commit_q;
  msa_cfg_t cfg_frame_q;

  always_ff @(posedge clk) begin
    first_q     <= 1'b0;
    commit_q    <= gold_commit;
    cfg_frame_q <= cfg_frame;
  end

  // both copies start in reset, and their registers without a reset start alike
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (u_gold.beat_data_q == u_gate.beat_data_q);
      assume (u_gold.beat_sof_q == u_gate.beat_sof_q);
      assume (u_gold.beat_exposure_q == u_gate.beat_exposure_q);
      assume (u_gold.beat_last_q == u_gate.beat_last_q);
      assume (u_gold.half_q == u_gate.half_q);
      assume (gold_frame_enable == gate_frame_enable);
      assume (gold_frame_linear == gate_frame_linear);
      assume (gold_frame_width == gate_frame_width);
      assume (gold_frame_height == gate_frame_height);
      assume (gold_frame_stagger == gate_frame_stagger);
      assume (gold_frame_gap_max == gate_frame_gap_max);
      assume (gold_frame_triple == gate_frame_triple);
      assume (gold_frame_stagger_vs == gate_frame_stagger_vs);
      assume (gold_line_exposure == gate_line_exposure);
      assume (gold_word_data == gate_word_data);
    end
  end

  // the frame set changes only in the clock after a commit, or while reset is asserted
  always_comb begin
    if (!first_q && rst_n && !commit_q) assume (cfg_frame == cfg_frame_q);
  end

  always_comb begin
    assert (gold_s_axis_tready == gate_s_axis_tready);
    assert (gold_commit == gate_commit);
    assert (gold_sof_pending == gate_sof_pending);
    assert (gold_frame_start == gate_frame_start);
    assert (gold_frame_enable == gate_frame_enable);
    assert (gold_frame_linear == gate_frame_linear);
    assert (gold_frame_width == gate_frame_width);
    assert (gold_frame_height == gate_frame_height);
    assert (gold_frame_stagger == gate_frame_stagger);
    assert (gold_frame_gap_max == gate_frame_gap_max);
    assert (gold_frame_triple == gate_frame_triple);
    assert (gold_frame_stagger_vs == gate_frame_stagger_vs);
    assert (gold_line_start == gate_line_start);
    assert (gold_line_exposure == gate_line_exposure);
    assert (gold_line_end == gate_line_end);
    assert (gold_line_abort == gate_line_abort);
    assert (gold_line_fault == gate_line_fault);
    assert (gold_word_valid == gate_word_valid);
    assert (gold_word_data == gate_word_data);
    assert (gold_stagger_wake == gate_stagger_wake);
    assert (gold_events == gate_events);
    assert (gold_busy == gate_busy);
  end

  // helpers for induction: the registers other than the last-beat index agree, a start of frame
  // follows each commit by one clock, and while a frame runs both indexes follow the frame set
  localparam int unsigned BEAT_W = MSA_COL_W - 2;

  logic [BEAT_W-1:0] penult_frame_set;

  assign penult_frame_set = BEAT_W'((cfg_frame_q.width >> 2) - MSA_COL_W'(2));

  always_comb begin
    if (!first_q) begin
      assert (u_gold.ready_q == u_gate.ready_q);
      assert (u_gold.beat_valid_q == u_gate.beat_valid_q);
      assert (u_gold.beat_data_q == u_gate.beat_data_q);
      assert (u_gold.beat_sof_q == u_gate.beat_sof_q);
      assert (u_gold.beat_exposure_q == u_gate.beat_exposure_q);
      assert (u_gold.beat_last_q == u_gate.beat_last_q);
      assert (u_gold.frame_on_q == u_gate.frame_on_q);
      assert (u_gold.outside_q == u_gate.outside_q);
      assert (u_gold.stray_seen_q == u_gate.stray_seen_q);
      assert (u_gold.discard_q == u_gate.discard_q);
      assert (u_gold.in_line_q == u_gate.in_line_q);
      assert (u_gold.beat_idx_q == u_gate.beat_idx_q);
      assert (u_gold.half_q == u_gate.half_q);
      assert (u_gold.frame_start_q == u_gate.frame_start_q);
      assert (u_gold.line_start_q == u_gate.line_start_q);
      assert (u_gold.line_end_q == u_gate.line_end_q);
      assert (u_gold.line_abort_q == u_gate.line_abort_q);
      assert (u_gold.line_fault_q == u_gate.line_fault_q);
      assert (u_gold.word_valid_q == u_gate.word_valid_q);
      assert (u_gold.trunc_q == u_gate.trunc_q);
      assert (u_gold.long_q == u_gate.long_q);
      assert (u_gold.stray_q == u_gate.stray_q);
      assert (u_gold.commit_q == u_gate.commit_q);
      if (rst_n) assert (commit_q == (u_gold.beat_valid_q && u_gold.beat_sof_q));
      if (!u_gold.outside_q) begin
        assert (u_gold.penult_idx_q == penult_frame_set);
        assert (u_gate.penult_idx_q == penult_frame_set);
      end
    end
  end

endmodule
