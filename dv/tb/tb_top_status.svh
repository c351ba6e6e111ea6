// STATUS.INPUT_ACTIVE, HEAD_ACTIVE, BLANKING and STOPPED at the points that define them

// Clock n is the clock in which cycle reads n, as in the exact-clock tests.
localparam logic [31:0] STATUS_INPUT = 32'h1;
localparam logic [31:0] STATUS_HEAD = 32'h2;
localparam logic [31:0] STATUS_BLANK = 32'h4;
localparam logic [31:0] STATUS_STOP = 32'h8;

longint status_sof_clock = -1;
longint status_tlast_clocks[$];
longint status_out_clock = -1;
longint status_response_clock = -1;
longint status_pready_clock = -1;
longint status_accept_clock = -1;
bit status_accept_prev = 1'b1;

always @(posedge aclk) begin
  if (s_tvalid && s_tready) begin
    if (s_tuser[0]) status_sof_clock = longint'(cycle);
    if (s_tlast) status_tlast_clocks.push_back(longint'(cycle));
  end
  if (m_tvalid && m_tready) status_out_clock = longint'(cycle);
  if (FRONT && axi_req.b_ready && axi_rsp.b_valid) status_response_clock = longint'(cycle);
  if (apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1) status_pready_clock = longint'(cycle);
  if (qacceptn === 1'b1 && !status_accept_prev) status_accept_clock = longint'(cycle);
  status_accept_prev = (qacceptn !== 1'b0);
end

typedef struct {
  longint clock;
  logic [31:0] value;
} status_sample_t;

status_sample_t status_samples[$];
bit status_polling;

// back-to-back STATUS reads, each dated by its first access clock
task automatic status_poll();
  while (status_polling) begin
    logic [31:0] data;
    bit slverr;
    u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr, 1);
    tb_check(!slverr && !$isunknown(data), $sformatf("STATUS read gave %08h, PSLVERR %0d", data, slverr));
    // the three passes of a frame read every clock only if the reads are exactly three clocks apart
    if (status_samples.size() != 0)
      tb_check(longint'(timing_access_clock) == status_samples[$].clock + 3,
               $sformatf("STATUS reads in clocks %0d and %0d", status_samples[$].clock, timing_access_clock));
    status_samples.push_back('{longint'(timing_access_clock), data});
  end
endtask

task automatic status_read_expect(string what, logic [31:0] expected, logic [31:0] mask = 32'hFF);
  logic [31:0] data;
  read_reg(MSA_REG_STATUS, data);
  tb_check((data & mask) == (expected & mask),
           $sformatf("%s: STATUS %02h in clock %0d, expected %02h (mask %02h)", what, data, timing_access_clock,
                     expected, mask));
endtask

// A frame whose start of frame beat is taken in clock s, whose last line ends with the beat taken in
// clock i and which ends in clock e, with the head idle at its start of frame.
function automatic logic [31:0] status_expected(longint c, longint s, longint i, longint e);
  logic [31:0] value = '0;
  value[0] = c >= s + 3 && c < i + 3;
  value[1] = c >= s + 4 && c <= e;
  value[2] = !(c >= s + 3 && c <= e);
  return value;
endfunction

// the frame's end: its last output beat, or two clocks after its last write response if later
function automatic longint status_end_clock(bit writes);
  if (writes && status_response_clock + 2 > status_out_clock) return status_response_clock + 2;
  return status_out_clock;
endfunction

function automatic int status_check_window(string what, longint from, longint upto, longint s, longint i, longint e,
                                           logic [31:0] mask = 32'hFF);
  int checked = 0;
  int wrong = 0;
  foreach (status_samples[n]) begin
    longint c = status_samples[n].clock;
    logic [31:0] expected = status_expected(c, s, i, e);
    if (c < from || c > upto) continue;
    checked++;
    if ((status_samples[n].value & mask) != (expected & mask)) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf("%s: STATUS %02h in clock %0d, expected %02h (start of frame %0d, last line %0d, end %0d)",
                           what, status_samples[n].value, c, expected & mask, s, i, e));
    end
  end
  tb_check(wrong == 0, $sformatf("%s: %0d of %0d STATUS reads wrong", what, wrong, checked));
  return checked;
endfunction

// Send the frame while STATUS is read back to back, from some clocks before its start of frame to
// some clocks after its end. The sensor is delayed by phase clocks, so that three passes of the same
// frame sample every clock around the frame once.
task automatic status_run_frame(string what, msa_frame f, int phase, bit writes, logic [31:0] mask = 32'hFF,
                                bit check = 1);
  msa_frame one[$];
  int first_tlast = status_tlast_clocks.size();
  longint start = longint'(cycle);
  longint s;
  longint i;
  longint e;
  int checked;
  if (f.beats.size() == 0) f.predict(FRONT);
  status_samples.delete();
  status_polling = 1;
  fork
    status_poll();
    begin
      repeat (8 + phase) @(posedge aclk);
      u_sensor.send_frame_then_blank(f);
      drain(longint'(f.width) * f.height, 64);
      if (writes) while (axi_writes_outstanding != 0) @(posedge aclk);
      repeat (40) @(posedge aclk);
      status_polling = 0;
    end
  join
  s = status_sof_clock;
  i = status_tlast_clocks[first_tlast+f.lines.size()-1];
  e = status_end_clock(writes);
  tb_check(s > start && i > s && e > i, $sformatf("%s: start of frame %0d, last line %0d, end %0d", what, s, i, e));
  checked = status_check_window(what, start, longint'(cycle), s, i, e, mask);
  tb_check(checked > 100, $sformatf("%s: only %0d STATUS reads", what, checked));
  one.push_back(f);
  if (check) void'(check_output(one, FRONT));
  $display("%s: %0d reads from clock %0d, start of frame %0d, last line %0d, last beat %0d, end %0d", what, checked,
           start, s, i, status_out_clock, e);
endtask

function automatic msa_cfg_t status_cfg();
  return base_cfg(64, 12, 3);
endfunction

// idle after reset, then a frame's input, its drain and blanking, in every clock
task automatic test_status_frame();
  status_read_expect("after reset", STATUS_BLANK);
  write_cfg(status_cfg());
  for (int phase = 0; phase < 3; phase++) begin
    msa_frame f = make_frame($sformatf("frame_phase%0d", phase), status_cfg(), SCENE_NATURAL);
    status_run_frame(f.name, f, phase, 0);
  end
  status_read_expect("blanking", STATUS_BLANK);
  test_status_disabled();
endtask

// The second frame's start of frame arrives while the first frame drains. The head takes the second
// frame in the clock after the first one's end, so HEAD_ACTIVE reads 0 in that clock alone, and
// BLANKING never rises between the frames.
task automatic test_status_back_to_back();
  write_cfg(status_cfg());
  for (int phase = 0; phase < 3; phase++) begin
    msa_frame frames[$];
    msa_frame first = make_frame($sformatf("first_phase%0d", phase), status_cfg(), SCENE_NATURAL);
    msa_frame second = make_frame($sformatf("second_phase%0d", phase), status_cfg(), SCENE_NATURAL);
    int first_tlast = status_tlast_clocks.size();
    longint start = longint'(cycle);
    longint first_sof;
    longint first_end = -1;
    longint s[2];
    longint i[2];
    longint e[2];
    int checked = 0;
    int wrong = 0;
    first.vblank = 10;
    frames = '{first, second};
    foreach (frames[n]) frames[n].predict(FRONT);
    status_samples.delete();
    status_polling = 1;
    fork
      status_poll();
      begin
        repeat (8 + phase) @(posedge aclk);
        u_sensor.send_frame_then_blank(first);
        first_sof = status_sof_clock;
        fork
          u_sensor.send_frame_then_blank(second);
          begin
            drain(longint'(first.width) * first.height, 0);
            first_end = status_out_clock;
          end
        join
        drain(good_beats(frames) - longint'(first.width) * first.height, 64);
        repeat (40) @(posedge aclk);
        status_polling = 0;
      end
    join
    s = '{first_sof, status_sof_clock};
    i = '{status_tlast_clocks[first_tlast+first.lines.size()-1], status_tlast_clocks[first_tlast+first.lines.size()+
                                                                                     second.lines.size()-1]};
    e = '{first_end, status_out_clock};
    tb_check(s[1] + 3 <= e[0] && i[0] < s[1],
             $sformatf("%s: second start of frame in clock %0d, first frame's last line %0d and end %0d", first.name,
                       s[1], i[0], e[0]));
    foreach (status_samples[n]) begin
      longint c = status_samples[n].clock;
      logic [31:0] expected = '0;
      expected[0] = (c >= s[0] + 3 && c < i[0] + 3) || (c >= s[1] + 3 && c < i[1] + 3);
      expected[1] = (c >= s[0] + 4 && c <= e[0]) || (c >= e[0] + 2 && c <= e[1]);
      expected[2] = !(c >= s[0] + 3 && c <= e[1]);
      checked++;
      if (status_samples[n].value != expected) begin
        wrong++;
        if (wrong <= 4)
          tb_error($sformatf("%s: STATUS %02h in clock %0d, expected %02h (starts of frame %0d and %0d, last lines %0d and %0d, ends %0d and %0d)",
                             first.name, status_samples[n].value, c, expected, s[0], s[1], i[0], i[1], e[0], e[1]));
      end
    end
    tb_check(wrong == 0 && checked > 100, $sformatf("%s: %0d of %0d STATUS reads wrong", first.name, wrong, checked));
    void'(check_output(frames, FRONT));
  end
endtask

// a frame committed with ENABLE 0 is dropped without leaving blanking
task automatic test_status_disabled();
  msa_cfg_t cfg = status_cfg();
  msa_frame off;
  cfg.enable = 0;
  off = make_frame("disabled", cfg, SCENE_NATURAL);
  write_cfg(cfg);
  status_samples.delete();
  status_polling = 1;
  fork
    status_poll();
    begin
      u_sensor.send_frame_then_blank(off);
      status_polling = 0;
    end
  join
  foreach (status_samples[n])
    tb_check(status_samples[n].value == STATUS_BLANK,
             $sformatf("disabled: STATUS %02h in clock %0d", status_samples[n].value, status_samples[n].clock));
  tb_check(status_samples.size() > 100, $sformatf("disabled: only %0d STATUS reads", status_samples.size()));
  tb_check(out_beats.size() == out_consumed, "disabled: output beats from a frame committed with ENABLE 0");
endtask

// Q-channel: a read held through the stopped state is sampled after the exit
task automatic test_status_qch();
  msa_frame stopping = make_frame("before_stop", status_cfg(), SCENE_NATURAL);
  msa_frame after = make_frame("after_wake", status_cfg(), SCENE_NATURAL);
  logic [31:0] data;
  bit slverr;
  bit accepted;
  write_cfg(status_cfg());
  status_run_frame(stopping.name, stopping, 0, 0);
  status_read_expect("blanking before the request", STATUS_BLANK);
  q_request(accepted);
  tb_check(accepted, "Q-channel request in blanking denied");
  repeat (4) @(posedge aclk);
  fork
    u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr);
    begin
      repeat (30) @(posedge aclk);
      tb_check(qacceptn === 1'b0 && apb_rsp.pready !== 1'b1, "STATUS read completed in the stopped state");
      q_exit();
    end
  join
  tb_check(!slverr && data == STATUS_BLANK,
           $sformatf("STATUS read held through the stopped state gave %02h, PSLVERR %0d", data, slverr));
  tb_check(status_pready_clock == status_accept_clock,
           $sformatf("held STATUS read completed in clock %0d, qacceptn rose in clock %0d", status_pready_clock,
                     status_accept_clock));
  status_read_expect("after wake-up", STATUS_BLANK);
  status_run_frame(after.name, after, 1, 0);
endtask

// An early start of frame replaces the frame at the input, so INPUT_ACTIVE stays set from the first
// frame's start to the completion of the one that cut it.
task automatic test_status_early_sof();
  msa_frame early = make_frame("early_sof", status_cfg(), SCENE_NATURAL);
  msa_frame next = make_frame("after_early_sof", status_cfg(), SCENE_NATURAL);
  msa_frame frames[$];
  int first_tlast;
  longint start;
  longint early_sof;
  longint s;
  longint i;
  longint e;
  int wrong = 0;
  int checked;
  while (early.lines.size() > 12) void'(early.lines.pop_back());
  early.expect_kind = EXPECT_BAD;
  early.vblank = 10;
  frames = '{early, next};
  foreach (frames[n]) frames[n].predict(FRONT);
  write_cfg(status_cfg());
  clear_events();
  repeat (8) @(posedge aclk);
  start = longint'(cycle);
  status_samples.delete();
  status_polling = 1;
  fork
    status_poll();
    begin
      u_sensor.send_frame_then_blank(early);
      early_sof = status_sof_clock;
      first_tlast = status_tlast_clocks.size();
      u_sensor.send_frame_then_blank(next);
      drain(good_beats(frames), 64);
      repeat (40) @(posedge aclk);
      status_polling = 0;
    end
  join
  s = status_sof_clock;
  i = status_tlast_clocks[first_tlast+next.lines.size()-1];
  e = status_out_clock;
  foreach (status_samples[n]) begin
    longint c = status_samples[n].clock;
    if (c < early_sof + 3 || c >= s + 3) continue;
    if (status_samples[n].value[0] !== 1'b1) wrong++;
  end
  tb_check(wrong == 0, $sformatf("early_sof: INPUT_ACTIVE clear in %0d reads between clock %0d and the next start of frame in clock %0d",
                                 wrong, early_sof + 3, s));
  checked = status_check_window("after_early_sof", s + 3, longint'(cycle), s, i, e, 32'hFD);
  // the bad frame can hold the head for a while after the next start of frame
  void'(status_check_window("after_early_sof", i, longint'(cycle), s, i, e));
  tb_check(checked > 100, $sformatf("after_early_sof: only %0d STATUS reads", checked));
  void'(check_output(frames, FRONT));
  expect_events(event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_BAD), 0);
endtask

// A lost last line is caught by the line-gap watchdog. The frame is bad and accepts no more lines, so
// INPUT_ACTIVE is clear from the FRAME_BAD event on and the block is in plain blanking once the head
// has let the frame go.
task automatic test_status_line_gap();
  msa_cfg_t cfg = status_cfg();
  msa_frame lost;
  msa_frame next;
  msa_frame frames[$];
  longint rise;
  cfg.line_gap_max = 20'(slot_for(64) * 3 / 2);
  lost = make_frame("lost_last_line", cfg, SCENE_NATURAL);
  next = make_frame("after_lost_line", cfg, SCENE_NATURAL);
  lost.drop_line(1, 11);
  lost.expect_kind = EXPECT_BAD;
  lost.vblank = 8 * slot_for(64);
  lost.predict(FRONT);
  write_cfg(cfg);
  clear_counters();
  clear_events();
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_FRAME_BAD));
  fork
    u_sensor.send_frame_then_blank(lost);
    begin
      logic [31:0] data;
      while (irq !== 1'b1) @(posedge aclk);
      rise = longint'(cycle);
      timing_read_at(rise + 3, MSA_REG_STATUS, "status after FRAME_BAD", data);
      tb_check(data[0] == 1'b0, $sformatf("lost_last_line: STATUS %02h in clock %0d, after FRAME_BAD (irq high from clock %0d)",
                                          data, timing_access_clock, rise));
    end
  join
  drain(0, 2000);
  frames = '{lost};
  void'(check_output(frames, FRONT));
  status_read_expect("lost_last_line in blanking", STATUS_BLANK);
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  expect_counter(MSA_CNT_GAP, 1, 1);
  expect_events(event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_FRAME_BAD), event_bit(MSA_EV_ORDER_ERR));
  status_run_frame(next.name, next, 0, 0);
