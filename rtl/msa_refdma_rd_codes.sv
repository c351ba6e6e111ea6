module msa_refdma_rd_codes
  import msa_pkg::*;
#(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned CLAIM_MAX = DEPTH - 16,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 2),
    localparam int unsigned RING_W    = $clog2(DEPTH + 1)
) (
    input  logic                      clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      start,
    // decoder
    input  logic                      push,
    input  logic [MSA_REF_CODE_W-1:0] push_code,
    output logic                      ready,
    // head
    input  logic                      claim,
    output logic                      claim_next_ok,
    // filter
    input  logic                      pop,
    output logic [MSA_REF_CODE_W-1:0] code
);

  typedef logic [MSA_REF_CODE_W-1:0] code_t;
  typedef logic [COUNT_W-1:0] count_t;

  // The oldest code waits in a register of its own, so that the filter reads it from a flop. The
  // queue is flushed at frame start because a frame that stops filtering leaves codes behind.
  logic  [RING_W-1:0] ring_count;
  logic               ring_empty;
  logic               ring_full;
  code_t              ring_code;
  logic               head_valid_q;
  code_t              head_code_q;
  logic               head_load;
  logic               ring_out;
  logic               ring_in;

  assign ready     = ~ring_full;
  assign head_load = ~head_valid_q | pop;
  assign ring_out  = head_load & ~ring_empty;
  assign ring_in   = push & ~(head_load & ring_empty);

  msa_fifo #(
      .WIDTH(MSA_REF_CODE_W),
      .DEPTH(DEPTH)
  ) u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(start),
      .push (ring_in),
      .wdata(push_code),
      .pop  (ring_out),
      .rdata(ring_code),
      .empty(ring_empty),
      .full (ring_full),
      .count(ring_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_valid_q <= 1'b0;
    else if (start) head_valid_q <= 1'b0;
    else if (head_load) head_valid_q <= ring_out | push;
  end

  always_ff @(posedge clk) begin
    if (ring_out) head_code_q <= ring_code;
    else if (head_load && push) head_code_q <= push_code;
  end

  assign code = head_code_q;

  // codes that no pixel has claimed yet
  count_t unclaimed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclaimed_q <= '0;
    end else if (start) begin
      unclaimed_q <= '0;
    end else if (push != claim) begin
      unclaimed_q <= push ? unclaimed_q + 1'b1 : unclaimed_q - 1'b1;
    end
  end

  always_comb begin
    if (claim) claim_next_ok = unclaimed_q >= count_t'(2) || (unclaimed_q != '0 && push);
    else claim_next_ok = unclaimed_q != '0 || push;
  end

  // assertions
`ifndef SYNTHESIS
  count_t held;
  assign held = count_t'(ring_count) + count_t'(head_valid_q);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, push, claim, pop}))
  else $error("%m: unknown control");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ready)
  else $error("%m: code pushed into a full queue");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid_q)
  else $error("%m: filter reads a code that is not there");

  a_claim_held :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> unclaimed_q != '0)
  else $error("%m: pixel taken before its code");

  a_claims_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unclaimed_q <= held)
  else $error("%m: more unclaimed codes than codes held");

  // the queue was sized for the codes between the head and the filter
  a_claims_fit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held - unclaimed_q) <= CLAIM_MAX)
  else $error("%m: %0d codes claimed and not yet read", held - unclaimed_q);

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) !ring_empty |-> head_valid_q)
  else $error("%m: queued codes behind an empty head");
`endif

endmodule
