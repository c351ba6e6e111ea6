// exact-clock tests

// Clock n is the clock in which cycle reads n. A beat, an APB phase or irq seen at the edge that
// ends clock n belongs to clock n.
longint unsigned timing_line_starts[$];
longint unsigned timing_irq_rises[$];
longint unsigned timing_access_clock;
bit timing_in_line;
bit timing_irq_high;
bit timing_setup_prev;

always @(posedge aclk) begin
  if (s_tvalid && s_tready) begin
    if (!timing_in_line || s_tuser[0]) timing_line_starts.push_back(cycle);
    timing_in_line = !s_tlast;
  end
  if (irq === 1'b1 && !timing_irq_high) timing_irq_rises.push_back(cycle);
  timing_irq_high = (irq === 1'b1);
  if (apb_req.psel && apb_req.penable && timing_setup_prev) timing_access_clock = cycle;
  timing_setup_prev = apb_req.psel && !apb_req.penable;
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

// A line starts in the clock in which its first beat is taken (clock b), and the event is raised in
// the clock after it (b + 1). EVENT reads it from clock b + 2, and irq, a register behind EVENT AND
// IRQ_ENABLE, is high from clock b + 3. The live STATUS mode bits change in b + 1. Each pass of the
// same frame makes one read, aimed at one of these clocks, and dates the rise of irq.
localparam int TIMING_PASSES = 8;
localparam logic [12:0] TIMING_PROBE_ADDR[TIMING_PASSES] = '{
    MSA_REG_EVENT, MSA_REG_EVENT, MSA_REG_EVENT, MSA_REG_EVENT,
    MSA_REG_STATUS, MSA_REG_STATUS, MSA_REG_STATUS, MSA_REG_STATUS};
localparam int TIMING_PROBE_CLOCK[TIMING_PASSES] = '{1, 2, 3, 4, 0, 1, 2, 3};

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
      tb_check(value[int'(c.ev)] == (clock >= 2), $sformatf("%s: EVENT.%s reads %0d in clock b + %0d, expected %0d",
                                                             c.name, c.ev.name(), value[int'(c.ev)], clock, clock >= 2));
    end else begin
      logic [2:0] mode = (clock >= 1) ? c.fallen : c.committed;
      seen = {seen, $sformatf(" STATUS %03b in b + %0d,", value[7:5], clock)};
      tb_check(value[1] && value[7:5] == mode,
               $sformatf("%s: STATUS reads HEAD_ACTIVE %0d, SPLIT TRIPLE LINEAR %03b in clock b + %0d, expected 1 and %03b",
                         c.name, value[1], value[7:5], clock, mode));
    end
    tb_check(rise[pass] - b == rise[0] - begin_clock[0],
             $sformatf("%s: irq rises in clock b + %0d in pass %0d and in b + %0d in the first", c.name, rise[pass] - b,
                       pass, rise[0] - begin_clock[0]));
  end
  tb_check(rise[0] == begin_clock[0] + 3, $sformatf("%s: irq rises in clock b + %0d, expected b + 3 (event in b + 1)",
                                                    c.name, rise[0] - begin_clock[0]));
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

function automatic bit is_timing_test(string name);
  return name inside {"fallback_clock", "split_fallback_clock"};
endfunction

task automatic run_timing_test(string name);
  case (name)
    "fallback_clock": fork test_fallback_clock(); join
    "split_fallback_clock": fork test_split_fallback_clock(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
