// split-pixel error and mode tests

localparam int SPLIT_ERR_WIDTH = 64;
localparam int SPLIT_ERR_HEIGHT = 12;

// Line starts (the clock of each line's first beat) and interrupt rises, to place each reported
// fault on its line. irq follows an event bit two clocks after the event clock.
longint unsigned split_err_line_cycles[$];
longint unsigned split_err_irq_rises[$];
int unsigned split_err_lines_seen;
bit split_err_irq_high;
bit split_err_busy;

always @(posedge aclk) begin
  if (u_sensor.lines_sent != split_err_lines_seen) begin
    split_err_line_cycles.push_back(u_sensor.line_start_cycle + 1);
    split_err_lines_seen = u_sensor.lines_sent;
  end
  if (irq === 1'b1 && !split_err_irq_high) split_err_irq_rises.push_back(cycle);
  split_err_irq_high = (irq === 1'b1);
end

function automatic longint split_err_line_start(int index);
  if (index < 0 || index >= split_err_line_cycles.size()) return -1;
  return longint'(split_err_line_cycles[index]);
endfunction

// configurations and frames

function automatic msa_cfg_t split_err_cfg(bit triple, int height = SPLIT_ERR_HEIGHT);
  return split_cfg(SPLIT_ERR_WIDTH, height, triple);
endfunction

function automatic msa_frame split_err_frame(string name, msa_cfg_t cfg, msa_scene_e scene);
  msa_frame f = new(name, cfg);
  if (f.split && scene == SCENE_NATURAL) fill_split(f, SPLIT_FULL_WELL, 1, 1);
  else fill_scene(f, scene);
  build_lines(f, slot_for(f.width), 4, 0);
  f.vblank = 2 * slot_for(f.width);
  return f;
endfunction

function automatic string split_err_mode(bit triple);
  return triple ? "split_triple" : "split_dual";
endfunction

// one faulty frame and a good frame after it

typedef enum int {
  SPLIT_ERR_NONE,
  SPLIT_ERR_ORDER,
  SPLIT_ERR_COMPLETION,
  SPLIT_ERR_GAP,
  SPLIT_ERR_EXTRA
} split_err_detect_e;

function automatic string split_err_detect_name(split_err_detect_e detect);
  case (detect)
    SPLIT_ERR_NONE: return "none";
    SPLIT_ERR_ORDER: return "ORDER_ERR";
    SPLIT_ERR_COMPLETION: return "SOF_ERR at the next start of frame";
    SPLIT_ERR_GAP: return "GAP_ERR";
    default: return "SOF_ERR at the extra row";
  endcase
endfunction

function automatic msa_event_e split_err_detect_event(split_err_detect_e detect);
  case (detect)
    SPLIT_ERR_ORDER: return MSA_EV_ORDER_ERR;
    SPLIT_ERR_GAP: return MSA_EV_GAP_ERR;
    default: return MSA_EV_SOF_ERR;
  endcase
endfunction

// The interrupt is enabled for one event at a time, so each rise of irq dates one event. A later
// event whose bit is already set when it is enabled is dated at its enable.
task automatic split_err_watch(logic [31:0] masks[$], int first, ref longint rises[$]);
  rises.delete();
  foreach (masks[k]) begin
    int from = first;
    longint found = -1;
    if (k > 0) begin
      u_apb.write(MSA_REG_IRQ_ENABLE, masks[k]);
      repeat (3) @(posedge aclk);
      if (irq === 1'b1) found = longint'(cycle);
      from = split_err_irq_rises.size();
    end
    while (found < 0 && split_err_irq_rises.size() == from && split_err_busy) @(posedge aclk);
    if (found < 0 && split_err_irq_rises.size() > from) found = longint'(split_err_irq_rises[from]);
    rises.push_back(found);
  end
endtask

task automatic split_err_check_window(string what, longint seen, longint from, longint to);
  if (seen < 0) begin
    tb_error($sformatf("%s: never raised", what));
    return;
  end
  $display("%s: irq rose %0d clocks after clock %0d (event clock at %0d), window 0 to %0d", what, seen - from, from,
           seen - 2 - from, to - from);
  tb_check(seen >= from && seen <= to, $sformatf("%s: irq rose in clock %0d, outside %0d to %0d", what, seen, from, to));
endtask

// The order check keeps counting the lines of a bad frame until the next start of frame. Every line
// of an exposure that the committed mode keeps is counted, the faulty ones included, a fallback is
// decided on these counts when its line arrives, and a kept line after the last legal line is an
// extra row. This gives the LINEAR and DUAL events after the first fault and the SOF_ERR count.
function automatic msa_model_order_t split_err_counted_order(msa_frame f);
  msa_model_order_t result;
  msa_model_mode_e committed = msa_model_committed_mode(f.cfg);
  bit split = msa_model_is_split(f.cfg);
  int stagger = split ? 1 : int'(f.cfg.stagger);
  int count[3] = '{0, 0, 0};
  result.mode = committed;
  result.linear_event = 0;
  result.dual_event = 0;
  result.complete = 0;
  result.extra_rows = 0;
  foreach (f.lines[i]) begin
    int exposure = (i == 0) ? 0 : line_exposure(f.lines[i]);
    bit done = 1;
    if (exposure == 3 || !msa_model_keeps(committed, exposure)) continue;
    if (result.complete) begin
      result.extra_rows++;
      continue;
    end
    if (result.mode != MSA_MODEL_LINEAR && exposure == 0 && count[0] == stagger && count[1] == 0) begin
      result.mode = MSA_MODEL_LINEAR;
      result.linear_event = 1;
    end else if (result.mode == MSA_MODEL_TRIPLE && exposure == (split ? 0 : 1) &&
                 msa_model_vshort0_place(count, f.height, stagger, split ? 1 : int'(f.cfg.stagger_vs), split)) begin
      result.mode = MSA_MODEL_DUAL;
      result.dual_event = 1;
    end
    count[exposure]++;
    for (int e = 0; e < 3; e++) if (msa_model_keeps(result.mode, e) && count[e] < f.height) done = 0;
    result.complete = done;
  end
  return result;
endfunction

// The expectation comes from the rules of the specification, given by the caller, and the model's
// line checks must read the frame alike. The interface gives no clock for an order error, so it must
// come between the first beat of its line and that of the next line. fault_line is the line of the faulty frame that carries an
// order error or an extra row, and fallback_line the line that causes the fallback.
task automatic split_err_run(msa_frame bad, msa_frame next, split_err_detect_e detect, int fault_line,
                             bit fallback = 0, msa_event_e fallback_event = MSA_EV_LINEAR, int fallback_line = -1,
                             bit leaves_before_extra = 0);
  msa_frame frames[$];
  msa_model_order_t order;
  msa_model_order_t counted;
  int early_starts;
  logic [31:0] masks[$];
  longint rises[$];
  int base;
  int first_rise;
  int next_sof;
  bit model_agrees;
  bit bad_seen;
  bit bad_done;
  logic [31:0] set_mask = 0;
  logic [31:0] clear_mask;

  order = bad.follow_order();
  case (detect)
    SPLIT_ERR_NONE: model_agrees = order.complete && !order.order_error && order.extra_rows == 0;
    SPLIT_ERR_ORDER: model_agrees = order.order_error && order.fault_line == fault_line;
    SPLIT_ERR_COMPLETION, SPLIT_ERR_GAP: model_agrees = !order.order_error && !order.complete;
    default: model_agrees = order.complete && !order.order_error && order.extra_rows == 1;
  endcase
  model_agrees &= (order.linear_event == (fallback && fallback_event == MSA_EV_LINEAR)) &&
                  (order.dual_event == (fallback && fallback_event == MSA_EV_DUAL));
  tb_check(model_agrees, $sformatf("%s: the model's line checks give mode %s, order error %0d at line %0d, complete %0d, %0d extra rows, LINEAR %0d, DUAL %0d; expected %s at line %0d",
                                   bad.name, order.mode.name(), order.order_error, order.fault_line, order.complete,
                                   order.extra_rows, order.linear_event, order.dual_event,
                                   split_err_detect_name(detect), fault_line));
  // an extra row makes the frame bad if it starts by the frame's end
  counted = split_err_counted_order(bad);
  early_starts = counted.extra_rows + !counted.complete;
  $display("%s: the order check counts %0d extra rows, complete %0d, LINEAR %0d, DUAL %0d",
           bad.name, counted.extra_rows, counted.complete, counted.linear_event, counted.dual_event);
  if (detect == SPLIT_ERR_NONE) bad.expect_kind = EXPECT_GOOD;
  if (detect == SPLIT_ERR_EXTRA) bad.expect_kind = leaves_before_extra ? EXPECT_GOOD : EXPECT_BAD;
  bad.predict(FRONT);
  next.predict(FRONT);
  frames = '{bad, next};

  if (fallback) masks.push_back(event_bit(fallback_event));
  if (detect != SPLIT_ERR_NONE) masks.push_back(event_bit(split_err_detect_event(detect)));
  clear_counters();
  err_clear_events();
  write_cfg(bad.pending);
  u_apb.write(MSA_REG_IRQ_ENABLE, masks.size() != 0 ? masks[0] : 32'h0);
  base = u_sensor.lines_sent;
  first_rise = split_err_irq_rises.size();
  split_err_busy = 1;
  fork
    begin
      u_sensor.send_frame_then_blank(bad);
      u_sensor.send_frame_then_blank(next);
      split_err_busy = 0;
    end
    if (masks.size() != 0) split_err_watch(masks, first_rise, rises);
  join
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  err_drain(next.width * next.height, 3000, 40000);
  void'(check_output(frames, FRONT));

  // where the fault and the fallback were reported
  next_sof = base + bad.lines.size();
  if (fallback) begin
    longint start = split_err_line_start(base + fallback_line);
    split_err_check_window($sformatf("%s: %s at line %0d", bad.name, fallback_event.name(), fallback_line), rises[0],
                           start, start + 8);
  end
  if (detect != SPLIT_ERR_NONE && rises.size() == masks.size()) begin
    longint seen = rises[masks.size()-1];
    string what = $sformatf("%s: %s", bad.name, split_err_detect_name(detect));
    case (detect)
      SPLIT_ERR_ORDER, SPLIT_ERR_EXTRA:
        split_err_check_window({what, $sformatf(" at line %0d", fault_line)}, seen,
                               split_err_line_start(base + fault_line), split_err_line_start(base + fault_line + 1));
      SPLIT_ERR_COMPLETION:
        split_err_check_window(what, seen, split_err_line_start(next_sof), split_err_line_start(next_sof + 1));
      default: begin
        longint expiry = split_err_line_start(next_sof - 1) + longint'(bad.cfg.line_gap_max);
        split_err_check_window(what, seen, expiry, expiry + 8);
      end
    endcase
  end

  // counters and events
  bad_seen = bad.out_start < 0 || bad.fill_from >= 0 || bad.out_count != bad.width * bad.height;
  bad_done = bad.out_start >= 0 && (bad.fill_from >= 0 || bad.out_count == bad.width * bad.height);
  if (detect != SPLIT_ERR_NONE && detect != SPLIT_ERR_EXTRA)
    tb_check(bad_seen, $sformatf("%s: the frame was sent whole", bad.name));
  expect_counter(MSA_CNT_ORDER, detect == SPLIT_ERR_ORDER, detect == SPLIT_ERR_ORDER);
  expect_counter(MSA_CNT_GAP, detect == SPLIT_ERR_GAP, detect == SPLIT_ERR_GAP);
  expect_counter(MSA_CNT_SOF_ERR, early_starts, early_starts);
  expect_counter(MSA_CNT_BAD_FRAME, bad_seen, bad_seen);
  expect_counter(MSA_CNT_FRAME, 1 + bad_done, 1 + bad_done);
  if (detect != SPLIT_ERR_NONE) set_mask |= event_bit(split_err_detect_event(detect));
  if (early_starts != 0) set_mask |= event_bit(MSA_EV_SOF_ERR);
  if (bad_seen) set_mask |= event_bit(MSA_EV_FRAME_BAD);
  if (fallback) set_mask |= event_bit(fallback_event);
  if (counted.linear_event) set_mask |= event_bit(MSA_EV_LINEAR);
  if (counted.dual_event) set_mask |= event_bit(MSA_EV_DUAL);
  clear_mask = (ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD)) & ~set_mask;
  expect_events(set_mask | event_bit(MSA_EV_FRAME_DONE), clear_mask);
endtask

// lost lines

// The line after a lost one reports it, except that a lost S0 of split dual or VS0 of split triple
// leads to the fallback at L1 and is reported at S1 or VS1, and a lost L0 lets S0, which carries the
// start of frame, stand for L0. The last line of the frame is caught by completion at the next start
// of frame, or by the watchdog.
task automatic split_err_drop(bit triple, int exposure, int row);
  msa_cfg_t cfg = split_err_cfg(triple);
  int captures = triple ? 3 : 2;
  string name = $sformatf("%s_lost_%s%0d", split_err_mode(triple), exposure_prefix(exposure), row);
  msa_frame bad = split_err_frame(name, cfg, SCENE_ROW_UNIQUE);
  msa_frame next = split_err_frame({name, "_next"}, cfg, SCENE_NATURAL);
  split_err_detect_e detect = SPLIT_ERR_ORDER;
  bit fallback = 0;
  msa_event_e fallback_event = MSA_EV_LINEAR;
  int fault_exposure;
  int fault_row;
  bad.drop_line(exposure, row);
  if (row == SPLIT_ERR_HEIGHT - 1 && exposure == captures - 1) begin
    detect = SPLIT_ERR_COMPLETION;
  end else if (row == 0 && exposure == 0) begin
    fallback = !triple;
    fault_exposure = triple ? 2 : 1;
    fault_row = triple ? 0 : 1;
  end else if (row == 0 && exposure == captures - 1) begin
    fallback = 1;
    fallback_event = triple ? MSA_EV_DUAL : MSA_EV_LINEAR;
    fault_exposure = exposure;
    fault_row = 1;
  end else if (exposure == captures - 1) begin
    fault_exposure = 0;
    fault_row = row + 1;
  end else begin
    fault_exposure = exposure + 1;
    fault_row = row;
  end
  split_err_run(bad, next, detect, detect == SPLIT_ERR_ORDER ? bad.find_line(fault_exposure, fault_row) : -1,
                fallback, fallback_event, bad.find_line(0, 1));
endtask

// the last line lost with the watchdog on
task automatic split_err_drop_gap(bit triple);
  msa_cfg_t cfg = split_err_cfg(triple);
  msa_frame probe = split_err_frame("probe", cfg, SCENE_FLAT);
  string name = $sformatf("%s_lost_last_gap", split_err_mode(triple));
  msa_frame bad;
  msa_frame next;
  int limit = err_gap_limit(probe, triple ? ERR_KEEP_TRIPLE : ERR_KEEP_DUAL);
  cfg.line_gap_max = 20'(limit);
  bad = split_err_frame(name, cfg, SCENE_ROW_UNIQUE);
  next = split_err_frame({name, "_next"}, cfg, SCENE_NATURAL);
  bad.drop_line(triple ? 2 : 1, SPLIT_ERR_HEIGHT - 1);
  tb_check(bad.vblank + bad.width / 4 > limit + 16,
           $sformatf("%s: blanking of %0d clocks does not outlast LINE_GAP_MAX %0d", name, bad.vblank, limit));
  split_err_run(bad, next, SPLIT_ERR_GAP, -1);
endtask

task automatic test_split_drop(bit triple);
  int rows[3] = '{0, SPLIT_ERR_HEIGHT / 2, SPLIT_ERR_HEIGHT - 1};
  sink_ready_permille = 950;
  foreach (rows[r])
    for (int exposure = 0; exposure < (triple ? 3 : 2); exposure++) split_err_drop(triple, exposure, rows[r]);
  split_err_drop_gap(triple);
endtask

// exposure id 3, wrong line orders and extra rows

task automatic test_split_id3();
  msa_frame frames[$];
  msa_frame bad;
  msa_frame sof_dual;
  msa_frame sof_triple;
  msa_frame next;
  longint unsigned lost_before;
  sink_ready_permille = 950;

  for (int triple = 0; triple < 2; triple++) begin
    bad = split_err_frame($sformatf("%s_id3", split_err_mode(triple)), split_err_cfg(triple), SCENE_ROW_UNIQUE);
    insert_id3_line(bad, bad.find_line(triple ? 2 : 0, 5), 5);
    split_err_run(bad, split_err_frame($sformatf("%s_id3_next", split_err_mode(triple)), split_err_cfg(triple),
                                       SCENE_NATURAL), SPLIT_ERR_ORDER, bad.find_line(3, 5));
  end

  // the start-of-frame line is long row 0 whatever its id
  sof_dual = split_err_frame("split_dual_sof_id3", split_err_cfg(0), SCENE_NATURAL);
  sof_triple = split_err_frame("split_triple_sof_id3", split_err_cfg(1), SCENE_NATURAL);
  next = split_err_frame("split_sof_id3_next", split_err_cfg(1), SCENE_NATURAL);
  frames = '{sof_dual, sof_triple};
  foreach (frames[i]) begin
    frames[i].lines[0].short_exp = 1;
    frames[i].lines[0].vshort_exp = 1;
    err_check_model_order(frames[i], frames[i].triple ? MSA_MODEL_TRIPLE : MSA_MODEL_DUAL, 0);
  end
  frames.push_back(next);
  foreach (frames[i]) frames[i].predict(FRONT);
  lost_before = in_lost;
  clear_counters();
  err_clear_events();
  write_cfg(frames[0].pending);
  for (int i = 0; i < frames.size(); i++) begin
    longint unsigned sofs = in_sof_count;
    fork
      if (i < 2) err2_send_with_id3_sof(frames[i]);
      else u_sensor.send_frame_then_blank(frames[i]);
      if (i + 1 < frames.size()) begin
        while (in_sof_count == sofs) @(posedge aclk);
        write_cfg(frames[i+1].pending);
      end
    join
  end
  err_drain(good_beats(frames), 3000, 40000);
  void'(check_output(frames, FRONT));
  tb_check(in_lost == lost_before, $sformatf("%0d input beats lost", in_lost - lost_before));
  expect_counter(MSA_CNT_FRAME, 3, 3);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_counter(MSA_CNT_SOF_ERR, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// A split frame fed the staggered order sees L1 before any short line, so it runs linear and the
// first short line is an order error. A staggered frame fed the split order sees S0 where L1 belongs.
task automatic test_split_order();
  msa_cfg_t cfg;
  msa_frame bad;
  msa_frame good;
  sink_ready_permille = 950;

  for (int triple = 0; triple < 2; triple++) begin
    cfg = split_err_cfg(triple);
    cfg.stagger = 6'd4;
    cfg.stagger_vs = 4'd2;
    bad = new($sformatf("%s_fed_staggered", split_err_mode(triple)), cfg);
    fill_row_unique(bad);
    bad.send_vshort = triple;
    bad.sensor_stagger_vs = 2;
    build_staggered_lines(bad, slot_for(bad.width), 4, 0);
    bad.vblank = 2 * slot_for(bad.width);
    split_err_run(bad, split_err_frame({bad.name, "_next"}, cfg, SCENE_NATURAL), SPLIT_ERR_ORDER, bad.find_line(1, 0),
                  1, MSA_EV_LINEAR, bad.find_line(0, 1));
  end

  for (int triple = 0; triple < 2; triple++) begin
    cfg = triple ? err_triple_cfg(SPLIT_ERR_WIDTH, SPLIT_ERR_HEIGHT, 3, 2) :
                   base_cfg(SPLIT_ERR_WIDTH, SPLIT_ERR_HEIGHT, 3);
    bad = make_frame(triple ? "triple_fed_split" : "dual_fed_split", cfg, SCENE_ROW_UNIQUE);
    build_split_lines(bad, slot_for(bad.width), 4, triple);
    split_err_run(bad, make_frame({bad.name, "_next"}, cfg, SCENE_NATURAL), SPLIT_ERR_ORDER, bad.find_line(1, 0));
  end

  // at STAGGER 1 the dual order is the split dual order
  cfg = base_cfg(SPLIT_ERR_WIDTH, SPLIT_ERR_HEIGHT, 1);
  good = make_frame("dual_stagger1_split_order", cfg, SCENE_NATURAL);
  build_split_lines(good, slot_for(good.width), 4, 0);
  split_err_run(good, make_frame("dual_stagger1_next", cfg, SCENE_NATURAL), SPLIT_ERR_NONE, -1);

  // extra rows: one right after the last line, while the frame still drains, and one in blanking
  bad = split_err_frame("split_dual_extra_row", split_err_cfg(0), SCENE_NATURAL);
  append_line(bad, 0, 0);
  split_err_run(bad, split_err_frame("split_dual_extra_row_next", split_err_cfg(0), SCENE_NATURAL), SPLIT_ERR_EXTRA,
                bad.lines.size() - 1);
  bad = split_err_frame("split_triple_extra_row_late", split_err_cfg(1), SCENE_NATURAL);
  append_line(bad, 1, 0, 8 * slot_for(bad.width));
  split_err_run(bad, split_err_frame("split_triple_extra_row_next", split_err_cfg(1), SCENE_NATURAL),
                SPLIT_ERR_EXTRA, bad.lines.size() - 1, 0, MSA_EV_LINEAR, -1, 1);
endtask

// fallbacks, and a line of the exposure given up

task automatic test_split_fallback();
  msa_frame f;
  sink_ready_permille = 950;

  for (int triple = 0; triple < 2; triple++) begin
    f = split_err_frame($sformatf("%s_fed_long", split_err_mode(triple)), split_err_cfg(triple), SCENE_NATURAL);
    build_lines(f, slot_for(f.width), 4, 1);
    split_err_run(f, split_err_frame({f.name, "_next"}, split_err_cfg(triple), SCENE_NATURAL), SPLIT_ERR_NONE, -1, 1,
                  MSA_EV_LINEAR, f.find_line(0, 1));
  end

  f = split_err_frame("split_triple_fed_two", split_err_cfg(1), SCENE_NATURAL);
  err_rebuild_lines(f, 0);
  split_err_run(f, split_err_frame("split_triple_fed_two_next", split_err_cfg(1), SCENE_NATURAL), SPLIT_ERR_NONE, -1, 1,
                MSA_EV_DUAL, f.find_line(0, 1));

  f = split_err_frame("split_dual_late_short", split_err_cfg(0), SCENE_ROW_UNIQUE);
  build_lines(f, slot_for(f.width), 4, 1);
  err_insert_line(f, f.find_line(0, 6), 1, 0);
  split_err_run(f, split_err_frame("split_dual_late_short_next", split_err_cfg(0), SCENE_NATURAL), SPLIT_ERR_ORDER,
                f.find_line(1, 0), 1, MSA_EV_LINEAR, f.find_line(0, 1));

  f = split_err_frame("split_triple_late_vshort", split_err_cfg(1), SCENE_ROW_UNIQUE);
  err_rebuild_lines(f, 0);
  err_insert_line(f, f.find_line(0, 6), 2, 0);
  split_err_run(f, split_err_frame("split_triple_late_vshort_next", split_err_cfg(1), SCENE_NATURAL), SPLIT_ERR_ORDER,
                f.find_line(2, 0), 1, MSA_EV_DUAL, f.find_line(0, 1));
endtask

// mode changes while the previous frame drains

task automatic test_split_mode_seq();
  msa_frame frames[$];
  msa_cfg_t linear = base_cfg(48, 14, 5);
  int first_sof;
  sink_ready_permille = 950;
  linear.linear_force = 1;
  linear.split = 1;
  frames.push_back(make_frame("seq_dual", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames.push_back(split_err_frame("seq_split_triple", split_err_cfg(1, 16), SCENE_NATURAL));
  frames.push_back(make_frame("seq_triple", err_triple_cfg(56, 18, 3, 2), SCENE_NATURAL));
  frames.push_back(split_err_frame("seq_split_dual", split_err_cfg(0, 14), SCENE_NATURAL));
  frames.push_back(make_frame("seq_linear", linear, SCENE_NATURAL));
  frames.push_back(split_err_frame("seq_split_triple_last", split_err_cfg(1, 16), SCENE_NATURAL));
  err_rebuild_lines(frames[4], 0, -1, 1);
  tb_check(frames[1].split && frames[3].split && !frames[4].split && frames[4].linear,
           "the sequence is not committed as split and linear frames");
  first_sof = in_sof_cycles.size();
  foreach (frames[i]) frames[i].vblank = 8;
  clear_counters();
  err_clear_events();
  split_run_and_check(frames);
  for (int i = 0; i + 1 < frames.size(); i++) begin
    longint unsigned last_beat;
    longint unsigned next_sof;
    if (frames[i].out_start < 0) continue;
    last_beat = out_beats[frames[i].out_start+frames[i].out_count-1].cycle;
    next_sof = in_sof_cycles[first_sof+i+1];
    tb_check(next_sof < last_beat, $sformatf("%s: next start of frame at cycle %0d, after its last beat at %0d",
                                             frames[i].name, next_sof, last_beat));
  end
  expect_counter(MSA_CNT_FRAME, frames.size(), frames.size());
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// STAGGER and STAGGER_VS out of range in split frames, and the RATIO_VS clamp

task automatic test_split_stagger_fields();
  msa_frame frames[$];
  msa_cfg_t cfg;
  int stagger[4] = '{0, 63, 0, 63};
  int stagger_vs[4] = '{0, 15, 15, 0};
  logic [15:0] ratio_vs[3] = '{16'h0400, 16'hFFFF, 16'h0100};
  bit clamped[3] = '{1, 1, 0};
  sink_ready_permille = 950;
  for (int n = 0; n < 4; n++) begin
    cfg = split_err_cfg(n % 2);
    cfg.stagger = 6'(stagger[n]);
    cfg.stagger_vs = 4'(stagger_vs[n]);
    frames.push_back(split_err_frame($sformatf("%s_stagger%0d_vs%0d", split_err_mode(n % 2), stagger[n],
                                               stagger_vs[n]), cfg, SCENE_NATURAL));
    tb_check(!frames[n].cfg_err, $sformatf("%s: the model clamps a split frame", frames[n].name));
  end
  clear_counters();
  err_clear_events();
  split_run_and_check(frames);
  expect_counter(MSA_CNT_FRAME, 4, 4);
  expect_counter(MSA_CNT_CFG, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
  u_apb.read_expect(MSA_REG_STAGGER, 32'd63);
  u_apb.read_expect(MSA_REG_STAGGER_VS, 32'd0);

  // split triple clamps RATIO_VS to RATIO to 0x8000, split dual ignores it
  foreach (ratio_vs[n]) begin
    msa_frame one[$];
    cfg = split_err_cfg(n < 2);
    cfg.ratio_vs = ratio_vs[n];
    one.push_back(split_err_frame($sformatf("%s_ratio_vs_%04h", split_err_mode(n < 2), ratio_vs[n]), cfg,
                                  SCENE_NATURAL));
    tb_check(one[0].cfg_err == clamped[n], $sformatf("%s: the model's CFG_ERR is %0d", one[0].name, one[0].cfg_err));
    if (clamped[n])
      tb_check(one[0].cfg.ratio_vs == (n == 0 ? cfg.ratio : 16'h8000),
               $sformatf("%s: the model commits RATIO_VS %04h", one[0].name, one[0].cfg.ratio_vs));
    clear_counters();
    err_clear_events();
    split_run_and_check(one);
    expect_counter(MSA_CNT_CFG, clamped[n], clamped[n]);
    expect_counter(MSA_CNT_FRAME, 1, 1);
    expect_events(event_bit(MSA_EV_FRAME_DONE) | (clamped[n] ? event_bit(MSA_EV_CFG_ERR) : 32'h0),
                  ((ERROR_EVENTS & ~event_bit(MSA_EV_CFG_ERR)) | (clamped[n] ? 32'h0 : event_bit(MSA_EV_CFG_ERR))) |
                  ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
    u_apb.read_expect(MSA_REG_RATIO_VS, {16'd0, ratio_vs[n]});
  end
endtask

// black levels and the low-gain clip ramp at the ends of their fields

function automatic msa_cfg_t split_err_ends(bit triple, int n);
  msa_cfg_t cfg = split_err_cfg(triple, 10);
  logic [15:0] mixed[4] = '{16'h0000, 16'hFFFF, 16'h1234, 16'h8000};
  for (int ch = 0; ch < 4; ch++) begin
    case (n)
      0: begin
        cfg.black_level[ch] = 16'h0000;
        cfg.black_s[ch] = 16'h0000;
        cfg.black_vs[ch] = 16'h0000;
      end
      1: begin
        cfg.black_level[ch] = 16'hFFFF;
        cfg.black_s[ch] = 16'hFFFF;
        cfg.black_vs[ch] = 16'hFFFF;
      end
      default: begin
        cfg.black_level[ch] = mixed[ch];
        cfg.black_s[ch] = mixed[(ch+1)%4];
        cfg.black_vs[ch] = mixed[(ch+2)%4];
      end
    endcase
  end
  case (n)
    0: begin
      cfg.clip2_lo = 16'h0000;
      cfg.clip2_hi = 16'hFFFF;
      cfg.clip2_gain = 16'hFFFF;
      cfg.clip2_shift = 5'd31;
    end
    1: begin
      cfg.clip2_lo = 16'hFFFF;
      cfg.clip2_hi = 16'hFFFF;
      cfg.clip2_gain = 16'h0000;
      cfg.clip2_shift = 5'd0;
    end
    2: begin
      cfg.clip2_lo = 16'd40000;
      cfg.clip2_hi = 16'd20000;
      cfg.clip2_gain = 16'hFFFF;
      cfg.clip2_shift = 5'd0;
    end
    3: begin
      cfg.clip2_lo = 16'h0000;
      cfg.clip2_hi = 16'h0000;
      cfg.clip2_gain = 16'h0000;
      cfg.clip2_shift = 5'd31;
    end
    default: begin
      cfg.clip2_lo = 16'd1000;
      cfg.clip2_hi = 16'hFFFF;
      cfg.clip2_gain = 16'h0001;
      cfg.clip2_shift = 5'd31;
    end
  endcase
  return cfg;
endfunction

task automatic test_split_black_clip();
  msa_frame frames[$];
  sink_ready_permille = 950;
  for (int n = 0; n < 5; n++) begin
    frames.push_back(split_err_frame($sformatf("split_triple_ends%0d", n), split_err_ends(1, n), SCENE_RANDOM));
    if (n < 3)
      frames.push_back(split_err_frame($sformatf("split_dual_ends%0d", n), split_err_ends(0, n), SCENE_RANDOM));
  end
  foreach (frames[i]) tb_check(!frames[i].cfg_err, $sformatf("%s: the model clamps its configuration", frames[i].name));
  clear_counters();
  err_clear_events();
  split_run_and_check(frames);
  expect_counter(MSA_CNT_FRAME, frames.size(), frames.size());
  expect_counter(MSA_CNT_CFG, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// ECC errors

// Columns 0 to 15 of every row: the long codes unclipped and below CLIP_LO, so the value is the
// long centre, or clipped with the low-gain codes inside the CLIP2 ramp and low small-photodiode
// codes, so the value comes from the short and very-short captures.
function automatic void split_err_left(msa_frame f, bit clipped);
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < 16; col++) begin
      int i = row * f.width + col;
      if (clipped) begin
        f.long_px[i] = 12'hFFF;
        f.short_px[i] = 12'(1550 + 9 * ((row + col) % 5));
        f.vshort_px[i] = 12'(60 + 5 * ((row + 2 * col) % 4));
      end else begin
        f.long_px[i] = 12'(1200 + 5 * ((row + col) % 7));
        f.short_px[i] = 12'(80 + 3 * (col % 4));
        f.vshort_px[i] = 12'(10 + row % 3);
      end
    end
endfunction

// Data bits 0 and 1 of a word are the two low bits of the code of its first pixel. The pixels whose
// taps read that word are flagged and take their value from the inverted code.
function automatic void split_err_expect_flagged(msa_frame f, int exposure, int row, ref logic [31:0] flagged[],
                                                 output int changed);
  msa_frame shadow = new({f.name, "_uncorrected"}, f.pending);
  shadow.long_px = f.long_px;
  shadow.short_px = f.short_px;
  shadow.vshort_px = f.vshort_px;
  shadow.linear = f.linear;
  shadow.triple = f.triple;
  case (exposure)
    0: shadow.long_px[row*f.width] ^= 12'h003;
    1: shadow.short_px[row*f.width] ^= 12'h003;
    default: shadow.vshort_px[row*f.width] ^= 12'h003;
  endcase
  shadow.predict(FRONT);
  flagged = new[f.width * f.height];
  changed = 0;
  foreach (flagged[i]) flagged[i] = 'x;
  for (int tap = row - 2; tap <= row + 2; tap += 2) begin
    int out_row = (tap < 0) ? -tap : tap;
    if (out_row >= f.height) continue;
    for (int col = 0; col < 10; col++) begin
      int i = out_row * f.width + col;
      f.error_mask[i] = 1;
      flagged[i] = shadow.beats[i] | (32'h1 << error_bit(FRONT));
      if (shadow.beats[i] !== f.beats[i]) changed++;
    end
  end
  $display("%s: %s row %0d word 0 uncorrectable, %0d flagged values change", f.name, exposure_prefix(exposure), row,
           changed);
  tb_check(changed >= 1, $sformatf("%s: the inverted code changes no flagged value", f.name));
endfunction

// Line buffer errors armed before the frame land in row 0. An armed double error goes to the long
// word, and with both bits armed the short word of the same column takes the single one. Each line
// buffer word is read by two head rows, so it is counted twice.
task automatic split_err_lbuf_case(bit triple, logic [31:0] inject, int flagged_exposure, int sec, int ded);
  string name = $sformatf("%s_lbuf_%02h", split_err_mode(triple), inject);
  msa_frame f = split_err_frame(name, split_err_cfg(triple), SCENE_NATURAL);
  msa_frame after = split_err_frame({name, "_after"}, split_err_cfg(triple), SCENE_NATURAL);
  msa_frame frames[$];
  logic [31:0] flagged[];
  int changed;
  split_err_left(f, flagged_exposure != 0);
  f.predict(FRONT);
  after.predict(FRONT);
  if (flagged_exposure >= 0) split_err_expect_flagged(f, flagged_exposure, 0, flagged, changed);
  write_cfg(f.pending);
  clear_counters();
  err_clear_events();
  u_apb.write(MSA_REG_ECC_INJECT, inject);
  frames = '{f, after};
  send_frames(frames, 0);
  err_drain(f.width * f.height + after.width * after.height, 3000, 40000);
  void'(check_output(frames, FRONT));
  if (flagged_exposure >= 0) err2_check_flagged(f, flagged);
  err_expect_ecc(name, 0, 0, sec, ded);
endtask

task automatic test_split_ecc_lbuf();
  sink_ready_permille = 950;
  split_err_lbuf_case(0, 32'h08, 0, 0, 2);
  split_err_lbuf_case(0, 32'h04, -1, 2, 0);
  split_err_lbuf_case(1, 32'h0C, 0, 2, 2);
  split_err_lbuf_case(1, 32'h20, 2, 0, 2);
  split_err_lbuf_case(1, 32'h10, -1, 2, 0);
endtask

// A stagger buffer error armed in a widened gap before line exposure of row 6, once the line before
// it is written. An uncorrectable word reaches the line buffer poisoned, so rows 4, 6 and 8 are
// flagged, and the line buffer counters do not count it again.
task automatic split_err_stagger_case(bit triple, int exposure, bit double_error);
  string name = $sformatf("%s_stg_%s_%s", split_err_mode(triple), exposure_prefix(exposure),
                          double_error ? "ded" : "sec");
  msa_frame f = split_err_frame(name, split_err_cfg(triple), SCENE_NATURAL);
  msa_frame after = split_err_frame({name, "_after"}, split_err_cfg(triple), SCENE_NATURAL);
  msa_frame frames[$];
  logic [31:0] flagged[];
  int changed;
  int target = f.find_line(exposure, 6);
  int unsigned base;
  split_err_left(f, exposure != 0);
  f.lines[target].gap += 300;
  f.predict(FRONT);
  after.predict(FRONT);
  if (double_error) split_err_expect_flagged(f, exposure, 6, flagged, changed);
  write_cfg(f.pending);
  clear_counters();
  err_clear_events();
  frames = '{f, after};
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(f);
    begin
      bit armed_in_gap;
      while (u_sensor.lines_sent < base + target) @(posedge aclk);
      repeat (f.lines[target-1].beats + 40) @(posedge aclk);
      u_apb.write(MSA_REG_ECC_INJECT, double_error ? 32'h2 : 32'h1);
      armed_in_gap = (u_sensor.lines_sent == base + target) && !s_tvalid;
      tb_check(armed_in_gap, $sformatf("%s: the error was not armed in the gap before %s6", name,
                                       exposure_prefix(exposure)));
    end
  join
  err_drain(f.width * f.height, 3000, 40000);
  err_expect_ecc(name, !double_error, double_error, 0, 0);
  u_sensor.send_frame_then_blank(after);
  err_drain(after.width * after.height, 3000, 40000);
  void'(check_output(frames, FRONT));
  if (double_error) err2_check_flagged(f, flagged);
endtask

task automatic test_split_ecc_stagger();
  sink_ready_permille = 950;
  split_err_stagger_case(0, 1, 1);
  split_err_stagger_case(0, 0, 0);
  split_err_stagger_case(1, 0, 1);
  split_err_stagger_case(1, 2, 1);
  split_err_stagger_case(1, 1, 0);
endtask

// resets in the middle of a split frame

task automatic split_err_core_reset(bit triple);
  string tag = split_err_mode(triple);
  msa_cfg_t cfg = split_err_cfg(triple, 16);
  msa_frame cut = split_err_frame({tag, "_core_cut"}, cfg, SCENE_NATURAL);
  msa_frame next = split_err_frame({tag, "_core_next"}, cfg, SCENE_NATURAL);
  msa_frame frames[$];
  int index = cut.find_line(1, 8);
  int unsigned base;
  longint unsigned lost_before;
  logic [31:0] data;
  bit slverr;
  while (cut.lines.size() > index + 1) void'(cut.lines.pop_back());
  cut.expect_kind = EXPECT_CUT;
  cut.vblank = 0;
  next.lines[0].gap = 0;
  frames = '{cut, next};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  clear_counters();
  err_clear_events();
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame(cut);
    begin
      err2_wait_line(base, index, 3);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      u_apb.expect_error(0, MSA_REG_STATUS);
      u_apb.read_expect(MSA_REG_CLIP2_LO, {16'd0, cfg.clip2_lo});
      u_apb.read_expect(MSA_REG_BLACK_S23, {cfg.black_s[3], cfg.black_s[2]});
    end
  join
  repeat (4) @(posedge aclk);
  tb_check(s_tready === 1'b0 && m_tvalid === 1'b0, $sformatf("%s: TREADY or TVALID high in the core reset", tag));
  err_clear_events();
  lost_before = in_lost;

  aresetn <= 1'b1;
  fork
    begin
      @(posedge aclk);
      u_sensor.send_frame_then_blank(next);
    end
    begin
      err_release_access(MSA_REG_STATUS, data, slverr);
      tb_check(!slverr, $sformatf("%s: STATUS read in the first clock after the core reset ended with PSLVERR", tag));
      tb_check(data[4] === 1'b0, $sformatf("%s: REF_VALID set after the core reset (STATUS %08h)", tag, data));
    end
    err2_check_first_clock_beat({tag, " core reset"});
  join
  tb_check(in_lost == lost_before, $sformatf("%s: %0d beats of the frame after the core reset were lost", tag,
                                             in_lost - lost_before));
  err_drain(next.width * next.height, 3000, 40000);
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

task automatic test_split_reset_core();
  sink_ready_permille = 950;
  split_err_core_reset(0);
  split_err_core_reset(1);
endtask

// The running frame ends on its own sets, the release 1.2 registers read their reset values, and the
// next commit takes ENABLE 0.
task automatic split_err_apb_reset(bit triple);
  string tag = split_err_mode(triple);
  msa_cfg_t cfg = split_err_cfg(triple, 16);
  msa_cfg_t reset = msa_model_default_cfg();
  msa_frame running = split_err_frame({tag, "_apb_running"}, cfg, SCENE_NATURAL);
  msa_frame dropped = split_err_frame({tag, "_apb_dropped"}, cfg, SCENE_NATURAL);
  msa_frame next = split_err_frame({tag, "_apb_next"}, cfg, SCENE_NATURAL);
  msa_frame frames[$];
  int index = running.find_line(0, 8);
  int unsigned base;
  longint unsigned lost_before = in_lost;
  dropped.expect_kind = EXPECT_NONE;
  frames = '{running, dropped, next};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  clear_counters();
  err_clear_events();
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(running);
    begin
      err2_wait_line(base, index, 3);
      err2_apb_reset_pair(tag, 1);
    end
  join
  err_drain(running.width * running.height, 3000, 40000);
  err2_expect_apb_reset_state(tag, 1);
  u_apb.read_expect(MSA_REG_CLIP2_LO, {16'd0, reset.clip2_lo});
  u_apb.read_expect(MSA_REG_CLIP2_HI, {16'd0, reset.clip2_hi});
  u_apb.read_expect(MSA_REG_CLIP2_GAIN, {11'd0, reset.clip2_shift, reset.clip2_gain});
  u_apb.read_expect(MSA_REG_BLACK_S01, 32'h0);
  u_apb.read_expect(MSA_REG_BLACK_S23, 32'h0);
  u_apb.read_expect(MSA_REG_BLACK_VS01, 32'h0);
  u_apb.read_expect(MSA_REG_BLACK_VS23, 32'h0);

  u_sensor.send_frame_then_blank(dropped);
  err_drain(0, 2000, 40000);
  expect_counter(MSA_CNT_FRAME, 1, 1);
  write_cfg(cfg);
  u_sensor.send_frame_then_blank(next);
  err_drain(next.width * next.height, 3000, 40000);
  void'(check_output(frames, FRONT));
  tb_check(in_lost == lost_before, $sformatf("%s: %0d input beats lost", tag, in_lost - lost_before));
endtask

task automatic test_split_reset_apb();
  sink_ready_permille = 950;
  split_err_apb_reset(0);
  split_err_apb_reset(1);
endtask

// drain after the last line, measured by a quiescence request

// The lines follow the line time of the budget (4,259 clocks for a 3,840-pixel row) scaled to the
// row width, so that the output of a row at 95% sink ready fills about the same share of it.
task automatic test_split_drain();
  int width = 512;
  int line_time = (width * 4259 + 3839) / 3840;
  msa_frame f = new("split_triple_drain", split_cfg(width, 10, 1));
  msa_frame next = new("split_triple_drain_next", split_cfg(width, 10, 1));
  msa_frame frames[$];
  int unsigned base;
  longint last_input = -1;
  longint accept = -1;
  longint last_output;
  int denied = 0;
  bit first_accepted = 0;
  sink_ready_permille = 950;
  frames = '{f, next};
  foreach (frames[i]) begin
    fill_split(frames[i], SPLIT_FULL_WELL, 1, 1);
    build_split_lines(frames[i], line_time, 4, 1);
    frames[i].vblank = 8 * line_time;
    frames[i].predict(FRONT);
  end
  write_cfg(f.pending);
  clear_counters();
  err_clear_events();
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame(f);
    begin
      bit accepted;
      while (u_sensor.lines_sent < base + f.lines.size()) @(posedge aclk);
      repeat (f.lines[f.lines.size()-1].beats) @(posedge aclk);
      last_input = longint'(cycle);
      q_request(accepted);
      first_accepted = accepted;
      while (!accepted && denied < 2000) begin
        denied++;
        q_exit();
        q_request(accepted);
      end
      if (accepted) accept = longint'(cycle);
    end
  join
  tb_check(!first_accepted, "quiescence accepted right after the last line, before the frame drained");
  tb_check(accept >= 0, $sformatf("quiescence not accepted after %0d requests", denied + 1));
  last_output = longint'(out_beats[out_beats.size()-1].cycle);
  q_exit();
  $display("split triple drain: last input beat in clock %0d, last output beat %0d, accepted %0d after %0d denials",
           last_input, last_output, accept, denied);
  $display("split triple drain: %0d clocks to the last output beat, %0.2f line times of %0d clocks; accepted after %0d clocks, %0.2f line times",
           last_output - last_input, real'(last_output - last_input) / real'(line_time), line_time,
           accept - last_input, real'(accept - last_input) / real'(line_time));
  tb_check(accept > last_output, "quiescence accepted before the frame's last output beat");
  tb_check(accept - last_input <= 4 * line_time,
           $sformatf("the frame drained and was accepted %0d clocks after its last line, beyond four line times (%0d)",
                     accept - last_input, 4 * line_time));
  u_sensor.idle(2 * line_time);
  write_cfg(next.pending);
  u_sensor.send_frame_then_blank(next);
  err_drain(next.width * next.height, 3000, 40000);
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_FRAME, 2, 2);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
endtask

// STATUS mode bits of split frames and their fallbacks

localparam logic [2:0] SPLIT_ERR_MODE_DUAL = 3'b100;
localparam logic [2:0] SPLIT_ERR_MODE_TRIPLE = 3'b110;

task automatic split_err_status(string name, msa_cfg_t leading_cfg, msa_cfg_t trailing_cfg, int feed,
                                logic [2:0] leading_mode, logic [2:0] trailing_mode, bit fallback = 0,
                                logic [2:0] committed = 3'b000, int leading_blank = 8);
  msa_frame leading[3];
  msa_frame trailing[3];
  for (int p = 0; p < 3; p++) begin
    leading[p] = split_err_frame($sformatf("%s_lead%0d", name, p), leading_cfg, SCENE_NATURAL);
    trailing[p] = split_err_frame($sformatf("%s_trail%0d", name, p), trailing_cfg, SCENE_NATURAL);
    leading[p].vblank = leading_blank;
    if (feed == 1) begin
      err_rebuild_lines(trailing[p], 0, -1, 1);
      trailing[p].linear = 1;
      trailing[p].triple = 0;
    end else if (feed == 2) begin
      err_rebuild_lines(trailing[p], 0);
      trailing[p].triple = 0;
    end
  end
  err2_status_case(name, leading, trailing, leading_mode, trailing_mode, fallback, committed);
endtask

task automatic test_split_status_commit();
  msa_cfg_t dual = base_cfg(64, 20, 3);
  msa_cfg_t triple = err_triple_cfg(64, 20, 3, 2);
  msa_cfg_t split_dual = split_cfg(64, 20, 0);
  msa_cfg_t split_triple = split_cfg(64, 20, 1);
  msa_cfg_t split_linear = split_cfg(64, 20, 1);
  sink_ready_permille = 1000;
  split_linear.linear_force = 1;
  split_err_status("dual to split dual", dual, split_dual, 0, ERR2_MODE_DUAL, SPLIT_ERR_MODE_DUAL);
  split_err_status("split triple to triple", split_triple, triple, 0, SPLIT_ERR_MODE_TRIPLE, ERR2_MODE_TRIPLE);
  split_err_status("split dual to split triple", split_dual, split_triple, 0, SPLIT_ERR_MODE_DUAL,
                   SPLIT_ERR_MODE_TRIPLE);
  split_err_status("split triple to forced linear with SPLIT set", split_triple, split_linear, 1,
                   SPLIT_ERR_MODE_TRIPLE, ERR2_MODE_LINEAR);
  split_err_status("split dual to split triple fed two captures", split_dual, split_triple, 2, SPLIT_ERR_MODE_DUAL,
                   SPLIT_ERR_MODE_DUAL, 1, SPLIT_ERR_MODE_TRIPLE);
  split_err_status("split triple to split dual fed the high gain", split_triple, split_dual, 1,
                   SPLIT_ERR_MODE_TRIPLE, ERR2_MODE_LINEAR, 1, SPLIT_ERR_MODE_DUAL);
  split_err_status("triple to split triple fed the high gain", triple, split_triple, 1, ERR2_MODE_TRIPLE,
                   ERR2_MODE_LINEAR, 1, SPLIT_ERR_MODE_TRIPLE);

  // The previous frame ends in blanking, so the head takes the split frame at its start of frame and
  // the fallback at L1 changes the mode bits of the frame at the head.
  split_err_status("split dual to split triple fed two captures at the head", split_dual, split_triple, 2,
                   SPLIT_ERR_MODE_DUAL, SPLIT_ERR_MODE_DUAL, 1, SPLIT_ERR_MODE_TRIPLE, 1500);
  split_err_status("split triple to split dual fed the high gain at the head", split_triple, split_dual, 1,
                   SPLIT_ERR_MODE_TRIPLE, ERR2_MODE_LINEAR, 1, SPLIT_ERR_MODE_DUAL, 1500);
endtask

task automatic run_split_err_test(string name);
  case (name)
    "split_drop_dual": fork test_split_drop(0); join
    "split_drop_triple": fork test_split_drop(1); join
    "split_id3": fork test_split_id3(); join
    "split_order": fork test_split_order(); join
    "split_fallback": fork test_split_fallback(); join
    "split_mode_seq": fork test_split_mode_seq(); join
    "split_stagger_fields": fork test_split_stagger_fields(); join
    "split_black_clip": fork test_split_black_clip(); join
    "split_ecc_lbuf": fork test_split_ecc_lbuf(); join
    "split_ecc_stagger": fork test_split_ecc_stagger(); join
    "split_reset_core": fork test_split_reset_core(); join
    "split_reset_apb": fork test_split_reset_apb(); join
    "split_drain": fork test_split_drain(); join
    "split_status_commit": fork test_split_status_commit(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask

function automatic bit is_split_err_test(string name);
  return name inside {"split_drop_dual", "split_drop_triple", "split_id3", "split_order", "split_fallback",
                      "split_mode_seq", "split_stagger_fields", "split_black_clip", "split_ecc_lbuf",
                      "split_ecc_stagger", "split_reset_core", "split_reset_apb", "split_drain",
                      "split_status_commit"};
endfunction
