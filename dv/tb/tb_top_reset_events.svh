// events through a reset of one domain

// Clock n is the clock in which cycle reads n. Each edge is dated by the first clock that shows the
// new level.
longint reset_events_core_low = -1;
longint reset_events_apb_low = -1;
longint reset_events_request = -1;
longint reset_events_deny = -1;
longint reset_events_accept = -1;
longint reset_events_tlast = -1;
longint reset_events_tlast_at_core_low = -1;
bit reset_events_beat_at_core_low;
logic reset_events_last_aresetn = 1'b1;
logic reset_events_last_presetn = 1'b1;
logic reset_events_last_qreqn = 1'b1;
logic reset_events_last_qdeny = 1'b0;
logic reset_events_last_qacceptn = 1'b1;

always @(posedge aclk) begin
  if (reset_events_last_aresetn === 1'b1 && aresetn === 1'b0) begin
    reset_events_core_low = longint'(cycle);
    reset_events_beat_at_core_low = (s_tvalid === 1'b1);
    reset_events_tlast_at_core_low = reset_events_tlast;
  end
  if (reset_events_last_presetn === 1'b1 && presetn === 1'b0) reset_events_apb_low = longint'(cycle);
  if (reset_events_last_qreqn === 1'b1 && qreqn === 1'b0) reset_events_request = longint'(cycle);
  if (reset_events_last_qdeny === 1'b0 && qdeny === 1'b1) reset_events_deny = longint'(cycle);
  if (reset_events_last_qacceptn === 1'b1 && qacceptn === 1'b0) reset_events_accept = longint'(cycle);
  if (s_tvalid === 1'b1 && s_tready === 1'b1 && s_tlast === 1'b1) reset_events_tlast = longint'(cycle);
  reset_events_last_aresetn = aresetn;
  reset_events_last_presetn = presetn;
  reset_events_last_qreqn = qreqn;
  reset_events_last_qdeny = qdeny;
  reset_events_last_qacceptn = qacceptn;
end

// The early copy of a reset leads the reset itself by the clock between the second and third edge
// after the pin falls, which is clock 2 when the pin is first low in clock 0.
localparam int RESET_EVENTS_WINDOW = 2;

function automatic string reset_events_names(logic [31:0] mask);
  string text = "";
  for (int n = 0; n <= int'(MSA_EV_REF_FMT); n++) begin
    msa_event_e ev = msa_event_e'(n);
    if (mask[n]) text = {text, text == "" ? "" : " ", ev.name()};
  end
  return text == "" ? "none" : text;
endfunction

// The pin of one domain falls in clock a and qreqn in clock a + decision - 2, so that the decision
// clock is a + decision. A decision below 2 means a request made before the pin falls.
task automatic reset_events_drive(bit core, int decision);
  reset_events_request = -1;
  reset_events_deny = -1;
  reset_events_accept = -1;
  @(posedge aclk);
  if (decision < 2) begin
    qreqn <= 1'b0;
    repeat (2 - decision) @(posedge aclk);
  end
  if (core) aresetn <= 1'b0;
  else presetn <= 1'b0;
  if (decision > 2) repeat (decision - 2) @(posedge aclk);
  if (decision >= 2) qreqn <= 1'b0;
endtask

// the answer, dated against the decision clock, and the stimulus itself
task automatic reset_events_answer(string what, bit core, int decision, output bit denied);
  int waited = 0;
  longint low;
  longint answer;
  while (qdeny !== 1'b1 && qacceptn !== 1'b0 && waited < 50) begin
    @(posedge aclk);
    waited++;
  end
  @(posedge aclk);
  denied = (qdeny === 1'b1);
  low = core ? reset_events_core_low : reset_events_apb_low;
  answer = denied ? reset_events_deny : reset_events_accept;
  tb_check(waited < 50, $sformatf("%s: request got neither accept nor deny", what));
  tb_check(reset_events_request == low + decision - 2,
           $sformatf("%s: stimulus: %s fell in clock %0d and qreqn in clock %0d", what, core ? "aresetn" : "presetn",
                     low, reset_events_request));
  tb_check(answer == low + decision + 1,
           $sformatf("%s: %s rose in clock %0d, expected %0d, after the decision clock %0d", what,
                     denied ? "qdeny" : "qacceptn", answer, low + decision + 1, low + decision));
endtask

// one line of a 16-pixel frame, taken on four back-to-back beats
task automatic reset_events_line(bit sof);
  for (int beat = 0; beat < 4; beat++) begin
    @(posedge aclk);
    u_sensor.tvalid <= 1'b1;
    u_sensor.tdata <= 48'h3C3_5A5_C3C_A5A;
    u_sensor.tuser <= {2'b00, sof && beat == 0};
    u_sensor.tlast <= (beat == 3);
  end
  u_sensor.idle(1);
endtask

// a 16 x 4 dual frame at STAGGER 1 whose first line has arrived, so that it stays in flight
task automatic reset_events_frame_in_flight(string what);
  logic [31:0] value;
  reset_events_line(1);
  repeat (12) @(posedge aclk);
  read_reg(MSA_REG_STATUS, value);
  tb_check(value[0] === 1'b1, $sformatf("%s: stimulus: STATUS %03h after the first line, INPUT_ACTIVE clear", what,
                                        value));
endtask

task automatic reset_events_write_frame_cfg();
  u_apb.write(MSA_REG_WIDTH, 32'd16);
  u_apb.write(MSA_REG_HEIGHT, 32'd4);
  u_apb.write(MSA_REG_STAGGER, 32'd1);
  u_apb.write(MSA_REG_LINE_GAP_MAX, 32'd0);
  u_apb.write(MSA_REG_CTRL, 32'h1);
endtask

task automatic reset_events_expect_clear(string what);
  logic [31:0] value;
  clear_events();
  repeat (4) @(posedge aclk);
  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value == 0, $sformatf("%s: stimulus: EVENT %05h (%s) after it was cleared", what, value,
                                 reset_events_names(value)));
  repeat (2) @(posedge aclk);
  tb_check(irq === 1'b0, $sformatf("%s: irq %b with EVENT clear", what, irq));
endtask

// Q-channel requests decided while aresetn alone is asserted

// A request decided in the core reset is denied, and its Q_DENY event is captured because EVENT and
// IRQ_ENABLE belong to presetn. In the window the specification neither says whether the request is
// denied nor exempts a Q_DENY event from the stopped captures, so both outcomes are accepted there.
task automatic reset_events_core_request(string what, int decision, bit in_flight, output bit failed);
  int unsigned errors_before = errors;
  logic [31:0] deny_bit = event_bit(MSA_EV_Q_DENY);
  logic [31:0] event_value;
  logic [31:0] status_value;
  logic [31:0] held_value;
  logic [31:0] expected;
  bit in_window = (decision == RESET_EVENTS_WINDOW);
  bit in_reset = (decision > RESET_EVENTS_WINDOW);
  bit denied;
  bit irq_in_reset;

  reset_events_drive(1, decision);
  reset_events_answer(what, 1, decision, denied);

  // before the window an idle block is quiescent, and a frame in flight is not
  if (in_reset || (in_flight && !in_window))
    tb_check(denied, $sformatf("%s: request accepted (qacceptn %b, qdeny %b)", what, qacceptn, qdeny));
  else if (!in_window)
    tb_check(!denied, $sformatf("%s: request of an idle block denied (qacceptn %b, qdeny %b)", what, qacceptn, qdeny));

  if (in_window) $display("%s: request %s", what, denied ? "denied" : "accepted");
  repeat (8) @(posedge aclk);
  tb_check(qacceptn === denied && qdeny === denied,
           $sformatf("%s: qacceptn %b, qdeny %b before qreqn rose, expected the %s to hold", what, qacceptn, qdeny,
                     denied ? "denial" : "stopped state"));

  // no APB transfer completes in the stopped state, so an accepted request is ended first
  if (!denied) q_exit();
  u_apb.read(MSA_REG_EVENT, event_value);
  u_apb.read(MSA_REG_IRQ_STATUS, status_value);
  repeat (2) @(posedge aclk);
  irq_in_reset = irq;
  expected = denied ? deny_bit : 32'h0;
  if (in_window && event_value == 0) expected = 32'h0;
  tb_check(event_value == expected && status_value == expected && irq_in_reset === (expected != 0),
           $sformatf("%s: in the core reset EVENT %05h (%s), IRQ_STATUS %05h, irq %b, expected EVENT %05h",
                     what, event_value, reset_events_names(event_value), status_value, irq_in_reset, expected));
  if (denied) q_exit();
  aresetn <= 1'b1;
  repeat (8) @(posedge aclk);
  u_apb.read(MSA_REG_EVENT, held_value);
  repeat (2) @(posedge aclk);
  if (in_window && denied) $display("%s: Q_DENY %s", what, expected != 0 ? "captured" : "lost");
  tb_check(held_value == expected && irq === (expected != 0),
           $sformatf("%s: after the release EVENT %05h (%s), irq %b, expected EVENT %05h", what, held_value,
                     reset_events_names(held_value), irq, expected));
  failed = (errors != errors_before);
endtask

function automatic string reset_events_list(int values[$]);
  string text = "";
  foreach (values[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", values[i])};
  return text == "" ? "none" : text;
endfunction

// every decision clock from the window to 42 clocks after aresetn fell, with the block idle
task automatic test_reset_events_sweep();
  int failing[$];
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_Q_DENY));
  for (int decision = RESET_EVENTS_WINDOW; decision <= 42; decision++) begin
    string what = $sformatf("decision clock a + %0d", decision);
    bit failed;
    reset_events_expect_clear(what);
    reset_events_core_request(what, decision, 0, failed);
    if (failed) failing.push_back(decision);
    repeat (8) @(posedge aclk);
  end
  $display("core reset sweep: decision clocks failing (a + n): %s", reset_events_list(failing));
endtask

// Requests made one and two clocks before aresetn falls are decided in clock a or a + 1. With a frame
// in flight the decision clock also runs on through the window into the reset.
task automatic test_reset_events_edge();
  int failing[$];
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_Q_DENY));
  reset_events_write_frame_cfg();
  for (int in_flight = 0; in_flight < 2; in_flight++) begin
    int last = in_flight ? RESET_EVENTS_WINDOW + 2 : RESET_EVENTS_WINDOW - 1;
    for (int decision = 0; decision <= last; decision++) begin
      string what = $sformatf("%s, decision clock a + %0d", in_flight ? "frame in flight" : "idle", decision);
      bit failed;
      if (in_flight) reset_events_frame_in_flight(what);
      reset_events_expect_clear(what);
      reset_events_core_request(what, decision, in_flight, failed);
      if (failed) failing.push_back(10 * in_flight + decision);
      repeat (8) @(posedge aclk);
    end
  end
  $display("requests around the fall of aresetn failing (10 x in flight + decision): %s",
           reset_events_list(failing));
endtask

// Q-channel requests decided while presetn alone is asserted

// The frame in flight denies the request, the Q-channel being reset only by both pins. EVENT and
// IRQ_ENABLE are held in reset from the third edge to the release, so EVENT reads its reset value
// after it, and irq stays low from two clocks after the reset has reached the registers.
task automatic reset_events_apb_request(string what, int decision, output bit failed);
  int unsigned errors_before = errors;
  logic [31:0] value;
  bit denied;

  reset_events_drive(0, decision);
  reset_events_answer(what, 0, decision, denied);
  tb_check(denied, $sformatf("%s: request with a frame in flight accepted (qacceptn %b, qdeny %b)", what, qacceptn,
                             qdeny));
  repeat (8) @(posedge aclk);
  q_exit();
  presetn <= 1'b1;
  repeat (8) @(posedge aclk);

  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value == 0, $sformatf("%s: EVENT %05h (%s) after the release, expected its reset value", what, value,
                                 reset_events_names(value)));
  u_apb.read(MSA_REG_IRQ_ENABLE, value);
  tb_check(value == 0, $sformatf("%s: IRQ_ENABLE %05h after the release, expected its reset value", what, value));
  u_apb.read(MSA_REG_IRQ_STATUS, value);
  tb_check(value == 0, $sformatf("%s: IRQ_STATUS %05h after the release", what, value));
  failed = (errors != errors_before);
endtask

// irq from two clocks after the APB reset reached the registers to the end of the case
bit reset_events_irq_watch;
longint reset_events_irq_high = -1;

always @(posedge aclk)
  if (reset_events_irq_watch && reset_events_apb_low >= 0 && longint'(cycle) >= reset_events_apb_low + 5 &&
      irq !== 1'b0 && reset_events_irq_high < 0)
    reset_events_irq_high = longint'(cycle);

task automatic test_reset_events_apb();
  int failing[$];
  logic [31:0] value;
  reset_events_write_frame_cfg();
  clear_counters();
  reset_events_frame_in_flight("presetn sweep");
  for (int decision = 0; decision <= 16; decision++) begin
    string what = $sformatf("presetn, decision clock a + %0d", decision);
    bit failed;
    u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_Q_DENY));
    reset_events_expect_clear(what);
    reset_events_apb_low = -1;
    reset_events_irq_high = -1;
    reset_events_irq_watch = 1;
    reset_events_apb_request(what, decision, failed);
    reset_events_irq_watch = 0;
    tb_check(reset_events_irq_high < 0, $sformatf("%s: irq high in clock %0d, presetn fell in clock %0d", what,
                                                  reset_events_irq_high, reset_events_apb_low));
    if (failed || reset_events_irq_high >= 0) failing.push_back(decision);
    repeat (8) @(posedge aclk);
  end
  $display("presetn sweep: decision clocks failing (a + n): %s", reset_events_list(failing));

  // the frame cut by a core reset raises no event
  clear_events();
  @(posedge aclk);
  aresetn <= 1'b0;
  repeat (8) @(posedge aclk);
  aresetn <= 1'b1;
  repeat (40) @(posedge aclk);
  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value == 0, $sformatf("frame cut by a core reset after the presetn sweep: EVENT %05h (%s)", value,
                                 reset_events_names(value)));
  for (int n = 0; n < MSA_NUM_COUNTERS; n++) begin
    read_counter(msa_counter_e'(n), value);
    tb_check(value == 0, $sformatf("frame cut by a core reset after the presetn sweep: counter %0d reads %0d", n,
                                   value));
  end
endtask

// aresetn alone in mid-frame

typedef enum int {
  RESET_EVENTS_MID_LINE,
  RESET_EVENTS_MID_LINE_STOPPED,
  RESET_EVENTS_LINE_END,
  RESET_EVENTS_LINE_END_STOPPED,
  RESET_EVENTS_LAST_LINE,
  RESET_EVENTS_BLANKING
} reset_events_point_e;

function automatic string reset_events_point_name(reset_events_point_e point);
  case (point)
    RESET_EVENTS_MID_LINE: return "mid-line, frame continued";
    RESET_EVENTS_MID_LINE_STOPPED: return "mid-line, sensor stopped after the line";
    RESET_EVENTS_LINE_END: return "line end, frame continued";
    RESET_EVENTS_LINE_END_STOPPED: return "line end, sensor stopped";
    RESET_EVENTS_LAST_LINE: return "end of the last line, output draining";
    default: return "blanking";
  endcase
endfunction

// The beats that follow the release up to the next start of frame are discarded, and the first of
// them raises SOF_ERR and FRAME_BAD. Counter 4 names early starts of frame and extra rows only, so
// it may or may not count that SOF_ERR. When the rest of the cut line is lost in the reset and
// nothing follows, the lost beats belong to the cut frame, which raises no event, while a lost beat
// raises SOF_ERR and FRAME_BAD elsewhere, so both readings are accepted there.
task automatic reset_events_mid_frame(reset_events_point_e point);
  string what = reset_events_point_name(point);
  msa_cfg_t cfg = base_cfg(64, 16, 4);
  msa_frame cut = make_frame("cut_by_core_reset", cfg, SCENE_NATURAL);
  msa_frame next = make_frame("after_core_reset", cfg, SCENE_NATURAL);
  msa_frame frames[$];
  logic [31:0] discard = event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_BAD);
  logic [31:0] after_cut;
  logic [31:0] after_next;
  int unsigned counts[MSA_NUM_COUNTERS];
  int unsigned value;
  bit continued = point inside {RESET_EVENTS_MID_LINE, RESET_EVENTS_LINE_END};
  bit mid_line = point inside {RESET_EVENTS_MID_LINE, RESET_EVENTS_MID_LINE_STOPPED};
  int index = (point == RESET_EVENTS_LAST_LINE) ? cut.lines.size() - 1 : cut.find_line(1, 6);
  int beats = cut.width / 4;
  // long enough for the rest of the line to be lost in the reset
  int hold = (point == RESET_EVENTS_MID_LINE_STOPPED) ? 16 : 8;
  int unsigned base;
  int unsigned errors_before = errors;
  int unsigned checks_before = checks;

  if (point inside {RESET_EVENTS_MID_LINE_STOPPED, RESET_EVENTS_LINE_END_STOPPED})
    while (cut.lines.size() > index + 1) void'(cut.lines.pop_back());
  if (point == RESET_EVENTS_BLANKING) cut.vblank = 1500;
  else cut.expect_kind = EXPECT_CUT;
  frames = '{cut, next};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  base = u_sensor.lines_sent;

  fork
    u_sensor.send_frame_then_blank(cut);
    begin
      longint unsigned sofs = in_sof_count;
      while (in_sof_count == sofs) @(posedge aclk);
      if (point == RESET_EVENTS_BLANKING) begin
        while (longint'(out_beats.size() - out_consumed) < cut.width * cut.height) @(posedge aclk);
        repeat (20) @(posedge aclk);
      end
      repeat (8) @(posedge aclk);
      clear_counters();
      clear_events();

      // the pin falls four beats into the line, or in the clock after its TLAST beat
      if (point != RESET_EVENTS_BLANKING) begin
        tb_check(u_sensor.lines_sent < base + index + 1,
                 $sformatf("%s: stimulus: line %0d started before EVENT was cleared", what, index));
        while (u_sensor.lines_sent < base + index + 1) @(negedge aclk);
        repeat (mid_line ? 4 : beats) @(posedge aclk);
      end else begin
        @(posedge aclk);
      end
      aresetn <= 1'b0;
      repeat (hold) @(posedge aclk);
      aresetn <= 1'b1;
    end
  join
  repeat (20) @(posedge aclk);

  // the stimulus itself
  if (mid_line)
    tb_check(reset_events_beat_at_core_low,
             $sformatf("%s: stimulus: no beat in clock %0d, in which aresetn fell", what, reset_events_core_low));
  else if (point != RESET_EVENTS_BLANKING)
    tb_check(reset_events_tlast_at_core_low == reset_events_core_low - 1,
             $sformatf("%s: stimulus: last TLAST beat taken in clock %0d, aresetn fell in clock %0d", what,
                       reset_events_tlast_at_core_low, reset_events_core_low));

  // events and counters once the cut frame has passed
  u_apb.read(MSA_REG_EVENT, after_cut);
  foreach (counts[n]) read_counter(msa_counter_e'(n), counts[n]);
  if (continued)
    tb_check(after_cut == discard, $sformatf("%s: EVENT %05h (%s) after the cut frame, expected SOF_ERR FRAME_BAD",
                                             what, after_cut, reset_events_names(after_cut)));
  else if (point == RESET_EVENTS_MID_LINE_STOPPED)
    tb_check(after_cut == 0 || after_cut == discard,
             $sformatf("%s: EVENT %05h (%s) after the cut frame, expected none or SOF_ERR FRAME_BAD", what, after_cut,
                       reset_events_names(after_cut)));
  else
    tb_check(after_cut == 0, $sformatf("%s: EVENT %05h (%s) after the cut frame, expected none", what, after_cut,
                                       reset_events_names(after_cut)));
  foreach (counts[n]) begin
    int unsigned expected = (n == MSA_CNT_BAD_FRAME && after_cut[MSA_EV_FRAME_BAD]) ? 1 : 0;
    bit open = (n == MSA_CNT_SOF_ERR && after_cut[MSA_EV_SOF_ERR]);
    msa_counter_e counter = msa_counter_e'(n);
    tb_check(counts[n] == expected || (open && counts[n] == 1),
             $sformatf("%s: counter %0d (%s) reads %0d after the cut frame, expected %0d%s", what, n, counter.name(),
                       counts[n], expected, open ? " or 1" : ""));
  end

  // the next frame raises FRAME_START and FRAME_DONE alone and is the only frame counted
  u_sensor.send_frame_then_blank(next);
  drain(next.width * next.height, 2000);
  void'(check_output(frames, FRONT));
  u_apb.read(MSA_REG_EVENT, after_next);
  tb_check(after_next == (after_cut | event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE)),
           $sformatf("%s: EVENT %05h (%s) after the next frame, %05h before it", what, after_next,
                     reset_events_names(after_next), after_cut));
  foreach (counts[n]) begin
    msa_counter_e counter = msa_counter_e'(n);
    read_counter(counter, value);
    tb_check(value == counts[n] + (n == MSA_CNT_FRAME),
             $sformatf("%s: counter %0d (%s) reads %0d after the next frame, %0d before it", what, n, counter.name(),
                       value, counts[n]));
  end
  $display("core reset at %s: EVENT %05h (%s) after the cut frame, %0d of %0d checks failed", what, after_cut,
           reset_events_names(after_cut), errors - errors_before, checks - checks_before);
endtask

task automatic test_reset_events_mid_frame();
  for (int point = RESET_EVENTS_MID_LINE; point <= RESET_EVENTS_BLANKING; point++)
    reset_events_mid_frame(reset_events_point_e'(point));
endtask

function automatic bit is_reset_events_test(string name);
  return name inside {"reset_events_sweep", "reset_events_edge", "reset_events_apb", "reset_events_mid_frame"};
endfunction

task automatic run_reset_events_test(string name);
  case (name)
    "reset_events_sweep": test_reset_events_sweep();
    "reset_events_edge": test_reset_events_edge();
    "reset_events_apb": test_reset_events_apb();
    "reset_events_mid_frame": test_reset_events_mid_frame();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
