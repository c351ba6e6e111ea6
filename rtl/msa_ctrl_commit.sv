module msa_ctrl_commit
  import msa_pkg::*;
#(
    parameter  logic        [31:0] ID_VALUE  = MSA_ID_FRONT,
    parameter  msa_cfg_t           CFG_RESET,
    localparam int unsigned        CLAMP_W   = 4
) (
    input  logic                       clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       core_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       core_rst_early_n,
    input  logic                       apb_rst_early_n,
    input  msa_cfg_t                   pending,
    input  logic                       shadow_hold,
    input  logic                       commit,
    input  logic                       pipe_load,
    input  logic                       head_linear,
    input  logic                       stopped,
    input  logic                       stats_request,
    output msa_cfg_t                   cfg_frame,
    output msa_cfg_t                   cfg_pipe,
    output logic         [CLAMP_W-1:0] commit_clamps,
    output logic                       ref_key_same,
    output logic                       commit_disabled,
    output msa_unit_en_t               run_en
);

  // frame limits applied at commit
  localparam logic [15:0] RATIO_MIN = 16'h0080;
  localparam logic [15:0] RATIO_MAX = 16'h8000;
  localparam logic [MSA_COL_W-1:0] WIDTH_MIN = MSA_COL_W'(MSA_MIN_WIDTH);
  localparam logic [MSA_COL_W-1:0] WIDTH_MAX = MSA_COL_W'(MSA_MAX_WIDTH);
  localparam logic [MSA_ROW_W-1:0] HEIGHT_MIN = MSA_ROW_W'(MSA_MIN_HEIGHT);
  localparam logic [MSA_ROW_W-1:0] HEIGHT_MAX = MSA_ROW_W'(MSA_MAX_HEIGHT);
  localparam logic [5:0] STAGGER_MIN = 6'd1;
  localparam logic [5:0] STAGGER_MAX = 6'(MSA_MAX_STAGGER);
  localparam logic [3:0] STAGGER_VS_MIN = 4'd1;
  localparam logic [3:0] STAGGER_VS_MAX = 4'(MSA_MAX_STAGGER_VS);
  localparam logic [MSA_ROW_W-1:0] DELAY_MAX = MSA_ROW_W'(MSA_MAX_DELAY);
  localparam int unsigned WIDTH_ALIGN_W = 3;
  localparam logic signed [MSA_MC_DX_W-1:0] DX_MIN = MSA_MC_DX_W'(-MSA_MC_DX_MAX);
  localparam logic signed [MSA_MC_DX_W-1:0] DX_MAX = MSA_MC_DX_W'(MSA_MC_DX_MAX);
  localparam logic signed [MSA_MC_DY_W-1:0] DY_MIN = MSA_MC_DY_W'(-MSA_MC_DY_MAX);
  localparam logic signed [MSA_MC_DY_W-1:0] DY_MAX = MSA_MC_DY_W'(MSA_MC_DY_MAX);

  // only the front variant filters, so the companion takes MC_VEC as written
  localparam bit FRONT = ID_VALUE == MSA_ID_FRONT;

  msa_cfg_t               frame_q;
  msa_cfg_t               pipe_q;
  msa_cfg_t               clamped;
  logic     [CLAMP_W-1:0] clamp_count;
  logic     [CLAMP_W-1:0] commit_clamps_q;
  logic                   frame_load;
  logic                   clamp_load;
  logic                   key_same;
  logic                   ref_key_same_q;
  logic                   commit_disabled_q;
  logic                   enabled_seen_q;
  logic                   linear_pipe;
  logic                   triple_pipe;
  logic                   split_pipe;
  logic                   tnr_pipe;

  // commit clamps
  always_comb begin
    logic [MSA_ROW_W-1:0] stagger_limit;
    logic [5:0] stagger_range;
    logic [MSA_ROW_W-1:0] delay_limit;
    logic [MSA_ROW_W-1:0] stagger_vs_limit;
    logic [3:0] stagger_vs_range;
    logic triple_commit;
    logic split_commit;
    logic no_triple_fit;
    logic ratio_vs_clamp;
    logic stagger_vs_clamp;
    logic mc_commit;
    logic dx_clamp;
    logic dy_clamp;

    clamped = pending;

    if (pending.ratio < RATIO_MIN) clamped.ratio = RATIO_MIN;
    else if (pending.ratio > RATIO_MAX) clamped.ratio = RATIO_MAX;

    if (pending.width < WIDTH_MIN) clamped.width = WIDTH_MIN;
    else if (pending.width > WIDTH_MAX) clamped.width = WIDTH_MAX;
    else clamped.width = {pending.width[MSA_COL_W-1:WIDTH_ALIGN_W], WIDTH_ALIGN_W'(0)};

    if (pending.height < HEIGHT_MIN) clamped.height = HEIGHT_MIN;
    else if (pending.height > HEIGHT_MAX) clamped.height = HEIGHT_MAX;

    if (pending.stagger < STAGGER_MIN) stagger_range = STAGGER_MIN;
    else if (pending.stagger > STAGGER_MAX) stagger_range = STAGGER_MAX;
    else stagger_range = pending.stagger;

    stagger_limit = clamped.height - MSA_ROW_W'(1);
    if (MSA_ROW_W'(stagger_range) > stagger_limit) clamped.stagger = stagger_limit[5:0];
    else clamped.stagger = stagger_range;

    // triple frames
    // STAGGER_VS is limited so that STAGGER + STAGGER_VS fits both 32 and the height. When no
    // value fits, the frame is committed as a dual frame and STAGGER_VS counts as clamped.
    triple_commit  = pending.triple & ~pending.linear_force;
    clamped.triple = triple_commit;

    if (pending.ratio_vs < clamped.ratio) clamped.ratio_vs = clamped.ratio;
    else if (pending.ratio_vs > RATIO_MAX) clamped.ratio_vs = RATIO_MAX;

    if (pending.stagger_vs < STAGGER_VS_MIN) stagger_vs_range = STAGGER_VS_MIN;
    else if (pending.stagger_vs > STAGGER_VS_MAX) stagger_vs_range = STAGGER_VS_MAX;
    else stagger_vs_range = pending.stagger_vs;

    delay_limit = (stagger_limit < DELAY_MAX) ? stagger_limit : DELAY_MAX;
    stagger_vs_limit = delay_limit - MSA_ROW_W'(clamped.stagger);
    no_triple_fit = stagger_vs_limit == '0;
    if (no_triple_fit) begin
      clamped.triple = 1'b0;
      clamped.stagger_vs = stagger_vs_range;
    end else if (MSA_ROW_W'(stagger_vs_range) > stagger_vs_limit) begin
      clamped.stagger_vs = stagger_vs_limit[3:0];
    end else begin
      clamped.stagger_vs = stagger_vs_range;
    end

    if (!triple_commit) begin
      clamped.ratio_vs   = pending.ratio_vs;
      clamped.stagger_vs = pending.stagger_vs;
    end

    // split frames
    // A split frame has no stagger, so STAGGER and STAGGER_VS pass through unclamped and the
    // triple order limit does not apply.
    split_commit  = msa_split_frame(pending);
    clamped.split = split_commit;
    if (split_commit) begin
      clamped.stagger    = pending.stagger;
      clamped.stagger_vs = pending.stagger_vs;
      clamped.triple     = triple_commit;
    end

    ratio_vs_clamp = triple_commit & (clamped.ratio_vs != pending.ratio_vs);
    stagger_vs_clamp = triple_commit & ~split_commit &
        (no_triple_fit | (clamped.stagger_vs != pending.stagger_vs));

    // motion vector, each field on its own
    mc_commit = FRONT & pending.mc & pending.tnr_en;
    dx_clamp = mc_commit & (($signed(pending.mc_dx) < DX_MIN) | ($signed(pending.mc_dx) > DX_MAX));
    dy_clamp = mc_commit & (($signed(pending.mc_dy) < DY_MIN) | ($signed(pending.mc_dy) > DY_MAX));
    if (dx_clamp) clamped.mc_dx = pending.mc_dx[MSA_MC_DX_W-1] ? DX_MIN : DX_MAX;
    if (dy_clamp) clamped.mc_dy = pending.mc_dy[MSA_MC_DY_W-1] ? DY_MIN : DY_MAX;

    clamp_count = CLAMP_W'(clamped.ratio != pending.ratio) +
        CLAMP_W'(clamped.width != pending.width) +
        CLAMP_W'(clamped.height != pending.height) +
        CLAMP_W'(clamped.stagger != pending.stagger) +
        CLAMP_W'(ratio_vs_clamp) + CLAMP_W'(stagger_vs_clamp) +
        CLAMP_W'(dx_clamp) + CLAMP_W'(dy_clamp);
  end

  // configuration sets
  // The commit is blocked from the clock before the register reset asserts until its release,
  // because the pending set may be caught half reset in the first of those clocks.
  assign frame_load = commit & apb_rst_early_n & ~shadow_hold;

  // CFG_ERR and its count follow the commit by one clock, which keeps the compare out of the
  // counter adder's cycle. A disabled commit clamps its set but reports nothing.
  assign clamp_load = frame_load & pending.enable;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      commit_clamps_q <= '0;
    end else if (frame_load || commit_clamps_q != '0) begin
      commit_clamps_q <= clamp_load ? clamp_count : '0;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_q <= CFG_RESET;
    end else if (frame_load) begin
      frame_q <= clamped;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pipe_q <= CFG_RESET;
    end else if (pipe_load) begin
      pipe_q <= frame_q;
    end
  end

  assign cfg_frame = frame_q;
  assign cfg_pipe = pipe_q;
  assign commit_clamps = commit_clamps_q;

  // reference key and disabled commits
  assign key_same = frame_q.width == pipe_q.width && frame_q.height == pipe_q.height &&
      frame_q.ref_base == pipe_q.ref_base && frame_q.ref_stride == pipe_q.ref_stride &&
      frame_q.ref_nseg == pipe_q.ref_nseg && frame_q.refc == pipe_q.refc &&
      frame_q.ref_comp == pipe_q.ref_comp && frame_q.ref_base_b == pipe_q.ref_base_b;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ref_key_same_q <= 1'b0;
    end else if (pipe_load) begin
      ref_key_same_q <= key_same;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      commit_disabled_q <= 1'b0;
    end else begin
      commit_disabled_q <= frame_load & ~pending.enable;
    end
  end

  assign ref_key_same    = ref_key_same_q;
  assign commit_disabled = commit_disabled_q;

  // stagger unit run flag
  // The stagger unit runs from the first enabled commit after a core reset on. A commit with
  // ENABLE 0 can replace the frame set one or two clocks after an enabled one, while that frame's
  // start is still in the intake and the pipeline set is still the disabled reset set.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      enabled_seen_q <= 1'b0;
    end else if (frame_load && pending.enable) begin
      enabled_seen_q <= 1'b1;
    end
  end

  // unit run enables
  // The reference DMA starts at the pipeline start and has drained before the head takes the next
  // frame, so it follows the pipeline set alone. The statistics unit also runs for a window read.
  assign linear_pipe = pipe_q.linear_force | head_linear;
  assign triple_pipe = pipe_q.triple & ~linear_pipe;
  assign split_pipe = pipe_q.split & ~linear_pipe;
  assign tnr_pipe = pipe_q.enable & pipe_q.tnr_en;

  always_comb begin
    run_en = '0;
    run_en.rx = core_rst_early_n & ~stopped;
    run_en.stagger = ~stopped & enabled_seen_q;
    run_en.lbuf_long = ~stopped & pipe_q.enable;
    run_en.lbuf_short = ~stopped & pipe_q.enable & ~linear_pipe;
    run_en.merge = ~stopped & pipe_q.enable;
    run_en.motion = ~stopped & pipe_q.enable & ~linear_pipe & ~split_pipe;
    run_en.motion2 = ~stopped & pipe_q.enable & triple_pipe & ~split_pipe;
    run_en.tnr = ~stopped & tnr_pipe;
    run_en.refdma = ~stopped & tnr_pipe;
    run_en.stats = ~stopped & ((pipe_q.enable & pipe_q.stats_en) | stats_request);
    run_en.out = ~stopped & pipe_q.enable;
    run_en.lbuf_vshort = ~stopped & pipe_q.enable & triple_pipe;
    run_en.stage2 = ~stopped & pipe_q.enable & triple_pipe;
    run_en.ref_enc = ~stopped & tnr_pipe & pipe_q.ref_comp;
    run_en.ref_dec = ~stopped & tnr_pipe & pipe_q.ref_comp;
  end

  // assertions
  // Antecedents also carry the sampled reset, because disable iff sees the reset after the edge
  // that releases it.
  // verilog_format: off
  a_no_commit_in_reset :
  assert property (@(posedge clk) !apb_rst_early_n |-> !frame_load);

  // aresetn is synchronized to the ungated clk, so no reset slips between two edges
  a_commit_clamped :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      core_rst_n && frame_load
      |=> frame_q.ratio inside {[RATIO_MIN : RATIO_MAX]}
          && frame_q.width inside {[WIDTH_MIN : WIDTH_MAX]}
          && frame_q.width[WIDTH_ALIGN_W-1:0] == '0
          && frame_q.height >= HEIGHT_MIN
          && (frame_q.split || (frame_q.stagger >= STAGGER_MIN
              && MSA_ROW_W'(frame_q.stagger) < frame_q.height))
          && (!frame_q.triple || frame_q.ratio_vs inside {[frame_q.ratio : RATIO_MAX]})
          && (!frame_q.triple || frame_q.split
              || (frame_q.stagger_vs inside {[STAGGER_VS_MIN : STAGGER_VS_MAX]}
              && MSA_ROW_W'(frame_q.stagger) + MSA_ROW_W'(frame_q.stagger_vs) <= DELAY_MAX
              && MSA_ROW_W'(frame_q.stagger) + MSA_ROW_W'(frame_q.stagger_vs) < frame_q.height)));

  // aresetn is synchronized to the ungated clk, so no reset slips between two edges
  a_split_stagger_unclamped :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      core_rst_n && frame_load && msa_split_frame(pending)
      |=> frame_q.split && frame_q.stagger == $past(pending.stagger)
          && frame_q.stagger_vs == $past(pending.stagger_vs)
          && frame_q.triple == $past(pending.triple));

  a_split_never_linear :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      frame_q.split |-> !frame_q.linear_force);

  a_split_motion_stopped :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      split_pipe |-> !run_en.motion && !run_en.motion2);

  a_split_dual_stage2_stopped :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      split_pipe && !pipe_q.triple |-> !run_en.stage2 && !run_en.lbuf_vshort && !run_en.motion2);

  // aresetn is synchronized to the ungated clk, so no reset slips between two edges
  a_mc_vector_clamped :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      core_rst_n && frame_load && FRONT && pending.mc && pending.tnr_en
      |=> $signed(frame_q.mc_dx) >= DX_MIN && $signed(frame_q.mc_dx) <= DX_MAX
          && $signed(frame_q.mc_dy) >= DY_MIN && $signed(frame_q.mc_dy) <= DY_MAX);

  // aresetn is synchronized to the ungated clk, so no reset slips between two edges
  a_mc_vector_unclamped :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      core_rst_n && frame_load && !(FRONT && pending.mc && pending.tnr_en)
      |=> frame_q.mc_dx == $past(pending.mc_dx) && frame_q.mc_dy == $past(pending.mc_dy));

  a_stagger_flag_covers_sets :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      frame_q.enable || pipe_q.enable |-> enabled_seen_q);

  a_disabled_commit_quiet :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      commit_disabled |-> commit_clamps == '0);

  a_commit_disabled_frame :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      commit_disabled |-> !frame_q.enable);

  // aresetn is synchronized to the ungated clk, so no reset slips between two edges
  a_ref_key_held :
  assert property (@(posedge clk) disable iff (core_rst_n !== 1'b1)
      core_rst_n && !pipe_load |=> $stable(ref_key_same));
  // verilog_format: on

endmodule
