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
    input  msa_row_idx_t         frame_height,
    input  logic          [ 5:0] frame_stagger,
    input  logic          [19:0] frame_gap_max,
    input  logic                 line_start,
    input  msa_exposure_e        line_exposure,
    input  logic                 line_close,
    input  logic                 frame_bad,
    output logic                 active,
    output logic                 complete,
    output logic                 linear,
    output logic                 gap_running,
    output logic                 line_store,
    output logic                 early_sof,
    output logic                 extra_row,
    output logic                 order_err,
    output logic                 gap_err,
    output logic                 linear_enter
);

  localparam msa_row_idx_t COUNT_MAX = '1;

  logic                active_q;
  msa_row_idx_t        long_count_q;
  msa_row_idx_t        short_count_q;
  logic                auto_linear_q;
  logic                open_q;
  logic         [19:0] gap_count_q;
  logic                gap_fired_q;
  logic                linear_force_q;
  msa_row_idx_t        height_q;
  logic         [ 5:0] stagger_q;
  logic         [19:0] gap_max_q;

  logic                reached_q;
  logic                expect_long_q;
  logic                enter_ok_q;

  logic                frame_linear_now;
  logic                reached;
  logic                is_long;
  logic                forced_short;
  logic                expect_long;
  logic                enter_linear;
  logic                legal;
  logic                counted;
  logic                next_line;

  // frame parameters
  // The input side changes them in the start-of-frame clock, where the old frame's completion
  // is still being judged, so a copy is held here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linear_force_q <= 1'b0;
      height_q       <= '0;
      stagger_q      <= '0;
      gap_max_q      <= '0;
    end else if (frame_start) begin
      linear_force_q <= frame_linear;
      height_q       <= frame_height;
      stagger_q      <= frame_stagger;
      gap_max_q      <= frame_gap_max;
    end
  end

  // expected exposure
  // The order state is registered from the next counts, so a line start sees it without the
  // count comparisons in its path.
  function automatic logic reached_of(msa_row_idx_t long_count, msa_row_idx_t short_count,
                                      msa_row_idx_t height, logic linear_now);
    return long_count >= height && (linear_now || short_count >= height);
  endfunction

  function automatic logic expect_long_of(msa_row_idx_t long_count, msa_row_idx_t short_count,
                                          msa_row_idx_t height, logic [5:0] stagger,
                                          logic linear_now);
    if (linear_now) return 1'b1;
    if (long_count < msa_row_idx_t'(stagger)) return 1'b1;
    if (long_count < height) return short_count + msa_row_idx_t'(stagger) != long_count;
    return 1'b0;
  endfunction

  function automatic logic enter_ok_of(msa_row_idx_t long_count, msa_row_idx_t short_count,
                                       logic [5:0] stagger, logic linear_now,
                                       logic expect_long_now);
    return ~linear_now & ~expect_long_now & long_count == msa_row_idx_t'(stagger) &
        short_count == '0;
  endfunction

  msa_row_idx_t       long_next;
  msa_row_idx_t       short_next;
  msa_row_idx_t       height_next;
  logic         [5:0] stagger_next;
  logic               linear_next;
  logic               expect_long_next;

  assign height_next = frame_start ? frame_height : height_q;
  assign stagger_next = frame_start ? frame_stagger : stagger_q;
  assign linear_next = frame_start ? frame_linear : linear_force_q | auto_linear_q | linear_enter;
  assign expect_long_next = expect_long_of(
      long_next, short_next, height_next, stagger_next, linear_next
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reached_q     <= 1'b1;
      expect_long_q <= 1'b0;
      enter_ok_q    <= 1'b1;
    end else begin
      reached_q <= reached_of(long_next, short_next, height_next, linear_next);
      expect_long_q <= expect_long_next;
      enter_ok_q <= enter_ok_of(long_next, short_next, stagger_next, linear_next, expect_long_next);
    end
  end

  assign frame_linear_now = linear_force_q | auto_linear_q;
  assign reached = reached_q;
  assign expect_long = expect_long_q;
  assign is_long = line_exposure == MSA_EXP_LONG;
  assign forced_short = linear_force_q & ~is_long;
  assign enter_linear = is_long & enter_ok_q;
  assign legal = (is_long == expect_long) | enter_linear;

  // line classification
  assign next_line = line_start & ~frame_start & active_q;
  assign counted = next_line & ~forced_short & ~reached;
  assign extra_row = next_line & ~forced_short & reached;
  assign order_err = counted & ~legal;
  assign linear_enter = counted & enter_linear;
  assign line_store = frame_start ? frame_enable : counted & legal;
  assign early_sof = frame_start & active_q & ~(reached & ~open_q);

  always_comb begin
    long_next  = long_count_q;
    short_next = short_count_q;
    if (frame_start) begin
      long_next  = msa_row_idx_t'(1);
      short_next = '0;
    end else if (active_q && counted) begin
      if (is_long && long_count_q != COUNT_MAX) long_next = long_count_q + 1'b1;
      if (!is_long && short_count_q != COUNT_MAX) short_next = short_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      long_count_q  <= '0;
      short_count_q <= '0;
      auto_linear_q <= 1'b0;
      open_q        <= 1'b0;
    end else begin
      long_count_q  <= long_next;
      short_count_q <= short_next;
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
  assign gap_running = active_q & ~reached & ~frame_bad & ~gap_fired_q & (gap_max_q != '0);
  assign gap_err     = gap_running & ~line_start & (gap_count_q == gap_max_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_count_q <= '0;
      gap_fired_q <= 1'b0;
    end else if (line_start) begin
      gap_count_q <= '0;
      if (frame_start) gap_fired_q <= 1'b0;
    end else if (gap_running) begin
      if (gap_err) gap_fired_q <= 1'b1;
      else gap_count_q <= gap_count_q + 1'b1;
    end
  end

  assign active   = active_q;
  assign complete = active_q & reached & ~open_q;
  assign linear   = frame_linear_now;

  // assertions
  logic [2:0] order_now;

  assign order_now = {
    reached_of(long_count_q, short_count_q, height_q, frame_linear_now),
    expect_long_of(long_count_q, short_count_q, height_q, stagger_q, frame_linear_now),
    enter_ok_of(long_count_q, short_count_q, stagger_q, frame_linear_now, expect_long_q)
  };

  a_stagger_below_height :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> msa_row_idx_t'(stagger_q) < height_q);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {counted & legal, order_err, extra_row}
  ));

  a_linear_once :
  assert property (@(posedge clk) disable iff (!rst_n) linear_enter |-> !auto_linear_q);

  a_order_state_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      {reached_q, expect_long_q, enter_ok_q} == order_now);

  a_gap_fires_once :
  assert property (@(posedge clk) disable iff (!rst_n) gap_err |=> !gap_err);


`ifndef SYNTHESIS
  // legal line sequence
  typedef logic [MSA_ROW_W:0] seq_pos_t;

  seq_pos_t seq_pos_q;
  logic     seq_auto_q;
  logic     seq_bad_q;
  logic     seq_linear;
  logic     seq_done;
  logic     seq_counted;
  logic     seq_enter;
  logic     seq_long;
  logic     seq_error;

  assign seq_linear = linear_force_q | seq_auto_q;
  assign seq_done = seq_linear ? seq_pos_q >= seq_pos_t'(height_q) : seq_pos_q >= {height_q, 1'b0};
  assign seq_counted = next_line & ~forced_short & ~seq_done;
  assign seq_enter = seq_counted & ~seq_linear & is_long & seq_pos_q == seq_pos_t'(stagger_q);
  assign seq_error = seq_counted & ~seq_enter & (is_long != seq_long);

  always_comb begin
    if (seq_linear || seq_pos_q < seq_pos_t'(stagger_q)) seq_long = 1'b1;
    else if (seq_pos_q < {height_q, 1'b0} - seq_pos_t'(stagger_q))
      seq_long = seq_pos_q[0] != stagger_q[0];
    else seq_long = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pos_q  <= '0;
      seq_auto_q <= 1'b0;
      seq_bad_q  <= 1'b0;
    end else if (frame_start) begin
      seq_pos_q  <= seq_pos_t'(1);
      seq_auto_q <= 1'b0;
      seq_bad_q  <= 1'b0;
    end else if (seq_counted) begin
      seq_pos_q <= seq_pos_q + 1'b1;
      if (seq_enter) seq_auto_q <= 1'b1;
      if (seq_error) seq_bad_q <= 1'b1;
    end
  end

  a_order_err_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> order_err == seq_error);

  a_linear_enter_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> linear_enter == seq_enter);

  a_extra_row_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> extra_row == (next_line && !forced_short && seq_done));

  a_complete_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q |-> complete == (seq_done && !open_q));

  a_early_sof_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !seq_bad_q && frame_start |-> early_sof == !(seq_done && !open_q));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q |-> !order_err && !extra_row && !linear_enter && !complete);
`endif

endmodule
