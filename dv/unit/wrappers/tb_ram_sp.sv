module tb_ram_sp;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned HARNESSES = 5;

  logic clk;
  int   cycles = 0;
  int   errors       [HARNESSES];
  int   reads_checked[HARNESSES];
  int   holds_checked[HARNESSES];
  logic done         [HARNESSES];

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

  // flops
  ram_sp_harness #(
      .WIDTH(8),
      .DEPTH(16),
      .OPS  (20_000),
      .NAME ("flops_8x16"),
      .SEED (1)
  ) h_flops (
      .clk          (clk),
      .errors       (errors[0]),
      .reads_checked(reads_checked[0]),
      .holds_checked(holds_checked[0]),
      .done         (done[0])
  );

  // line buffer
  ram_sp_harness #(
      .WIDTH(104),
      .DEPTH(480),
      .OPS  (30_000),
      .NAME ("line_104x480"),
      .SEED (2)
  ) h_line (
      .clk          (clk),
      .errors       (errors[1]),
      .reads_checked(reads_checked[1]),
      .holds_checked(holds_checked[1]),
      .done         (done[1])
  );

  // stagger buffer
  ram_sp_harness #(
      .WIDTH(104),
      .DEPTH(16800),
      .OPS  (60_000),
      .NAME ("stagger_104x16800"),
      .SEED (3)
  ) h_stagger (
      .clk          (clk),
      .errors       (errors[2]),
      .reads_checked(reads_checked[2]),
      .holds_checked(holds_checked[2]),
      .done         (done[2])
  );

  // reference read buffer
  ram_sp_harness #(
      .WIDTH(128),
      .DEPTH(480),
      .OPS  (30_000),
      .NAME ("reference_128x480"),
      .SEED (4)
  ) h_reference (
      .clk          (clk),
      .errors       (errors[3]),
      .reads_checked(reads_checked[3]),
      .holds_checked(holds_checked[3]),
      .done         (done[3])
  );

  // narrow and shallow against one macro
  ram_sp_harness #(
      .WIDTH(20),
      .DEPTH(300),
      .OPS  (20_000),
      .NAME ("odd_20x300"),
      .SEED (5)
  ) h_odd (
      .clk          (clk),
      .errors       (errors[4]),
      .reads_checked(reads_checked[4]),
      .holds_checked(holds_checked[4]),
      .done         (done[4])
  );

  // tiling expected from the platform macro list: fewest macros, then least waste
  task automatic check_tiling(input string name, input int tile_depth, input int tile_width,
                              input int rows, input int cols, input int expected_depth,
                              input int expected_width, input int expected_rows,
                              input int expected_cols, inout int failures);
    $display("%s: %0d x %0d tiles of %0d words x %0d bits", name, rows, cols, tile_depth,
             tile_width);
    if (tile_depth != expected_depth || tile_width != expected_width || rows != expected_rows ||
        cols != expected_cols) begin
      failures++;
      $error("%s: expected %0d x %0d tiles of %0d x %0d", name, expected_rows, expected_cols,
             expected_depth, expected_width);
    end
  endtask

  initial begin
    int total_errors;
    int tiling_errors;
    bit all_checked;
    tiling_errors = 0;
    check_tiling("line_104x480", h_line.dut.g_macros.TILE_DEPTH, h_line.dut.g_macros.TILE_WIDTH,
                 h_line.dut.g_macros.ROWS, h_line.dut.g_macros.COLS, 256, 128, 2, 1, tiling_errors);
    check_tiling("stagger_104x16800", h_stagger.dut.g_macros.TILE_DEPTH,
                 h_stagger.dut.g_macros.TILE_WIDTH, h_stagger.dut.g_macros.ROWS,
                 h_stagger.dut.g_macros.COLS, 2048, 39, 9, 3, tiling_errors);
    check_tiling("reference_128x480", h_reference.dut.g_macros.TILE_DEPTH,
                 h_reference.dut.g_macros.TILE_WIDTH, h_reference.dut.g_macros.ROWS,
                 h_reference.dut.g_macros.COLS, 256, 128, 2, 1, tiling_errors);
    check_tiling("odd_20x300", h_odd.dut.g_macros.TILE_DEPTH, h_odd.dut.g_macros.TILE_WIDTH,
                 h_odd.dut.g_macros.ROWS, h_odd.dut.g_macros.COLS, 2048, 39, 1, 1, tiling_errors);

    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    total_errors = tiling_errors;
    all_checked  = 1'b1;
    for (int index = 0; index < HARNESSES; index++) begin
      $display("harness %0d: %0d reads checked, %0d holds checked, %0d errors", index,
               reads_checked[index], holds_checked[index], errors[index]);
      total_errors += errors[index];
      if (reads_checked[index] == 0 || holds_checked[index] == 0) all_checked = 1'b0;
    end
    $display("errors %0d", total_errors);
    if (total_errors == 0 && all_checked) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
