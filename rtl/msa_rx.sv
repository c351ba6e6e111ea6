module msa_rx
  import msa_pkg::*;
(
    input  logic                                clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  msa_cfg_t                            cfg_frame,
    input  msa_cfg_t                            cfg_pending,
    input  logic                                stopped,
    input  logic          [  MSA_IN_DATA_W-1:0] s_axis_tdata,
    input  logic          [  MSA_IN_USER_W-1:0] s_axis_tuser,
    input  logic                                s_axis_tlast,
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    output logic                                commit,
    output logic                                sof_pending,
    output logic                                frame_start,
    output logic                                frame_enable,
    output logic                                frame_linear,
    output logic                                frame_triple,
    output logic                                frame_split,
    output logic          [                3:0] frame_stagger_vs,
    output msa_col_idx_t                        frame_width,
    output msa_row_idx_t                        frame_height,
    output logic          [                5:0] frame_stagger,
    output logic          [               19:0] frame_gap_max,
    output logic                                line_start,
    output msa_exposure_e                       line_exposure,
    output logic                                line_end,
    output logic                                line_abort,
    output logic                                line_fault,
    output logic                                word_valid,
    output logic          [MSA_WORD_DATA_W-1:0] word_data,
    output logic                                stagger_wake,
    output msa_events_t                         events,
    output logic                                busy
);

  localparam int unsigned BEAT_W = MSA_COL_W - 2;

  typedef logic [BEAT_W-1:0] beat_idx_t;

  logic                              ready_q;
  logic                              accept;

  logic                              beat_valid_q;
  logic          [MSA_IN_DATA_W-1:0] beat_data_q;
  logic                              beat_sof_q;
  msa_exposure_e                     beat_exposure_q;
  logic                              beat_last_q;

  logic                              frame_on_q;
  logic                              outside_q;
  logic                              stray_seen_q;
  logic                              discard_q;
  logic                              in_line_q;
  beat_idx_t                         beat_idx_q;
  beat_idx_t                         penult_idx_q;
  logic          [MSA_IN_DATA_W-1:0] half_q;

  logic                              lost;
  logic                              in_disabled;
  logic                              lost_report;
  logic                              take_sof;
  logic                              orphan;
  logic                              stray;
  logic                              frame_on;
  logic                              beat_in_line;
  logic                              first_beat;
  beat_idx_t                         beat_idx;
  logic                              at_last;
  logic                              truncated;
  logic                              too_long;
  logic                              good_end;
  logic                              pack_word;

  // intake
  // TREADY follows the synchronized reset itself, so that a beat in the first clock after the
  // release is taken. ready_q only keeps the unit busy for that clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign s_axis_tready = rst_n & ~stopped;
  assign accept        = s_axis_tvalid & s_axis_tready;
  assign commit        = accept & s_axis_tuser[0];
  assign lost          = s_axis_tvalid & ~s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_q <= 1'b0;
    else beat_valid_q <= accept;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_data_q     <= s_axis_tdata;
      beat_sof_q      <= s_axis_tuser[0];
      beat_exposure_q <= msa_exposure_e'(s_axis_tuser[2:1]);
      beat_last_q     <= s_axis_tlast;
    end
  end

  // line tracking
  // The frame set is read here, one clock after the commit edge, so the beat that commits a
  // frame already sees its own configuration and the pending set is never needed.
  // Widths are at least two beats, so the first beat of a line is never its last and the
  // length check compares the previous index with the last but one.
  assign take_sof     = beat_valid_q & beat_sof_q;
  assign orphan       = beat_valid_q & ~beat_sof_q & outside_q;
  assign frame_on     = take_sof ? cfg_frame.enable : frame_on_q & ~outside_q;
  assign beat_in_line = beat_valid_q & frame_on & (take_sof | ~discard_q);
  assign first_beat   = take_sof | ~in_line_q;
  assign beat_idx     = first_beat ? '0 : beat_idx_q + 1'b1;
  assign at_last      = ~first_beat & (beat_idx_q == penult_idx_q);
  assign truncated    = beat_in_line & beat_last_q & ~at_last;
  assign too_long     = beat_in_line & at_last & ~beat_last_q;
  assign good_end     = beat_in_line & at_last & beat_last_q;
  assign pack_word    = beat_in_line & beat_idx[0] & ~truncated & ~too_long;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_on_q   <= 1'b0;
      discard_q    <= 1'b0;
      in_line_q    <= 1'b0;
      beat_idx_q   <= '0;
      penult_idx_q <= '0;
    end else if (beat_valid_q) begin
      frame_on_q <= frame_on;
      if (take_sof) penult_idx_q <= beat_idx_t'((cfg_frame.width >> 2) - MSA_COL_W'(2));

      if (beat_in_line) begin
        beat_idx_q <= beat_idx;
        in_line_q  <= ~(truncated | too_long | good_end);
        discard_q  <= too_long;
      end else if (take_sof) begin
        in_line_q <= 1'b0;
        discard_q <= 1'b0;
      end else if (discard_q && beat_last_q) begin
        discard_q <= 1'b0;
      end
    end
  end

  // beats outside a frame
  // After a core reset, and after a beat is lost while stopped, every beat up to the next start
  // of frame is discarded. The first lost or discarded beat of each such stretch is reported.
  // A beat of a disabled frame would be dropped anyway, so its loss is silent unless it starts a
  // new frame.
  assign in_disabled = take_sof ? ~cfg_frame.enable : ~frame_on_q & ~outside_q;
  assign lost_report = lost & ~(in_disabled & ~s_axis_tuser[0]);
  assign stray       = (lost_report | orphan) & ~stray_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outside_q    <= 1'b1;
      stray_seen_q <= 1'b0;
    end else if (lost_report) begin
      outside_q    <= 1'b1;
      stray_seen_q <= 1'b1;
    end else if (take_sof) begin
      outside_q    <= 1'b0;
      stray_seen_q <= 1'b0;
    end else if (orphan) begin
      stray_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_in_line && !beat_idx[0]) half_q <= beat_data_q;
  end

  // intake occupancy
  // A beat keeps the intake busy for two clocks after it is taken, also one that leaves no line
  // event (the middle of a line, a bad frame's remainder, beats outside a frame), because a
  // quiescence request must see it. Only a beat of a disabled frame without start of frame is
  // let go after one clock.
  logic beat_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_held_q <= 1'b0;
    else beat_held_q <= beat_valid_q & (beat_sof_q | ~in_disabled);
  end

  // outputs to the stagger buffer
  logic frame_start_q;
  logic line_start_q;
  logic line_end_q;
  logic line_abort_q;
  logic line_fault_q;
  logic word_valid_q;
  logic trunc_q;
  logic long_q;
  logic stray_q;
  logic commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q <= 1'b0;
      line_start_q  <= 1'b0;
      line_end_q    <= 1'b0;
      line_abort_q  <= 1'b0;
      line_fault_q  <= 1'b0;
      word_valid_q  <= 1'b0;
      trunc_q       <= 1'b0;
      long_q        <= 1'b0;
      stray_q       <= 1'b0;
      commit_q      <= 1'b0;
    end else begin
      frame_start_q <= take_sof;
      line_start_q  <= beat_in_line & first_beat;
      line_end_q    <= good_end;
      line_abort_q  <= truncated | too_long;
      line_fault_q  <= truncated | too_long;
      word_valid_q  <= pack_word;
      trunc_q       <= truncated;
      long_q        <= too_long;
      stray_q       <= stray;
      commit_q      <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (take_sof) begin
      frame_enable     <= cfg_frame.enable;
      frame_linear     <= cfg_frame.linear_force;
      frame_triple     <= cfg_frame.triple & ~cfg_frame.linear_force;
      frame_split      <= msa_split_frame(cfg_frame);
      frame_width      <= cfg_frame.width;
      frame_height     <= cfg_frame.height;
      frame_stagger    <= cfg_frame.stagger;
      frame_gap_max    <= cfg_frame.line_gap_max;
      frame_stagger_vs <= cfg_frame.stagger_vs;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_in_line && first_beat) line_exposure <= take_sof ? MSA_EXP_LONG : beat_exposure_q;
  end

  // word_valid qualifies the word, so the load ignores the length checks
  always_ff @(posedge clk) begin
    if (beat_in_line && beat_idx[0]) word_data <= {beat_data_q, half_q};
  end

  assign frame_start = frame_start_q;
  assign line_start  = line_start_q;
  assign line_end    = line_end_q;
  assign line_abort  = line_abort_q;
  assign line_fault  = line_fault_q;
  assign word_valid  = word_valid_q;
  assign sof_pending = take_sof | frame_start_q;

  // Lines of an exposure that the committed mode discards need the stagger buffer only for their
  // faults, or for the line-gap watchdog, which keeps its own clock running. Id-3 lines wake it,
  // because the order checker reports them.
  logic line_dropped;

  assign line_dropped = frame_linear & (line_exposure == MSA_EXP_SHORT) |
      ~frame_triple & (line_exposure == MSA_EXP_VSHORT);
  assign stagger_wake = frame_start_q | line_abort_q |
      ((line_start_q | line_end_q | word_valid_q) & ~line_dropped);

  always_comb begin
    events            = '0;
    events.trunc_line = trunc_q;
    events.long_line  = long_q;
    events.sof_err    = stray_q;
    events.frame_bad  = stray_q;
  end

  assign busy = ~ready_q | beat_valid_q | beat_held_q | frame_start_q | line_start_q | line_end_q |
      line_abort_q | word_valid_q | stray_q | commit_q;

  // the frame set is taken one clock after the commit, so the pending set is not read, and only
  // the input fields of the frame set are
  logic unused_cfg;
  assign unused_cfg = ^{cfg_pending, cfg_frame};

  // assertions
  a_sof_starts_line :
  assert property (@(posedge clk) disable iff (!rst_n) (take_sof && cfg_frame.enable) |-> beat_in_line);

  a_word_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> !line_start);

  a_end_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) line_end |-> word_valid);

  a_end_abort_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_end && line_abort));

  a_fault_aborts :
  assert property (@(posedge clk) disable iff (!rst_n) line_fault |-> line_abort);

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_orphan_not_stored :
  assert property (@(posedge clk) disable iff (!rst_n) orphan |-> !beat_in_line);

  a_stray_once :
  assert property (@(posedge clk) disable iff (!rst_n) stray_q |-> !stray);

endmodule
