module tb_ram_1r1w;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned HARNESSES = 6;

  logic clk;
  int   cycles = 0;
  int   errors            [HARNESSES];
  int   reads_checked     [HARNESSES];
  int   collisions_checked[HARNESSES];
  int   holds_checked     [HARNESSES];
  logic done              [HARNESSES];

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
  ram_1r1w_harness #(
      .WIDTH(8),
      .DEPTH(16),
      .OPS  (20_000),
      .NAME ("flops_8x16"),
      .SEED (1)
  ) h_flops (
      .clk               (clk),
      .errors            (errors[0]),
      .reads_checked     (reads_checked[0]),
      .collisions_checked(collisions_checked[0]),
      .holds_checked     (holds_checked[0]),
      .done              (done[0])
  );

  // histogram bank
  ram_1r1w_harness #(
      .WIDTH(24),
      .DEPTH(256),
      .OPS  (20_000),
      .NAME ("histogram_24x256"),
      .SEED (2)
  ) h_histogram (
      .clk               (clk),
      .errors            (errors[1]),
      .reads_checked     (reads_checked[1]),
      .collisions_checked(collisions_checked[1]),
      .holds_checked     (holds_checked[1]),
      .done              (done[1])
  );

  // reference write buffer
  ram_1r1w_harness #(
      .WIDTH(128),
      .DEPTH(64),
      .OPS  (20_000),
      .NAME ("write_buffer_128x64"),
      .SEED (3)
  ) h_write_buffer (
      .clk               (clk),
      .errors            (errors[2]),
      .reads_checked     (reads_checked[2]),
      .collisions_checked(collisions_checked[2]),
      .holds_checked     (holds_checked[2]),
      .done              (done[2])
  );

  // three rows, depth not a power of two
  ram_1r1w_harness #(
      .WIDTH(64),
      .DEPTH(300),
      .OPS  (20_000),
      .NAME ("rows_64x300"),
      .SEED (4)
  ) h_rows (
      .clk               (clk),
      .errors            (errors[3]),
      .reads_checked     (reads_checked[3]),
      .collisions_checked(collisions_checked[3]),
      .holds_checked     (holds_checked[3]),
      .done              (done[3])
  );

  // flops at the largest size kept in flops
  ram_1r1w_harness #(
      .WIDTH(64),
      .DEPTH(64),
      .OPS  (20_000),
      .NAME ("flops_64x64"),
      .SEED (5)
  ) h_flops_large (
      .clk               (clk),
      .errors            (errors[4]),
      .reads_checked     (reads_checked[4]),
      .collisions_checked(collisions_checked[4]),
      .holds_checked     (holds_checked[4]),
      .done              (done[4])
  );

  // three columns of the narrowest macro
  ram_1r1w_harness #(
      .WIDTH(138),
      .DEPTH(32),
      .OPS  (20_000),
      .NAME ("columns_138x32"),
      .SEED (6)
  ) h_columns (
      .clk               (clk),
      .errors            (errors[5]),
      .reads_checked     (reads_checked[5]),
      .collisions_checked(collisions_checked[5]),
      .holds_checked     (holds_checked[5]),
      .done              (done[5])
  );

  // tiling expected from the platform register-file list: fewest macros, then least waste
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
    check_tiling("histogram_24x256", h_histogram.dut.g_macros.TILE_DEPTH,
                 h_histogram.dut.g_macros.TILE_WIDTH, h_histogram.dut.g_macros.ROWS,
                 h_histogram.dut.g_macros.COLS, 128, 64, 2, 1, tiling_errors);
    check_tiling("write_buffer_128x64", h_write_buffer.dut.g_macros.TILE_DEPTH,
                 h_write_buffer.dut.g_macros.TILE_WIDTH, h_write_buffer.dut.g_macros.ROWS,
                 h_write_buffer.dut.g_macros.COLS, 64, 64, 1, 2, tiling_errors);
    check_tiling("rows_64x300", h_rows.dut.g_macros.TILE_DEPTH, h_rows.dut.g_macros.TILE_WIDTH,
                 h_rows.dut.g_macros.ROWS, h_rows.dut.g_macros.COLS, 128, 64, 3, 1, tiling_errors);
    check_tiling("columns_138x32", h_columns.dut.g_macros.TILE_DEPTH,
                 h_columns.dut.g_macros.TILE_WIDTH, h_columns.dut.g_macros.ROWS,
                 h_columns.dut.g_macros.COLS, 32, 46, 1, 3, tiling_errors);

    wait (done[0] && done[1] && done[2] && done[3] && done[4] && done[5]);
    total_errors = tiling_errors;
    all_checked  = 1'b1;
    for (int index = 0; index < HARNESSES; index++) begin
      $display(
          "harness %0d: %0d reads checked (%0d against a write), %0d holds checked, %0d errors",
          index, reads_checked[index], collisions_checked[index], holds_checked[index],
          errors[index]);
      total_errors += errors[index];
      if (reads_checked[index] == 0 || collisions_checked[index] == 0 ||
          holds_checked[index] == 0) begin
        all_checked = 1'b0;
      end
    end
    $display("errors %0d", total_errors);
    if (total_errors == 0 && all_checked) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
