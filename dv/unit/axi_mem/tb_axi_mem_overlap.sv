module tb_axi_mem_overlap;
  import msa_pkg::*;
  import msa_model_pkg::*;
  import msa_tb_pkg::*;

  localparam longint unsigned BASE = 64'h0010_0000;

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

  task automatic write_address(longint unsigned addr, int beats);
    req.aw <= burst_ax(addr, beats);
    req.aw_valid <= 1'b1;
    @(posedge clk);
    while (!rsp.aw_ready) @(posedge clk);
    req.aw_valid <= 1'b0;
  endtask

  task automatic write_data(int beats);
    for (int j = 0; j < beats; j++) begin
      req.w.data <= {4{32'(j)}};
      req.w.strb <= '1;
      req.w.last <= (j == beats - 1);
      req.w_valid <= 1'b1;
      @(posedge clk);
      while (!rsp.w_ready) @(posedge clk);
    end
    req.w_valid <= 1'b0;
  endtask

  task automatic settle();
    while (r_lasts != u_mem.read_bursts || b_count != u_mem.write_bursts) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // errors and hits raised by a step against those it must raise
  task automatic expect_hits(string what, int errors_then, int hits_then, int expected);
    int raised = int'(errors) - errors_then;
    int hits = u_mem.read_over_write_hits - hits_then;
    $display("%s: %0d errors and %0d hits, %0d expected", what, raised, hits, expected);
    if (raised != expected || hits != expected) begin
      surprises++;
      $display("MISMATCH %s", what);
    end
    sections++;
  endtask

  initial begin
    int errors_then;
    int hits_then;

    req = '0;
    req.r_ready = 1'b1;
    req.b_ready = 1'b1;
    u_mem.track_frames = 0;
    u_mem.set_latency(5, 10, 300, 300);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // a read of the last beat of a write burst whose data is in and whose response is not
    errors_then = int'(errors);
    hits_then = u_mem.read_over_write_hits;
    write_address(BASE, 4);
    write_data(4);
    read_burst(BASE + 48, 1);
    settle();
    expect_hits("read over the last beat", errors_then, hits_then, 1);

    // a read that starts at the byte after the burst, and one that ends at the byte before it
    errors_then = int'(errors);
    hits_then = u_mem.read_over_write_hits;
    write_address(BASE + 256, 4);
    write_data(4);
    read_burst(BASE + 256 + 64, 2);
    read_burst(BASE + 256 - 32, 2);
    settle();
    expect_hits("reads beside the burst", errors_then, hits_then, 0);

    // a write burst whose address is accepted and whose data has not come yet
    errors_then = int'(errors);
    hits_then = u_mem.read_over_write_hits;
    write_address(BASE + 512, 16);
    read_burst(BASE + 512 + 128, 16);
    write_data(16);
    settle();
    expect_hits("read before the write data", errors_then, hits_then, 1);

    // the same read once the response has arrived
    errors_then = int'(errors);
    hits_then = u_mem.read_over_write_hits;
    write_address(BASE + 1024, 2);
    write_data(2);
    settle();
    read_burst(BASE + 1024, 2);
    settle();
    expect_hits("read after the response", errors_then, hits_then, 0);

    // the check switched off, as +read_over_write_allowed does
    errors_then = int'(errors);
    hits_then = u_mem.read_over_write_hits;
    u_mem.read_over_write_check = 0;
    write_address(BASE + 2048, 4);
    write_data(4);
    read_burst(BASE + 2048, 4);
    settle();
    expect_hits("check off", errors_then, hits_then, 0);

    $display("read over write self-test: %0d sections, %0d mismatches", sections, surprises);
    if (surprises == 0 && sections == 5) $display("TEST PASSED");
    else $error("read over write self-test failed");
    $finish;
  end

endmodule
