module msa_refdma_walk
  import msa_pkg::*;
(
    input  logic                 clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 start,
    input  logic                 step,
    input  logic [MSA_COL_W-1:0] col_first,
    input  logic [MSA_COL_W-1:0] col_before_last,
    output logic [MSA_COL_W-1:0] col,
    output logic                 burst_last,
    output logic                 row_last
);

  // The flags of the pixel at col are worked out while the previous pixel steps, so that a step
  // finds them in flops. A row holds at least two columns, so its first column is never its last
  // and never ends a burst, because it is even.
  logic [MSA_COL_W-1:0] col_q;
  logic                 burst_last_q;
  logic                 row_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q        <= '0;
      burst_last_q <= 1'b0;
      row_last_q   <= 1'b0;
    end else if (start) begin
      col_q        <= col_first;
      burst_last_q <= 1'b0;
      row_last_q   <= 1'b0;
    end else if (step) begin
      col_q        <= row_last_q ? col_first : col_q + 1'b1;
      burst_last_q <= ~row_last_q & (col_q[6:0] == 7'h7E | col_q == col_before_last);
      row_last_q   <= ~row_last_q & (col_q == col_before_last);
    end
  end

  assign col        = col_q;
  assign burst_last = burst_last_q;
  assign row_last   = row_last_q;

  // assertions
`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, step}))
  else $error("%m: unknown start or step");

  a_flags_at_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_last_q |-> burst_last_q && col_q == col_before_last + 1'b1)
  else $error("%m: row end at column %0d", col_q);

  a_first_even :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !col_first[0])
  else $error("%m: odd first column %0d", col_first);
`endif

endmodule
