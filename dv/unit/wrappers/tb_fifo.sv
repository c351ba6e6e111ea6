module tb_fifo;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned HARNESSES = 3;

  logic clk;
  int   cycles = 0;
  int   errors      [HARNESSES];
  int   pops_checked[HARNESSES];
  int   fulls_seen  [HARNESSES];
  int   resets_done [HARNESSES];
  int   flushes_done[HARNESSES];
  logic done        [HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // flops, depth not a power of two
  fifo_harness #(
      .WIDTH(16),
      .DEPTH(12),
      .OPS  (40_000),
      .NAME ("flops_16x12"),
      .SEED (1)
  ) h_flops (
      .clk         (clk),
      .errors      (errors[0]),
      .pops_checked(pops_checked[0]),
      .fulls_seen  (fulls_seen[0]),
      .resets_done (resets_done[0]),
      .flushes_done(flushes_done[0]),
      .done        (done[0])
  );

  // one entry
  fifo_harness #(
      .WIDTH(8),
      .DEPTH(1),
      .OPS  (20_000),
      .NAME ("flops_8x1"),
      .SEED (2)
  ) h_single (
      .clk         (clk),
      .errors      (errors[1]),
      .pops_checked(pops_checked[1]),
      .fulls_seen  (fulls_seen[1]),
      .resets_done (resets_done[1]),
      .flushes_done(flushes_done[1]),
      .done        (done[1])
  );

  // RAM with the head pair in flops
  fifo_harness #(
      .WIDTH(64),
      .DEPTH(100),
      .OPS  (40_000),
      .NAME ("ram_64x100"),
      .SEED (3)
  ) h_ram (
      .clk         (clk),
      .errors      (errors[2]),
      .pops_checked(pops_checked[2]),
      .fulls_seen  (fulls_seen[2]),
      .resets_done (resets_done[2]),
      .flushes_done(flushes_done[2]),
      .done        (done[2])
  );

  initial begin
    int total_errors;
    bit all_checked;
    if (h_ram.dut.USE_FLOPS) $error("ram_64x100 was built in flops");
    wait (done[0] && done[1] && done[2]);
    total_errors = h_ram.dut.USE_FLOPS ? 1 : 0;
    all_checked  = 1'b1;
    for (int index = 0; index < HARNESSES; index++) begin
      $display(
          "harness %0d: %0d pops checked, %0d clocks full, %0d resets, %0d flushes, %0d errors",
          index, pops_checked[index], fulls_seen[index], resets_done[index], flushes_done[index],
          errors[index]);
      total_errors += errors[index];
      if (pops_checked[index] == 0 || fulls_seen[index] == 0 || resets_done[index] == 0 ||
          flushes_done[index] == 0) begin
        all_checked = 1'b0;
      end
    end
    $display("errors %0d", total_errors);
    if (total_errors == 0 && all_checked) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
