module tb_axi_mem;
  import msa_pkg::*;
  import msa_model_pkg::*;
  import msa_tb_pkg::*;

  localparam int WIDTH = 512;
  localparam int HEIGHT = 4;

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

  task automatic read_burst(longint unsigned addr, int beats);
    req.ar <= burst_ax(addr, beats);
    req.ar_valid <= 1'b1;
    @(posedge clk);
    while (!rsp.ar_ready) @(posedge clk);
    req.ar_valid <= 1'b0;
  endtask

  task automatic write_burst(longint unsigned addr, logic [127:0] data[$]);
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
  endtask

  task automatic wait_reads(int count);
    while (r_lasts < count) @(posedge clk);
  endtask

  task automatic wait_writes(int count);
    while (b_count < count) @(posedge clk);
  endtask

  function automatic longint unsigned row_addr(msa_cfg_t cfg, int row);
    return longint'(cfg.ref_base) + longint'(row) * longint'(cfg.ref_stride);
  endfunction

  // the bursts of a row of the given length, all returned errors_then the task ends
  task automatic read_row(msa_cfg_t cfg, int row, int length);
    int target = r_lasts + msa_model_ref_bursts(length);
    for (int j = 0; j < msa_model_ref_bursts(length); j++)
      read_burst(row_addr(cfg, row) + 256 * j, msa_model_ref_burst_beats(length, j));
    wait_reads(target);
  endtask

  // a row written burst by burst in the given order, each burst's response awaited
  task automatic write_row(msa_cfg_t cfg, int row, logic [127:0] beats[], int order[$] = {});
    int bursts = (beats.size() + 15) / 16;
    if (order.size() == 0) for (int j = 0; j < bursts; j++) order.push_back(j);
    foreach (order[n]) begin
      logic [127:0] data[$];
      int j = order[n];
      for (int k = 16 * j; k < beats.size() && k < 16 * j + 16; k++) data.push_back(beats[k]);
      write_burst(row_addr(cfg, row) + 256 * j, data);
      wait_writes(b_count + 1);
    end
  endtask

  // flat, ramp, random and half flat, half random rows
  function automatic void make_codes(int seed, output logic [15:0] codes[]);
    codes = new[WIDTH * HEIGHT];
    for (int col = 0; col < WIDTH; col++) begin
      codes[col] = 16'(1000 + seed);
      codes[WIDTH+col] = 16'(200 + 5 * col + seed);
      codes[2*WIDTH+col] = 16'($urandom_range(0, 65535));
      codes[3*WIDTH+col] = (col < WIDTH / 2) ? 16'(3000 + seed) : 16'($urandom_range(0, 65535));
    end
  endfunction

  function automatic void row_beats(logic [15:0] codes[], int row, output logic [127:0] beats[],
                                    output int length);
    logic [15:0] row_codes[] = new[WIDTH];
    int raw_start;
    for (int col = 0; col < WIDTH; col++) row_codes[col] = codes[row*WIDTH+col];
    msa_model_ref_encode_row(row_codes, beats, length, raw_start);
  endfunction

  // errors raised by a step against those it must raise
  task automatic expect_errors(string what, int errors_then, int expected);
    int raised = int'(errors) - errors_then;
    $display("%s: %0d errors raised, %0d expected", what, raised, expected);
    if (raised != expected) begin
      surprises++;
      $display("MISMATCH %s", what);
    end
  endtask

  function automatic msa_ref_frame new_frame(string name, msa_cfg_t cfg);
    msa_ref_frame f = new(name, cfg);
    u_mem.expect_frame(f);
    return f;
  endfunction

  // A frame that reads every row of the stored frame, then writes it, with a fault on the way:
  // "none", "write_before_read", "write_during_read", "flip", "burst_order" or "long_row"
  task automatic filtering_frame(msa_cfg_t cfg, msa_ref_frame f, int old_lengths[], logic [15:0] codes[],
                                 string fault);
    logic [127:0] beats[];
    int length;
    for (int row = 0; row < HEIGHT; row++) begin
      row_beats(codes, row, beats, length);
      if (fault == "write_before_read" && row == 1) begin
        write_row(cfg, row, beats);
        read_row(cfg, row, old_lengths[row]);
        continue;
      end
      if (fault == "write_during_read" && row == 0) begin
        int target = r_lasts + 1;
        read_burst(row_addr(cfg, row), old_lengths[row]);
        write_row(cfg, row, beats);
        wait_reads(target);
        continue;
      end
      read_row(cfg, row, old_lengths[row]);
      if (fault == "flip" && row == 2) beats[0][77] = ~beats[0][77];
      if (fault == "long_row" && row == 0) beats = new[length + 1] (beats);
      if (fault == "burst_order" && row == 2) write_row(cfg, row, beats, '{0, 1, 3, 2});
      else write_row(cfg, row, beats);
    end
  endtask

  initial begin
    msa_cfg_t     cfg;
    logic [15:0]  codes[7][];
    logic [15:0]  decoded[];
    logic [127:0] beats[];
    msa_ref_frame frames[7];
    int           lengths[$];
    int           length;
    int           errors_then;
    int           wrong;
    string        faults[6] = '{"none", "write_before_read", "write_during_read", "flip", "burst_order", "long_row"};
    int           expected[6] = '{0, 6, 2, 1, 2, 2};

    req = '0;
    req.r_ready = 1'b1;
    req.b_ready = 1'b1;
    cfg = msa_model_default_cfg();
    cfg.enable = 1'b1;
    cfg.tnr_en = 1'b1;
    cfg.ref_comp = 1'b1;
    cfg.width = 12'(WIDTH);
    cfg.height = 12'(HEIGHT);
    cfg.ref_base = 32'h0004_0000;
    cfg.ref_stride = 24'h00_0800;
    u_mem.set_latency(5, 40, 5, 40);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    foreach (codes[n]) make_codes(n, codes[n]);

    // a frame that only writes
    frames[0] = new_frame("write_only", cfg);
    errors_then = int'(errors);
    for (int row = 0; row < HEIGHT; row++) begin
      row_beats(codes[0], row, beats, length);
      lengths.push_back(length);
      write_row(cfg, row, beats);
    end
    u_mem.comp_check_frame(frames[0], codes[0], FILTER_NONE, HEIGHT);
    expect_errors("write_only", errors_then, 0);
    $display("row lengths %p", lengths);
    // a flat row of 64 blocks takes 37 + 5 x 63 = 352 bits
    if (lengths[0] != 3 || lengths[2] != WIDTH / 8) begin
      surprises++;
      $display("MISMATCH the flat row is not three beats or the random row not W/8 beats");
    end
    sections++;

    // filtering frames, each reading the one errors_then it
    foreach (faults[n]) begin
      frames[n+1] = new_frame(faults[n], cfg);
      errors_then = int'(errors);
      filtering_frame(cfg, frames[n+1], frames[n].lengths, codes[n+1], faults[n]);
      if (faults[n] == "none") begin
        u_mem.comp_prev_ref(frames[n+1], decoded);
        wrong = 0;
        foreach (decoded[i]) wrong += (decoded[i] !== codes[n][i]);
        $display("none: %0d of %0d codes read back differ from those written", wrong, decoded.size());
        if (wrong != 0) surprises++;
      end
      u_mem.comp_check_frame(frames[n+1], codes[n+1], FILTER_ALL, HEIGHT);
      expect_errors(faults[n], errors_then, expected[n]);
      $display("%s: %0d order violations, %0d read and %0d written bytes", faults[n], frames[n+1].order_violations,
               frames[n+1].read_bytes, frames[n+1].write_bytes);
      sections++;
    end

    $display("memory model self-test: %0d sections, %0d mismatches", sections, surprises);
    if (surprises == 0 && sections == 7) $display("TEST PASSED");
    else $error("memory model self-test failed");
    $finish;
  end

endmodule
