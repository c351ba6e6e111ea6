module msa_merge
  import msa_pkg::*;
(
    input  logic         clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  msa_cfg_t     cfg_pipe,
    // lint_off: the merge reads only its own run enables
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_unit_en_t run_en,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         win_valid,
    input  msa_window_t  win,
    output logic         sat_valid,
    output msa_sat_t     sat,
    output logic         out_valid,
    output msa_merged_t  out,
    output logic         busy
);

  // stage 1: the motion detector takes 13 clocks and sat 7, so sat results wait 6 clocks for it
  localparam int unsigned SAT_LATENCY = 7;
  localparam int unsigned MOTION_LATENCY = 13;
  localparam int unsigned BLEND_LATENCY = 7;
  localparam int unsigned SAT_DELAY = MOTION_LATENCY - SAT_LATENCY;
  localparam int unsigned STAGE1_LATENCY = MOTION_LATENCY + BLEND_LATENCY;

  // stage 2 starts where stage 1 ends, so the stage-2 sat fields wait out the blend and the
  // stage-2 detector results wait for it too
  localparam int unsigned MOTION2_LATENCY = 15;
  localparam int unsigned BLEND2_LATENCY = 6;
  localparam int unsigned SAT2_DELAY = BLEND_LATENCY;
  localparam int unsigned MOTION2_DELAY = STAGE1_LATENCY - MOTION2_LATENCY;

  typedef struct packed {
    msa_out_t    vshort_norm;
    msa_weight_t short_clip_weight;
    logic        short_at_clip;
  } stage2_sat_t;

  logic                              split_frame;
  logic                              merge_en;
  logic                              motion_en;
  logic                              motion2_en;
  logic                              stage2_en;
  logic                              merge_clk;
  logic                              motion_clk;
  logic                              motion2_clk;
  logic                              stage2_clk;

  // stage 1
  logic                              sat_busy;
  logic         [     SAT_DELAY-1:0] sat_delay_valid;
  msa_sat_t                          sat_delay          [SAT_DELAY];
  logic                              motion_valid;
  msa_motion_t                       motion;
  msa_meta_t                         motion_meta;
  logic                              motion_busy;
  logic                              blend_valid;
  msa_merged_t                       blend_out;
  msa_weight_t                       blend_weight;
  logic                              blend_busy;

  // stage 2
  logic                              stage2_in;
  logic                              sat2_in;
  logic         [    SAT2_DELAY-1:0] sat2_delay_valid;
  stage2_sat_t                       sat2_delay         [SAT2_DELAY];
  msa_sat_t                          sat2;
  logic                              motion2_valid;
  msa_motion2_t                      motion2;
  msa_meta_t                         motion2_meta;
  logic                              motion2_busy;
  logic         [ MOTION2_DELAY-1:0] motion2_delay_valid;
  msa_motion2_t                      motion2_delay      [MOTION2_DELAY];
  msa_meta_t                         motion2_delay_meta [MOTION2_DELAY];
  logic                              blend2_in;
  logic                              blend2_valid;
  msa_merged_t                       blend2_out;
  logic                              blend2_busy;

  // clock gates
  // Split frames stop both detectors whole. The blend stages then take zeros in their place from
  // the pipeline set, in the clock in which the detector result would arrive.
  assign split_frame = msa_split_frame(cfg_pipe);
  assign stage2_in = win_valid & win.meta.triple;
  assign sat2_in = sat_delay_valid[SAT_DELAY-1] & sat_delay[SAT_DELAY-1].meta.triple;
  assign blend2_in = blend_valid & blend_out.meta.triple;

  assign merge_en = run_en.merge & (win_valid | sat_busy | (|sat_delay_valid) | blend_busy);
  assign motion_en = run_en.motion & ~split_frame & (win_valid | motion_busy);
  assign motion2_en = run_en.motion2 & ~split_frame & (stage2_in | motion2_busy);
  // The detector terms cover the whole of stage 2 in staggered frames. A split frame has none, so
  // the clocks that load the sat and blend inputs of stage 2 are enabled by their own terms.
  assign stage2_en = run_en.stage2 & (stage2_in | sat2_in | blend2_in | motion2_busy |
                                      (|motion2_delay_valid) | (|sat2_delay_valid) | blend2_busy);

  msa_clk_gate u_merge_gate (
      .clk    (clk),
      .en     (merge_en),
      .test_en(1'b0),
      .gclk   (merge_clk)
  );

  msa_clk_gate u_motion_gate (
      .clk    (clk),
      .en     (motion_en),
      .test_en(1'b0),
      .gclk   (motion_clk)
  );

  msa_clk_gate u_stage2_gate (
      .clk    (clk),
      .en     (stage2_en),
      .test_en(1'b0),
      .gclk   (stage2_clk)
  );

  msa_clk_gate u_stage2_motion_gate (
      .clk    (clk),
      .en     (motion2_en),
      .test_en(1'b0),
      .gclk   (motion2_clk)
  );

  // stage 1
  msa_sat u_sat (
      .clk      (merge_clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg_pipe),
      .in_valid (win_valid),
      .win      (win),
      .out_valid(sat_valid),
      .sat      (sat),
      .busy     (sat_busy)
  );

  always_ff @(posedge merge_clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_delay_valid <= '0;
    end else begin
      sat_delay_valid <= {sat_delay_valid[SAT_DELAY-2:0], sat_valid};
    end
  end

  always_ff @(posedge merge_clk) begin
    if (sat_valid) sat_delay[0] <= sat;
    for (int stage = 1; stage < SAT_DELAY; stage++) begin
      if (sat_delay_valid[stage-1]) sat_delay[stage] <= sat_delay[stage-1];
    end
  end

  // The detector is stopped in linear and split frames, and blend then ignores its stale output.
  msa_motion u_motion (
      .clk      (motion_clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg_pipe),
      .in_valid (win_valid),
      .win      (win),
      .out_valid(motion_valid),
      .motion   (motion),
      .meta     (motion_meta),
      .busy     (motion_busy)
  );

  msa_blend u_blend (
      .clk      (merge_clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg_pipe),
      .in_valid (sat_delay_valid[SAT_DELAY-1]),
      .sat      (sat_delay[SAT_DELAY-1]),
      .motion   (motion),
      .out_valid(blend_valid),
      .merged   (blend_out),
      .weight   (blend_weight),
      .busy     (blend_busy)
  );

  // stage 2, clocked only while triple pixels are in it, its detector not at all in split frames
  msa_motion2 u_motion2 (
      .clk      (motion2_clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg_pipe),
      .win      (win),
      .in_valid (stage2_in),
      .out_valid(motion2_valid),
      .motion   (motion2),
      .meta     (motion2_meta),
      .busy     (motion2_busy)
  );

  always_ff @(posedge stage2_clk or negedge rst_n) begin
    if (!rst_n) begin
      sat2_delay_valid    <= '0;
      motion2_delay_valid <= '0;
    end else begin
      sat2_delay_valid <= {sat2_delay_valid[SAT2_DELAY-2:0], sat2_in};
      motion2_delay_valid <= {motion2_delay_valid[MOTION2_DELAY-2:0], motion2_valid};
    end
  end

  always_ff @(posedge stage2_clk) begin
    if (sat2_in) begin
      sat2_delay[0].vshort_norm <= sat_delay[SAT_DELAY-1].vshort_norm;
      sat2_delay[0].short_clip_weight <= sat_delay[SAT_DELAY-1].short_clip_weight;
      sat2_delay[0].short_at_clip <= sat_delay[SAT_DELAY-1].short_at_clip;
    end
    for (int stage = 1; stage < SAT2_DELAY; stage++) begin
      if (sat2_delay_valid[stage-1]) sat2_delay[stage] <= sat2_delay[stage-1];
    end
  end

  always_ff @(posedge stage2_clk) begin
    if (motion2_valid) begin
      motion2_delay[0] <= motion2;
      motion2_delay_meta[0] <= motion2_meta;
    end
    for (int stage = 1; stage < MOTION2_DELAY; stage++) begin
      if (motion2_delay_valid[stage-1]) begin
        motion2_delay[stage] <= motion2_delay[stage-1];
        motion2_delay_meta[stage] <= motion2_delay_meta[stage-1];
      end
    end
  end

  always_comb begin
    sat2 = '0;
    sat2.vshort_norm = sat2_delay[SAT2_DELAY-1].vshort_norm;
    sat2.short_clip_weight = sat2_delay[SAT2_DELAY-1].short_clip_weight;
    sat2.short_at_clip = sat2_delay[SAT2_DELAY-1].short_at_clip;
  end

  msa_blend2 u_blend2 (
      .clk      (stage2_clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg_pipe),
      .sat      (sat2),
      .prime    (stage2_in),
      .in_valid (blend2_in),
      .stage1   (blend_out),
      .weight1  (blend_weight),
      .motion   (motion2_delay[MOTION2_DELAY-1]),
      .out_valid(blend2_valid),
      .merged   (blend2_out),
      .busy     (blend2_busy)
  );

  // output: dual and linear pixels from stage 1, triple pixels from stage 2
  assign out_valid = (blend_valid & ~blend_out.meta.triple) | blend2_valid;
  assign out = blend2_valid ? blend2_out : blend_out;

  assign busy = sat_busy | (|sat_delay_valid) | motion_busy | blend_busy | motion2_busy |
      (|motion2_delay_valid) | (|sat2_delay_valid) | blend2_busy;

`ifndef SYNTHESIS
  // assertions
  initial begin
    if (STAGE1_LATENCY + BLEND2_LATENCY != MSA_MERGE_LATENCY) begin
      $error("msa_merge: MSA_MERGE_LATENCY %0d differs from the stages (%0d)", MSA_MERGE_LATENCY,
             STAGE1_LATENCY + BLEND2_LATENCY);
    end
  end

  a_merge_runs_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid || sat_busy || (|sat_delay_valid) || blend_busy |-> merge_en)
  else $error("msa_merge: merge clock stopped with pixels in flight");

  a_stage2_runs_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage2_in || sat2_in || blend2_in || motion2_busy || (|motion2_delay_valid) ||
      (|sat2_delay_valid) || blend2_busy |-> stage2_en)
  else $error("msa_merge: stage-2 clock stopped with triple pixels in flight");

  a_motion_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sat_delay_valid[SAT_DELAY-1] && !sat_delay[SAT_DELAY-1].meta.linear && !split_frame |->
      motion_valid && motion_meta == sat_delay[SAT_DELAY-1].meta)
  else $error("msa_merge: motion result not aligned with the sat result");

  a_motion_only_with_sat :
  assert property (@(posedge clk) disable iff (!rst_n)
      motion_valid |-> sat_delay_valid[SAT_DELAY-1])
  else $error("msa_merge: motion result without a sat result");

  a_stage2_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      blend2_in == sat2_delay_valid[SAT2_DELAY-1] &&
      (split_frame ? !motion2_delay_valid[MOTION2_DELAY-1] :
                     blend2_in == motion2_delay_valid[MOTION2_DELAY-1]) &&
      (blend2_in && !split_frame -> motion2_delay_meta[MOTION2_DELAY-1] == blend_out.meta))
  else $error("msa_merge: stage-2 inputs not aligned with the stage-1 result");

  // frames never overlap in the merge, so the two latencies cannot collide
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(blend2_valid && blend_valid && !blend_out.meta.triple))
  else $error("msa_merge: a stage-1 pixel and a stage-2 pixel leave in the same clock");

  a_stage2_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) stage2_in |-> run_en.stage2)
  else $error("msa_merge: triple pixel with stage 2 stopped");

  a_motion2_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) stage2_in && !split_frame |-> run_en.motion2)
  else $error("msa_merge: staggered triple pixel with the stage-2 detector stopped");

  a_split_detectors_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_frame |-> !motion_en && !motion2_en && !motion_valid && !motion2_valid)
  else $error("msa_merge: a motion detector runs in a split frame");

  a_split_no_motion :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && split_frame |-> !out.side[MSA_SIDE_MOTION])
  else $error("msa_merge: MOTION set in a split frame");
`endif

endmodule
