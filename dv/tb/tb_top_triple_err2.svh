// three-exposure error tests, continued

typedef enum int {
  ERR2_HEAD,
  ERR2_MIDDLE,
  ERR2_TAIL,
  ERR2_VS_TAIL,
  ERR2_BLANKING
} err2_point_e;

function automatic string err2_point_name(err2_point_e point);
  case (point)
    ERR2_HEAD: return "head";
    ERR2_MIDDLE: return "middle";
    ERR2_TAIL: return "tail";
    ERR2_VS_TAIL: return "vs_tail";
    default: return "blanking";
  endcase
endfunction

// With S = 6, V = 3 and H = 28 the line times 0 to 5 carry long lines only, 9 to 27 all three
// exposures, 28 to 33 short and very-short lines and 34 to 36 very-short lines only.
function automatic msa_cfg_t err2_cfg();
  return err_triple_cfg(64, 28, 6, 3);
endfunction

function automatic int err2_point_line(msa_frame f, err2_point_e point);
  case (point)
    ERR2_HEAD: return f.find_line(0, 2);
    ERR2_MIDDLE: return f.find_line(1, 12);
    ERR2_TAIL: return f.find_line(1, 25);
    ERR2_VS_TAIL: return f.find_line(2, 26);
    default: return f.lines.size();
  endcase
endfunction

// wait until line index of a frame sent from base has started, then some clocks more
task automatic err2_wait_line(int unsigned base, int index, int clocks);
  while (u_sensor.lines_sent < base + index + 1) @(posedge aclk);
  repeat (clocks) @(posedge aclk);
endtask

