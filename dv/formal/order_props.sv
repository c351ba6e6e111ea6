module order_props
  import msa_pkg::*;
#(
    parameter int unsigned HEIGHT_MAX  = 6,
    parameter int unsigned STAGGER_MAX = 4
) (
    input logic               clk,
    input logic               frame_start,
    input logic               frame_enable,
    input logic               frame_linear,
    input msa_row_idx_t       frame_height,
    input logic         [5:0] frame_stagger,
    input logic        [19:0] frame_gap_max,
    input logic               line_start,
    input logic               line_short,
    input logic               line_close,
    input logic               frame_bad
);

  localparam int unsigned POS_W = 5;

  typedef logic [POS_W-1:0] pos_t;

  // reset in the first clock
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic active;
  logic complete;
  logic linear;
  logic gap_running;
  logic line_store;
  logic early_sof;
  logic extra_row;
  logic order_err;
  logic gap_err;
  logic linear_enter;

  msa_stagger_order u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_start  (frame_start),
      .frame_enable (frame_enable),
      .frame_linear (frame_linear),
      .frame_height (frame_height),
      .frame_stagger(frame_stagger),
      .frame_gap_max(frame_gap_max),
      .line_start   (line_start),
      .line_exposure(line_short ? MSA_EXP_SHORT : MSA_EXP_LONG),
      .line_close   (line_close),
      .frame_bad    (frame_bad),
      .active       (active),
      .complete     (complete),
      .linear       (linear),
      .gap_running  (gap_running),
      .line_store   (line_store),
      .early_sof    (early_sof),
      .extra_row    (extra_row),
      .order_err    (order_err),
      .gap_err      (gap_err),
      .linear_enter (linear_enter)
  );

  // line framing as the intake delivers it
  logic env_on_q;
  logic env_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      env_on_q   <= 1'b0;
      env_open_q <= 1'b0;
    end else if (frame_start) begin
      env_on_q   <= frame_enable;
      env_open_q <= frame_enable & ~line_close;
    end else if (line_start) begin
      env_open_q <= ~line_close;
    end else if (line_close) begin
      env_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (frame_start && frame_enable) begin
        assume (line_start);
        assume (frame_stagger >= 6'd1 && 32'(frame_stagger) <= STAGGER_MAX);
        assume (frame_height > msa_row_idx_t'(frame_stagger));
        assume (32'(frame_height) <= HEIGHT_MAX);
      end
      if (frame_start && !frame_enable) assume (!line_start && !line_close);
      if (!frame_start && !env_on_q) assume (!line_start && !line_close);
      if (line_start && !frame_start) assume (!env_open_q);
      if (line_close && !line_start && !frame_start) assume (env_open_q);
      assume (frame_gap_max == '0);
    end
  end

  // reference line order
  logic         ref_on_q;
  logic         ref_forced_q;
  logic         ref_auto_q;
  logic         ref_bad_q;
  logic         ref_open_q;
  pos_t         ref_pos_q;
  pos_t         ref_height_q;
  pos_t         ref_stagger_q;

  logic         ref_linear;
  logic         ref_done;
  logic         ref_line;
  logic         ref_ignored;
  logic         ref_extra;
  logic         ref_counted;
  logic         ref_want_long;
  logic         ref_enter;
  logic         ref_legal;
  logic         ref_error;
  logic         ref_complete;
  logic         ref_checked;

  assign ref_linear  = ref_forced_q | ref_auto_q;
  assign ref_done    = ref_linear ? ref_pos_q >= ref_height_q : ref_pos_q >= 2 * ref_height_q;
  assign ref_line    = ref_on_q & line_start & ~frame_start;
  assign ref_ignored = ref_line & ref_forced_q & line_short;
  assign ref_extra   = ref_line & ~ref_ignored & ref_done;
  assign ref_counted = ref_line & ~ref_ignored & ~ref_done;

  always_comb begin
    if (ref_linear || ref_pos_q < ref_stagger_q) ref_want_long = 1'b1;
    else if (ref_pos_q < 2 * ref_height_q - ref_stagger_q)
      ref_want_long = (ref_pos_q - ref_stagger_q) % 2 == 1;
    else ref_want_long = 1'b0;
  end

  assign ref_enter    = ref_counted & ~ref_linear & ref_pos_q == ref_stagger_q & ~line_short;
  assign ref_legal    = ref_enter | (line_short != ref_want_long);
  assign ref_error    = ref_counted & ~ref_legal;
  assign ref_complete = ref_on_q & ref_done & ~ref_open_q;
  assign ref_checked  = ref_on_q & ~ref_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_on_q      <= 1'b0;
      ref_forced_q  <= 1'b0;
      ref_auto_q    <= 1'b0;
      ref_bad_q     <= 1'b0;
      ref_open_q    <= 1'b0;
      ref_pos_q     <= '0;
      ref_height_q  <= '0;
      ref_stagger_q <= '0;
    end else if (frame_start) begin
      ref_on_q      <= frame_enable;
      ref_forced_q  <= frame_linear;
      ref_auto_q    <= 1'b0;
      ref_bad_q     <= 1'b0;
      ref_open_q    <= frame_enable & ~line_close;
      ref_pos_q     <= pos_t'(1);
      ref_height_q  <= pos_t'(frame_height);
      ref_stagger_q <= pos_t'(frame_stagger);
    end else if (ref_on_q) begin
      if (ref_counted) begin
        ref_pos_q  <= ref_pos_q + 1'b1;
        ref_open_q <= ~line_close;
      end else if (line_close) begin
        ref_open_q <= 1'b0;
      end
      if (ref_enter) ref_auto_q <= 1'b1;
      if (ref_error) ref_bad_q <= 1'b1;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      a_active : assert (active == ref_on_q);
      if (ref_checked) begin
        a_order_err : assert (order_err == ref_error);
        a_linear_enter : assert (linear_enter == ref_enter);
        a_extra_row : assert (extra_row == ref_extra);
        a_complete : assert (complete == ref_complete);
        a_linear : assert (linear == ref_linear);
        a_early_sof : assert (early_sof == (frame_start & ~ref_complete));
        a_store : assert (line_store == (frame_start ? frame_enable : ref_counted & ref_legal));
      end
      if (!ref_on_q) begin
        a_idle_quiet : assert (!order_err && !extra_row && !linear_enter && !complete);
        a_idle_store : assert (line_store == (frame_start & frame_enable));
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_paired_done : cover (complete && !ref_linear && ref_height_q == pos_t'(HEIGHT_MAX) &&
          ref_stagger_q == pos_t'(STAGGER_MAX));
      c_auto_done : cover (complete && ref_auto_q && ref_height_q == pos_t'(HEIGHT_MAX));
      c_forced_done : cover (complete && ref_forced_q && ref_pos_q == pos_t'(3));
      c_short_lost : cover (order_err && ref_checked && ref_auto_q);
      c_extra : cover (extra_row && ref_checked);
    end
  end

endmodule
