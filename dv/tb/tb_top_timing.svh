// exact-clock tests: the fallback events, and presetn around a frame end

// Clock n is the clock in which cycle reads n. A beat, an APB phase or irq seen at the edge that
// ends clock n belongs to clock n.
longint unsigned timing_line_starts[$];
longint unsigned timing_irq_rises[$];
longint unsigned timing_access_clock;
longint unsigned timing_pin_low_clock;
longint unsigned timing_pin_high_clock;
bit timing_in_line;
bit timing_irq_high;
bit timing_setup_prev;
bit timing_pin_prev = 1'b1;

always @(posedge aclk) begin
  if (s_tvalid && s_tready) begin
    if (!timing_in_line || s_tuser[0]) timing_line_starts.push_back(cycle);
    timing_in_line = !s_tlast;
  end
  if (irq === 1'b1 && !timing_irq_high) timing_irq_rises.push_back(cycle);
  timing_irq_high = (irq === 1'b1);
  if (apb_req.psel && apb_req.penable && timing_setup_prev) timing_access_clock = cycle;
  timing_setup_prev = apb_req.psel && !apb_req.penable;
  if (presetn === 1'b0 && timing_pin_prev) timing_pin_low_clock = cycle;
  if (presetn === 1'b1 && !timing_pin_prev) timing_pin_high_clock = cycle;
  timing_pin_prev = (presetn !== 1'b0);
end

// return at the edge that starts the given clock, so that a value driven now holds from it
task automatic timing_edge_before(longint clock, string what);
  if (longint'(cycle) >= clock - 1) begin
    tb_error($sformatf("%s: clock %0d is already past (cycle %0d)", what, clock, cycle));
    return;
  end
  do @(posedge aclk); while (longint'(cycle) < clock - 1);
endtask

// a read whose first access clock is the given one
task automatic timing_read_at(longint clock, logic [12:0] addr, string what, output logic [31:0] data);
  bit slverr;
  timing_edge_before(clock - 1, what);
  u_apb.transfer(0, addr, 0, 0, data, slverr, 1);
  tb_check(!slverr && !$isunknown(data), $sformatf("%s: read of %03h gave %08h, PSLVERR %0d", what, addr, data, slverr));
  tb_check(timing_access_clock == clock, $sformatf("%s: read of %03h sampled in clock %0d, aimed at clock %0d", what,
                                                   addr, timing_access_clock, clock));
endtask

// fallback events

typedef struct {
  string name;
  msa_frame frame;
  int cause;
  msa_event_e ev;
  logic [2:0] committed;
  logic [2:0] fallen;
} timing_fallback_t;

// STATUS.SPLIT, TRIPLE and LINEAR of a frame's committed mode and of the mode it falls back to
function automatic timing_fallback_t timing_fallback_case(string name, msa_frame f, int cause, msa_event_e ev,
                                                          msa_model_mode_e mode, logic [2:0] committed,
                                                          logic [2:0] fallen);
  timing_fallback_t c;
  c.name = name;
  c.frame = f;
  c.cause = cause;
  c.ev = ev;
  c.committed = committed;
  c.fallen = fallen;
  err_check_model_order(f, mode, 0, ev == MSA_EV_LINEAR, ev == MSA_EV_DUAL);
  void'(f.follow_order());
  tb_check(f.expect_kind == EXPECT_GOOD && cause > 0, $sformatf("%s: not a good frame with a fallback line", name));
  return c;
endfunction

// The first beat of the line is taken in clock b, and the line starts two clocks later, when the
// intake presents it (b + 2). The event is raised in the clock after the start (b + 3), EVENT reads
// it from clock b + 4, and irq, a register behind EVENT AND IRQ_ENABLE, is high from clock b + 5.
// The live STATUS mode bits change in b + 3. Each pass of the same frame makes one read, aimed at
// one of these clocks, and dates the rise of irq.
localparam int TIMING_START = 2;
localparam int TIMING_PASSES = 8;
localparam logic [12:0] TIMING_PROBE_ADDR[TIMING_PASSES] = '{
    MSA_REG_EVENT, MSA_REG_EVENT, MSA_REG_EVENT, MSA_REG_EVENT,
    MSA_REG_STATUS, MSA_REG_STATUS, MSA_REG_STATUS, MSA_REG_STATUS};
localparam int TIMING_PROBE_CLOCK[TIMING_PASSES] = '{3, 4, 5, 6, 2, 3, 4, 5};

task automatic timing_fallback_run(timing_fallback_t c);
  longint starts[$];
  longint offset;
  logic [31:0] read_value[TIMING_PASSES];
  longint rise[TIMING_PASSES];
  longint begin_clock[TIMING_PASSES];
  string seen = "";
  err_line_starts(c.frame, starts);
  offset = starts[c.cause];
  c.frame.predict(FRONT);
  for (int pass = 0; pass < TIMING_PASSES; pass++) begin
    msa_frame one[$];
    longint unsigned sofs = in_sof_count;
    longint unsigned lost = in_lost;
    int first_line = timing_line_starts.size();
    int first_rise;
    clear_counters();
    err_clear_events();
    write_cfg(c.frame.pending);
    u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(c.ev));
    repeat (4) @(posedge aclk);
    tb_check(irq === 1'b0, $sformatf("%s: irq high before the frame", c.name));
    first_rise = timing_irq_rises.size();
    fork
      u_sensor.send_frame_then_blank(c.frame);
      begin
        longint sof;
        while (in_sof_count == sofs) @(posedge aclk);
        sof = longint'(in_sof_cycles[in_sof_cycles.size()-1]);
        timing_read_at(sof + offset + TIMING_PROBE_CLOCK[pass], TIMING_PROBE_ADDR[pass], c.name, read_value[pass]);
      end
    join
    drain(c.frame.width * c.frame.height, 2000);
    one.push_back(c.frame);
    void'(check_output(one, FRONT));
    tb_check(in_lost == lost, $sformatf("%s: %0d input beats lost", c.name, in_lost - lost));
    if (timing_line_starts.size() - first_line != c.frame.lines.size()) begin
      tb_error($sformatf("%s: %0d line starts seen for %0d lines", c.name, timing_line_starts.size() - first_line,
                         c.frame.lines.size()));
      return;
    end
    begin_clock[pass] = longint'(timing_line_starts[first_line+c.cause]);
    tb_check(begin_clock[pass] == longint'(timing_line_starts[first_line]) + offset,
             $sformatf("%s: the fallback line started in clock %0d, %0d after the start of frame, expected %0d",
                       c.name, begin_clock[pass], begin_clock[pass] - longint'(timing_line_starts[first_line]),
                       offset));
    rise[pass] = (timing_irq_rises.size() > first_rise) ? longint'(timing_irq_rises[first_rise]) : -1;
    u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
    expect_events(event_bit(c.ev) | event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | (ERR_FALLBACK_EVENTS & ~event_bit(c.ev)));
    expect_counter(MSA_CNT_ORDER, 0, 0);
    expect_counter(MSA_CNT_FRAME, 1, 1);
  end

  for (int pass = 0; pass < TIMING_PASSES; pass++) begin
    longint b = begin_clock[pass];
    int clock = TIMING_PROBE_CLOCK[pass];
    logic [31:0] value = read_value[pass];
    if (TIMING_PROBE_ADDR[pass] == MSA_REG_EVENT) begin
      seen = {seen, $sformatf(" EVENT %0d in b + %0d,", value[int'(c.ev)], clock)};
      tb_check(value[int'(c.ev)] == (clock >= TIMING_START + 2),
               $sformatf("%s: EVENT.%s reads %0d in clock b + %0d, expected %0d", c.name, c.ev.name(),
                         value[int'(c.ev)], clock, clock >= TIMING_START + 2));
    end else begin
      logic [2:0] mode = (clock >= TIMING_START + 1) ? c.fallen : c.committed;
      seen = {seen, $sformatf(" STATUS %03b in b + %0d,", value[7:5], clock)};
      tb_check(value[1] && value[7:5] == mode,
               $sformatf("%s: STATUS reads HEAD_ACTIVE %0d, SPLIT TRIPLE LINEAR %03b in clock b + %0d, expected 1 and %03b",
                         c.name, value[1], value[7:5], clock, mode));
    end
    tb_check(rise[pass] - b == rise[0] - begin_clock[0],
             $sformatf("%s: irq rises in clock b + %0d in pass %0d and in b + %0d in the first", c.name, rise[pass] - b,
                       pass, rise[0] - begin_clock[0]));
  end
  tb_check(rise[0] == begin_clock[0] + TIMING_START + 3,
           $sformatf("%s: irq rises in clock b + %0d, expected b + %0d (event in b + %0d)", c.name,
                     rise[0] - begin_clock[0], TIMING_START + 3, TIMING_START + 1));
  $display("%s: line %0d (first beat in clock b) causes %s; read%s irq rises in b + %0d", c.name, c.cause,
           c.ev.name(), seen, rise[0] - begin_clock[0]);
endtask

// dual fed the long exposure alone, triple fed two exposures and the long exposure alone
task automatic test_fallback_clock();
  msa_cfg_t dual = base_cfg(64, 16, 4);
  msa_cfg_t triple = err_triple_cfg(64, 20, 5, 3);
  msa_frame f;
  timing_fallback_t cases[$];
  sink_ready_permille = 1000;
  sensor_gap_permille = 0;
  f = make_frame("dual_fed_long", dual, SCENE_ROW_UNIQUE);
  err_rebuild_lines(f, 0, -1, 1);
  cases.push_back(timing_fallback_case("dual to linear", f, f.find_line(0, 4), MSA_EV_LINEAR, MSA_MODEL_LINEAR,
                                       ERR2_MODE_DUAL, ERR2_MODE_LINEAR));
  f = make_frame("triple_fed_two", triple, SCENE_ROW_UNIQUE);
  err_rebuild_lines(f, 0);
  cases.push_back(timing_fallback_case("triple to dual", f, f.find_line(1, 3), MSA_EV_DUAL, MSA_MODEL_DUAL,
                                       ERR2_MODE_TRIPLE, ERR2_MODE_DUAL));
  f = make_frame("triple_fed_long", triple, SCENE_ROW_UNIQUE);
  err_rebuild_lines(f, 0, -1, 1);
  cases.push_back(timing_fallback_case("triple to linear", f, f.find_line(0, 5), MSA_EV_LINEAR, MSA_MODEL_LINEAR,
                                       ERR2_MODE_TRIPLE, ERR2_MODE_LINEAR));
  foreach (cases[i]) timing_fallback_run(cases[i]);
endtask

// split dual fed the high gain alone, split triple fed two captures and the high gain alone
task automatic test_split_fallback_clock();
  msa_frame f;
  timing_fallback_t cases[$];
  sink_ready_permille = 1000;
  sensor_gap_permille = 0;
  f = split_err_frame("split_dual_fed_long", split_err_cfg(0), SCENE_ROW_UNIQUE);
  build_lines(f, slot_for(f.width), 4, 1);
  cases.push_back(timing_fallback_case("split dual to linear", f, f.find_line(0, 1), MSA_EV_LINEAR, MSA_MODEL_LINEAR,
                                       SPLIT_ERR_MODE_DUAL, ERR2_MODE_LINEAR));
  f = split_err_frame("split_triple_fed_two", split_err_cfg(1), SCENE_ROW_UNIQUE);
  err_rebuild_lines(f, 0);
  cases.push_back(timing_fallback_case("split triple to split dual", f, f.find_line(0, 1), MSA_EV_DUAL,
                                       MSA_MODEL_DUAL, SPLIT_ERR_MODE_TRIPLE, SPLIT_ERR_MODE_DUAL));
  f = split_err_frame("split_triple_fed_long", split_err_cfg(1), SCENE_ROW_UNIQUE);
  build_lines(f, slot_for(f.width), 4, 1);
  cases.push_back(timing_fallback_case("split triple to linear", f, f.find_line(0, 1), MSA_EV_LINEAR,
                                       MSA_MODEL_LINEAR, SPLIT_ERR_MODE_TRIPLE, ERR2_MODE_LINEAR));
  foreach (cases[i]) timing_fallback_run(cases[i]);
endtask

// presetn around a frame end

typedef enum int {
  TIMING_END_LAST_BEAT,
  TIMING_END_LINE8,
  TIMING_END_NEXT_SOF
} timing_end_anchor_e;

// The pin is low for TIMING_PULSE clocks from clock f, so the registers are in reset from clock f + 3
// and released in clock f + TIMING_PULSE + 2, the first clock after the release (R). An increment
// of a frame end in clock f + 1 or earlier is counted and then cleared, one in clocks f + 2 to
// R - 1 meets the reset and is lost, and one from R on counts. A read in R sees no increment of
// that clock, so it returns 0 in every case.
localparam int TIMING_PULSE = 6;

typedef struct {
  string name;
  timing_end_anchor_e anchor;
  int offset;
} timing_end_point_t;

function automatic string timing_from_release(longint clock, longint release_clock);
  if (clock < release_clock) return $sformatf("R - %0d", release_clock - clock);
  return $sformatf("R + %0d", clock - release_clock);
endfunction

function automatic string timing_end_name(int offset);
  if (offset == 0) return "fall_at_last_beat";
  if (offset < 0) return $sformatf("fall_%0d_before_last_beat", -offset);
  return $sformatf("fall_%0d_after_last_beat", offset);
endfunction

// one pulse: the running frame, and for the start-of-frame points the next frame as well
task automatic timing_end_point(timing_end_point_t point, msa_cfg_t cfg, longint end_offset, longint line8_offset);
  msa_frame running = make_frame({"end_", point.name}, cfg, SCENE_NATURAL);
  msa_frame next = make_frame({"end_next_", point.name}, cfg, SCENE_NATURAL);
  msa_frame frames[$];
  longint sof;
  longint last_beat;
  longint next_sof = -1;
  longint next_last_beat = -1;
  longint fall;
  longint release_clock;
  longint unsigned sofs = in_sof_count;
  bit with_next = (point.anchor == TIMING_END_NEXT_SOF);
  bit next_blocked = with_next && point.offset < TIMING_PULSE + 2;
  logic [31:0] first_read;
  int unsigned frames_done;
  logic [31:0] events;
  int expect_done;

  running.vblank = 0;
  next.lines[0].gap = 0;
  if (with_next && !next_blocked) next.expect_kind = EXPECT_NONE;
  frames.push_back(running);
  if (with_next) frames.push_back(next);
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  clear_counters();
  err_clear_events();

  fork
    u_sensor.send_frame(running);
    begin
      while (in_sof_count == sofs) @(posedge aclk);
      sof = longint'(in_sof_cycles[in_sof_cycles.size()-1]);
      case (point.anchor)
        TIMING_END_LINE8: fall = sof + line8_offset + point.offset;
        TIMING_END_NEXT_SOF: fall = sof + end_offset + 400 - point.offset;
        default: fall = sof + end_offset + point.offset;
      endcase
      fork
        if (with_next) begin
          // the sensor's next start of frame falls in the clock after this edge
          timing_edge_before(fall + point.offset - 1, point.name);
          u_sensor.send_frame(next);
        end
        begin
          timing_edge_before(fall, point.name);
          presetn <= 1'b0;
          repeat (TIMING_PULSE) @(posedge aclk);
          presetn <= 1'b1;
          release_clock = fall + TIMING_PULSE + 2;
          timing_read_at(release_clock, MSA_REG_CNT0, point.name, first_read);
        end
      join
    end
  join
  u_sensor.idle(400);
  drain(0, 1000);
  void'(check_output(frames, FRONT));

  // what was seen at the ports
  tb_check(timing_pin_low_clock == fall && timing_pin_high_clock == fall + TIMING_PULSE,
           $sformatf("%s: presetn low from clock %0d to %0d, driven for %0d to %0d", point.name, timing_pin_low_clock,
                     timing_pin_high_clock - 1, fall, fall + TIMING_PULSE - 1));
  last_beat = (running.out_start >= 0 && running.out_count == running.width * running.height) ?
      longint'(out_beats[running.out_start+running.out_count-1].cycle) : -1;
  tb_check(last_beat >= 0, $sformatf("%s: the running frame did not end", point.name));
  if (with_next) begin
    next_sof = longint'(in_sof_cycles[in_sof_cycles.size()-1]);
    if (next.out_start >= 0 && next.out_count == next.width * next.height)
      next_last_beat = longint'(out_beats[next.out_start+next.out_count-1].cycle);
    tb_check(next_blocked ? (next_sof >= fall + 3 && next_sof < release_clock) : next_sof == release_clock,
             $sformatf("%s: next start of frame in clock %0d, presetn from clock %0d, released in clock %0d",
                       point.name, next_sof, fall, release_clock));
    tb_check(next_blocked == (next_last_beat >= 0), $sformatf("%s: the next frame %s", point.name,
                                                            next_blocked ? "did not end" : "was sent"));
  end
  tb_check(last_beat == sof + end_offset, $sformatf("%s: last beat in clock %0d, %0d after the start of frame, expected %0d",
                                                    point.name, last_beat, last_beat - sof, end_offset));

  // the expected count from the clocks seen
  expect_done = int'(last_beat >= release_clock) + int'(next_last_beat >= release_clock);
  $display("%s: start of frame %0d, presetn low in clocks %0d to %0d, released in clock %0d (R), last beat in clock %0d (%s)%s; counter 0 reads %0d in R",
           point.name, sof, fall, fall + TIMING_PULSE - 1, release_clock, last_beat,
           timing_from_release(last_beat, release_clock),
           with_next ? $sformatf(", next start of frame in clock %0d, its last beat %0d", next_sof, next_last_beat) : "",
           first_read);
  tb_check(first_read == 32'd0, $sformatf("%s: counter 0 reads %0d in the first clock after the release, expected 0",
                                          point.name, first_read));
  read_counter(MSA_CNT_FRAME, frames_done);
  u_apb.read(MSA_REG_EVENT, events);
  tb_check(frames_done == expect_done, $sformatf("%s: counter 0 reads %0d after the frame, expected %0d (last beat in %s)",
                                                 point.name, frames_done, expect_done,
                                                 timing_from_release(last_beat, release_clock)));
  tb_check(events[int'(MSA_EV_FRAME_DONE)] == (expect_done != 0),
           $sformatf("%s: EVENT.FRAME_DONE reads %0d after the frame, expected %0d", point.name,
                     events[int'(MSA_EV_FRAME_DONE)], expect_done != 0));
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
endtask

// A dual frame at STAGGER 1. The clock of the last output beat is taken from a first frame without
// a reset, and every later frame must keep it. The pulses fall before the last output beat, around
// it, after it, in blanking, at long line 8, and so that the next start of frame falls in the reset
// or in the first clock after the release.
task automatic test_reset_apb_frame_end();
  msa_cfg_t cfg = base_cfg(64, 12, 1);
  msa_frame calibration = make_frame("end_calibration", cfg, SCENE_NATURAL);
  msa_frame one[$];
  longint starts[$];
  longint end_offset;
  timing_end_point_t points[$];
  int early[4] = '{-40, -9, -8, -7};
  int around[6] = '{-4, -2, -1, 0, 1, 2};
  sink_ready_permille = 1000;
  sensor_gap_permille = 0;

  calibration.vblank = 400;
  one.push_back(calibration);
  calibration.predict(FRONT);
  write_cfg(cfg);
  u_sensor.send_frame_then_blank(calibration);
  drain(0, 1000);
  void'(check_output(one, FRONT));
  tb_check(calibration.out_count == calibration.width * calibration.height, "the calibration frame did not end");
  end_offset = longint'(out_beats[calibration.out_start+calibration.out_count-1].cycle) -
               longint'(in_sof_cycles[in_sof_cycles.size()-1]);
  err_line_starts(calibration, starts);
  $display("last output beat %0d clocks after the start of frame, long line 8 starts after %0d", end_offset,
           starts[calibration.find_line(0, 8)]);

  foreach (early[i]) points.push_back('{timing_end_name(early[i]), TIMING_END_LAST_BEAT, early[i]});
  foreach (around[i]) points.push_back('{timing_end_name(around[i]), TIMING_END_LAST_BEAT, around[i]});
  points.push_back('{timing_end_name(5), TIMING_END_LAST_BEAT, 5});
  points.push_back('{"blanking", TIMING_END_LAST_BEAT, 300});
  points.push_back('{"long_line8", TIMING_END_LINE8, 0});
  points.push_back('{"long_line8_beat3", TIMING_END_LINE8, 3});
  points.push_back('{"sof_in_reset", TIMING_END_NEXT_SOF, 4});
  points.push_back('{"sof_at_release", TIMING_END_NEXT_SOF, TIMING_PULSE + 2});
  foreach (points[i]) timing_end_point(points[i], cfg, end_offset, starts[calibration.find_line(0, 8)]);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

function automatic bit is_timing_test(string name);
  return name inside {"fallback_clock", "split_fallback_clock", "reset_apb_frame_end"};
endfunction

task automatic run_timing_test(string name);
  case (name)
    "fallback_clock": fork test_fallback_clock(); join
    "split_fallback_clock": fork test_split_fallback_clock(); join
    "reset_apb_frame_end": fork test_reset_apb_frame_end(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
