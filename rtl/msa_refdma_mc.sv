module msa_refdma_mc
  import msa_pkg::*;
(
    input  logic                     clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  msa_cfg_t                 cfg_pipe,
    input  logic                     start,
    input  logic                     stop,
    input  logic     [         23:0] rd_base,
    // head
    input  logic                     take,
    input  logic     [MSA_COL_W-1:0] head_col,
    input  logic                     head_row_last,
    // frame descriptor
    output logic                     mc,
    output logic                     ready,
    output logic                     empty,
    output logic     [MSA_ROW_W-1:0] row_first,
    output logic     [MSA_ROW_W-1:0] row_last,
    output logic     [MSA_COL_W-1:0] col_first,
    output logic     [MSA_COL_W-1:0] col_last,
    output logic     [         23:0] rd_addr,
    output logic     [          6:0] lead,
    // next head pixel
    output logic                     head_ref,
    output logic                     head_ref_burst_last,
    output logic                     head_ref_word_first,
    output logic                     vector_en
);

  localparam int unsigned STEPS = 4;
  localparam int unsigned SPAN_W = MSA_COL_W + 1;

  typedef logic signed [SPAN_W-1:0] span_t;

  // vector and geometry, loaded at the start of a frame with MC
  logic                          mc_q;
  logic                          comp_q;
  logic signed [MSA_MC_DX_W-1:0] dx_q;
  logic signed [MSA_MC_DY_W-1:0] dy_q;
  logic        [  MSA_COL_W-1:0] width_last_q;
  logic        [  MSA_ROW_W-1:0] height_last_q;
  logic        [           23:0] base_q;
  logic        [           15:0] stride_q;
  logic        [      STEPS-1:0] step_q;
  logic                          vector_load;

  assign vector_load = start & cfg_pipe.mc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_q   <= 1'b0;
      step_q <= '0;
    end else if (start) begin
      mc_q   <= cfg_pipe.mc;
      step_q <= STEPS'(cfg_pipe.mc);
    end else if (stop) begin
      step_q <= '0;
    end else if (step_q != '0) begin
      step_q <= step_q << 1;
    end
  end

  always_ff @(posedge clk) begin
    if (vector_load) begin
      comp_q        <= cfg_pipe.ref_comp;
      dx_q          <= cfg_pipe.mc_dx;
      dy_q          <= cfg_pipe.mc_dy;
      width_last_q  <= cfg_pipe.width - 1'b1;
      height_last_q <= cfg_pipe.height - 1'b1;
      base_q        <= rd_base;
      stride_q      <= cfg_pipe.ref_stride[23:8];
    end
  end

  // window in the reference and in the output
  // Each bound is the frame's last column or row moved by the vector, or zero. A negative far
  // bound marks a window that is empty.
  logic  [MSA_COL_W-1:0] col_first_q;
  logic  [MSA_ROW_W-1:0] row_first_q;
  span_t                 col_far_q;
  span_t                 row_far_q;
  logic  [MSA_COL_W-1:0] out_col_first_q;
  logic  [MSA_COL_W-1:0] out_col_last_q;
  logic  [MSA_ROW_W-1:0] out_row_first_q;
  logic  [MSA_ROW_W-1:0] out_row_last_q;
  span_t                 col_shift;
  span_t                 row_shift;

  assign col_shift = span_t'($signed({dx_q, 1'b0}));
  assign row_shift = span_t'($signed({dy_q, 1'b0}));

  always_ff @(posedge clk) begin
    if (step_q[0]) begin
      col_first_q     <= dx_q[MSA_MC_DX_W-1] ? '0 : MSA_COL_W'(col_shift);
      row_first_q     <= dy_q[MSA_MC_DY_W-1] ? '0 : MSA_ROW_W'(row_shift);
      col_far_q       <= span_t'(width_last_q) - (dx_q[MSA_MC_DX_W-1] ? -col_shift : col_shift);
      row_far_q       <= span_t'(height_last_q) - (dy_q[MSA_MC_DY_W-1] ? -row_shift : row_shift);
      out_col_first_q <= dx_q[MSA_MC_DX_W-1] ? MSA_COL_W'(-col_shift) : '0;
      out_row_first_q <= dy_q[MSA_MC_DY_W-1] ? MSA_ROW_W'(-row_shift) : '0;
    end
  end

  // The far bound is the last reference column for a vector to the left and the last output
  // column for a vector to the right, and the other one is the frame's last column.
  logic [MSA_COL_W-1:0] col_last_q;
  logic [MSA_ROW_W-1:0] row_last_q;
  logic                 empty_q;
  logic [         22:0] row_offset_q;
  logic [MSA_COL_W-1:0] col_before_q;

  always_ff @(posedge clk) begin
    if (step_q[1]) begin
      col_last_q     <= dx_q[MSA_MC_DX_W-1] ? MSA_COL_W'(col_far_q) : width_last_q;
      row_last_q     <= dy_q[MSA_MC_DY_W-1] ? MSA_ROW_W'(row_far_q) : height_last_q;
      out_col_last_q <= dx_q[MSA_MC_DX_W-1] ? width_last_q : MSA_COL_W'(col_far_q);
      out_row_last_q <= dy_q[MSA_MC_DY_W-1] ? height_last_q : MSA_ROW_W'(row_far_q);
      empty_q        <= col_far_q[SPAN_W-1] | row_far_q[SPAN_W-1];
      row_offset_q   <= 23'(row_first_q[6:0]) * 23'(stride_q);
      col_before_q   <= out_col_first_q - 1'b1;
    end
  end

  // read start: row r0 of the read buffer, at the burst of column c0 when uncompressed
  logic [23:0] row_addr_q;
  logic [23:0] rd_addr_q;

  always_ff @(posedge clk) begin
    if (step_q[2]) row_addr_q <= base_q + 24'(row_offset_q);
    if (step_q[3]) rd_addr_q <= row_addr_q + (comp_q ? 24'h0 : 24'(col_first_q[MSA_COL_W-1:7]));
  end

  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else if (start || stop) ready_q <= 1'b0;
    else if (step_q[STEPS-1]) ready_q <= 1'b1;
  end

  // next head pixel
  // The head is held until the descriptor is ready, so the flags start at pixel (0, 0) in the
  // clock that sets ready. After that they follow every take, except in an empty window, where
  // head_ref stays low and the flags are read by no one.
  logic                 col_in_q;
  logic                 row_in_q;
  logic [MSA_COL_W-1:0] ref_col_q;
  logic [MSA_ROW_W-1:0] out_row_q;
  logic                 burst_last_q;
  logic                 word_first_q;
  logic                 head_step;
  logic                 col_enter;
  logic                 col_leave;
  logic                 row_enter;
  logic                 row_leave;

  assign head_step = mc_q & ready_q & ~empty_q & take;
  assign col_enter = ~col_in_q & out_col_first_q != '0 & head_col == col_before_q;
  assign col_leave = col_in_q & head_col == out_col_last_q;
  assign row_enter = ~row_in_q & out_row_first_q != '0 & out_row_q + 1'b1 == out_row_first_q;
  assign row_leave = row_in_q & out_row_q == out_row_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_in_q     <= 1'b0;
      row_in_q     <= 1'b0;
      ref_col_q    <= '0;
      out_row_q    <= '0;
      burst_last_q <= 1'b0;
      word_first_q <= 1'b0;
    end else if (step_q[STEPS-1]) begin
      col_in_q     <= out_col_first_q == '0;
      row_in_q     <= out_row_first_q == '0;
      ref_col_q    <= col_first_q;
      out_row_q    <= '0;
      burst_last_q <= 1'b0;
      word_first_q <= 1'b1;
    end else if (head_step) begin
      if (head_row_last) begin
        col_in_q     <= out_col_first_q == '0;
        row_in_q     <= row_in_q ? ~row_leave : row_enter;
        ref_col_q    <= col_first_q;
        out_row_q    <= out_row_q + 1'b1;
        burst_last_q <= 1'b0;
        word_first_q <= 1'b1;
      end else if (col_in_q) begin
        col_in_q     <= ~col_leave;
        ref_col_q    <= ref_col_q + 1'b1;
        burst_last_q <= ref_col_q[6:0] == 7'h7E | ref_col_q + 1'b1 == col_last_q;
        word_first_q <= ref_col_q[2:0] == 3'h7;
      end else begin
        col_in_q     <= col_enter;
        ref_col_q    <= col_first_q;
        burst_last_q <= 1'b0;
        word_first_q <= 1'b1;
      end
    end
  end

  assign mc                  = mc_q;
  assign ready               = ready_q;
  assign empty               = empty_q;
  assign row_first           = row_first_q;
  assign row_last            = row_last_q;
  assign col_first           = col_first_q;
  assign col_last            = col_last_q;
  assign rd_addr             = rd_addr_q;
  assign lead                = out_row_first_q[6:0];
  assign head_ref            = mc_q & ready_q & ~empty_q & col_in_q & row_in_q;
  assign head_ref_burst_last = burst_last_q;
  assign head_ref_word_first = word_first_q;
  assign vector_en           = vector_load | (step_q != '0) | head_step;

  logic unused_cfg;
  assign unused_cfg = ^cfg_pipe;

  // assertions
`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, take, step_q, ready_q}))
  else $error("%m: unknown start, take or descriptor state");

  a_no_take_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mc_q && take |-> ready_q)
  else $error("%m: head took a pixel before the descriptor was ready");

  a_window_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q && !empty_q |->
      col_first_q <= col_last_q && col_last_q <= width_last_q &&
      row_first_q <= row_last_q && row_last_q <= height_last_q &&
      32'(col_last_q) - 32'(col_first_q) == 32'(out_col_last_q) - 32'(out_col_first_q) &&
      32'(row_last_q) - 32'(row_first_q) == 32'(out_row_last_q) - 32'(out_row_first_q))
  else $error("%m: window outside the frame");

  a_ref_col :
  assert property (@(posedge clk) disable iff (!rst_n) head_ref |->
      32'(ref_col_q) == 32'(head_col) + 2 * 32'(dx_q) && ref_col_q >= col_first_q &&
      ref_col_q <= col_last_q)
  else $error("%m: reference column %0d for head column %0d", ref_col_q, head_col);

  a_ref_row :
  assert property (@(posedge clk) disable iff (!rst_n) head_ref |-> $signed(
      32'(out_row_q)
  ) + 2 * 32'(dy_q) >= 0 && $signed(
      32'(out_row_q)
  ) + 2 * 32'(dy_q) <= $signed(
      32'(height_last_q)
  ))
  else $error("%m: output row %0d has no reference row", out_row_q);

  a_burst_last :
  assert property (@(posedge clk) disable iff (!rst_n) head_ref |->
      burst_last_q == (ref_col_q[6:0] == 7'h7F || ref_col_q == col_last_q) &&
      word_first_q == (ref_col_q[2:0] == 3'h0 || ref_col_q == col_first_q))
  else $error("%m: burst or word flag wrong at reference column %0d", ref_col_q);
`endif

endmodule
