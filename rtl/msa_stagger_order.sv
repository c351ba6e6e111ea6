module msa_stagger_order
  import msa_pkg::*;
(
    input  logic                 clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 frame_start,
    input  logic                 frame_enable,
    input  logic                 frame_linear,
    input  logic                 frame_triple,
    input  logic                 frame_split,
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
    output logic                 split,
    output logic                 gap_running,
    output logic                 line_store,
    output logic                 early_sof,
    output logic                 extra_row,
    output logic                 order_err,
    output logic                 gap_err,
    output logic                 linear_enter,
    output logic                 dual_enter
);

  localparam msa_row_idx_t COUNT_MAX = '1;

  logic                active_q;
  msa_row_idx_t        long_count_q;
  msa_row_idx_t        short_count_q;
  msa_row_idx_t        vshort_count_q;
  logic                auto_linear_q;
  logic                triple_q;
  logic                open_q;
  logic         [19:0] gap_count_q;
  logic                gap_fired_q;
  logic                linear_force_q;
  logic                triple_force_q;
  logic                split_q;
  msa_row_idx_t        height_q;
  logic         [ 5:0] stagger_q;
  logic         [ 3:0] stagger_vs_q;
  logic         [19:0] gap_max_q;

  logic                reached_q;
  msa_exposure_e       expect_q;
  logic                linear_ok_q;
  logic                dual_ok_q;

  logic                frame_linear_now;
  logic          [5:0] frame_stagger_used;
  logic          [3:0] frame_stagger_vs_used;
  logic                is_long;
  logic                is_short;
  logic                is_vshort;
  logic                is_illegal;
  logic                discarded;
  logic                kept;
  logic                kept_start;
  logic                enter_linear;
  logic                enter_dual;
  logic                legal;
  logic                counted;
  logic                next_line;

  // frame parameters
  // The input side changes them in the start-of-frame clock, where the old frame's completion
  // is still being judged, so a copy is held here.
  // A split frame takes no stagger from the frame set, whose values can be anything there. It
  // runs with both delays at 1, which puts each short line right after its long line and keeps
  // the linear fallback at long row 1.
  assign frame_stagger_used = frame_split ? 6'd1 : frame_stagger;
  assign frame_stagger_vs_used = frame_split ? 4'd1 : frame_stagger_vs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linear_force_q <= 1'b0;
      triple_force_q <= 1'b0;
      split_q        <= 1'b0;
      height_q       <= '0;
      stagger_q      <= '0;
      stagger_vs_q   <= '0;
      gap_max_q      <= '0;
    end else if (frame_start) begin
      linear_force_q <= frame_linear;
      triple_force_q <= frame_triple & ~frame_linear;
      split_q        <= frame_split;
      height_q       <= frame_height;
      stagger_q      <= frame_stagger_used;
      stagger_vs_q   <= frame_stagger_vs_used;
      gap_max_q      <= frame_gap_max;
    end
  end

  // expected exposure
  // The order state is registered from the next counts, so a line start sees it without the
  // count comparisons in its path.
  function automatic logic reached_of(msa_row_idx_t long_count, msa_row_idx_t short_count,
                                      msa_row_idx_t vshort_count, msa_row_idx_t height,
                                      logic linear_now, logic triple_now);
    return long_count >= height && (linear_now || short_count >= height) &&
        (linear_now || !triple_now || vshort_count >= height);
  endfunction

  // In a legal prefix a short line is due when it shares the line time of the next long line,
  // and a very-short line when it also shares that of the next short line. A split frame sends
  // its very-short line after the short line of the same row, so there it needs no short turn.
  function automatic msa_exposure_e expect_of(msa_row_idx_t long_count, msa_row_idx_t short_count,
                                              msa_row_idx_t vshort_count, msa_row_idx_t height,
                                              logic [5:0] stagger, logic [3:0] stagger_vs,
                                              logic linear_now, logic triple_now,
                                              logic split_now);
    logic short_turn;
    logic vshort_turn;
    short_turn  = long_count >= height || short_count + msa_row_idx_t'(stagger) == long_count;
    vshort_turn = short_count >= height || vshort_count + msa_row_idx_t'(stagger_vs) == short_count;
    if (linear_now) return MSA_EXP_LONG;
    if (triple_now && vshort_count < height && vshort_turn && (short_turn || split_now))
      return MSA_EXP_VSHORT;
    if (short_count < height && short_turn) return MSA_EXP_SHORT;
    return MSA_EXP_LONG;
  endfunction

  function automatic logic linear_ok_of(msa_row_idx_t long_count, msa_row_idx_t short_count,
                                        logic [5:0] stagger, logic linear_now,
                                        msa_exposure_e expect_now);
    return ~linear_now & expect_now != MSA_EXP_LONG & long_count == msa_row_idx_t'(stagger) &
        short_count == '0;
  endfunction

  function automatic logic dual_ok_of(msa_row_idx_t vshort_count, logic triple_now,
                                      msa_exposure_e expect_now);
    return triple_now & expect_now == MSA_EXP_VSHORT & vshort_count == '0;
  endfunction

  msa_row_idx_t        long_next;
  msa_row_idx_t        short_next;
  msa_row_idx_t        vshort_next;
  msa_row_idx_t        height_next;
  logic          [5:0] stagger_next;
  logic          [3:0] stagger_vs_next;
  logic                linear_next;
  logic                triple_next;
  logic                split_next;
  msa_exposure_e       expect_next;

  assign height_next = frame_start ? frame_height : height_q;
  assign stagger_next = frame_start ? frame_stagger_used : stagger_q;
  assign stagger_vs_next = frame_start ? frame_stagger_vs_used : stagger_vs_q;
  assign split_next = frame_start ? frame_split : split_q;
  assign linear_next = frame_start ? frame_linear : linear_force_q | auto_linear_q | linear_enter;
  assign triple_next = frame_start ? frame_triple & ~frame_linear :
      triple_q & ~linear_enter & ~dual_enter;
  assign expect_next = expect_of(
      long_next, short_next, vshort_next, height_next, stagger_next, stagger_vs_next, linear_next,
      triple_next, split_next
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reached_q   <= 1'b1;
      expect_q    <= MSA_EXP_LONG;
      linear_ok_q <= 1'b0;
      dual_ok_q   <= 1'b0;
    end else begin
      reached_q <= reached_of(long_next, short_next, vshort_next, height_next, linear_next,
                              triple_next);
      expect_q <= expect_next;
      linear_ok_q <= linear_ok_of(long_next, short_next, stagger_next, linear_next, expect_next);
      dual_ok_q <= dual_ok_of(vshort_next, triple_next, expect_next);
    end
  end

  assign frame_linear_now = linear_force_q | auto_linear_q;
  assign is_long = line_exposure == MSA_EXP_LONG;
  assign is_short = line_exposure == MSA_EXP_SHORT;
  assign is_vshort = line_exposure == MSA_EXP_VSHORT;
  assign is_illegal = line_exposure == MSA_EXP_ILLEGAL;
  assign enter_linear = is_long & linear_ok_q;
  // a split triple frame falls back to dual on a long line in the place of very-short row 0
  assign enter_dual = (split_q ? is_long : is_short) & dual_ok_q;
  assign legal = line_exposure == expect_q | enter_linear | enter_dual;

  // line classification
  // Lines of an exposure that the committed mode does not keep are dropped without a trace. An
  // id-3 line is never kept and is an order error even after completion.
  assign discarded = is_short & linear_force_q | is_vshort & ~triple_force_q;
  assign kept = ~discarded & ~is_illegal;
  assign next_line = line_start & ~frame_start & active_q;
  assign counted = next_line & kept & ~reached_q;
  assign extra_row = next_line & kept & reached_q;
  assign order_err = counted & ~legal | next_line & is_illegal;
  assign linear_enter = counted & enter_linear;
  assign dual_enter = counted & enter_dual;
  assign line_store = frame_start ? frame_enable : counted & legal;
  assign early_sof = frame_start & active_q & ~(reached_q & ~open_q);

  always_comb begin
    long_next   = long_count_q;
    short_next  = short_count_q;
    vshort_next = vshort_count_q;
    if (frame_start) begin
      long_next   = msa_row_idx_t'(1);
      short_next  = '0;
      vshort_next = '0;
    end else if (active_q && counted) begin
      if (is_long && long_count_q != COUNT_MAX) long_next = long_count_q + 1'b1;
      if (is_short && short_count_q != COUNT_MAX) short_next = short_count_q + 1'b1;
      if (is_vshort && vshort_count_q != COUNT_MAX) vshort_next = vshort_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      long_count_q   <= '0;
      short_count_q  <= '0;
      vshort_count_q <= '0;
      auto_linear_q  <= 1'b0;
      triple_q       <= 1'b0;
      open_q         <= 1'b0;
    end else begin
      long_count_q   <= long_next;
      short_count_q  <= short_next;
      vshort_count_q <= vshort_next;
      triple_q       <= triple_next;
      if (frame_start) begin
        active_q      <= frame_enable;
        auto_linear_q <= 1'b0;
        open_q        <= frame_enable & ~line_close;
      end else if (active_q) begin
        if (linear_enter) auto_linear_q <= 1'b1;
        if (counted) open_q <= ~line_close;
        else if (line_close) open_q <= 1'b0;
      end
    end
  end

  // line-gap watchdog
  // Only kept lines restart the count, so a lost line among discarded ones is still caught.
  assign kept_start  = line_start & (frame_start | kept);
  assign gap_running = active_q & ~reached_q & ~frame_bad & ~gap_fired_q & (gap_max_q != '0);
  assign gap_err     = gap_running & ~kept_start & (gap_count_q == gap_max_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_count_q <= '0;
      gap_fired_q <= 1'b0;
    end else if (kept_start) begin
      gap_count_q <= '0;
      if (frame_start) gap_fired_q <= 1'b0;
    end else if (gap_running) begin
      if (gap_err) gap_fired_q <= 1'b1;
      else gap_count_q <= gap_count_q + 1'b1;
    end
  end

  assign active   = active_q;
  assign complete = active_q & reached_q & ~open_q;
  assign linear   = frame_linear_now;
  assign triple   = triple_q;
  assign split    = split_q;

  // assertions
  msa_exposure_e expect_held;
  logic    [2:0] order_now;

  assign expect_held = expect_of(
      long_count_q, short_count_q, vshort_count_q, height_q, stagger_q, stagger_vs_q,
      frame_linear_now, triple_q, split_q
  );
  assign order_now = {
    reached_of(long_count_q, short_count_q, vshort_count_q, height_q, frame_linear_now, triple_q),
    linear_ok_of(long_count_q, short_count_q, stagger_q, frame_linear_now, expect_held),
    dual_ok_of(vshort_count_q, triple_q, expect_held)
  };

  a_stagger_below_height :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> msa_row_idx_t'(stagger_q) < height_q);

  a_delay_below_height :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && triple_force_q |-> stagger_vs_q != '0 &&
      msa_row_idx_t'(stagger_q) + msa_row_idx_t'(stagger_vs_q) < height_q);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {counted & legal, order_err, extra_row}
  ));

  a_linear_once :
  assert property (@(posedge clk) disable iff (!rst_n) linear_enter |-> !auto_linear_q);

  a_dual_from_triple :
  assert property (@(posedge clk) disable iff (!rst_n) dual_enter |-> triple_q && !linear_enter);

  a_triple_kept :
  assert property (@(posedge clk) disable iff (!rst_n) triple_q |-> triple_force_q);

  a_order_state_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      {reached_q, linear_ok_q, dual_ok_q} == order_now && expect_q == expect_held);

  a_split_delays :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && split_q |-> stagger_q == 6'd1 && stagger_vs_q == 4'd1);

  // The split bit is taken unmasked, because the intake already clears it under LINEAR_FORCE.
  a_split_input_not_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> !(frame_split && frame_linear));

  a_split_not_forced :
  assert property (@(posedge clk) disable iff (!rst_n) split_q |-> !linear_force_q);

  a_split_linear_at_long_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      linear_enter && split_q |-> long_count_q == msa_row_idx_t'(1) && short_count_q == '0);

