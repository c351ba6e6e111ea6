module order_props
  import msa_pkg::*;
#(
    parameter int unsigned HEIGHT_MAX     = 7,
    parameter int unsigned STAGGER_MAX    = 4,
    parameter int unsigned STAGGER_VS_MAX = 3
) (
    input logic                clk,
    input logic                frame_start,
    input logic                frame_enable,
    input logic                frame_linear,
    input logic                frame_triple,
    input logic                frame_split,
    input msa_row_idx_t        frame_height,
    input logic          [5:0] frame_stagger,
    input logic          [3:0] frame_stagger_vs,
    input logic         [19:0] frame_gap_max,
    input logic                line_start,
    input logic          [1:0] line_id,
    input logic                line_close,
    input logic                frame_bad
);

  localparam int unsigned POS_W = 5;

  typedef logic [POS_W-1:0] pos_t;

  // reset in the first clock
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  msa_exposure_e line_exposure;

  assign line_exposure = msa_exposure_e'(line_id);

  logic active;
  logic complete;
  logic linear;
  logic triple;
  logic split;
  logic gap_running;
  logic line_store;
  logic early_sof;
  logic extra_row;
  logic order_err;
  logic gap_err;
  logic linear_enter;
  logic dual_enter;

  msa_stagger_order u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .frame_enable    (frame_enable),
      .frame_linear    (frame_linear),
      .frame_triple    (frame_triple),
      .frame_split     (frame_split),
      .frame_height    (frame_height),
      .frame_stagger   (frame_stagger),
      .frame_stagger_vs(frame_stagger_vs),
      .frame_gap_max   (frame_gap_max),
      .line_start      (line_start),
      .line_exposure   (line_exposure),
      .line_close      (line_close),
      .frame_bad       (frame_bad),
      .active          (active),
      .complete        (complete),
      .linear          (linear),
      .triple          (triple),
      .split           (split),
      .gap_running     (gap_running),
      .line_store      (line_store),
      .early_sof       (early_sof),
      .extra_row       (extra_row),
      .order_err       (order_err),
      .gap_err         (gap_err),
      .linear_enter    (linear_enter),
      .dual_enter      (dual_enter)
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

  // The intake takes the triple and split bits only with linear clear, and the commit clamps
  // STAGGER_VS of a triple frame so that the very-short delay stays below the height. Dual and
  // linear frames pass any STAGGER_VS, and split frames any STAGGER and STAGGER_VS.
  always_comb begin
    if (rst_n) begin
      if (frame_start && frame_enable) begin
        assume (line_start);
        assume (32'(frame_height) <= HEIGHT_MAX);
        if (frame_split) begin
          assume (frame_height >= msa_row_idx_t'(3));
        end else begin
          assume (frame_stagger >= 6'd1 && 32'(frame_stagger) <= STAGGER_MAX);
          assume (frame_height > msa_row_idx_t'(frame_stagger));
        end
        if (frame_triple && !frame_split) begin
          assume (frame_stagger_vs >= 4'd1 && 32'(frame_stagger_vs) <= STAGGER_VS_MAX);
          assume (frame_height > msa_row_idx_t'(frame_stagger) + msa_row_idx_t'(frame_stagger_vs));
        end
      end
      if (frame_start) assume (!(frame_triple && frame_linear));
      if (frame_start) assume (!(frame_split && frame_linear));
      if (frame_start && !frame_enable) assume (!line_start && !line_close);
      if (!frame_start && !env_on_q) assume (!line_start && !line_close);
      if (line_start && !frame_start) assume (!env_open_q);
      if (line_close && !line_start && !frame_start) assume (env_open_q);
      assume (frame_gap_max == '0);
    end
  end

  // reference line order
  // The reference counts the legal lines of each exposure. Long row l is sent in line time l,
  // short row s in line time s + STAGGER and very-short row v in line time v + STAGGER +
  // STAGGER_VS, so the next legal line is the one of the earliest line time, and within a line
  // time the very short comes first and the long last. A split frame sends row r in line time r
  // for every exposure, long first and very short last.
  logic ref_on_q;
  logic ref_split_q;
  logic [5:0] ref_split_stagger_q;
  logic ref_forced_q;
  logic ref_triple_kept_q;
  logic ref_auto_q;
  logic ref_dual_q;
  logic ref_bad_q;
  logic ref_open_q;
  pos_t ref_long_q;
  pos_t ref_short_q;
  pos_t ref_vshort_q;
  pos_t ref_height_q;
  pos_t ref_stagger_q;
  pos_t ref_stagger_vs_q;

  logic       ref_linear;
  logic       ref_triple;
  logic       ref_done;
  logic       ref_line;
  logic       ref_illegal;
  logic       ref_ignored;
  logic       ref_extra;
  logic       ref_counted;
  logic       ref_long_due;
  logic       ref_short_due;
  logic       ref_vshort_due;
  pos_t       ref_long_time;
  pos_t       ref_short_time;
  pos_t       ref_vshort_time;
  logic [1:0] ref_want;
  logic       ref_enter_linear;
  logic       ref_enter_dual;
  logic       ref_legal;
  logic       ref_error;
  logic       ref_complete;
  logic       ref_checked;

  assign ref_linear = ref_forced_q | ref_auto_q;
  assign ref_triple = ref_triple_kept_q & ~ref_auto_q & ~ref_dual_q;

  assign ref_long_due = ref_long_q < ref_height_q;
  assign ref_short_due = ~ref_linear & ref_short_q < ref_height_q;
  assign ref_vshort_due = ref_triple & ref_vshort_q < ref_height_q;
  assign ref_done = ~ref_long_due & ~ref_short_due & ~ref_vshort_due;

  assign ref_long_time = ref_long_q;
  assign ref_short_time = ref_short_q + ref_stagger_q;
  assign ref_vshort_time = ref_vshort_q + ref_stagger_q + ref_stagger_vs_q;

  // ids: 0 long, 1 short, 2 very short
  always_comb begin
    if (ref_split_q) begin
      if (ref_long_due && (!ref_short_due || ref_long_q <= ref_short_q) &&
          (!ref_vshort_due || ref_long_q <= ref_vshort_q))
        ref_want = 2'd0;
      else if (ref_short_due && (!ref_vshort_due || ref_short_q <= ref_vshort_q)) ref_want = 2'd1;
      else ref_want = 2'd2;
    end else if (ref_vshort_due && (!ref_short_due || ref_vshort_time <= ref_short_time) &&
        (!ref_long_due || ref_vshort_time <= ref_long_time))
      ref_want = 2'd2;
    else if (ref_short_due && (!ref_long_due || ref_short_time <= ref_long_time)) ref_want = 2'd1;
    else ref_want = 2'd0;
  end

  assign ref_line = ref_on_q & line_start & ~frame_start;
  assign ref_illegal = line_id == 2'd3;
  assign ref_ignored = ref_forced_q & (line_id == 2'd1 | line_id == 2'd2) |
      ~ref_triple_kept_q & line_id == 2'd2;
  assign ref_extra = ref_line & ~ref_ignored & ~ref_illegal & ref_done;
  assign ref_counted = ref_line & ~ref_ignored & ~ref_illegal & ~ref_done;

  // a split frame decides both fallbacks at long row 1
  assign ref_enter_linear = ref_counted & ~ref_linear & line_id == 2'd0 &
      ref_long_q == (ref_split_q ? pos_t'(1) : ref_stagger_q) & ref_short_q == '0;
  assign ref_enter_dual = ref_split_q ?
      ref_counted & ref_triple & line_id == 2'd0 & ref_long_q == pos_t'(1) & ref_short_q != '0 &
      ref_vshort_q == '0 :
      ref_counted & ref_triple & line_id == 2'd1 & ref_want == 2'd2 &
      ref_short_q == ref_stagger_vs_q & ref_vshort_q == '0;
  assign ref_legal = ref_enter_linear | ref_enter_dual | line_id == ref_want;
  assign ref_error = ref_counted & ~ref_legal | ref_line & ref_illegal;
  assign ref_complete = ref_on_q & ref_done & ~ref_open_q;
  assign ref_checked = ref_on_q & ~ref_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_on_q          <= 1'b0;
      ref_split_q       <= 1'b0;
      ref_split_stagger_q <= '0;
      ref_forced_q      <= 1'b0;
      ref_triple_kept_q <= 1'b0;
      ref_auto_q        <= 1'b0;
      ref_dual_q        <= 1'b0;
      ref_bad_q         <= 1'b0;
      ref_open_q        <= 1'b0;
      ref_long_q        <= '0;
      ref_short_q       <= '0;
      ref_vshort_q      <= '0;
      ref_height_q      <= '0;
      ref_stagger_q     <= '0;
      ref_stagger_vs_q  <= '0;
    end else if (frame_start) begin
      ref_on_q          <= frame_enable;
      ref_split_q       <= frame_split;
      ref_split_stagger_q <= frame_stagger;
      ref_forced_q      <= frame_linear;
      ref_triple_kept_q <= frame_triple;
      ref_auto_q        <= 1'b0;
      ref_dual_q        <= 1'b0;
      ref_bad_q         <= 1'b0;
      ref_open_q        <= frame_enable & ~line_close;
      ref_long_q        <= pos_t'(1);
      ref_short_q       <= '0;
      ref_vshort_q      <= '0;
      ref_height_q      <= pos_t'(frame_height);
      ref_stagger_q     <= pos_t'(frame_stagger);
      ref_stagger_vs_q  <= pos_t'(frame_stagger_vs);
    end else if (ref_on_q && !ref_bad_q) begin
      if (ref_counted) begin
        if (line_id == 2'd0) ref_long_q <= ref_long_q + 1'b1;
        if (line_id == 2'd1) ref_short_q <= ref_short_q + 1'b1;
        if (line_id == 2'd2) ref_vshort_q <= ref_vshort_q + 1'b1;
        ref_open_q <= ~line_close;
      end else if (line_close) begin
        ref_open_q <= 1'b0;
      end
      if (ref_enter_linear) ref_auto_q <= 1'b1;
      if (ref_enter_dual) ref_dual_q <= 1'b1;
      if (ref_error) ref_bad_q <= 1'b1;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      a_active : assert (active == ref_on_q);
      if (ref_checked) begin
        a_order_err : assert (order_err == ref_error);
        a_linear_enter : assert (linear_enter == ref_enter_linear);
        a_dual_enter : assert (dual_enter == ref_enter_dual);
        a_extra_row : assert (extra_row == ref_extra);
        a_complete : assert (complete == ref_complete);
        a_linear : assert (linear == ref_linear);
        a_triple : assert (triple == ref_triple);
        a_split : assert (split == ref_split_q);
        a_early_sof : assert (early_sof == (frame_start & ~ref_complete));
        a_store : assert (line_store == (frame_start ? frame_enable : ref_counted & ref_legal));
      end
      if (!ref_on_q) begin
        a_idle_quiet : assert (!order_err && !extra_row && !linear_enter && !dual_enter &&
            !complete);
        a_idle_store : assert (line_store == (frame_start & frame_enable));
      end
    end
  end

  // row release of split frames, from the lines the design stores
  // Row r is released when the lines of every exposure its mode keeps are stored, so the count
  // of released rows is the smallest count of stored lines over those exposures.
  pos_t rel_long_q;
  pos_t rel_short_q;
  pos_t rel_vshort_q;
  pos_t rel_rows_q;
  logic rel_linear_q;
  pos_t rel_rows;
  logic rel_store_long;
  logic rel_store_short;
  logic rel_store_vshort;

  assign rel_store_long = line_store & (frame_start | line_id == 2'd0);
  assign rel_store_short = line_store & ~frame_start & line_id == 2'd1;
  assign rel_store_vshort = line_store & ~frame_start & line_id == 2'd2;

  always_comb begin
    rel_rows = rel_long_q;
    if (!linear && rel_short_q < rel_rows) rel_rows = rel_short_q;
    if (triple && rel_vshort_q < rel_rows) rel_rows = rel_vshort_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_long_q   <= '0;
      rel_short_q  <= '0;
      rel_vshort_q <= '0;
      rel_rows_q   <= '0;
      rel_linear_q <= 1'b0;
    end else if (frame_start) begin
      rel_long_q   <= pos_t'(rel_store_long);
      rel_short_q  <= '0;
      rel_vshort_q <= '0;
      rel_rows_q   <= '0;
      rel_linear_q <= frame_linear;
    end else begin
      if (rel_store_long) rel_long_q <= rel_long_q + 1'b1;
      if (rel_store_short) rel_short_q <= rel_short_q + 1'b1;
      if (rel_store_vshort) rel_vshort_q <= rel_vshort_q + 1'b1;
      rel_rows_q <= rel_rows;
      rel_linear_q <= linear;
    end
  end

  always_comb begin
    if (rst_n && ref_checked && ref_split_q && !frame_start) begin
      // the linear fallback releases row 0 with the long row 1 that decides it
      a_release_in_order : assert (rel_rows == rel_rows_q || rel_rows == rel_rows_q + 1'b1 ||
          linear && !rel_linear_q && rel_rows == rel_rows_q + 2'd2);
      a_release_bound : assert (rel_rows <= ref_height_q);
      a_two_rows : assert (linear || rel_long_q <= rel_rows + 1'b1 &&
          (!triple || rel_short_q <= rel_rows + 1'b1));
      a_release_complete : assert (!complete || rel_rows == ref_height_q);
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_paired_done : cover (ref_checked && complete && !ref_linear && !ref_triple_kept_q &&
          ref_height_q == pos_t'(HEIGHT_MAX) && ref_stagger_q == pos_t'(STAGGER_MAX));
      c_auto_done : cover (ref_checked && complete && ref_auto_q &&
          ref_height_q == pos_t'(HEIGHT_MAX));
      c_forced_done : cover (ref_checked && complete && ref_forced_q && ref_long_q == pos_t'(3));
      c_short_lost : cover (order_err && ref_checked && ref_auto_q);
      c_extra : cover (extra_row && ref_checked);
      c_triple_done : cover (ref_checked && complete && ref_triple && ref_height_q == pos_t'(4));
      c_triple_wide_done : cover (ref_checked && complete && ref_triple &&
          ref_stagger_vs_q == pos_t'(2) && ref_height_q == pos_t'(5));
      c_dual_done : cover (ref_checked && complete && ref_dual_q && ref_height_q == pos_t'(4));
      c_triple_auto : cover (linear_enter && ref_checked && ref_triple_kept_q);
      c_vshort_lost : cover (order_err && ref_checked && ref_triple && line_id == 2'd1);
      c_vshort_dropped : cover (ref_line && ref_ignored && line_id == 2'd2 && !ref_forced_q &&
          ref_checked);
      c_id3 : cover (order_err && ref_checked && ref_illegal);
      c_split_triple_done : cover (ref_checked && complete && ref_split_q && ref_triple &&
          ref_height_q == pos_t'(5));
      c_split_dual_done : cover (ref_checked && complete && ref_split_q && !ref_triple_kept_q &&
          ref_height_q == pos_t'(4));
      c_split_to_dual_done : cover (ref_checked && complete && ref_split_q && ref_dual_q &&
          ref_height_q == pos_t'(4));
      c_split_to_linear_done : cover (ref_checked && complete && ref_split_q && ref_auto_q &&
          ref_triple_kept_q && ref_height_q == pos_t'(4));
      c_split_short_lost : cover (order_err && ref_checked && ref_split_q && ref_auto_q);
      c_split_vshort_lost : cover (order_err && ref_checked && ref_split_q && ref_dual_q);
      c_split_stagger_zero : cover (ref_checked && complete && ref_split_q &&
          ref_split_stagger_q == 6'd0 && ref_height_q == pos_t'(3));
      c_split_stagger_max : cover (ref_checked && complete && ref_split_q && ref_triple &&
          ref_split_stagger_q == 6'd63 && ref_stagger_vs_q == pos_t'(15) &&
          ref_height_q == pos_t'(3));
    end
  end

endmodule
