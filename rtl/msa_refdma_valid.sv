module msa_refdma_valid
  import msa_pkg::*;
(
    input  logic clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic frame_start,
    input  logic frame_tnr,
    input  logic key_same,
    input  logic frame_bad,
    input  logic frame_done,
    input  logic frame_end,
    input  logic frame_bad_event,
    input  logic commit_disabled,
    input  logic wr_error,
    output logic ref_valid,
    output logic frame_filters
);

  logic in_frame_q;
  logic tnr_q;
  logic done_q;
  logic clean_q;
  logic valid_q;
  logic filters_q;
  logic spoil;
  logic valid_next;
  logic filters_now;

  // Any of these clears the reference at once. In the frame_start clock it counts against the
  // entering frame, which then neither filters nor validates. In the frame_end clock it counts
  // against the ending frame, which then leaves the reference invalid.
  assign spoil = frame_bad_event | commit_disabled | wr_error;

  always_comb begin
    valid_next = valid_q;
    if (frame_end && in_frame_q) valid_next = tnr_q & (done_q | frame_done) & clean_q;
    if (spoil) valid_next = 1'b0;
  end

  assign filters_now = frame_tnr & key_same & ~frame_bad & valid_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      tnr_q      <= 1'b0;
      done_q     <= 1'b0;
      clean_q    <= 1'b0;
      valid_q    <= 1'b0;
      filters_q  <= 1'b0;
    end else begin
      valid_q <= valid_next;
      if (frame_start) begin
        in_frame_q <= 1'b1;
        tnr_q      <= frame_tnr;
        done_q     <= 1'b0;
        clean_q    <= ~spoil;
        filters_q  <= filters_now;
      end else begin
        if (frame_end) in_frame_q <= 1'b0;
        if (frame_done) done_q <= 1'b1;
        if (spoil) clean_q <= 1'b0;
      end
    end
  end

  assign ref_valid     = valid_q;
  assign frame_filters = frame_start ? filters_now : filters_q;

  // assertions
`ifndef SYNTHESIS
  a_valid_needs_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_q && valid_next |-> frame_end && tnr_q)
  else $error("%m: reference became valid outside the end of a frame with TNR_EN");

  a_filters_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start && filters_now |-> valid_next)
  else $error("%m: frame filters without a valid reference");

  // clk is the ungated aclk, which runs through a core reset, so disable iff sees every reset
  a_spoil_clears :
  assert property (@(posedge clk) disable iff (!rst_n) spoil |=> !valid_q)
  else $error("%m: reference still valid after a clearing event");

  a_start_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !in_frame_q || frame_end)
  else $error("%m: frame entered before the previous one ended");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {frame_start, frame_end, frame_done, spoil}
  ))
  else $error("%m: unknown frame control");
`endif

endmodule
