// control unit at its edges: a disabled commit behind a frame cut before it reached the head, and a
// Q-channel request denied in a core reset

typedef enum int {
  CTRL_EDGE_TRUNC,
  CTRL_EDGE_CUT,
  CTRL_EDGE_ADJACENT,
  CTRL_EDGE_ADJACENT_CUT
} ctrl_edge_stimulus_e;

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

function automatic string ctrl_edge_stimulus_name(ctrl_edge_stimulus_e stimulus);
  case (stimulus)
    CTRL_EDGE_TRUNC: return "truncated line, next start of frame two clocks later";
    CTRL_EDGE_CUT: return "line cut by the next start of frame two clocks later";
    CTRL_EDGE_ADJACENT: return "truncated line, next start of frame in the next clock";
    default: return "line cut by the next start of frame in the next clock";
  endcase
endfunction

task automatic ctrl_edge_counter(string what, msa_counter_e counter, int unsigned expected);
  int unsigned value;
  read_counter(counter, value);
  tb_check(value == expected, $sformatf("%s: counter %0d (%s) reads %0d, expected %0d", what, int'(counter),
                                        counter.name(), value, expected));
endtask

// pending set of the first frame: a 16 x 4 dual frame at STAGGER 1, ENABLE alone in CTRL
task automatic ctrl_edge_setup();
  u_apb.write(MSA_REG_WIDTH, 32'd16);
  u_apb.write(MSA_REG_HEIGHT, 32'd4);
  u_apb.write(MSA_REG_STAGGER, 32'd1);
  u_apb.write(MSA_REG_LINE_GAP_MAX, 32'd0);
  u_apb.write(MSA_REG_CTRL, 32'h1);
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

// The first frame's start-of-frame beat is taken in the clock in which the write of CTRL = 0
// completes, so that write misses the first commit and lands in the second. The write's setup phase
// and the first access clock come before the beat, and PREADY rises in the clock after that.
task automatic ctrl_edge_stimulus(string what, ctrl_edge_stimulus_e stimulus);
  bit last = stimulus inside {CTRL_EDGE_TRUNC, CTRL_EDGE_ADJACENT};
  int gap = stimulus inside {CTRL_EDGE_ADJACENT, CTRL_EDGE_ADJACENT_CUT} ? 1 : 2;
  int first = ctrl_edge_sof_clocks.size();
  longint unsigned lost = in_lost;
  logic [31:0] rdata;
  bit slverr;
  fork
    begin
      u_apb.transfer(1, MSA_REG_CTRL, 32'h0, 4'hF, rdata, slverr);
      tb_check(!slverr, $sformatf("%s: write of CTRL ended with PSLVERR", what));
    end
    begin
      repeat (2) @(posedge aclk);
      ctrl_edge_beat(1, last);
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
  u_apb.read_expect(MSA_REG_CTRL, 32'h0);
endtask

// The first frame is bad (its line is truncated, or cut) and is cut by the second start of frame
// before the head can take it, so it is dropped whole: SOF_ERR, FRAME_BAD and OVERFLOW once each,
// no output and no FRAME_DONE. The second frame, committed with ENABLE 0, adds FRAME_START alone.
// The line cut in mid-line by a start of frame is neither truncated nor long under the line-length
// rules, so TRUNC_LINE and LONG_LINE and their counters are left unchecked there.
task automatic ctrl_edge_check(string what, ctrl_edge_stimulus_e stimulus, int unsigned outputs_before);
  bit truncated = stimulus inside {CTRL_EDGE_TRUNC, CTRL_EDGE_ADJACENT};
  logic [31:0] set_mask = event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_BAD) |
                          event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_OVERFLOW);
  logic [31:0] clear_mask = event_bit(MSA_EV_FRAME_DONE) | event_bit(MSA_EV_ORDER_ERR) |
                            event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_ECC_SEC) | event_bit(MSA_EV_ECC_DED) |
                            event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_CFG_ERR) | event_bit(MSA_EV_Q_DENY) |
                            event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_REF_FMT);
  logic [31:0] value;
  int unsigned bad_first;
  int unsigned bad_later;
  bit accepted;
  if (truncated) begin
    set_mask |= event_bit(MSA_EV_TRUNC_LINE);
    clear_mask |= event_bit(MSA_EV_LONG_LINE);
  end

  // events and counters once idle
  repeat (64) @(posedge aclk);
  u_apb.read(MSA_REG_EVENT, value);
  tb_check((value & set_mask) == set_mask,
           $sformatf("%s: EVENT %05h, missing %s", what, value, ctrl_edge_names(set_mask & ~value)));
  tb_check((value & clear_mask) == 0,
           $sformatf("%s: EVENT %05h, unexpected %s", what, value, ctrl_edge_names(value & clear_mask)));
  read_counter(MSA_CNT_BAD_FRAME, bad_first);
  tb_check(bad_first == 1, $sformatf("%s: counter 1 (FRAME_BAD events) reads %0d, expected 1", what, bad_first));
  ctrl_edge_counter(what, MSA_CNT_SOF_ERR, 1);
  ctrl_edge_counter(what, MSA_CNT_OVERFLOW, 1);
  ctrl_edge_counter(what, MSA_CNT_FRAME, 0);
  ctrl_edge_counter(what, MSA_CNT_ORDER, 0);
  ctrl_edge_counter(what, MSA_CNT_GAP, 0);
  ctrl_edge_counter(what, MSA_CNT_CFG, 0);
  if (truncated) begin
    ctrl_edge_counter(what, MSA_CNT_TRUNC, 1);
    ctrl_edge_counter(what, MSA_CNT_LONG, 0);
  end
  tb_check(out_beats.size() == outputs_before,
           $sformatf("%s: %0d output beats from a frame dropped whole", what, out_beats.size() - outputs_before));

  // nothing moves in blanking
  repeat (1000) @(posedge aclk);
  read_counter(MSA_CNT_BAD_FRAME, bad_later);
  tb_check(bad_later == bad_first,
           $sformatf("%s: counter 1 (FRAME_BAD events) rose from %0d to %0d in 1,000 idle clocks", what, bad_first,
                     bad_later));
  read_reg(MSA_REG_STATUS, value);
  tb_check(value == STATUS_BLANK, $sformatf("%s: STATUS %03h once idle, expected %03h (BLANKING alone)", what,
                                            value, STATUS_BLANK));

  // the second frame never counts as started, so the block is quiescent
  repeat (2) @(posedge aclk);
  tb_check(qactive === 1'b0, $sformatf("%s: QACTIVE high in blanking", what));
  q_request(accepted);
  tb_check(accepted, $sformatf("%s: Q-channel request in blanking denied (qacceptn %b, qdeny %b)", what, qacceptn,
                               qdeny));
  q_exit();
endtask

task automatic ctrl_edge_run(string what, ctrl_edge_stimulus_e stimulus);
  int unsigned outputs_before = out_beats.size();
  int unsigned errors_before = errors;
  int unsigned checks_before = checks;
  ctrl_edge_setup();
  ctrl_edge_stimulus(what, stimulus);
  ctrl_edge_check(what, stimulus, outputs_before);
  $display("%s (%s): %0d of %0d checks failed", what, ctrl_edge_stimulus_name(stimulus), errors - errors_before,
           checks - checks_before);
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
  $asserton(0, u_dut);
  ctrl_edge_linear_frame();
  ctrl_edge_run("control after a linear frame", stimulus);
endtask

// The block's own assertions are off for the first case, because one of them can fire in every clock
// once the frame goes wrong and end the run at the error limit before the port checks. The control
// runs with them on.
task automatic test_ctrl_edge(ctrl_edge_stimulus_e stimulus);
  $assertoff(0, u_dut);
  ctrl_edge_run("first frame after a core reset", stimulus);
  ctrl_edge_control(stimulus);
endtask

task automatic test_ctrl_edge_after_frame();
  ctrl_edge_control(CTRL_EDGE_TRUNC);
  ctrl_edge_control(CTRL_EDGE_CUT);
  ctrl_edge_control(CTRL_EDGE_ADJACENT);
  ctrl_edge_control(CTRL_EDGE_ADJACENT_CUT);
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
                      "ctrl_edge_reset_deny"};
endfunction

task automatic run_ctrl_edge_test(string name);
  case (name)
    "ctrl_edge_trunc": test_ctrl_edge(CTRL_EDGE_TRUNC);
    "ctrl_edge_cut": test_ctrl_edge(CTRL_EDGE_CUT);
    "ctrl_edge_adjacent": test_ctrl_edge(CTRL_EDGE_ADJACENT);
    "ctrl_edge_adjacent_cut": test_ctrl_edge(CTRL_EDGE_ADJACENT_CUT);
    "ctrl_edge_after_frame": test_ctrl_edge_after_frame();
    "ctrl_edge_reset_deny": test_ctrl_edge_reset_deny();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
