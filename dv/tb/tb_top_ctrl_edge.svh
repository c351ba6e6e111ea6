// control unit at its edges: a disabled commit behind a frame cut before it reached the head, and a
// Q-channel request denied in a core reset

typedef enum int {
  CTRL_EDGE_TRUNC,
  CTRL_EDGE_CUT,
  CTRL_EDGE_ADJACENT,
  CTRL_EDGE_ADJACENT_CUT
} ctrl_edge_stimulus_e;

localparam int CTRL_EDGE_WIDTH = 16;
localparam int CTRL_EDGE_HEIGHT = 4;

// reference buffers of the frames with TNR_EN, 1 KB each at a stride of 256 bytes
localparam logic [31:0] CTRL_EDGE_REF_BASE = 32'h0200_0000;
localparam logic [31:0] CTRL_EDGE_REF_BASE_B = 32'h0280_0000;
localparam logic [31:0] CTRL_EDGE_REF_STRIDE = 32'h0000_0100;

longint ctrl_edge_write_clock = -1;
longint ctrl_edge_sof_clocks[$];

always @(posedge aclk) begin
  if (apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1 && apb_req.pwrite &&
      apb_req.paddr == MSA_REG_CTRL)
    ctrl_edge_write_clock = longint'(cycle);
  if (s_tvalid && s_tready && s_tuser[0]) ctrl_edge_sof_clocks.push_back(longint'(cycle));
end

function automatic string ctrl_edge_names(logic [31:0] mask);
  string text = "";
  for (int n = 0; n <= int'(MSA_EV_REF_FMT); n++) begin
    msa_event_e ev = msa_event_e'(n);
    if (mask[n]) text = {text, text == "" ? "" : " ", ev.name()};
  end
  return text == "" ? "none" : text;
endfunction

function automatic bit ctrl_edge_truncated(ctrl_edge_stimulus_e stimulus);
  return stimulus inside {CTRL_EDGE_TRUNC, CTRL_EDGE_ADJACENT};
endfunction

function automatic int ctrl_edge_gap(ctrl_edge_stimulus_e stimulus);
  return stimulus inside {CTRL_EDGE_ADJACENT, CTRL_EDGE_ADJACENT_CUT} ? 1 : 2;
endfunction

function automatic string ctrl_edge_stimulus_name(bit truncated, int gap);
  return $sformatf("%s, next start of frame %0d clock%s later",
                   truncated ? "truncated line" : "line cut by the next start of frame", gap, gap == 1 ? "" : "s");
endfunction

task automatic ctrl_edge_counter(string what, msa_counter_e counter, int unsigned expected);
  int unsigned value;
  read_counter(counter, value);
  tb_check(value == expected, $sformatf("%s: counter %0d (%s) reads %0d, expected %0d", what, int'(counter),
                                        counter.name(), value, expected));
endtask

task automatic ctrl_edge_status(string what, string when);
  logic [31:0] value;
  read_reg(MSA_REG_STATUS, value);
  tb_check(value == STATUS_BLANK, $sformatf("%s: STATUS %03h %s, expected %03h (BLANKING alone)", what, value, when,
                                            STATUS_BLANK));
endtask

task automatic ctrl_edge_no_traffic(string what, longint unsigned requests_before);
  if (!FRONT) return;
  tb_check(axi_requests == requests_before,
           $sformatf("%s: AXI master active in %0d clocks", what, axi_requests - requests_before));
  tb_check(axi_outstanding == 0, $sformatf("%s: %0d AXI bursts outstanding", what, axi_outstanding));
endtask

task automatic ctrl_edge_request(string what, string when);
  bit accepted;
  repeat (2) @(posedge aclk);
  tb_check(qactive === 1'b0, $sformatf("%s: QACTIVE high %s", what, when));
  q_request(accepted);
  tb_check(accepted, $sformatf("%s: Q-channel request %s denied (qacceptn %b, qdeny %b)", what, when, qacceptn,
                               qdeny));
  q_exit();
endtask

// pending set of the first frame: a 16 x 4 dual frame at STAGGER 1
task automatic ctrl_edge_pending(logic [31:0] ctrl);
  // reference buffers with TNR_EN
  if (ctrl[2]) begin
    u_apb.write(MSA_REG_REF_BASE, CTRL_EDGE_REF_BASE);
    u_apb.write(MSA_REG_REF_BASE_B, CTRL_EDGE_REF_BASE_B);
    u_apb.write(MSA_REG_REF_STRIDE, CTRL_EDGE_REF_STRIDE);
  end
  u_apb.write(MSA_REG_WIDTH, 32'(CTRL_EDGE_WIDTH));
  u_apb.write(MSA_REG_HEIGHT, 32'(CTRL_EDGE_HEIGHT));
  u_apb.write(MSA_REG_STAGGER, 32'd1);
  u_apb.write(MSA_REG_LINE_GAP_MAX, 32'd0);
  u_apb.write(MSA_REG_CTRL, ctrl);
endtask

task automatic ctrl_edge_setup();
  ctrl_edge_pending(32'h1);
  clear_counters();
  clear_events();
  repeat (4) @(posedge aclk);
endtask

task automatic ctrl_edge_beat(bit sof, bit last);
  @(posedge aclk);
  u_sensor.tvalid <= 1'b1;
  u_sensor.tdata <= 48'h5A5_3C3_A5A_C3C;
  u_sensor.tuser <= {2'b00, sof};
  u_sensor.tlast <= last;
endtask

// The first frame's start-of-frame beat is taken in the clock in which the write of CTRL with
// ENABLE 0 completes, so that write misses the first commit and lands in the second. The write's
// setup phase and the first access clock come before the beat, and PREADY rises in the clock after
// that.
task automatic ctrl_edge_stimulus(string what, bit truncated, int gap, logic [31:0] ctrl_after);
  int first = ctrl_edge_sof_clocks.size();
  longint unsigned lost = in_lost;
  logic [31:0] rdata;
  bit slverr;
  fork
    begin
      u_apb.transfer(1, MSA_REG_CTRL, ctrl_after, 4'hF, rdata, slverr);
      tb_check(!slverr, $sformatf("%s: write of CTRL ended with PSLVERR", what));
    end
    begin
      repeat (2) @(posedge aclk);
      ctrl_edge_beat(1, truncated);
      if (gap > 1) u_sensor.idle(gap - 1);
      ctrl_edge_beat(1, 0);
      u_sensor.idle(1);
    end
  join
  @(posedge aclk);

  // the stimulus itself, so that a slip here is not taken for a fault of the block
  tb_check(in_lost == lost && ctrl_edge_sof_clocks.size() == first + 2,
           $sformatf("%s: stimulus: %0d start-of-frame beats taken, %0d beats lost", what,
                     ctrl_edge_sof_clocks.size() - first, in_lost - lost));
  if (ctrl_edge_sof_clocks.size() < first + 2) return;
  tb_check(ctrl_edge_sof_clocks[first] == ctrl_edge_write_clock,
           $sformatf("%s: stimulus: first start of frame in clock %0d, CTRL write completed in clock %0d", what,
                     ctrl_edge_sof_clocks[first], ctrl_edge_write_clock));
  tb_check(ctrl_edge_sof_clocks[first+1] == ctrl_edge_sof_clocks[first] + gap,
           $sformatf("%s: stimulus: starts of frame in clocks %0d and %0d, %0d apart expected", what,
                     ctrl_edge_sof_clocks[first], ctrl_edge_sof_clocks[first+1], gap));
  u_apb.read_expect(MSA_REG_CTRL, ctrl_after);
endtask

// The first frame is bad, by its truncated line or by the early start of frame, and raises FRAME_BAD
// once. A frame that the second start of frame cuts before the head has taken it is dropped whole
// with OVERFLOW and sends nothing. One that the head has taken sends nothing, or its first row as
// fill alone, which then ends the frame with FRAME_DONE. The second frame, committed with ENABLE 0,
// adds FRAME_START alone. The line cut in mid-line by a start of frame is neither truncated nor long
// under the line-length rules, so TRUNC_LINE and LONG_LINE and their counters are left unchecked
// there.
task automatic ctrl_edge_check(string what, bit truncated, bit dropped, int unsigned outputs_before,
                               longint unsigned requests_before);
  logic [31:0] set_mask = event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_BAD) |
                          event_bit(MSA_EV_SOF_ERR);
  logic [31:0] clear_mask = event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_ECC_SEC) |
                            event_bit(MSA_EV_ECC_DED) | event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_CFG_ERR) |
                            event_bit(MSA_EV_Q_DENY) | event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL) |
                            event_bit(MSA_EV_REF_FMT);
  logic [31:0] fill = fill_word(FRONT);
  logic [31:0] value;
  int unsigned bad_first;
  int unsigned bad_later;
  int unsigned outputs;
  bit fill_row;

  // settled, and nothing moves in blanking
  repeat (300) @(posedge aclk);
  ctrl_edge_status(what, "once idle");
  read_counter(MSA_CNT_BAD_FRAME, bad_first);
  repeat (1000) @(posedge aclk);
  read_counter(MSA_CNT_BAD_FRAME, bad_later);
  tb_check(bad_first == 1, $sformatf("%s: counter 1 (FRAME_BAD events) reads %0d, expected 1", what, bad_first));
  tb_check(bad_later == bad_first,
           $sformatf("%s: counter 1 (FRAME_BAD events) rose from %0d to %0d in 1,000 idle clocks", what, bad_first,
                     bad_later));

  // output: none, or one row of fill from a frame that the head took
  outputs = out_beats.size() - outputs_before;
  fill_row = !dropped && outputs == CTRL_EDGE_WIDTH;
  tb_check(outputs == 0 || fill_row,
           $sformatf("%s: %0d output beats from a frame %s", what, outputs,
                     dropped ? "dropped whole" : "cut before its first row"));
  if (fill_row)
    for (int i = 0; i < CTRL_EDGE_WIDTH; i++) begin
      msa_beat_t beat = out_beats[outputs_before+i];
      tb_check(beat.data == fill && beat.sof == (i == 0) && beat.last == (i == CTRL_EDGE_WIDTH - 1),
               $sformatf("%s: output beat %0d reads %08h (TUSER %b, TLAST %b), expected fill %08h", what, i,
                         beat.data, beat.sof, beat.last, fill));
    end

  // events and counters
  if (dropped) set_mask |= event_bit(MSA_EV_OVERFLOW);
  else clear_mask |= event_bit(MSA_EV_OVERFLOW);
  if (fill_row) set_mask |= event_bit(MSA_EV_FRAME_DONE);
  else clear_mask |= event_bit(MSA_EV_FRAME_DONE);
  if (truncated) begin
    set_mask |= event_bit(MSA_EV_TRUNC_LINE);
    clear_mask |= event_bit(MSA_EV_LONG_LINE);
  end
  u_apb.read(MSA_REG_EVENT, value);
  tb_check((value & set_mask) == set_mask,
           $sformatf("%s: EVENT %05h, missing %s", what, value, ctrl_edge_names(set_mask & ~value)));
  tb_check((value & clear_mask) == 0,
           $sformatf("%s: EVENT %05h, unexpected %s", what, value, ctrl_edge_names(value & clear_mask)));
  ctrl_edge_counter(what, MSA_CNT_SOF_ERR, 1);
  ctrl_edge_counter(what, MSA_CNT_OVERFLOW, dropped);
  ctrl_edge_counter(what, MSA_CNT_FRAME, fill_row);
  ctrl_edge_counter(what, MSA_CNT_ORDER, 0);
  ctrl_edge_counter(what, MSA_CNT_GAP, 0);
  ctrl_edge_counter(what, MSA_CNT_CFG, 0);
  if (truncated) begin
    ctrl_edge_counter(what, MSA_CNT_TRUNC, 1);
    ctrl_edge_counter(what, MSA_CNT_LONG, 0);
  end
  ctrl_edge_no_traffic(what, requests_before);

  // the second frame never counts as started, so the block is quiescent
  ctrl_edge_request(what, "in blanking");
endtask

task automatic ctrl_edge_run(string what, ctrl_edge_stimulus_e stimulus);
  bit truncated = ctrl_edge_truncated(stimulus);
  int gap = ctrl_edge_gap(stimulus);
  int unsigned outputs_before = out_beats.size();
  longint unsigned requests_before = axi_requests;
  int unsigned errors_before = errors;
  int unsigned checks_before = checks;
  ctrl_edge_setup();
  ctrl_edge_stimulus(what, truncated, gap, 32'h0);
  ctrl_edge_check(what, truncated, 1, outputs_before, requests_before);
  $display("%s (%s): %0d of %0d checks failed", what, ctrl_edge_stimulus_name(truncated, gap),
           errors - errors_before, checks - checks_before);
endtask

// one more whole 16 x 4 dual frame on the pending set, whose CTRL still has ENABLE 0: FRAME_START
// alone, because the frame that it cuts was committed with ENABLE 0 as well
task automatic ctrl_edge_disabled_frame(string what, longint unsigned requests_before);
  msa_cfg_t cfg = base_cfg(CTRL_EDGE_WIDTH, CTRL_EDGE_HEIGHT, 1);
  msa_frame f;
  int unsigned outputs_before = out_beats.size();
  int unsigned bad_before;
  int unsigned sof_before;
  int unsigned overflow_before;
  logic [31:0] value;
  cfg.enable = 0;
  cfg.stats_en = 1;
  f = make_frame("disabled", cfg, SCENE_NATURAL);
  read_counter(MSA_CNT_BAD_FRAME, bad_before);
  read_counter(MSA_CNT_SOF_ERR, sof_before);
  read_counter(MSA_CNT_OVERFLOW, overflow_before);
  clear_events();

  u_sensor.send_frame_then_blank(f);
  repeat (200) @(posedge aclk);

  tb_check(out_beats.size() == outputs_before,
           $sformatf("%s: %0d output beats from a frame committed with ENABLE 0", what,
                     out_beats.size() - outputs_before));
  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value == event_bit(MSA_EV_FRAME_START),
           $sformatf("%s: EVENT %05h after a whole frame committed with ENABLE 0, expected FRAME_START alone", what,
                     value));
  ctrl_edge_counter(what, MSA_CNT_BAD_FRAME, bad_before);
  ctrl_edge_counter(what, MSA_CNT_SOF_ERR, sof_before);
  ctrl_edge_counter(what, MSA_CNT_OVERFLOW, overflow_before);
  ctrl_edge_status(what, "after a whole frame committed with ENABLE 0");
  ctrl_edge_no_traffic(what, requests_before);
  ctrl_edge_request(what, "after a whole frame committed with ENABLE 0");
endtask

task automatic ctrl_edge_core_reset();
  @(posedge aclk);
  aresetn <= 1'b0;
  repeat (6) @(posedge aclk);
  aresetn <= 1'b1;
endtask

// The first case, then one more disabled frame. With core_reset set a pulse of aresetn alone comes
// first, and the counters are cleared after it because a core reset leaves them running.
// The second start of frame acts at its line start, two clocks after its beat, and the head takes
// the first frame in clock s + 4. At gaps of 1 and 2 clocks it acts by then, before the frame has
// started in the pipeline, so the frame is dropped whole with OVERFLOW. From a gap of 3 the frame is
// at the head, and the start of frame is an early one alone (SOF_ERR, no OVERFLOW).
task automatic ctrl_edge_first_case(string what, bit truncated, int gap, logic [31:0] ctrl, bit core_reset);
  int unsigned outputs_before = out_beats.size();
  longint unsigned requests_before = axi_requests;
  int unsigned errors_before = errors;
  int unsigned checks_before = checks;
  if (core_reset) ctrl_edge_core_reset();
  ctrl_edge_pending(ctrl);
  clear_counters();
  clear_events();
  ctrl_edge_status(what, core_reset ? "after the core reset" : "before the first case");

  ctrl_edge_stimulus(what, truncated, gap, ctrl & ~32'h1);
  ctrl_edge_check(what, truncated, gap <= 2, outputs_before, requests_before);
  ctrl_edge_disabled_frame(what, requests_before);
  $display("%s, CTRL %03h (%s): %0d of %0d checks failed", what, ctrl, ctrl_edge_stimulus_name(truncated, gap),
           errors - errors_before, checks - checks_before);
endtask

// one linear frame through the pipeline, so that the stimulus no longer meets the first frame after
// a core reset
task automatic ctrl_edge_linear_frame();
  msa_cfg_t cfg = base_cfg(16, 4, 1);
  msa_frame frames[$];
  cfg.linear_force = 1;
  frames.push_back(make_frame("linear_lead", cfg, SCENE_NATURAL));
  clear_events();
  run_and_check(frames);
  expect_events(event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS);
  u_apb.read_expect(MSA_REG_STATUS, STATUS_BLANK);
endtask

task automatic ctrl_edge_control(ctrl_edge_stimulus_e stimulus);
  reset_all();
  ctrl_edge_linear_frame();
  ctrl_edge_run("control after a linear frame", stimulus);
endtask

task automatic test_ctrl_edge(ctrl_edge_stimulus_e stimulus);
  ctrl_edge_run("first frame after a core reset", stimulus);
  ctrl_edge_control(stimulus);
endtask

task automatic test_ctrl_edge_after_frame();
  ctrl_edge_control(CTRL_EDGE_TRUNC);
  ctrl_edge_control(CTRL_EDGE_CUT);
  ctrl_edge_control(CTRL_EDGE_ADJACENT);
  ctrl_edge_control(CTRL_EDGE_ADJACENT_CUT);
endtask

// CTRL 0x19 (ENABLE, STATS_EN, MOTION) over the first frame, with TNR_EN and the reference options
// added in the front variant, then the same after one linear frame as a control
task automatic test_ctrl_edge_disabled_frame(bit truncated, logic [31:0] ctrl);
  ctrl_edge_first_case("first frame after a core reset", truncated, 2, ctrl, 1);
  reset_all();
  ctrl_edge_linear_frame();
  ctrl_edge_first_case("control after a linear frame", truncated, 2, ctrl, 0);
endtask

// the second start of frame 1 to 6 clocks after the first, each time on the first frame after a core
// reset
task automatic test_ctrl_edge_sweep();
  for (int truncated = 1; truncated >= 0; truncated--)
    for (int gap = 1; gap <= 6; gap++)
      ctrl_edge_first_case($sformatf("sweep, gap %0d", gap), truncated, gap, 32'h19, 1);
endtask

// A request while aresetn alone is asserted is denied, and its Q_DENY event is captured once the
// early copy of the reset has passed. EVENT and irq belong to the register domain, which keeps
// running. The control is a request denied while a frame is in flight.
task automatic test_ctrl_edge_reset_deny();
  logic [31:0] value;
  bit accepted;
  msa_cfg_t cfg = base_cfg(16, 4, 1);
  msa_frame frames[$];
  int unsigned errors_before = errors;
  int unsigned checks_before = checks;
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_Q_DENY));
  clear_events();
  repeat (4) @(posedge aclk);
  tb_check(irq === 1'b0, "irq high before the request");

  // request in the core reset
  aresetn <= 1'b0;
  repeat (8) @(posedge aclk);
  q_request(accepted);
  tb_check(!accepted && qdeny === 1'b1 && qacceptn === 1'b1,
           $sformatf("request in the core reset: qacceptn %b, qdeny %b, expected a denial", qacceptn, qdeny));
  repeat (8) @(posedge aclk);
  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value[MSA_EV_Q_DENY], $sformatf("EVENT %05h in the core reset after the denial, Q_DENY clear", value));
  u_apb.read(MSA_REG_IRQ_STATUS, value);
  tb_check(value[MSA_EV_Q_DENY], $sformatf("IRQ_STATUS %05h in the core reset after the denial, Q_DENY clear",
                                           value));
  repeat (2) @(posedge aclk);
  tb_check(irq === 1'b1, $sformatf("irq %b in the core reset after the denial, with Q_DENY enabled", irq));
  q_exit();
  aresetn <= 1'b1;
  repeat (8) @(posedge aclk);
  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value[MSA_EV_Q_DENY], $sformatf("EVENT %05h after the core reset, Q_DENY clear", value));
  tb_check(irq === 1'b1, $sformatf("irq %b after the core reset, with Q_DENY enabled", irq));
  $display("denial in a core reset: %0d of %0d checks failed", errors - errors_before, checks - checks_before);

  // control: a request denied in mid-frame
  errors_before = errors;
  checks_before = checks;
  clear_events();
  repeat (4) @(posedge aclk);
  tb_check(irq === 1'b0, "control: irq high after EVENT was cleared");
  cfg.linear_force = 1;
  frames.push_back(make_frame("frame_in_flight", cfg, SCENE_NATURAL));
  begin
    longint unsigned sofs = in_sof_count;
    fork
      send_frames(frames);
      begin
        while (in_sof_count == sofs) @(posedge aclk);
        repeat (2 * slot_for(16)) @(posedge aclk);
        q_request(accepted);
        tb_check(!accepted, "control: request in mid-frame accepted");
        q_exit();
      end
    join
  end
  drain(good_beats(frames), 2000);
  void'(check_output(frames, FRONT));
  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value[MSA_EV_Q_DENY], $sformatf("control: EVENT %05h after a denial in mid-frame, Q_DENY clear", value));
  tb_check(irq === 1'b1, $sformatf("control: irq %b after a denial in mid-frame, with Q_DENY enabled", irq));
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  $display("control, denial in mid-frame: %0d of %0d checks failed", errors - errors_before, checks - checks_before);
endtask

function automatic bit is_ctrl_edge_test(string name);
  return name inside {"ctrl_edge_trunc", "ctrl_edge_cut", "ctrl_edge_adjacent", "ctrl_edge_adjacent_cut",
                      "ctrl_edge_after_frame",
                      "ctrl_edge_disabled_frame_trunc", "ctrl_edge_disabled_frame_cut",
                      "ctrl_edge_disabled_frame_tnr_trunc", "ctrl_edge_disabled_frame_tnr_cut",
                      "ctrl_edge_disabled_frame_tnr_comp_trunc", "ctrl_edge_disabled_frame_tnr_comp_cut",
                      "ctrl_edge_disabled_frame_tnr_comp_mc_trunc", "ctrl_edge_disabled_frame_tnr_comp_mc_cut",
                      "ctrl_edge_sweep",
                      "ctrl_edge_reset_deny"};
endfunction

task automatic run_ctrl_edge_test(string name);
  case (name)
    "ctrl_edge_trunc": test_ctrl_edge(CTRL_EDGE_TRUNC);
    "ctrl_edge_cut": test_ctrl_edge(CTRL_EDGE_CUT);
    "ctrl_edge_adjacent": test_ctrl_edge(CTRL_EDGE_ADJACENT);
    "ctrl_edge_adjacent_cut": test_ctrl_edge(CTRL_EDGE_ADJACENT_CUT);
    "ctrl_edge_after_frame": test_ctrl_edge_after_frame();
    "ctrl_edge_disabled_frame_trunc": test_ctrl_edge_disabled_frame(1, 32'h019);
    "ctrl_edge_disabled_frame_cut": test_ctrl_edge_disabled_frame(0, 32'h019);
    "ctrl_edge_disabled_frame_tnr_trunc": test_ctrl_edge_disabled_frame(1, 32'h01D);
    "ctrl_edge_disabled_frame_tnr_cut": test_ctrl_edge_disabled_frame(0, 32'h01D);
    "ctrl_edge_disabled_frame_tnr_comp_trunc": test_ctrl_edge_disabled_frame(1, 32'h11D);
    "ctrl_edge_disabled_frame_tnr_comp_cut": test_ctrl_edge_disabled_frame(0, 32'h11D);
    "ctrl_edge_disabled_frame_tnr_comp_mc_trunc": test_ctrl_edge_disabled_frame(1, 32'h31D);
    "ctrl_edge_disabled_frame_tnr_comp_mc_cut": test_ctrl_edge_disabled_frame(0, 32'h31D);
    "ctrl_edge_sweep": test_ctrl_edge_sweep();
    "ctrl_edge_reset_deny": test_ctrl_edge_reset_deny();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