// without the temporal filter the frame ends with its last output beat
task automatic err2_wait_output(longint beats);
  while (longint'(out_beats.size() - out_consumed) < beats) @(posedge aclk);
  repeat (20) @(posedge aclk);
endtask

// The pin is set at this edge, so the synchronized copy is released two edges later. The beat is
// checked in that clock, the first after the release, and must be taken.
task automatic err2_check_first_clock_beat(string step);
  repeat (2) @(posedge aclk);
  #1;
  tb_check(s_tvalid === 1'b1, $sformatf("%s: no stream beat in the first clock after the release", step));
  tb_check(s_tready === 1'b1, $sformatf("%s: TREADY low in the first clock after the release", step));
endtask

// core reset

task automatic err2_core_reset_point(err2_point_e point);
  string tag = err2_point_name(point);
  msa_cfg_t cfg = err2_cfg();
  msa_frame cut = make_frame({"core_cut_", tag}, cfg, SCENE_NATURAL);
  msa_frame next = make_frame({"core_next_", tag}, cfg, SCENE_NATURAL);
  msa_frame frames[$];
  int index = err2_point_line(cut, point);
  int unsigned base;
  longint unsigned lost_before;
  logic [31:0] data;
  bit slverr;

  // the cut frame stops with the line in which the reset falls
  if (point != ERR2_BLANKING) begin
    while (cut.lines.size() > index + 1) void'(cut.lines.pop_back());
    cut.expect_kind = EXPECT_CUT;
    cut.vblank = 0;
  end else begin
    cut.vblank = 1500;
  end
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
      if (point == ERR2_BLANKING) err2_wait_output(cut.width * cut.height);
      else err2_wait_line(base, index, 3);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      u_apb.expect_error(0, MSA_REG_STATUS);
      u_apb.read_expect(MSA_REG_STAGGER_VS, 32'd3);
      u_apb.read_expect(MSA_REG_WIDTH, 32'd64);
    end
  join
  repeat (4) @(posedge aclk);
  tb_check(s_tready === 1'b0 && m_tvalid === 1'b0, $sformatf("%s: TREADY or TVALID high in the core reset", tag));
  // events of the presetn domain stay writable, and none may be captured from here on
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
  err_drain(next.width * next.height, 3000);
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_FRAME, point == ERR2_BLANKING ? 2 : 1, point == ERR2_BLANKING ? 2 : 1);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// The sensor goes on with the cut frame, so the beat of the first clock after the release is taken
// and discarded, and so is the rest of the frame. The discard raises SOF_ERR and FRAME_BAD.
task automatic err2_core_reset_discard();
  msa_cfg_t cfg = err2_cfg();
  msa_frame cut = make_frame("core_cut_discard", cfg, SCENE_NATURAL);
  msa_frame next = make_frame("core_next_discard", cfg, SCENE_NATURAL);
  msa_frame frames[$];
  int index = err2_point_line(cut, ERR2_MIDDLE);
  int unsigned base;
  cut.expect_kind = EXPECT_CUT;
  frames = '{cut, next};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  clear_counters();
  err_clear_events();
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(cut);
    begin
      int unsigned started;
      err2_wait_line(base, index, 3);
      aresetn <= 1'b0;
      repeat (6) @(posedge aclk);
      err_clear_events();
      started = u_sensor.lines_sent;
      while (u_sensor.lines_sent == started) @(posedge aclk);
      repeat (2) @(posedge aclk);
      aresetn <= 1'b1;
      fork
        err2_check_first_clock_beat("discard core reset");
        begin
          logic [31:0] data;
          bit slverr;
          err_release_access(MSA_REG_ID, data, slverr);
          tb_check(!slverr && data === (FRONT ? MSA_ID_FRONT : MSA_ID_COMPANION),
                   $sformatf("ID read in the first clock after the core reset: %08h, PSLVERR %0d", data, slverr));
        end
      join
    end
  join
  u_sensor.send_frame_then_blank(next);
  err_drain(next.width * next.height, 3000);
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_GAP_ERR) | ERR_FALLBACK_EVENTS);
endtask

task automatic test_triple_reset_core_points();
  sink_ready_permille = 950;
  for (int point = ERR2_HEAD; point <= ERR2_BLANKING; point++) err2_core_reset_point(err2_point_e'(point));
  err2_core_reset_discard();
endtask

// APB reset

// counters and events after a presetn in a frame that ended after the release, or before the reset
task automatic err2_expect_apb_reset_state(string tag, bit ended_after);
  for (int n = 0; n < MSA_NUM_COUNTERS; n++)
    u_apb.read_expect(MSA_REG_CNT0 + 13'(4 * n), (n == MSA_CNT_FRAME && ended_after) ? 32'd1 : 32'd0);
  if (ended_after)
    u_apb.read_expect(MSA_REG_EVENT, event_bit(MSA_EV_FRAME_DONE),
                      ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_FRAME_DONE));
  else u_apb.read_expect(MSA_REG_EVENT, 32'h0);
  u_apb.read_expect(MSA_REG_ECC_INJECT, 32'h0);
  u_apb.read_expect(MSA_REG_CTRL, 32'h0);
  u_apb.read_expect(MSA_REG_STAGGER_VS, 32'd8);
endtask

// presetn twice: a read issued in the first assertion completes only after its release, and the
// second is released so that a beat and an access fall in the first clock after it
task automatic err2_apb_reset_pair(string tag, bit beat_expected);
  logic [31:0] data;
  bit slverr;
  longint unsigned released = 0;
  presetn <= 1'b0;
  repeat (4) @(posedge aclk);
  fork
    begin
      u_apb.transfer(0, MSA_REG_ID, 0, 0, data, slverr);
      tb_check(released != 0 && cycle > released, $sformatf("%s: an APB read completed in the APB reset", tag));
      tb_check(!slverr && data === (FRONT ? MSA_ID_FRONT : MSA_ID_COMPANION),
               $sformatf("%s: ID read across the APB reset: %08h, PSLVERR %0d", tag, data, slverr));
    end
    begin
      repeat (10) @(posedge aclk);
      presetn <= 1'b1;
      released = cycle;
    end
  join
  @(posedge aclk);
  presetn <= 1'b0;
  repeat (8) @(posedge aclk);
  if (beat_expected) begin
    int unsigned started = u_sensor.lines_sent;
    while (u_sensor.lines_sent == started) @(posedge aclk);
    repeat (2) @(posedge aclk);
  end
  presetn <= 1'b1;
  fork
    if (beat_expected) err2_check_first_clock_beat({tag, " APB reset"});
    begin
      err_release_access(MSA_REG_CTRL, data, slverr);
      tb_check(!slverr && data === 32'h0,
               $sformatf("%s: CTRL read in the first clock after the APB reset: %08h, PSLVERR %0d", tag, data, slverr));
    end
  join
endtask

// The running frame ends on its own sets. The head case arms a very-short line buffer error before
// the frame, which the reset must clear before any very-short word is written.
task automatic err2_apb_reset_point(err2_point_e point);
  string tag = err2_point_name(point);
  msa_cfg_t cfg = err2_cfg();
  msa_frame running = make_frame({"apb_running_", tag}, cfg, SCENE_NATURAL);
  msa_frame dropped = make_frame({"apb_dropped_", tag}, cfg, SCENE_NATURAL);
  msa_frame next = make_frame({"apb_next_", tag}, cfg, SCENE_NATURAL);
  msa_frame frames[$];
  int index = err2_point_line(running, point);
  int unsigned base;
  longint unsigned lost_before = in_lost;
  dropped.expect_kind = EXPECT_NONE;
  if (point == ERR2_BLANKING) running.vblank = 1500;
  frames = '{running, dropped, next};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  clear_counters();
  err_clear_events();
  if (point == ERR2_HEAD) u_apb.write(MSA_REG_ECC_INJECT, 32'h20);
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(running);
    begin
      if (point == ERR2_BLANKING) err2_wait_output(running.width * running.height);
      else err2_wait_line(base, index, 3);
      err2_apb_reset_pair(tag, point != ERR2_BLANKING);
    end
  join
  drain(running.width * running.height, 3000);
  err2_expect_apb_reset_state(tag, point != ERR2_BLANKING);

  // the next commit takes the reset values, so ENABLE is 0
  u_sensor.send_frame_then_blank(dropped);
  drain(0, 2000);
  expect_counter(MSA_CNT_FRAME, point != ERR2_BLANKING, point != ERR2_BLANKING);
  write_cfg(cfg);
  u_sensor.send_frame_then_blank(next);
  drain(next.width * next.height, 3000);
  void'(check_output(frames, FRONT));
  tb_check(in_lost == lost_before, $sformatf("%s: %0d input beats lost", tag, in_lost - lost_before));
endtask

// A start of frame in the APB reset keeps the previous frame set, and one in the first clock after
// the release commits the reset values.
task automatic err2_apb_reset_commit();
  msa_cfg_t cfg = err2_cfg();
  msa_frame first = make_frame("apb_commit_first", cfg, SCENE_NATURAL);
  msa_frame blocked = make_frame("apb_commit_blocked", cfg, SCENE_NATURAL);
  msa_frame at_release = make_frame("apb_commit_at_release", cfg, SCENE_NATURAL);
  msa_frame next = make_frame("apb_commit_next", cfg, SCENE_NATURAL);
  msa_frame frames[$];
  longint unsigned lost_before = in_lost;
  logic [31:0] data;
  bit slverr;
  at_release.expect_kind = EXPECT_NONE;
  at_release.lines[0].gap = 0;
  frames = '{first, blocked, at_release, next};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  u_sensor.send_frame_then_blank(first);
  drain(first.width * first.height, 3000);

  blocked.lines[0].gap = 40;
  fork
    u_sensor.send_frame_then_blank(blocked);
    begin
      longint unsigned sofs = in_sof_count;
      repeat (20) @(posedge aclk);
      presetn <= 1'b0;
      while (in_sof_count == sofs) @(posedge aclk);
      tb_check(presetn === 1'b0 && apb_reset_edges >= 3, "the start of frame came outside the APB reset");
      repeat (40) @(posedge aclk);
      presetn <= 1'b1;
    end
  join
  drain(blocked.width * blocked.height, 3000);

  presetn <= 1'b0;
  repeat (8) @(posedge aclk);
  presetn <= 1'b1;
  fork
    begin
      @(posedge aclk);
      u_sensor.send_frame_then_blank(at_release);
    end
    err2_check_first_clock_beat("start of frame after the APB reset");
    begin
      err_release_access(MSA_REG_CTRL, data, slverr);
      tb_check(!slverr && data === 32'h0, $sformatf("CTRL read in the first clock after the APB reset: %08h", data));
    end
  join
  drain(0, 2000);
  write_cfg(cfg);
  u_sensor.send_frame_then_blank(next);
  drain(next.width * next.height, 3000);
  void'(check_output(frames, FRONT));
  tb_check(in_lost == lost_before, $sformatf("%0d input beats lost around the APB resets", in_lost - lost_before));
  expect_counter(MSA_CNT_FRAME, 1, 1);
endtask

task automatic test_triple_reset_apb_points();
  sink_ready_permille = 950;
  for (int point = ERR2_HEAD; point <= ERR2_BLANKING; point++) err2_apb_reset_point(err2_point_e'(point));
  err2_apb_reset_commit();
endtask

// ECC: the values of flagged pixels

// The long codes of the first sixteen columns are clipped and the short codes lie inside the clip
// ramp. With LEAN_LEVEL2 at 0 the stage-2 motion leans to the very-short exposure, so its codes,
// which are kept low, decide the value, and two code bits still move the companion's output code.
function automatic msa_cfg_t err2_ecc_cfg();
  msa_cfg_t cfg = err_triple_cfg(64, 20, 3, 2);
  cfg.lean_level2 = 24'd0;
  return cfg;
endfunction

function automatic void err2_clip_left(msa_frame f);
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < 16; col++) begin
      f.long_px[row*f.width+col] = 12'hFFF;
      f.short_px[row*f.width+col] = 12'(3000 + 7 * ((row + col) % 5));
      f.vshort_px[row*f.width+col] = 12'(60 + 5 * ((row + 2 * col) % 4));
    end
endfunction

// A double error inverts data bits 0 and 1 of the word, which hold the two low bits of the code of
// the word's first pixel when the word keeps the pixel order of s_axis_tdata. Every same-colour
// window that reads the word is flagged, and its value is taken from the inverted code.
function automatic void err2_expect_flagged(msa_frame f, int vs_row, ref logic [31:0] flagged[],
                                            output int changed);
  msa_frame shadow = new({f.name, "_uncorrected"}, f.pending);
  shadow.long_px = f.long_px;
  shadow.short_px = f.short_px;
  shadow.vshort_px = f.vshort_px;
  shadow.vshort_px[vs_row*f.width] ^= 12'h003;
  shadow.predict(FRONT);
  flagged = new[f.width * f.height];
  changed = 0;
  foreach (flagged[i]) flagged[i] = 'x;
  for (int row = vs_row - 2; row <= vs_row + 2; row += 2) begin
    int out_row = (row < 0) ? -row : row;
    if (out_row >= f.height) continue;
    for (int col = 0; col < 10; col++) begin
      int i = out_row * f.width + col;
      f.error_mask[i] = 1;
      flagged[i] = shadow.beats[i] | (32'h1 << error_bit(FRONT));
      if (shadow.beats[i] !== f.beats[i]) changed++;
    end
  end
endfunction

task automatic err2_check_flagged(msa_frame f, logic [31:0] flagged[]);
  int compared = 0;
  int faults = 0;
  if (f.out_start < 0) begin
    tb_error($sformatf("%s: no output frame to check the flagged pixels", f.name));
    return;
  end
  foreach (flagged[i]) begin
    logic [31:0] seen;
    if ($isunknown(flagged[i])) continue;
    seen = out_pixel(f, i / f.width, i % f.width);
    compared++;
    if (seen !== flagged[i]) begin
      faults++;
      if (faults <= 8)
        tb_error($sformatf("%s pixel (%0d, %0d): flagged pixel expected %s, seen %s", f.name, i / f.width,
                           i % f.width, beat_text(flagged[i], FRONT), beat_text(seen, FRONT)));
    end
  end
  checks++;
  $display("%s: %0d flagged pixels compared, %0d differ", f.name, compared, faults);
endtask

// a double error in the very-short line buffer plane, armed before the frame: very-short row 0
task automatic err2_ecc_lbuf_vs();
  msa_frame f = make_frame("lbuf_vs_ded_values", err2_ecc_cfg(), SCENE_NATURAL);
  msa_frame after = make_frame("lbuf_vs_ded_after", err2_ecc_cfg(), SCENE_NATURAL);
  msa_frame frames[$];
  logic [31:0] flagged[];
  int changed;
  err2_clip_left(f);
  f.predict(FRONT);
  after.predict(FRONT);
  err2_expect_flagged(f, 0, flagged, changed);
  tb_check(changed >= 1, $sformatf("%s: the inverted code changes no flagged value", f.name));
  $display("%s: the inverted code changes %0d flagged values", f.name, changed);
  write_cfg(f.pending);
  clear_counters();
  err_clear_events();
  u_apb.write(MSA_REG_ECC_INJECT, 32'h20);
  frames = '{f, after};
  send_frames(frames, 0);
  drain(f.width * f.height + after.width * after.height, 3000);
  void'(check_output(frames, FRONT));
  err2_check_flagged(f, flagged);
  err_expect_ecc(f.name, 0, 0, 0, 2);
endtask

// A double error in the stagger slot of very-short row 10, armed in a widened gap before that line
// once the long line before it is written. The poisoned word reaches the line buffer, so rows 8, 10
// and 12 are flagged and the rows after them must be exact.
task automatic err2_ecc_stagger_vs();
  msa_frame f = make_frame("stg_vs_ded_values", err2_ecc_cfg(), SCENE_NATURAL);
  msa_frame after = make_frame("stg_vs_ded_after", err2_ecc_cfg(), SCENE_NATURAL);
  msa_frame frames[$];
  logic [31:0] flagged[];
  int changed;
  int target = f.find_line(2, 10);
  int unsigned base;
  err2_clip_left(f);
  f.lines[target].gap += 300;
  f.predict(FRONT);
  after.predict(FRONT);
  err2_expect_flagged(f, 10, flagged, changed);
  tb_check(changed >= 1, $sformatf("%s: the inverted code changes no flagged value", f.name));
  $display("%s: the inverted code changes %0d flagged values", f.name, changed);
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
      u_apb.write(MSA_REG_ECC_INJECT, 32'h2);
      armed_in_gap = (u_sensor.lines_sent == base + target) && !s_tvalid;
      tb_check(armed_in_gap, $sformatf("%s: the error was not armed in the gap before very-short row 10", f.name));
    end
  join
  drain(f.width * f.height, 3000);
  err_expect_ecc(f.name, 0, 1, 0, 0);
  u_sensor.send_frame_then_blank(after);
  drain(after.width * after.height, 3000);
  void'(check_output(frames, FRONT));
  err2_check_flagged(f, flagged);
endtask

task automatic test_triple_ecc_vs_values();
  sink_ready_permille = 950;
  err2_ecc_lbuf_vs();
  err2_ecc_stagger_vs();
endtask

// exposure id 3 on the start-of-frame beat

// Line 0 goes out with TUSER 3'b111 on its first beat and the codes of long row 0, the other lines
// through the sensor model.
task automatic err2_send_with_id3_sof(msa_frame f);
  msa_line_t first = f.lines[0];
  msa_line_t long_line = first;
  long_line.short_exp = 0;
  long_line.vshort_exp = 0;
  long_line.row = 0;
  u_sensor.idle(first.gap);
  for (int beat = 0; beat < first.beats; beat++) begin
    @(posedge aclk);
    if (beat == 1) tb_check(s_tvalid === 1'b1 && s_tuser === 3'b111, $sformatf("%s: TUSER %b on the start-of-frame beat",
                                                                          f.name, s_tuser));
    if (beat == 0) begin
      u_sensor.line_start_cycle = cycle;
      u_sensor.lines_sent++;
      in_sof_count++;
      in_sof_cycles.push_back(cycle + 1);
    end
    u_sensor.tvalid <= 1'b1;
    u_sensor.tdata <= u_sensor.beat_data(f, long_line, beat);
    u_sensor.tuser <= {2'b11, beat == 0};
    u_sensor.tlast <= beat == first.beats - 1;
  end
  for (int i = 1; i < f.lines.size(); i++) u_sensor.send_line(f, f.lines[i]);
  u_sensor.idle(1 + f.vblank);
endtask

task automatic test_triple_id3_sof();
  msa_cfg_t dual_cfg = base_cfg(64, 24, 4);
  msa_frame triple = make_frame("sof_id3_triple", err_triple_cfg(64, 24, 4, 3), SCENE_NATURAL);
  msa_frame dual = make_frame("sof_id3_dual", dual_cfg, SCENE_NATURAL);
  msa_frame next = make_frame("sof_id3_next", err_triple_cfg(64, 24, 4, 3), SCENE_NATURAL);
  msa_frame frames[$];
  longint unsigned lost_before = in_lost;
  sink_ready_permille = 950;
  triple.lines[0].short_exp = 1;
  triple.lines[0].vshort_exp = 1;
  dual.lines[0].short_exp = 1;
  dual.lines[0].vshort_exp = 1;
  err_check_model_order(triple, MSA_MODEL_TRIPLE, 0);
  err_check_model_order(dual, MSA_MODEL_DUAL, 0);
  frames = '{triple, dual, next};
  foreach (frames[i]) frames[i].predict(FRONT);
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
  drain(good_beats(frames), 3000);
  void'(check_output(frames, FRONT));
  tb_check(in_lost == lost_before, $sformatf("%0d input beats lost", in_lost - lost_before));
  expect_counter(MSA_CNT_FRAME, 3, 3);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_counter(MSA_CNT_SOF_ERR, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// STATUS mode bits around a commit

localparam logic [2:0] ERR2_MODE_LINEAR = 3'b001;
localparam logic [2:0] ERR2_MODE_DUAL = 3'b000;
localparam logic [2:0] ERR2_MODE_TRIPLE = 3'b010;

// Clocks are numbered from the clock after the start-of-frame beat of the trailing frame (0).
// STATUS is read back to back from clock -15 until some clocks after the trailing frame's first
// output beat. A read takes three clocks, so three passes with the window shifted by one clock read
// every clock. The sink is always ready, so every pass has the same timing.
typedef struct {
  int seen[int];
  int leading_end;
  int trailing_first;
} err2_status_trace_t;

task automatic err2_probe_commit(msa_frame leading, msa_frame trailing, ref err2_status_trace_t trace,
                                 input int phase, input logic [12:0] addr = MSA_REG_STATUS);
  msa_frame frames[$];
  int sampled[$];
  logic [31:0] values[$];
  int sof;
  longint unsigned sofs = in_sof_count;
  int out_base = out_beats.size();
  int leading_beats = leading.width * leading.height;
  trailing.lines[0].gap = 30;
  if (addr == MSA_REG_EVENT) err_clear_events();
  write_cfg(leading.pending);
  fork
    u_sensor.send_frame_then_blank(leading);
    begin
      while (in_sof_count == sofs) @(posedge aclk);
      write_cfg(trailing.pending);
    end
  join
  fork
    u_sensor.send_frame_then_blank(trailing);
    begin
      int reads_after = 0;
      repeat (30 - 16 + phase) @(posedge aclk);
      while (reads_after < 12 && sampled.size() < 4000) begin
        logic [31:0] data;
        bit slverr;
        if (out_beats.size() > out_base + leading_beats) reads_after++;
        sampled.push_back(int'(cycle) + 1);
        u_apb.transfer(0, addr, 0, 0, data, slverr, 1);
        tb_check(!slverr && !$isunknown(data), $sformatf("read of %03h gave %08h, PSLVERR %0d", addr, data, slverr));
        values.push_back(data);
      end
    end
  join
  err_drain(out_base + leading_beats + trailing.width * trailing.height - out_consumed, 2000, 100000);
  frames = '{leading, trailing};
  if (!check_output(frames, FRONT) || leading.out_start < 0 || trailing.out_start < 0) return;
  sof = int'(in_sof_cycles[in_sof_cycles.size()-1]);
  foreach (sampled[n]) trace.seen[sampled[n] - sof] = values[n];
  trace.leading_end = int'(out_beats[leading.out_start+leading.out_count-1].cycle) - sof;
  trace.trailing_first = int'(out_beats[trailing.out_start].cycle) - sof;
endtask

function automatic string err2_mode_text(logic [2:0] mode);
  return $sformatf("SPLIT %0d TRIPLE %0d LINEAR %0d", mode[2], mode[1], mode[0]);
endfunction

// LINEAR, TRIPLE and SPLIT give the mode of the frame at the head after any fallback and read 0 while
// HEAD_ACTIVE is 0. They change where HEAD_ACTIVE changes or the head moves on to the next frame, and
// at a fallback of the frame at the head in the clock in which its LINEAR or DUAL event is raised.
// That clock is taken from three more passes that read EVENT instead of STATUS with the same timing,
// so both registers are sampled alike. The head cannot take the trailing frame before the leading
// one has ended, so a run of HEAD_ACTIVE that starts after that end holds the trailing frame alone.
task automatic err2_status_case(string name, msa_frame leading[3], msa_frame trailing[3], logic [2:0] leading_mode,
                                logic [2:0] trailing_mode, bit fallback = 0, logic [2:0] committed = 3'b000);
  err2_status_trace_t traces[3];
  err2_status_trace_t event_traces[3];
  int rels[$];
  logic [31:0] status[int];
  logic [31:0] events[int];
  int run_start;
  int run_end;
  int fallback_clock = -1000000;
  bit head_moved;
  logic [2:0] before_fallback = fallback ? committed : trailing_mode;
  string trace = "";
  for (int phase = 0; phase < 3; phase++) begin
    leading[phase].predict(FRONT);
    trailing[phase].predict(FRONT);
  end

  // one call site, so that the simulator used for coverage can inline the probe
  for (int pass = 0; pass < (fallback ? 6 : 3); pass++) begin
    err2_status_trace_t probe;
    probe.seen.delete();
    probe.leading_end = 0;
    probe.trailing_first = 0;
    err2_probe_commit(leading[pass%3], trailing[pass%3], probe, pass % 3, pass < 3 ? MSA_REG_STATUS : MSA_REG_EVENT);
    if (pass < 3) traces[pass%3] = probe;
    else event_traces[pass%3] = probe;
  end
  for (int phase = 0; phase < 3; phase++) begin
    tb_check(traces[phase].leading_end == traces[0].leading_end &&
             traces[phase].trailing_first == traces[0].trailing_first,
             $sformatf("%s: pass %0d ran with other timing", name, phase));
    foreach (traces[phase].seen[rel]) status[rel] = traces[phase].seen[rel];
    if (!fallback) continue;
    tb_check(event_traces[phase].leading_end == traces[0].leading_end &&
             event_traces[phase].trailing_first == traces[0].trailing_first,
             $sformatf("%s: EVENT pass %0d ran with other timing", name, phase));
    foreach (event_traces[phase].seen[rel]) events[rel] = event_traces[phase].seen[rel];
  end
  foreach (status[rel]) rels.push_back(rel);
  if (rels.size() == 0) begin
    tb_error($sformatf("%s: no STATUS read", name));
    return;
  end
  for (int n = 1; n < rels.size(); n++)
    if (rels[n] != rels[n-1] + 1) tb_error($sformatf("%s: clock %0d was not read", name, rels[n-1] + 1));

  // An event raised in clock t is first read in clock t + 1 (Access timing), while a live STATUS bit
  // that changes in clock t reads new in that clock.
  if (fallback) begin
    foreach (rels[n]) begin
      if (!events.exists(rels[n])) begin
        tb_error($sformatf("%s: EVENT not read in clock %0d", name, rels[n]));
        break;
      end
      if (events[rels[n]][15:14] != 2'b00) begin
        fallback_clock = rels[n] - 1;
        break;
      end
    end
    tb_check(fallback_clock > -1000000, $sformatf("%s: no LINEAR or DUAL event read", name));
    $display("%s: fallback event raised in clock %0d", name, fallback_clock);
  end

  // every clock: the mode bits are 0 while HEAD_ACTIVE is 0, and the leading mode before the commit
  foreach (rels[n]) begin
    logic [31:0] value = status[rels[n]];
    if (n == 0 || value[1] != status[rels[n-1]][1] || value[7:5] != status[rels[n-1]][7:5])
      trace = {trace, $sformatf(" %0d:%0d/%03b", rels[n], value[1], value[7:5])};
    if (!value[1])
      tb_check(value[7:5] == 3'b000, $sformatf("%s: clock %0d, %s with HEAD_ACTIVE 0", name, rels[n],
                                               err2_mode_text(value[7:5])));
    else if (rels[n] < 0)
      tb_check(value[7:5] == leading_mode, $sformatf("%s: clock %0d before the commit, %s, expected %s", name, rels[n],
                                                     err2_mode_text(value[7:5]), err2_mode_text(leading_mode)));
  end
  $display("%s: clock:HEAD_ACTIVE/SPLIT TRIPLE LINEAR at each change from clock %0d to %0d:%s", name, rels[0],
           rels[rels.size()-1], trace);
  $display("%s: leading frame ends in clock %0d, first beat of the trailing frame in clock %0d", name,
           traces[0].leading_end, traces[0].trailing_first);

  // the run of HEAD_ACTIVE that holds the trailing frame's first output beat
  if (!status.exists(traces[0].trailing_first) || !status[traces[0].trailing_first][1]) begin
    tb_error($sformatf("%s: HEAD_ACTIVE not read as 1 at the trailing frame's first beat", name));
    return;
  end
  run_start = traces[0].trailing_first;
  while (status.exists(run_start - 1) && status[run_start-1][1]) run_start--;
  run_end = traces[0].trailing_first;
  while (status.exists(run_end + 1) && status[run_end+1][1]) run_end++;
  head_moved = (run_start >= traces[0].leading_end);
  if (head_moved) begin
    logic [2:0] first = status[run_start][7:5];
    logic [2:0] expected = (run_start < fallback_clock) ? before_fallback : trailing_mode;
    tb_check(first == expected, $sformatf("%s: %s when the head takes the trailing frame in clock %0d, expected %s",
                                          name, err2_mode_text(first), run_start, err2_mode_text(expected)));
  end
  for (int rel = run_start + 1; rel <= run_end; rel++) begin
    logic [2:0] was = status[rel-1][7:5];
    logic [2:0] now = status[rel][7:5];
    if (now == was) continue;
    if (rel == fallback_clock && was == before_fallback && now == trailing_mode) continue;
    if (!head_moved && was == leading_mode && now == ((rel < fallback_clock) ? before_fallback : trailing_mode)) begin
      head_moved = 1;
      continue;
    end
    tb_error($sformatf("%s: the mode bits change from %s to %s in clock %0d, with HEAD_ACTIVE held from clock %0d%s",
                       name, err2_mode_text(was), err2_mode_text(now), rel, run_start,
                       fallback ? $sformatf(" and the fallback event in clock %0d", fallback_clock) : ""));
  end
  tb_check(status[run_end][7:5] == trailing_mode,
           $sformatf("%s: %s with the trailing frame at the head, expected %s", name, err2_mode_text(status[run_end][7:5]),
                     err2_mode_text(trailing_mode)));
endtask

task automatic test_triple_status_commit();
  msa_cfg_t triple = err_triple_cfg(64, 20, 3, 2);
  msa_cfg_t dual = base_cfg(64, 20, 3);
  msa_cfg_t clamped = err_triple_cfg(64, 40, 32, 4);
  msa_cfg_t linear = err_triple_cfg(64, 20, 3, 2);
  msa_frame leading[3];
  msa_frame trailing[3];
  sink_ready_permille = 1000;
  linear.linear_force = 1;
  dual.stagger_vs = 4'd2;

  for (int p = 0; p < 3; p++) begin
    leading[p] = make_frame($sformatf("status_dual%0d", p), dual, SCENE_NATURAL);
    trailing[p] = make_frame($sformatf("status_triple%0d", p), triple, SCENE_NATURAL);
    leading[p].vblank = 8;
  end
  err2_status_case("dual to triple", leading, trailing, ERR2_MODE_DUAL, ERR2_MODE_TRIPLE);

  for (int p = 0; p < 3; p++) begin
    leading[p] = make_frame($sformatf("status_triple_a%0d", p), triple, SCENE_NATURAL);
    trailing[p] = make_frame($sformatf("status_dual_a%0d", p), dual, SCENE_NATURAL);
    leading[p].vblank = 8;
  end
  err2_status_case("triple to dual", leading, trailing, ERR2_MODE_TRIPLE, ERR2_MODE_DUAL);

  for (int p = 0; p < 3; p++) begin
    leading[p] = make_frame($sformatf("status_triple_b%0d", p), triple, SCENE_NATURAL);
    trailing[p] = make_frame($sformatf("status_triple_c%0d", p), triple, SCENE_NATURAL);
    leading[p].vblank = 8;
  end
  err2_status_case("triple to triple", leading, trailing, ERR2_MODE_TRIPLE, ERR2_MODE_TRIPLE);

  // STAGGER 32 leaves no room for a very-short delay, so the frame is committed as a dual frame
  for (int p = 0; p < 3; p++) begin
    leading[p] = make_frame($sformatf("status_triple_d%0d", p), triple, SCENE_NATURAL);
    trailing[p] = make_frame($sformatf("status_clamped%0d", p), clamped, SCENE_NATURAL);
    err_rebuild_lines(trailing[p], 0);
    trailing[p].triple = 0;
    leading[p].vblank = 8;
  end
  err2_status_case("triple to triple clamped to dual", leading, trailing, ERR2_MODE_TRIPLE, ERR2_MODE_DUAL);

  for (int p = 0; p < 3; p++) begin
    leading[p] = make_frame($sformatf("status_triple_e%0d", p), triple, SCENE_NATURAL);
    trailing[p] = make_frame($sformatf("status_linear%0d", p), linear, SCENE_NATURAL);
    leading[p].vblank = 8;
  end
  err2_status_case("triple to forced linear with TRIPLE set", leading, trailing, ERR2_MODE_TRIPLE,
                   ERR2_MODE_LINEAR);

  // fallbacks of the frame at the head
  for (int p = 0; p < 3; p++) begin
    leading[p] = make_frame($sformatf("status_dual_f%0d", p), dual, SCENE_NATURAL);
    trailing[p] = make_frame($sformatf("status_fell_to_dual%0d", p), triple, SCENE_NATURAL);
    err_rebuild_lines(trailing[p], 0);
    trailing[p].triple = 0;
    leading[p].vblank = 8;
  end
  err2_status_case("dual to triple fed two exposures", leading, trailing, ERR2_MODE_DUAL, ERR2_MODE_DUAL, 1,
                   ERR2_MODE_TRIPLE);

  for (int p = 0; p < 3; p++) begin
    leading[p] = make_frame($sformatf("status_triple_g%0d", p), triple, SCENE_NATURAL);
    trailing[p] = make_frame($sformatf("status_fell_to_linear%0d", p), triple, SCENE_NATURAL);
    err_rebuild_lines(trailing[p], 0, -1, 1);
    trailing[p].triple = 0;
    trailing[p].linear = 1;
    leading[p].vblank = 8;
  end
  err2_status_case("triple to triple fed the long exposure", leading, trailing, ERR2_MODE_TRIPLE, ERR2_MODE_LINEAR, 1,
                   ERR2_MODE_TRIPLE);
endtask

task automatic run_triple_err2_test(string name);
  case (name)
    "triple_reset_core_points": fork test_triple_reset_core_points(); join
    "triple_reset_apb_points": fork test_triple_reset_apb_points(); join
    "triple_ecc_vs_values": fork test_triple_ecc_vs_values(); join
    "triple_id3_sof": fork test_triple_id3_sof(); join
    "triple_status_commit": fork test_triple_status_commit(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask

function automatic bit is_triple_err2_test(string name);
  case (name)
    "triple_reset_core_points", "triple_reset_apb_points", "triple_ecc_vs_values", "triple_id3_sof",
    "triple_status_commit":
      return 1;
    default: return 0;
  endcase
endfunction
