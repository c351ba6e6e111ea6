module tb_axi_mem_mc;
  import msa_pkg::*;
  import msa_model_pkg::*;
  import msa_tb_pkg::*;

  localparam int WIDTH = 512;
  localparam int HEIGHT = 6;
  localparam int BURSTS = WIDTH / 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  msa_axi_req_t req;
  msa_axi_rsp_t rsp;
  int r_lasts;
  int b_count;
  int next_id;
  int sections;
  int surprises;

  msa_axi_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (rsp)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rsp.r_valid && req.r_ready && rsp.r.last) r_lasts++;
    if (rsp.b_valid && req.b_ready) b_count++;
  end

  function automatic msa_axi_ax_t burst_ax(longint unsigned addr, int beats);
    msa_axi_ax_t ax = '0;
    ax.id = 4'(next_id);
    ax.addr = 32'(addr);
    ax.len = 8'(beats - 1);
    ax.size = 3'd4;
    ax.burst = MSA_AXI_BURST_INCR;
    next_id = (next_id + 1) % 16;
    return ax;
  endfunction

  // one burst at a time, its response awaited
  task automatic read_burst(longint unsigned addr, int beats);
    int target = r_lasts + 1;
    req.ar <= burst_ax(addr, beats);
    req.ar_valid <= 1'b1;
    @(posedge clk);
    while (!rsp.ar_ready) @(posedge clk);
    req.ar_valid <= 1'b0;
    while (r_lasts < target) @(posedge clk);
  endtask

  task automatic write_burst(longint unsigned addr, logic [127:0] data[$]);
    int target = b_count + 1;
    req.aw <= burst_ax(addr, data.size());
    req.aw_valid <= 1'b1;
    @(posedge clk);
    while (!rsp.aw_ready) @(posedge clk);
    req.aw_valid <= 1'b0;
    foreach (data[j]) begin
      req.w.data <= data[j];
      req.w.strb <= '1;
      req.w.last <= (j == data.size() - 1);
      req.w_valid <= 1'b1;
      @(posedge clk);
      while (!rsp.w_ready) @(posedge clk);
    end
    req.w_valid <= 1'b0;
    while (b_count < target) @(posedge clk);
  endtask

  function automatic longint unsigned burst_addr(msa_cfg_t cfg, bit buffer, int row, int burst);
    return longint'(msa_model_buffer_base(cfg, buffer)) + longint'(row) * longint'(cfg.ref_stride) + 256 * burst;
  endfunction

  // uncompressed burst b of row r holding the codes of the frame
  task automatic write_codes(msa_cfg_t cfg, bit buffer, logic [15:0] codes[], int row, int burst);
    logic [127:0] data[$];
    for (int j = 0; j < 16; j++) begin
      logic [127:0] beat;
      for (int k = 0; k < 8; k++) beat[16*k+:16] = codes[row*WIDTH+128*burst+8*j+k];
      data.push_back(beat);
    end
    write_burst(burst_addr(cfg, buffer, row, burst), data);
  endtask

  task automatic write_frame(msa_cfg_t cfg, bit buffer, logic [15:0] codes[]);
    for (int row = 0; row < HEIGHT; row++)
      for (int burst = 0; burst < BURSTS; burst++) write_codes(cfg, buffer, codes, row, burst);
  endtask

  task automatic write_comp_frame(msa_cfg_t cfg, bit buffer, logic [15:0] codes[], output int lengths[]);
    logic [15:0] row_codes[] = new[WIDTH];
    logic [127:0] beats[];
    int raw_start;
    lengths = new[HEIGHT];
    for (int row = 0; row < HEIGHT; row++) begin
      for (int col = 0; col < WIDTH; col++) row_codes[col] = codes[row*WIDTH+col];
      msa_model_ref_encode_row(row_codes, beats, lengths[row], raw_start);
      for (int j = 0; j < msa_model_ref_bursts(lengths[row]); j++) begin
        logic [127:0] data[$];
        for (int k = 16 * j; k < lengths[row] && k < 16 * j + 16; k++) data.push_back(beats[k]);
        write_burst(burst_addr(cfg, buffer, row, j), data);
      end
    end
  endtask

  function automatic void make_codes(int seed, output logic [15:0] codes[]);
    codes = new[WIDTH * HEIGHT];
    foreach (codes[i]) codes[i] = 16'(1000 + 3 * seed + (i % WIDTH) + 7 * (i / WIDTH));
  endfunction

  task automatic expect_errors(string what, int errors_then, int expected);
    int raised = int'(errors) - errors_then;
    $display("%s: %0d errors raised, %0d expected", what, raised, expected);
    if (raised != expected) begin
      surprises++;
      $display("MISMATCH %s", what);
    end
    sections++;
  endtask

  function automatic msa_ref_frame new_frame(string name, msa_cfg_t cfg, bit read_buffer, bit write_buffer);
    msa_ref_frame f = new(name, cfg);
    f.set_buffers(cfg, read_buffer, write_buffer);
    u_mem.expect_frame(f);
    return f;
  endfunction

  function automatic msa_cfg_t frame_cfg(int dx, int dy, bit mc, bit comp);
    msa_cfg_t cfg = msa_model_default_cfg();
    cfg.enable = 1'b1;
    cfg.tnr_en = 1'b1;
    cfg.mc = mc;
    cfg.ref_comp = comp;
    cfg.width = 12'(WIDTH);
    cfg.height = 12'(HEIGHT);
    cfg.ref_base = 32'h0004_0000;
    cfg.ref_base_b = 32'h0005_0000;
    cfg.ref_stride = 24'h00_0800;
    cfg.mc_dx = MSA_MC_DX_W'(dx);
    cfg.mc_dy = MSA_MC_DY_W'(dy);
    return cfg;
  endfunction

  // the window's reads in raster order, with the given bursts swapped or added
  task automatic read_window(msa_cfg_t cfg, bit buffer, string fault);
    int r0;
    int r1;
    int c0;
    int c1;
    bit empty;
    msa_model_mc_window(cfg, r0, r1, c0, c1, empty);
    if (fault == "outside") read_burst(burst_addr(cfg, buffer, r0, c0 / 128 - 1), 16);
    for (int row = r0; row <= r1; row++) begin
      for (int burst = c0 / 128; burst <= c1 / 128; burst++) begin
        if (fault == "order" && row == r1 && burst == c1 / 128 - 1) continue;
        read_burst(burst_addr(cfg, buffer, row, burst), 16);
        if (fault == "order" && row == r1 && burst == c1 / 128) read_burst(burst_addr(cfg, buffer, row, burst - 1), 16);
        if (fault == "twice" && row == r0 && burst == c0 / 128) read_burst(burst_addr(cfg, buffer, row, burst), 16);
      end
    end
    if (fault == "outside") read_burst(burst_addr(cfg, buffer, r1 + 1, c0 / 128), 16);
  endtask

  task automatic check_reads(string what, msa_ref_frame f, msa_cfg_t cfg, int lengths[]);
    longint expected = msa_model_mc_read_bytes(cfg, lengths);
    $display("%s: %0d bytes read, the model reads %0d", what, f.read_bytes, expected);
    if (f.read_bytes != expected) begin
      surprises++;
      $display("MISMATCH %s read bytes", what);
    end
  endtask

  initial begin
    msa_cfg_t     cfg;
    logic [15:0]  codes[8][];
    logic [15:0]  decoded[];
    msa_ref_frame f;
    int           none[];
    int           lengths[];
    int           rewritten[];
    int           errors_then;
    int           wrong;

    req = '0;
    req.r_ready = 1'b1;
    req.b_ready = 1'b1;
    u_mem.set_latency(5, 40, 5, 40);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    foreach (codes[n]) make_codes(n, codes[n]);

    // the first frame with MC writes buffer 1 only
    cfg = frame_cfg(1, 1, 1'b1, 1'b0);
    f = new_frame("first", cfg, 1'b0, 1'b1);
    errors_then = int'(errors);
    write_frame(cfg, 1'b1, codes[0]);
    expect_errors("first", errors_then, 0);
    if (f.written_count() != WIDTH * HEIGHT) begin
      surprises++;
      $display("MISMATCH first: %0d pixels written", f.written_count());
    end

    // DX 64 DY -1: rows 0 to 3 of buffer 1, bursts 1 to 3, with writes of buffer 0 before and between
    cfg = frame_cfg(64, -1, 1'b1, 1'b0);
    f = new_frame("window", cfg, 1'b1, 1'b0);
    errors_then = int'(errors);
    write_codes(cfg, 1'b0, codes[1], 0, 0);
    read_window(cfg, 1'b1, "none");
    for (int row = 0; row < HEIGHT; row++)
      for (int burst = 0; burst < BURSTS; burst++) if (row != 0 || burst != 0) write_codes(cfg, 1'b0, codes[1], row, burst);
    expect_errors("window", errors_then, 0);
    check_reads("window", f, cfg, none);
    wrong = 0;
    foreach (f.prev_ref[i]) wrong += (f.prev_ref[i] !== codes[0][i]);
    if (wrong != 0) begin
      surprises++;
      $display("MISMATCH window: %0d codes of buffer 1 differ from those the first frame wrote", wrong);
    end

    // a burst left of the window and a row below it, each flagged
    f = new_frame("outside", cfg, 1'b0, 1'b1);
    errors_then = int'(errors);
    read_window(cfg, 1'b0, "outside");
    write_frame(cfg, 1'b1, codes[2]);
    expect_errors("outside", errors_then, 2);

    // two bursts of the last row swapped: two reads off the raster order
    f = new_frame("order", cfg, 1'b1, 1'b0);
    errors_then = int'(errors);
    read_window(cfg, 1'b1, "order");
    write_frame(cfg, 1'b0, codes[3]);
    expect_errors("order", errors_then, 2);

    // a burst read twice
    f = new_frame("twice", cfg, 1'b0, 1'b1);
    errors_then = int'(errors);
    read_window(cfg, 1'b0, "twice");
    write_frame(cfg, 1'b1, codes[4]);
    expect_errors("twice", errors_then, 2);

    // in place on buffer 1 after frames with MC
    cfg = frame_cfg(0, 0, 1'b0, 1'b0);
    f = new_frame("in_place", cfg, 1'b1, 1'b1);
    errors_then = int'(errors);
    for (int row = 0; row < HEIGHT; row++) begin
      for (int burst = 0; burst < BURSTS; burst++) read_burst(burst_addr(cfg, 1'b1, row, burst), 16);
      for (int burst = 0; burst < BURSTS; burst++) write_codes(cfg, 1'b1, codes[5], row, burst);
    end
    expect_errors("in_place", errors_then, 0);
    check_reads("in_place", f, cfg, none);

    // an empty window, writes only; then a compressed frame with MC that writes only
    cfg = frame_cfg(0, 3, 1'b1, 1'b0);
    f = new_frame("empty", cfg, 1'b1, 1'b0);
    errors_then = int'(errors);
    write_frame(cfg, 1'b0, codes[6]);
    expect_errors("empty", errors_then, 0);
    cfg = frame_cfg(0, 1, 1'b1, 1'b1);
    f = new_frame("comp_first", cfg, 1'b0, 1'b1);
    errors_then = int'(errors);
    write_comp_frame(cfg, 1'b1, codes[7], lengths);
    u_mem.comp_check_frame(f, codes[7], FILTER_NONE, HEIGHT);
    expect_errors("comp_first", errors_then, 0);

    // compressed DY 1: rows 2 to 5 of buffer 1 whole, against the lengths of the frame before
    cfg = frame_cfg(-3, 1, 1'b1, 1'b1);
    f = new_frame("comp_window", cfg, 1'b1, 1'b0);
    errors_then = int'(errors);
    for (int row = 2; row < HEIGHT; row++)
      for (int j = 0; j < msa_model_ref_bursts(lengths[row]); j++)
        read_burst(burst_addr(cfg, 1'b1, row, j), msa_model_ref_burst_beats(lengths[row], j));
    write_comp_frame(cfg, 1'b0, codes[0], rewritten);
    u_mem.comp_prev_ref(f, decoded);
    wrong = 0;
    for (int i = 2 * WIDTH; i < WIDTH * HEIGHT; i++) wrong += (decoded[i] !== codes[7][i]);
    u_mem.comp_check_frame(f, codes[0], FILTER_ALL, HEIGHT);
    expect_errors("comp_window", errors_then, 0);
    check_reads("comp_window", f, cfg, lengths);
    if (wrong != 0) begin
      surprises++;
      $display("MISMATCH comp_window: %0d codes decoded from buffer 1 differ", wrong);
    end

    $display("memory model motion-compensation self-test: %0d sections, %0d mismatches", sections, surprises);
    if (surprises == 0 && sections == 9) $display("TEST PASSED");
    else $error("memory model motion-compensation self-test failed");
    $finish;
  end

endmodule
