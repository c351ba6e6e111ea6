module tb_refdma_valid;
  import msa_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic clk;
  logic rst_n;
  logic frame_start;
  logic frame_tnr;
  logic key_same;
  logic frame_bad;
  logic frame_done;
  logic frame_end;
  logic frame_bad_event;
  logic commit_disabled;
  logic wr_error;
  logic ref_valid;
  logic frame_filters;

  msa_refdma_valid dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .frame_tnr      (frame_tnr),
      .key_same       (key_same),
      .frame_bad      (frame_bad),
      .frame_done     (frame_done),
      .frame_end      (frame_end),
      .frame_bad_event(frame_bad_event),
      .commit_disabled(commit_disabled),
      .wr_error       (wr_error),
      .ref_valid      (ref_valid),
      .frame_filters  (frame_filters)
  );

  int unsigned errors;
  int unsigned checks;
  int unsigned random_frames;
  longint      cycle;

  // model state
  bit model_valid;
  bit model_frame_ok;
  bit model_done_seen;
  bit model_filters;
  bit model_started;
  int unsigned filtering_frames;
  int unsigned valid_sets;
  int unsigned valid_clears;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, message);
  endtask

  // model and checks at every rising edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid = 1'b0;
      model_frame_ok = 1'b0;
      model_done_seen = 1'b0;
      model_started = 1'b0;
    end else begin
      bit next_valid;
      bit disqualified;
      checks++;
      if (ref_valid !== model_valid)
        fail($sformatf("ref_valid %b, expected %b", ref_valid, model_valid));
      if (frame_start) begin
        model_filters = frame_tnr && model_valid && !frame_bad && key_same;
        model_started = 1'b1;
        if (model_filters) filtering_frames++;
      end
      if (model_started) begin
        checks++;
        if (frame_filters !== model_filters)
          fail($sformatf("frame_filters %b, expected %b", frame_filters, model_filters));
      end

      next_valid = model_valid;
      if (frame_start) begin
        model_frame_ok = frame_tnr;
        model_done_seen = 1'b0;
      end
      if (frame_done) model_done_seen = 1'b1;
      disqualified = wr_error || frame_bad_event || commit_disabled;
      if (disqualified) begin
        model_frame_ok = 1'b0;
        next_valid = 1'b0;
      end
      if (frame_end) next_valid = model_frame_ok && model_done_seen;
      if (next_valid && !model_valid) valid_sets++;
      if (!next_valid && model_valid) valid_clears++;
      model_valid = next_valid;
      cycle++;
    end
  end

  // stimulus on the falling edge

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_start(input bit tnr, input bit same, input bit bad);
    frame_start = 1'b1;
    frame_tnr = tnr;
    key_same = same;
    frame_bad = bad;
    @(negedge clk);
    frame_start = 1'b0;
    frame_tnr = $urandom_range(0, 1);
    key_same = $urandom_range(0, 1);
  endtask

  task automatic pulse_done();
    frame_done = 1'b1;
    @(negedge clk);
    frame_done = 1'b0;
  endtask

  task automatic pulse_end();
    frame_end = 1'b1;
    @(negedge clk);
    frame_end = 1'b0;
    frame_bad = 1'b0;
  endtask

  task automatic pulse_wr_error();
    wr_error = 1'b1;
    @(negedge clk);
    wr_error = 1'b0;
  endtask

  task automatic pulse_bad_event();
    frame_bad_event = 1'b1;
    @(negedge clk);
    frame_bad_event = 1'b0;
  endtask

  task automatic pulse_commit_disabled();
    commit_disabled = 1'b1;
    @(negedge clk);
    commit_disabled = 1'b0;
  endtask

  // one frame: 0 normal, 1 write error, 2 FRAME_BAD event, 3 commit with ENABLE 0,
  // 4 ends without frame_done
  task automatic frame(input bit tnr, input bit same, input bit bad_at_start, input int kind);
    pulse_start(tnr, same, bad_at_start);
    idle($urandom_range(1, 20));
    case (kind)
      1: pulse_wr_error();
      2: pulse_bad_event();
      3: pulse_commit_disabled();
      default: ;
    endcase
    idle($urandom_range(1, 20));
    if (kind != 4) begin
      pulse_done();
      idle($urandom_range(0, 5));
    end
    pulse_end();
    idle($urandom_range(1, 10));
  endtask

  task automatic expect_state(input bit valid, input string step);
    @(negedge clk);
    checks++;
    if (ref_valid !== valid) fail($sformatf("%s: ref_valid %b, expected %b", step, ref_valid, valid));
  endtask

  task automatic directed();
    frame(1, 1, 0, 0);
    expect_state(1, "first TNR frame ended with frame_done");
    frame(1, 1, 0, 0);
    expect_state(1, "filtering frame");
    frame(1, 0, 0, 0);
    expect_state(1, "frame with another key");
    frame(0, 1, 0, 0);
    expect_state(0, "frame without TNR_EN");
    frame(1, 1, 0, 0);
    frame(1, 1, 0, 1);
    expect_state(0, "write error");
    frame(1, 1, 0, 0);
    frame(1, 1, 0, 2);
    expect_state(0, "FRAME_BAD event");
    frame(1, 1, 0, 0);
    frame(1, 1, 0, 3);
    expect_state(0, "commit with ENABLE 0");
    frame(1, 1, 0, 0);
    frame(1, 1, 1, 2);
    expect_state(0, "frame bad at entry");
    frame(1, 1, 0, 0);
    frame(1, 1, 0, 4);
    expect_state(0, "end without frame_done");

    // clears between frames
    frame(1, 1, 0, 0);
    pulse_bad_event();
    expect_state(0, "FRAME_BAD event in blanking");
    frame(1, 1, 0, 0);
    frame(1, 1, 0, 0);
    pulse_commit_disabled();
    expect_state(0, "commit with ENABLE 0 in blanking");
    frame(1, 1, 0, 0);
    pulse_wr_error();
    expect_state(0, "write error in blanking");
    frame(1, 1, 0, 0);
    frame(1, 1, 0, 0);

    // core reset
    rst_n = 1'b0;
    idle(3);
    checks++;
    if (ref_valid !== 1'b0) fail("ref_valid high in reset");
    rst_n = 1'b1;
    idle(2);
    expect_state(0, "after reset");
    frame(1, 1, 0, 0);
    frame(1, 1, 0, 0);
  endtask

  task automatic random_run();
    for (int unsigned index = 0; index < random_frames; index++) begin
      int kind;
      kind = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 4) : 0;
      frame($urandom_range(0, 5) != 0, $urandom_range(0, 4) != 0, $urandom_range(0, 9) == 0, kind);
      if ($urandom_range(0, 9) == 0) begin
        case ($urandom_range(0, 2))
          0: pulse_bad_event();
          1: pulse_commit_disabled();
          default: pulse_wr_error();
        endcase
        idle($urandom_range(1, 5));
      end
      if ($urandom_range(0, 49) == 0) begin
        rst_n = 1'b0;
        idle(4);
        rst_n = 1'b1;
        idle(2);
      end
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    filtering_frames = 0;
    valid_sets = 0;
    valid_clears = 0;
    model_filters = 0;
    random_frames = 400;
    void'($value$plusargs("frames=%d", random_frames));
    {frame_start, frame_tnr, key_same, frame_bad, frame_done, frame_end} = '0;
    {frame_bad_event, commit_disabled, wr_error} = '0;
    rst_n = 1'b0;
    idle(4);
    if (ref_valid !== 1'b0) fail("ref_valid high in reset");
    rst_n = 1'b1;
    idle(2);

    directed();
    random_run();
    idle(4);

    $display("checks %0d, filtering frames %0d, REF_VALID set %0d and cleared %0d times, errors %0d",
             checks, filtering_frames, valid_sets, valid_clears, errors);
    if (checks == 0 || filtering_frames == 0 || valid_sets == 0 || valid_clears == 0) begin
      errors++;
      $error("stimulus missed a validity outcome");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