`ifndef SYNTHESIS
  // The watchdog check starts from a registered antecedent, which the reset clears, because the
  // gated clock can stop across a reset, and a simulator that samples disable iff only at the
  // clock would keep an attempt from before the reset.
  logic gap_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_seen_q <= 1'b0;
    else gap_seen_q <= gap_err;
  end

  a_gap_fires_once :
  assert property (@(posedge clk) disable iff (!rst_n) gap_seen_q |-> !gap_err);

  // legal line sequence
  // The reference walks the line times of the order. Each line time has three positions, which
  // a staggered frame fills very short, short, long and a split frame long, short, very short.
  // A position holds a line only when its row is in the frame, and a split frame's row r is
  // line time r for every exposure.
  int       seq_time_q;
  int       seq_slot_q;
  logic     seq_auto_q;
  logic     seq_dual_q;
  logic     seq_bad_q;
  logic     seq_linear;
  logic     seq_triple;
  int       seq_stagger;
  int       seq_delay;
  int       seq_next_time;
  int       seq_next_slot;
  logic     seq_done;
  logic     seq_discarded;
  logic     seq_counted;
  logic     seq_enter_linear;
  logic     seq_enter_dual;
  logic     seq_error;
  msa_exposure_e seq_exposure;

  function automatic msa_exposure_e seq_exposure_of(int slot, logic split_now);
    case (slot)
      0:       return split_now ? MSA_EXP_LONG : MSA_EXP_VSHORT;
      1:       return MSA_EXP_SHORT;
      default: return split_now ? MSA_EXP_VSHORT : MSA_EXP_LONG;
    endcase
  endfunction

  function automatic int seq_slot_of(msa_exposure_e exposure, logic split_now);
    case (exposure)
      MSA_EXP_SHORT:  return 1;
      MSA_EXP_VSHORT: return split_now ? 2 : 0;
      default:        return split_now ? 0 : 2;
    endcase
  endfunction

  function automatic logic seq_holds(int line_time, msa_exposure_e exposure, int height,
                                     int stagger, int delay, logic linear_now, logic triple_now);
    case (exposure)
      MSA_EXP_VSHORT: return triple_now && line_time >= delay && line_time - delay < height;
      MSA_EXP_SHORT:  return !linear_now && line_time >= stagger && line_time - stagger < height;
      default:        return line_time < height;
    endcase
  endfunction

  assign seq_linear  = linear_force_q | seq_auto_q;
  assign seq_triple  = triple_force_q & ~seq_auto_q & ~seq_dual_q;
  assign seq_stagger = split_q ? 0 : int'(stagger_q);
  assign seq_delay   = split_q ? 0 : int'(stagger_q) + int'(stagger_vs_q);

  // next occupied position after the last line taken
  always_comb begin
    int line_time;
    int slot;
    line_time = seq_time_q;
    slot      = seq_slot_q;
    seq_done  = 1'b1;
    for (int step = 0; step < 6; step++) begin
      if (slot == 2) begin
        line_time = line_time + 1;
        slot      = 0;
      end else begin
        slot = slot + 1;
      end
      if (seq_done && seq_holds(line_time, seq_exposure_of(slot, split_q), int'(height_q),
                                seq_stagger, seq_delay, seq_linear, seq_triple)) begin
        seq_done = 1'b0;
        break;
      end
    end
    seq_next_time = line_time;
    seq_next_slot = slot;
  end

  assign seq_exposure = seq_exposure_of(seq_next_slot, split_q);

  // Both fallbacks are decided where short row 0 or very-short row 0 is due: long row STAGGER
  // or short row STAGGER_VS of a staggered frame, long row 1 of a split frame, takes its place.
  assign seq_discarded = linear_force_q && line_exposure == MSA_EXP_SHORT ||
      !triple_force_q && line_exposure == MSA_EXP_VSHORT;
  assign seq_counted = next_line && !seq_discarded && line_exposure != MSA_EXP_ILLEGAL && !seq_done;
  assign seq_enter_linear = seq_counted && !seq_linear && line_exposure == MSA_EXP_LONG &&
      seq_next_time == seq_stagger && seq_exposure == MSA_EXP_SHORT;
  assign seq_enter_dual = seq_counted && seq_triple &&
      line_exposure == (split_q ? MSA_EXP_LONG : MSA_EXP_SHORT) && seq_next_time == seq_delay &&
      seq_exposure == MSA_EXP_VSHORT;
  assign seq_error = seq_counted && !seq_enter_linear && !seq_enter_dual &&
      line_exposure != seq_exposure || next_line && line_exposure == MSA_EXP_ILLEGAL;

  // after a fallback the line taken is long row 1 of a split frame, in the next line time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_time_q <= 0;
      seq_slot_q <= 2;
      seq_auto_q <= 1'b0;
      seq_dual_q <= 1'b0;
      seq_bad_q  <= 1'b0;
    end else if (frame_start) begin
      seq_time_q <= 0;
      seq_slot_q <= seq_slot_of(MSA_EXP_LONG, frame_split);
      seq_auto_q <= 1'b0;
      seq_dual_q <= 1'b0;
      seq_bad_q  <= 1'b0;
    end else begin
      if (seq_counted) begin
        if (split_q && (seq_enter_linear || seq_enter_dual)) begin
          seq_time_q <= seq_next_time + 1;
          seq_slot_q <= seq_slot_of(MSA_EXP_LONG, 1'b1);
        end else begin
          seq_time_q <= seq_next_time;
          seq_slot_q <= seq_enter_linear ? seq_slot_of(MSA_EXP_LONG, 1'b0) :
                        seq_enter_dual ? seq_slot_of(MSA_EXP_SHORT, 1'b0) : seq_next_slot;
        end
      end
      if (seq_enter_linear) seq_auto_q <= 1'b1;
      if (seq_enter_dual) seq_dual_q <= 1'b1;
      if (seq_error) seq_bad_q <= 1'b1;
    end
  end

  a_order_err_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> order_err == seq_error);

  a_linear_enter_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> linear_enter == seq_enter_linear);

  a_dual_enter_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> dual_enter == seq_enter_dual);

  a_mode_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> linear == seq_linear && triple == seq_triple);

  a_store_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q && !frame_start |-> line_store == (seq_counted && !seq_error));

  a_extra_row_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> extra_row == (next_line && !seq_discarded &&
      line_exposure != MSA_EXP_ILLEGAL && seq_done));

  a_complete_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> complete == (seq_done && !open_q));

  a_early_sof_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q && frame_start |-> early_sof == !(seq_done && !open_q));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q |-> !order_err && !extra_row && !linear_enter && !dual_enter && !complete);

  // In a good split frame the stored lines not yet released belong to one row, because row r
  // is released by its last line. With the row at the head, the frame holds two rows at most.
  a_split_one_row_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && split_q && !seq_bad_q && !frame_linear_now |->
      (long_count_q == short_count_q || long_count_q == short_count_q + 1'b1) &&
      (!triple_q || short_count_q == vshort_count_q || short_count_q == vshort_count_q + 1'b1));

  a_split_dual_at_long_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      dual_enter && split_q && !seq_bad_q |-> long_count_q == msa_row_idx_t'(1) &&
      short_count_q == msa_row_idx_t'(1));

  // a row is released once and in order: its last line is stored right after its other lines
  a_split_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && split_q && !seq_bad_q && line_store && !frame_start && !frame_linear_now &&
      (triple_q ? is_vshort : is_short) |->
      (triple_q ? short_count_q == long_count_q : short_count_q + 1'b1 == long_count_q) &&
      (!triple_q || vshort_count_q + 1'b1 == short_count_q));
`endif

endmodule
