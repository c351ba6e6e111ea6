module tb_refdma_rd_codes;
  import msa_pkg::*;

  localparam int unsigned DEPTH = 64;

  logic        clk;
  logic        rst_n;
  logic        start;
  logic        push;
  logic [15:0] push_code;
  logic        ready;
  logic        claim;
  logic        claim_next_ok;
  logic        pop;
  logic [15:0] code;

  msa_refdma_rd_codes #(
      .DEPTH(DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .push         (push),
      .push_code    (push_code),
      .ready        (ready),
      .claim        (claim),
      .claim_next_ok(claim_next_ok),
      .pop          (pop),
      .code         (code)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned clocks;
  int unsigned push_percent;
  int unsigned claim_percent;
  int unsigned pop_delay;
  int unsigned errors;
  int unsigned checks;
  int unsigned pops_done;
  int unsigned tight_claims;
  int unsigned full_clocks;
  longint      cycle;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 30) $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // The head claims a code only when the registered flag says one is there, as the reference DMA
  // does, and the filter reads each claimed code a fixed delay later.
  logic   [15:0] pushed    [$];
  longint        due       [$];
  logic          ready_q;
  int            unclaimed;
  int            next_code;

  initial begin
    clocks        = 50000;
    push_percent  = 60;
    claim_percent = 90;
    pop_delay     = 35;
    void'($value$plusargs("clocks=%d", clocks));
    void'($value$plusargs("push_percent=%d", push_percent));
    void'($value$plusargs("claim_percent=%d", claim_percent));
    void'($value$plusargs("pop_delay=%d", pop_delay));
    errors       = 0;
    checks       = 0;
    pops_done    = 0;
    tight_claims = 0;
    full_clocks  = 0;
    cycle        = 0;
    unclaimed    = 0;
    next_code    = 0;
    ready_q      = 1'b0;
    start        = 1'b0;
    push         = 1'b0;
    push_code    = '0;
    claim        = 1'b0;
    pop          = 1'b0;
    rst_n        = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int clock = 0; clock < clocks; clock++) begin
      // a frame start every few thousand clocks, with codes left behind
      start     = clock % 5000 == 4999;
      push      = !start && ready && chance(push_percent);
      push_code = 16'(next_code);
      claim     = !start && ready_q && chance(claim_percent);
      pop       = !start && due.size() != 0 && due[0] <= cycle;
      @(posedge clk);
      if (!ready) full_clocks++;
      if (pop) begin
        check(code === pushed[0], $sformatf("code %04h, expected %04h", code, pushed[0]));
        void'(pushed.pop_front());
        void'(due.pop_front());
        pops_done++;
      end
      if (claim) begin
        check(unclaimed > 0, "claim without a code");
        if (unclaimed == 1 && !push) tight_claims++;
        unclaimed--;
        due.push_back(cycle + pop_delay);
      end
      if (push) begin
        pushed.push_back(push_code);
        unclaimed++;
        next_code++;
      end
      ready_q = !start && claim_next_ok;
      if (start) begin
        pushed.delete();
        due.delete();
        unclaimed = 0;
        ready_q   = 1'b0;
      end
      @(negedge clk);
      cycle++;
    end
    $display("pops %0d, claims that took the last code %0d, clocks full %0d", pops_done,
             tight_claims, full_clocks);
    if ($test$plusargs("need_tight")) check(tight_claims != 0, "no claim took the last code");
    if ($test$plusargs("need_full")) check(full_clocks != 0, "the queue never filled");
    check(pops_done > clocks / 4, "too few codes read");
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
