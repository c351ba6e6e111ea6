module tb_top_smoke #(
    parameter bit FRONT = 1'b1
);
  import msa_pkg::*;

  localparam int unsigned OUT_W = FRONT ? MSA_FRONT_OUT_W : MSA_COMP_OUT_W;
  localparam int unsigned WIDTH = 16;
  localparam int unsigned HEIGHT = 6;
  localparam int unsigned STAGGER = 1;
  localparam int unsigned STAGGER_VS = 1;
  localparam int unsigned BAD_ROW = 4;
  localparam int unsigned BEATS_PER_LINE = WIDTH / MSA_PIX_PER_BEAT;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;
  localparam int unsigned FIFO_MARGIN = 16;

  logic                             aclk;
  logic                             aresetn;
  logic                             presetn;
  logic         [MSA_IN_DATA_W-1:0] s_tdata;
  logic         [MSA_IN_USER_W-1:0] s_tuser;
  logic                             s_tlast;
  logic                             s_tvalid;
  logic                             s_tready;
  logic         [        OUT_W-1:0] m_tdata;
  logic                             m_tuser;
  logic                             m_tlast;
  logic                             m_tvalid;
  logic                             m_tready;
  msa_apb_req_t                     apb_req;
  msa_apb_rsp_t                     apb_rsp;
  msa_axi_req_t                     axi_req;
  msa_axi_rsp_t                     axi_rsp;
  logic                             qreqn;
  logic                             qacceptn;
  logic                             qdeny;
  logic                             qactive;
  logic                             irq;

  int unsigned                      errors;
  int unsigned                      cycle;
  int unsigned                      beats;
  int unsigned                      sof_beats;
  int unsigned                      sof_at;
  int unsigned                      error_beats;
  int unsigned                      frames;
  int unsigned                      bad_frame;
  int unsigned                      motion_on;
  int unsigned                      triple_on;
  int unsigned                      triple_issues;
  int unsigned                      motion_beats;
  int unsigned                      last_beats;
  int unsigned                      frames_seen;
  int unsigned                      column;
  int unsigned                      out_depth;
  int                               latency;
  int unsigned                      first_issue_cycle;
  int unsigned                      first_push_cycle;
  bit                               issue_seen;
  bit                               push_seen;
  bit                               armed;

  initial begin
    aclk = 1'b0;
    forever #1 aclk = ~aclk;
  end

  assign axi_rsp = '0;

  if (FRONT) begin : g_front
    msa_front_top u_dut (
        .aclk         (aclk),
        .aresetn      (aresetn),
        .presetn      (presetn),
        .s_axis_tdata (s_tdata),
        .s_axis_tuser (s_tuser),
        .s_axis_tlast (s_tlast),
        .s_axis_tvalid(s_tvalid),
        .s_axis_tready(s_tready),
        .m_axis_tdata (m_tdata),
        .m_axis_tuser (m_tuser),
        .m_axis_tlast (m_tlast),
        .m_axis_tvalid(m_tvalid),
        .m_axis_tready(m_tready),
        .apb_req_i    (apb_req),
        .apb_rsp_o    (apb_rsp),
        .axi_req_o    (axi_req),
        .axi_rsp_i    (axi_rsp),
        .qreqn        (qreqn),
        .qacceptn     (qacceptn),
        .qdeny        (qdeny),
        .qactive      (qactive),
        .irq          (irq)
    );

    // head issue and FIFO push, for the latency
    always @(posedge aclk) begin
      if (armed && u_dut.u_core.issue_valid && u_dut.u_core.issue.row >= 2 &&
          u_dut.u_core.issue.col >= 2 && !issue_seen) begin
        issue_seen <= 1'b1;
        first_issue_cycle <= cycle;
      end
      if (armed && u_dut.u_core.issue_valid && u_dut.u_core.issue.triple) begin
        triple_issues <= triple_issues + 1;
      end
      if (armed && u_dut.u_out.in_valid && !push_seen) begin
        push_seen <= 1'b1;
        first_push_cycle <= cycle;
      end
    end

    assign out_depth = u_dut.OUT_DEPTH;

    // TNR_EN is 0 in every frame here, so the master must stay silent
    always @(posedge aclk) begin
      if (armed && aresetn && ({axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid} !== 3'b000))
      begin
        errors++;
        $error("AXI master drives a request");
      end
    end
  end else begin : g_companion
    msa_companion_top u_dut (
        .aclk         (aclk),
        .aresetn      (aresetn),
        .presetn      (presetn),
        .s_axis_tdata (s_tdata),
        .s_axis_tuser (s_tuser),
        .s_axis_tlast (s_tlast),
        .s_axis_tvalid(s_tvalid),
        .s_axis_tready(s_tready),
        .m_axis_tdata (m_tdata),
        .m_axis_tuser (m_tuser),
        .m_axis_tlast (m_tlast),
        .m_axis_tvalid(m_tvalid),
        .m_axis_tready(m_tready),
        .apb_req_i    (apb_req),
        .apb_rsp_o    (apb_rsp),
        .qreqn        (qreqn),
        .qacceptn     (qacceptn),
        .qdeny        (qdeny),
        .qactive      (qactive),
        .irq          (irq)
    );

    always @(posedge aclk) begin
      if (armed && u_dut.u_core.issue_valid && u_dut.u_core.issue.row >= 2 &&
          u_dut.u_core.issue.col >= 2 && !issue_seen) begin
        issue_seen <= 1'b1;
        first_issue_cycle <= cycle;
      end
      if (armed && u_dut.u_core.issue_valid && u_dut.u_core.issue.triple) begin
        triple_issues <= triple_issues + 1;
      end
      if (armed && u_dut.u_out.in_valid && !push_seen) begin
        push_seen <= 1'b1;
        first_push_cycle <= cycle;
      end
    end

    assign out_depth = u_dut.OUT_DEPTH;
  end

  // apb, driven on the falling edge
  task automatic apb_write(input logic [MSA_APB_ADDR_W-1:0] addr, input logic [31:0] data);
    int unsigned waits;
    apb_req.paddr = addr;
    apb_req.pprot = '0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.pwdata = data;
    apb_req.pstrb = 4'hF;
    @(negedge aclk);
    apb_req.penable = 1'b1;
    waits = 0;
    @(posedge aclk);
    while (apb_rsp.pready !== 1'b1 && waits < 100) begin
      waits++;
      @(posedge aclk);
    end
    if (apb_rsp.pready !== 1'b1 || apb_rsp.pslverr !== 1'b0) begin
      errors++;
      $error("APB write of %h failed", addr);
    end
    @(negedge aclk);
    apb_req = '0;
  endtask

  // sensor, one beat per clock, lines in the stagger order
  task automatic send_line(input bit first_of_frame, input msa_exposure_e exposure,
                           input int unsigned row, input int unsigned line_beats = BEATS_PER_LINE);
    for (int beat = 0; beat < line_beats; beat++) begin
      for (int pixel = 0; pixel < MSA_PIX_PER_BEAT; pixel++) begin
        s_tdata[pixel*MSA_CODE_W+:MSA_CODE_W] = msa_code_t'(row * 64 + beat * 4 + pixel + 16);
      end
      s_tuser  = {exposure, first_of_frame && beat == 0};
      s_tlast  = (beat == BEATS_PER_LINE - 1);
      s_tvalid = 1'b1;
      @(posedge aclk);
      if (s_tready !== 1'b1) begin
        errors++;
        $error("TREADY low while a frame is sent");
      end
      @(negedge aclk);
    end
    s_tvalid = 1'b0;
    s_tuser  = '0;
    s_tlast  = 1'b0;
    repeat (8) @(negedge aclk);
  endtask

  // a bad frame has its long line BAD_ROW cut to half its beats
  task automatic send_frame(input bit bad);
    if (triple_on != 0) begin
      send_triple_frame(bad);
      return;
    end
    for (int unsigned row = 0; row < STAGGER; row++) send_line(row == 0, MSA_EXP_LONG, row);
    for (int unsigned row = STAGGER; row < HEIGHT; row++) begin
      send_line(1'b0, MSA_EXP_SHORT, row - STAGGER);
      send_line(1'b0, MSA_EXP_LONG, row,
                (bad && row == BAD_ROW) ? BEATS_PER_LINE / 2 : BEATS_PER_LINE);
    end
    for (int unsigned row = HEIGHT - STAGGER; row < HEIGHT; row++) begin
      send_line(1'b0, MSA_EXP_SHORT, row);
    end
  endtask

  // In line time t a triple frame sends very-short row t - D, short row t - S and long row t,
  // each when it exists.
  task automatic send_triple_frame(input bit bad);
    int unsigned delay;
    delay = STAGGER + STAGGER_VS;
    for (int unsigned t = 0; t < HEIGHT + delay; t++) begin
      if (t >= delay && t - delay < HEIGHT) send_line(1'b0, MSA_EXP_VSHORT, t - delay);
      if (t >= STAGGER && t - STAGGER < HEIGHT) send_line(1'b0, MSA_EXP_SHORT, t - STAGGER);
      if (t < HEIGHT) begin
        send_line(t == 0, MSA_EXP_LONG, t,
                  (bad && t == BAD_ROW) ? BEATS_PER_LINE / 2 : BEATS_PER_LINE);
      end
    end
  endtask

  // sink with backpressure, counting framing only
  always @(posedge aclk) begin
    if (aresetn) begin
      cycle <= cycle + 1;
      if (m_tvalid && m_tready) begin
        if ($isunknown({m_tdata, m_tuser, m_tlast})) begin
          errors++;
          $error("unknown output beat");
        end
        if (FRONT && m_tdata[MSA_OUT_W+MSA_SIDE_BYPASS] !== 1'b1) begin
          errors++;
          $error("BYPASS clear on a front pixel");
        end
        if (m_tuser && column != 0) begin
          errors++;
          $error("TUSER at column %0d", column);
        end
        if (m_tuser) sof_at <= beats;

        if (m_tdata[FRONT?MSA_OUT_W+MSA_SIDE_MOTION : MSA_CODE_W+MSA_SIDE_MOTION-4]) begin
          motion_beats <= motion_beats + 1;
        end

        // the only pixels with ERROR here are the fill pixels of a bad frame
        if (m_tdata[OUT_W-1]) begin
          error_beats <= error_beats + 1;
          if (m_tdata !== (FRONT ? OUT_W'(32'hC000_0000) : OUT_W'(16'h8000))) begin
            errors++;
            $error("fill pixel %h", m_tdata);
          end
        end
        if (m_tlast !== (column == WIDTH - 1)) begin
          errors++;
          $error("TLAST %b at column %0d", m_tlast, column);
        end
        beats <= beats + 1;
        sof_beats <= sof_beats + 32'(m_tuser);
        last_beats <= last_beats + 32'(m_tlast);
        column <= (column == WIDTH - 1) ? 0 : column + 1;
      end
    end
  end

  always @(negedge aclk) m_tready = ($urandom_range(0, 3) != 0);

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge aclk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  initial begin
    errors = 0;
    cycle = 0;
    beats = 0;
    frames_seen = 0;
    sof_beats = 0;
    sof_at = 0;
    error_beats = 0;
    motion_beats = 0;
    last_beats = 0;
    column = 0;
    issue_seen = 1'b0;
    triple_issues = 0;
    armed = 1'b0;
    push_seen = 1'b0;
    apb_req = '0;
    s_tdata = '0;
    s_tuser = '0;
    s_tlast = 1'b0;
    s_tvalid = 1'b0;
    qreqn = 1'b1;

    // Both pins start high and then fall, so that every asynchronous reset sees an edge even
    // in a simulator that starts all flops at zero, where the gated clocks would otherwise
    // never load the reset values. The synchronized resets are unknown until three edges
    // after the pins fall, so the assertions start once reset has reached every flop.
    $assertoff;
    aresetn = 1'b1;
    presetn = 1'b1;
    repeat (4) @(negedge aclk);
    aresetn = 1'b0;
    presetn = 1'b0;
    repeat (6) @(negedge aclk);
    $asserton;
    armed   = 1'b1;
    aresetn = 1'b1;
    presetn = 1'b1;
    repeat (4) @(negedge aclk);

    apb_write(MSA_REG_WIDTH, WIDTH);
    apb_write(MSA_REG_HEIGHT, HEIGHT);
    apb_write(MSA_REG_STAGGER, STAGGER);
    if (!$value$plusargs("motion=%d", motion_on)) motion_on = 0;
    if (!$value$plusargs("triple=%d", triple_on)) triple_on = 0;
    apb_write(MSA_REG_STAGGER_VS, STAGGER_VS);
    if (motion_on) apb_write(MSA_REG_MOT_PARAM, 32'h0010_0000);
    apb_write(MSA_REG_CTRL, {26'h0, triple_on != 0, motion_on != 0, 4'b0001});
    repeat (4) @(negedge aclk);

    if (!$value$plusargs("bad_frame=%d", bad_frame)) bad_frame = 0;
    frames = bad_frame ? 3 : 2;
    for (int frame = 0; frame < frames; frame++) begin
      int unsigned beats_before;
      int unsigned sofs_before;
      int unsigned errors_before;
      int unsigned frame_beats;
      bit          bad;
      bad = bad_frame && frame == 1;
      beats_before = beats;
      sofs_before = sof_beats;
      errors_before = error_beats;
      send_frame(bad);
      repeat (200) @(negedge aclk);
      frame_beats = beats - beats_before;
      $display("frame %0d%s: %0d beats, %0d fill", frame, bad ? " (bad)" : "", frame_beats,
               error_beats - errors_before);
      if (!bad && (frame_beats != WIDTH * HEIGHT || error_beats != errors_before)) begin
        errors++;
        $error("frame %0d: %0d beats with %0d fill, expected %0d", frame, frame_beats,
               error_beats - errors_before, WIDTH * HEIGHT);
      end
      if (bad && (frame_beats % WIDTH != 0 || frame_beats >= WIDTH * HEIGHT)) begin
        errors++;
        $error("bad frame %0d: %0d beats, expected whole rows and fewer than %0d", frame,
               frame_beats, WIDTH * HEIGHT);
      end
      if (sof_beats - sofs_before != (frame_beats != 0) ||
          (frame_beats != 0 && sof_at != beats_before)) begin
        errors++;
        $error("frame %0d: TUSER not on its first pixel", frame);
      end
    end

    latency = int'(first_push_cycle) - int'(first_issue_cycle);
    $display("beats %0d, sof %0d, tlast %0d, head to FIFO latency %0d, FIFO depth %0d", beats,
             sof_beats, last_beats, latency, out_depth);
    // with a zero noise model every pixel whose exposures differ shows motion
    $display("%0d pixels with MOTION", motion_beats);
    if ((motion_on != 0) != (motion_beats != 0)) begin
      errors++;
      $error("MOTION on %0d pixels with motion detection %s", motion_beats,
             motion_on ? "on" : "off");
    end
    $display("%0d triple columns issued", triple_issues);
    if ((triple_on != 0) != (triple_issues != 0)) begin
      errors++;
      $error("%0d triple columns issued with TRIPLE %0d", triple_issues, triple_on);
    end
    if (last_beats * WIDTH != beats) begin
      errors++;
      $error("%0d TLAST beats in %0d beats", last_beats, beats);
    end
    if (!issue_seen || !push_seen || out_depth < latency + FIFO_MARGIN) begin
      errors++;
      $error("FIFO depth %0d below the latency %0d plus %0d", out_depth, latency, FIFO_MARGIN);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_top_smoke_front;
  tb_top_smoke #(.FRONT(1'b1)) u_tb ();
endmodule

module tb_top_smoke_companion;
  tb_top_smoke #(.FRONT(1'b0)) u_tb ();
endmodule
