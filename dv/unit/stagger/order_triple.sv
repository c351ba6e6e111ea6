// Line order checker with the three-exposure ports, used by this testbench in place of the
// design's checker. It decides from the line counts in the same clock, without the registered
// order state, and follows the line order and automatic fallback rules of the interface
// specification.
module msa_stagger_order
  import msa_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 frame_start,
    input  logic                 frame_enable,
    input  logic                 frame_linear,
    input  logic                 frame_triple,
    input  msa_row_idx_t         frame_height,
    input  logic          [ 5:0] frame_stagger,
    input  logic          [ 3:0] frame_stagger_vs,
    input  logic          [19:0] frame_gap_max,
    input  logic                 line_start,
    input  msa_exposure_e        line_exposure,
    input  logic                 line_close,
    input  logic                 frame_bad,
    output logic                 active,
    output logic                 complete,
    output logic                 linear,
    output logic                 triple,
    output logic                 gap_running,
    output logic                 line_store,
    output logic                 early_sof,
    output logic                 extra_row,
    output logic                 order_err,
    output logic                 gap_err,
    output logic                 linear_enter,
    output logic                 dual_enter
);

  int   height_q;
  int   stagger_q;
  int   stagger_vs_q;
  bit   linear_force_q;
  bit   triple_commit_q;
  bit   [19:0] gap_max_q;
  bit   active_q;
  bit   open_q;
  bit   auto_linear_q;
  bit   auto_dual_q;
  int   long_q;
  int   short_q;
  int   vshort_q;
  logic [19:0] gap_count_q;
  bit   gap_fired_q;

  bit   linear_now;
  bit   triple_now;
  bit   reached;
  bit   kept;
  bit   illegal;
  bit   next_line;
  bit   counted;
  bit   legal;
  bit   enter_linear;
  bit   enter_dual;
  msa_exposure_e expected;

  always_comb begin
    int delay;
    delay      = stagger_q + stagger_vs_q;
    linear_now = linear_force_q | auto_linear_q;
    triple_now = triple_commit_q & ~auto_dual_q & ~linear_now;
    reached    = long_q >= height_q && (linear_now || short_q >= height_q) &&
        (!triple_now || vshort_q >= height_q);
    if (linear_now) expected = MSA_EXP_LONG;
    else if (triple_now && vshort_q < height_q && (short_q >= height_q ||
             (short_q == vshort_q + stagger_vs_q && (long_q >= height_q || long_q == vshort_q + delay))))
      expected = MSA_EXP_VSHORT;
    else if (short_q < height_q && (long_q >= height_q || long_q == short_q + stagger_q))
      expected = MSA_EXP_SHORT;
    else expected = MSA_EXP_LONG;
    illegal = line_exposure == MSA_EXP_ILLEGAL;
    unique case (line_exposure)
      MSA_EXP_LONG: kept = 1'b1;
      MSA_EXP_SHORT: kept = !linear_force_q;
      MSA_EXP_VSHORT: kept = triple_commit_q;
      default: kept = 1'b1;
    endcase
    next_line    = line_start && !frame_start && active_q;
    counted      = next_line && kept && !illegal && !reached;
    enter_linear = line_exposure == MSA_EXP_LONG && !linear_now && expected == MSA_EXP_SHORT &&
        long_q == stagger_q && short_q == 0;
    enter_dual = line_exposure == MSA_EXP_SHORT && triple_now && expected == MSA_EXP_VSHORT &&
        vshort_q == 0 && short_q == stagger_vs_q;
    legal = line_exposure == expected || enter_linear || enter_dual;
  end

  assign extra_row    = next_line && kept && !illegal && reached;
  assign order_err    = (next_line && illegal) || (counted && !legal);
  assign linear_enter = counted && enter_linear;
  assign dual_enter   = counted && enter_dual;
  assign line_store   = frame_start ? frame_enable : counted && legal;
  assign early_sof    = frame_start && active_q && !(reached && !open_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      open_q          <= 1'b0;
      auto_linear_q   <= 1'b0;
      auto_dual_q     <= 1'b0;
      long_q          <= 0;
      short_q         <= 0;
      vshort_q        <= 0;
      height_q        <= 0;
      stagger_q       <= 0;
      stagger_vs_q    <= 0;
      linear_force_q  <= 1'b0;
      triple_commit_q <= 1'b0;
      gap_max_q       <= '0;
    end else if (frame_start) begin
      active_q        <= frame_enable;
      open_q          <= frame_enable & ~line_close;
      auto_linear_q   <= 1'b0;
      auto_dual_q     <= 1'b0;
      long_q          <= 1;
      short_q         <= 0;
      vshort_q        <= 0;
      height_q        <= int'(frame_height);
      stagger_q       <= int'(frame_stagger);
      stagger_vs_q    <= int'(frame_stagger_vs);
      linear_force_q  <= frame_linear;
      triple_commit_q <= frame_triple & ~frame_linear;
      gap_max_q       <= frame_gap_max;
    end else if (active_q) begin
      if (linear_enter) auto_linear_q <= 1'b1;
      if (dual_enter) auto_dual_q <= 1'b1;
      if (counted) begin
        open_q <= ~line_close;
        unique case (line_exposure)
          MSA_EXP_LONG: long_q <= long_q + 1;
          MSA_EXP_SHORT: short_q <= short_q + 1;
          default: vshort_q <= vshort_q + 1;
        endcase
      end else if (line_close) begin
        open_q <= 1'b0;
      end
    end
  end

  // line-gap watchdog, restarted by the frame start and by kept lines only
  assign gap_running = active_q & ~reached & ~frame_bad & ~gap_fired_q & (gap_max_q != '0);
  assign gap_err     = gap_running & ~(line_start & (frame_start | kept)) & (gap_count_q == gap_max_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_count_q <= '0;
      gap_fired_q <= 1'b0;
    end else if (line_start && (frame_start || kept)) begin
      gap_count_q <= '0;
      if (frame_start) gap_fired_q <= 1'b0;
    end else if (gap_running) begin
      if (gap_err) gap_fired_q <= 1'b1;
      else gap_count_q <= gap_count_q + 1'b1;
    end
  end

  assign active   = active_q;
  assign complete = active_q & reached & ~open_q;
  assign linear   = linear_now;
  assign triple   = triple_now;

endmodule