endtask

// A core reset in mid-frame: STATUS ends with PSLVERR while aresetn is asserted and shows plain
// blanking after the release, while the rest of the cut frame is discarded. Then presetn alone in
// mid-frame, which leaves the live bits alone.
task automatic test_status_reset();
  msa_frame cut = make_frame("cut_by_core_reset", status_cfg(), SCENE_NATURAL);
  msa_frame after = make_frame("after_core_reset", status_cfg(), SCENE_NATURAL);
  msa_frame through = make_frame("through_presetn", status_cfg(), SCENE_NATURAL);
  msa_frame frames[$];
  int first_tlast;
  int unsigned first_line;
  logic [31:0] data;
  logic [31:0] held;
  longint held_clock;
  longint s;
  write_cfg(status_cfg());
  cut.expect_kind = EXPECT_CUT;
  cut.predict(FRONT);
  first_tlast = status_tlast_clocks.size();
  first_line = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(cut);
    begin
      while (status_tlast_clocks.size() < first_tlast + 8) @(posedge aclk);
      status_read_expect("cut frame before the reset", STATUS_INPUT | STATUS_HEAD);
      aresetn <= 1'b0;
      repeat (4) @(posedge aclk);
      u_apb.expect_error(0, MSA_REG_STATUS);
      repeat (4) @(posedge aclk);
      aresetn <= 1'b1;
      repeat (3) @(posedge aclk);
      status_read_expect("after the core reset", STATUS_BLANK);
      tb_check(u_sensor.lines_sent < first_line + cut.lines.size(), "the cut frame ended before the STATUS read after the release");
    end
  join
  status_read_expect("after the cut frame", STATUS_BLANK);
  status_run_frame(after.name, after, 0, 0);
  frames = '{cut, after};

  // presetn alone
  write_cfg(status_cfg());
  through.predict(FRONT);
  first_tlast = status_tlast_clocks.size();
  fork
    u_sensor.send_frame_then_blank(through);
    begin
      while (status_tlast_clocks.size() < first_tlast + 6) @(posedge aclk);
      presetn <= 1'b0;
      repeat (6) @(posedge aclk);
      presetn <= 1'b1;
      repeat (3) @(posedge aclk);
      read_reg(MSA_REG_STATUS, held);
      held_clock = longint'(timing_access_clock);
    end
  join
  drain(longint'(through.width) * through.height, 64);
  s = status_sof_clock;
  data = status_expected(held_clock, s, status_tlast_clocks[first_tlast+through.lines.size()-1], status_out_clock);
  tb_check(held == data && held[0], $sformatf("through_presetn: STATUS %02h in clock %0d after presetn, expected %02h",
                                             held, held_clock, data));
  frames = '{through};
  void'(check_output(frames, FRONT));
  status_read_expect("after through_presetn", STATUS_BLANK);
endtask

// Front: a frame that filters ends two clocks after its last write response. With the responses
// held back, HEAD_ACTIVE stays set and BLANKING clear after the last output beat.
task automatic test_status_write_response();
  msa_cfg_t cfg = tnr_cfg(64, 12, 3);
  msa_tnr_frame frames[4];
  int late = 0;
  if (!FRONT) begin
    tb_error("status_write_response runs on the front variant only");
    return;
  end
  axi_traffic_expected = 1;
  u_mem.set_latency(100, 100, 1500, 1500);
  foreach (frames[n])
    frames[n] = tnr_frame($sformatf("filter%0d", n), cfg, "natural", n, tnr_slot(64), n == 0 ? FILTER_NONE : FILTER_ALL, 1);
  write_cfg(cfg);
  foreach (frames[n]) begin
    tnr_prepare(frames[n]);
    tnr_enter(frames[n]);
    status_run_frame(frames[n].name, frames[n], n % 3, 1, 32'hEF, 0);
    if (status_response_clock + 2 > status_out_clock) late++;
    foreach (status_samples[k])
      if (status_samples[k].clock > status_out_clock && status_samples[k].clock <= status_response_clock + 2)
        tb_check(status_samples[k].value[2:1] == 2'b01,
                 $sformatf("%s: STATUS %02h in clock %0d, after the last beat and before the frame's end", frames[n].name,
                           status_samples[k].value, status_samples[k].clock));
    tnr_settle();
    tnr_finish(frames[n]);
  end
  tb_check(late == 4, $sformatf("%0d of 4 frames had write responses outstanding after the last output beat", late));
  tnr_end();
endtask

function automatic bit is_status_test(string name);
  return name inside {"status_frame", "status_back_to_back", "status_qch", "status_early_sof", "status_line_gap", "status_reset",
                      "status_write_response"};
endfunction

task automatic run_status_test(string name);
  case (name)
    "status_frame": test_status_frame();
    "status_back_to_back": test_status_back_to_back();
    "status_qch": test_status_qch();
    "status_early_sof": test_status_early_sof();
    "status_line_gap": test_status_line_gap();
    "status_reset": test_status_reset();
    "status_write_response": test_status_write_response();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
