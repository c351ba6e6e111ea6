// three-exposure error tests

localparam logic [2:0] ERR_KEEP_LONG = 3'b001;
localparam logic [2:0] ERR_KEEP_DUAL = 3'b011;
localparam logic [2:0] ERR_KEEP_TRIPLE = 3'b111;

function automatic msa_cfg_t err_triple_cfg(int width, int height, int stagger, int stagger_vs);
  msa_cfg_t cfg = base_cfg(width, height, stagger);
  cfg.triple = 1;
  cfg.stagger_vs = 4'(stagger_vs);
  cfg.ratio_vs = 16'h4000;
  for (int ch = 0; ch < 4; ch++) begin
    cfg.mot2_a[ch] = 24'h00_2200;
    cfg.mot2_b[ch] = 32'd4000;
  end
  return cfg;
endfunction

// lines rebuilt after the sensor's exposures or its very-short delay were changed
function automatic void err_rebuild_lines(msa_frame f, bit send_vshort, int sensor_stagger_vs = -1,
                                      bit single_exposure = 0);
  f.send_vshort = send_vshort;
  if (sensor_stagger_vs > 0) f.sensor_stagger_vs = sensor_stagger_vs;
  build_lines(f, slot_for(f.width), 4, single_exposure);
endfunction

// a line put in before line index, taking its gap
function automatic void err_insert_line(msa_frame f, int index, int exposure, int row);
  msa_line_t line;
  line.short_exp = exposure[0];
  line.vshort_exp = exposure[1];
  line.row = row;
  line.beats = f.width / 4;
  line.tlast = 1;
  line.sof = 0;
  line.gap = f.lines[index].gap;
  f.lines[index].gap = 4;
  f.lines.insert(index, line);
endfunction

function automatic void err_line_starts(msa_frame f, ref longint starts[$]);
  longint clock = 0;
  starts.delete();
  foreach (f.lines[i]) begin
    clock += f.lines[i].gap;
    starts.push_back(clock);
    clock += f.lines[i].beats;
  end
endfunction

// longest time from one kept line start to the next, over the lines of the exposures in keep
function automatic longint err_widest_kept_gap(msa_frame f, logic [2:0] keep);
  longint starts[$];
  longint last = -1;
  longint widest = 0;
  err_line_starts(f, starts);
  foreach (f.lines[i]) begin
    int exposure = line_exposure(f.lines[i]);
    if (exposure == 3 || !keep[exposure]) continue;
    if (last >= 0 && starts[i] - last > widest) widest = starts[i] - last;
    last = starts[i];
  end
  return widest;
endfunction

// Set the watchdog limit from the clean frame's widest kept gap, and make sure that the lost line
// opens a gap beyond it, so the gap error comes before the line that would take the lost row.
function automatic int err_gap_limit(msa_frame clean, logic [2:0] keep);
  return int'(err_widest_kept_gap(clean, keep)) + slot_for(clean.width) / 4;
endfunction

function automatic void err_check_gap_opened(msa_frame faulty, logic [2:0] keep, int limit);
  longint widest = err_widest_kept_gap(faulty, keep);
  $display("%s: widest kept gap %0d clocks, LINE_GAP_MAX %0d", faulty.name, widest, limit);
  tb_check(widest > limit + 16, $sformatf("%s: the lost line opens a gap of %0d clocks, not beyond %0d", faulty.name,
                                          widest, limit));
endfunction

// the model's line checks must read each case as the test does
function automatic void err_check_model_order(msa_frame f, msa_model_mode_e mode, bit order_error, bit linear_event = 0,
                                          bit dual_event = 0);
  int exposures[$];
  msa_model_order_t result;
  foreach (f.lines[i]) exposures.push_back(line_exposure(f.lines[i]));
  result = msa_model_order(f.cfg, exposures);
  tb_check(result.mode == mode && result.order_error == order_error && result.linear_event == linear_event &&
           result.dual_event == dual_event,
           $sformatf("%s: the model's line checks give mode %s, order error %0d, LINEAR %0d, DUAL %0d", f.name,
                     result.mode.name(), result.order_error, result.linear_event, result.dual_event));
endfunction

// every error event and the two fallbacks
localparam logic [31:0] ERR_FALLBACK_EVENTS = 32'h0000_C000;

// all sixteen event bits, DUAL included
task automatic err_clear_events();
  u_apb.write(MSA_REG_EVENT, 32'hFFFF);
endtask

// drain that gives up after a limit, so a lost frame fails at the output check and not at the watchdog
task automatic err_drain(longint expected_beats, int quiet_clocks, int limit = 200000);
  int waited = 0;
  while (longint'(out_beats.size() - out_consumed) < expected_beats && waited < limit) begin
    @(posedge aclk);
    waited++;
  end
  drain(0, quiet_clocks);
endtask

task automatic err_triple_run(msa_frame frames[$], bit clear = 1);
  if (clear) begin
    clear_counters();
    err_clear_events();
  end
  run_and_check(frames);
endtask

// one bad frame and a good triple frame after it
task automatic err_triple_fault_then_good(msa_frame bad, msa_counter_e counter, msa_event_e ev,
                                      logic [31:0] clear_mask);
  msa_frame frames[$];
  frames.push_back(bad);
  frames.push_back(make_frame({bad.name, "_next"}, err_triple_cfg(64, 24, 3, 2), SCENE_NATURAL));
  err_triple_run(frames);
  expect_counter(counter, 1, 1);
  // a frame short of a line never completes, so the next start of frame is early
  expect_counter(MSA_CNT_SOF_ERR, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_counter(MSA_CNT_FRAME, 1, 1);
  expect_events(event_bit(ev) | event_bit(MSA_EV_FRAME_BAD), clear_mask);
endtask

// lost lines, one per part of the triple order

task automatic test_triple_drop_head();
  msa_frame f = make_frame("drop_head", err_triple_cfg(64, 32, 8, 4), SCENE_ROW_UNIQUE);
  sink_ready_permille = 950;
  f.drop_line(0, 3);
  f.expect_kind = EXPECT_BAD;
  err_check_model_order(f, MSA_MODEL_TRIPLE, 1);
  err_triple_fault_then_good(f, MSA_CNT_ORDER, MSA_EV_ORDER_ERR, event_bit(MSA_EV_GAP_ERR) | ERR_FALLBACK_EVENTS);
endtask

task automatic test_triple_drop_mid();
  msa_frame lost[3];
  int rows[3] = '{20, 9, 5};
  sink_ready_permille = 950;
  foreach (lost[exposure]) begin
    lost[exposure] = make_frame($sformatf("drop_mid_%s", exposure_prefix(exposure)), err_triple_cfg(64, 32, 8, 4),
                                SCENE_ROW_UNIQUE);
    lost[exposure].drop_line(exposure, rows[exposure]);
    lost[exposure].expect_kind = EXPECT_BAD;
    err_check_model_order(lost[exposure], MSA_MODEL_TRIPLE, 1);
  end
  foreach (lost[exposure])
    err_triple_fault_then_good(lost[exposure], MSA_CNT_ORDER, MSA_EV_ORDER_ERR, event_bit(MSA_EV_GAP_ERR) | ERR_FALLBACK_EVENTS);
endtask

// line time H + 1 carries VS(H + 1 - D) and S(H + 1 - S) only
task automatic test_triple_drop_tail();
  msa_frame f = make_frame("drop_tail_short", err_triple_cfg(64, 32, 8, 4), SCENE_ROW_UNIQUE);
  sink_ready_permille = 950;
  f.drop_line(1, 32 + 1 - 8);
  f.expect_kind = EXPECT_BAD;
  err_check_model_order(f, MSA_MODEL_TRIPLE, 1);
  err_triple_fault_then_good(f, MSA_CNT_ORDER, MSA_EV_ORDER_ERR, event_bit(MSA_EV_GAP_ERR) | ERR_FALLBACK_EVENTS);
endtask

// a lost line of the very-short-only tail leaves a legal prefix, so only the watchdog sees it
task automatic test_triple_drop_vs_tail();
  msa_cfg_t cfg = err_triple_cfg(64, 32, 8, 4);
  msa_frame probe = make_frame("probe", cfg, SCENE_FLAT);
  msa_frame frames[$];
  msa_frame bad;
  int limit = err_gap_limit(probe, ERR_KEEP_TRIPLE);
  sink_ready_permille = 950;
  cfg.line_gap_max = 20'(limit);
  frames.push_back(make_frame("vs_tail_clean", cfg, SCENE_ROW_UNIQUE));
  bad = make_frame("drop_vs_tail", cfg, SCENE_ROW_UNIQUE);
  bad.drop_line(2, 32 - 2);
  err_check_gap_opened(bad, ERR_KEEP_TRIPLE, limit);
  err_check_model_order(bad, MSA_MODEL_TRIPLE, 0);
  bad.expect_kind = EXPECT_BAD;
  frames.push_back(bad);
  frames.push_back(make_frame("vs_tail_next", cfg, SCENE_NATURAL));
  err_triple_run(frames);
  expect_counter(MSA_CNT_GAP, 1, 1);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_counter(MSA_CNT_FRAME, 2, 2);
  expect_counter(MSA_CNT_SOF_ERR, 1, 1);
  expect_events(event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_SOF_ERR),
                event_bit(MSA_EV_ORDER_ERR) | ERR_FALLBACK_EVENTS);
endtask

// exposure id 3 in a triple, a dual and a forced linear frame
task automatic test_triple_id3();
  msa_frame frames[$];
  msa_frame triple = make_frame("id3_triple", err_triple_cfg(64, 24, 4, 3), SCENE_ROW_UNIQUE);
  msa_cfg_t dual_cfg = base_cfg(64, 24, 4);
  msa_cfg_t linear_cfg = base_cfg(64, 24, 4);
  msa_frame dual;
  msa_frame linear;
  msa_frame sof_vshort;
  linear_cfg.linear_force = 1;
  dual = make_frame("id3_dual", dual_cfg, SCENE_ROW_UNIQUE);
  linear = make_frame("id3_linear", linear_cfg, SCENE_ROW_UNIQUE);
  sink_ready_permille = 950;
  insert_id3_line(triple, triple.find_line(0, 14), 5);
  insert_id3_line(dual, dual.find_line(1, 9), 9);
  insert_id3_line(linear, linear.find_line(0, 11), 11);
  frames = '{triple, dual, linear};
  foreach (frames[i]) frames[i].expect_kind = EXPECT_BAD;

  // the start-of-frame line is long row 0 whatever its id; its codes are those of very-short row 0
  sof_vshort = make_frame("sof_line_vs", err_triple_cfg(64, 24, 4, 3), SCENE_NATURAL);
  for (int col = 0; col < sof_vshort.width; col++) sof_vshort.vshort_px[col] = sof_vshort.long_px[col];
  sof_vshort.lines[0].vshort_exp = 1;
  err_check_model_order(sof_vshort, MSA_MODEL_TRIPLE, 0);
  frames.push_back(sof_vshort);
  err_check_model_order(triple, MSA_MODEL_TRIPLE, 1);
  err_check_model_order(dual, MSA_MODEL_DUAL, 1);
  err_check_model_order(linear, MSA_MODEL_LINEAR, 1);
  frames.push_back(make_frame("id3_next", err_triple_cfg(64, 24, 4, 3), SCENE_NATURAL));
  err_triple_run(frames);
  expect_counter(MSA_CNT_ORDER, 3, 3);
  expect_counter(MSA_CNT_BAD_FRAME, 3, 3);
  expect_counter(MSA_CNT_FRAME, 2, 2);
  expect_counter(MSA_CNT_GAP, 0, 0);
  expect_events(event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_FRAME_BAD), ERR_FALLBACK_EVENTS);
endtask

// Very-short lines of a dual frame are dropped at the input. The frame is sent twice, with and
// without them and with the same long and short timing, so every SRAM must count the same.
task automatic test_triple_vs_in_dual();
  msa_cfg_t cfg = base_cfg(64, 24, 5);
  msa_frame with_vshort;
  msa_frame without;
  msa_frame frames[$];
  longint unsigned counts[2][$];
  int compared = 0;
  sink_ready_permille = 1000;
  cfg.stagger_vs = 4'd3;
  with_vshort = make_frame("dual_fed_vs", cfg, SCENE_NATURAL);
  err_rebuild_lines(with_vshort, 1);
  without = new("dual_plain", cfg);
  without.long_px = with_vshort.long_px;
  without.short_px = with_vshort.short_px;
  without.vshort_px = with_vshort.vshort_px;
  without.lines = with_vshort.lines;
  without.vblank = with_vshort.vblank;
  for (int row = 0; row < without.height; row++) without.drop_line(2, row);
  tb_check(without.lines.size() == 2 * without.height, "the plain frame still has very-short lines");
  frames = '{without, with_vshort};
  err_check_model_order(with_vshort, MSA_MODEL_DUAL, 0);
  foreach (frames[i]) frames[i].predict(FRONT);
  clear_counters();
  err_clear_events();
  write_cfg(cfg);
  foreach (frames[i]) begin
    power_clear_window();
    power_in_window = 1;
    u_sensor.send_frame_then_blank(frames[i]);
    drain(frames[i].width * frames[i].height, 2000);
    power_in_window = 0;
    foreach (power_name[k]) counts[i].push_back(power_window[k]);
  end
  void'(check_output(frames, FRONT));
  foreach (power_name[k]) begin
    if (contains(power_name[k], "stage2") || contains(power_name[k], "vshort") || contains(power_name[k], "plane[2]"))
      tb_check(counts[1][k] == 0, $sformatf("%s counted %0d in a dual frame fed very-short lines", power_name[k],
                                            counts[1][k]));
    if (power_kind[k] == POWER_CLK_GATE) continue;
    compared++;
    tb_check(counts[0][k] == counts[1][k], $sformatf("%s: %0d accesses with very-short lines, %0d without",
                                                     power_name[k], counts[1][k], counts[0][k]));
  end
  tb_check(compared != 0, "no SRAM monitor is bound");
  expect_counter(MSA_CNT_FRAME, 2, 2);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// mode changes

task automatic test_triple_mode_seq();
  msa_frame frames[$];
  msa_cfg_t linear = base_cfg(48, 20, 6);
  int first_sof;
  sink_ready_permille = 950;
  linear.linear_force = 1;
  frames.push_back(make_frame("seq_triple0", err_triple_cfg(64, 28, 5, 3), SCENE_NATURAL));
  frames.push_back(make_frame("seq_dual", base_cfg(64, 24, 9), SCENE_NATURAL));
  frames.push_back(make_frame("seq_linear", linear, SCENE_NATURAL));
  frames.push_back(make_frame("seq_triple1", err_triple_cfg(56, 30, 2, 8), SCENE_RANDOM));
  err_rebuild_lines(frames[2], 0, -1, 1);
  first_sof = in_sof_cycles.size();
  foreach (frames[i]) frames[i].vblank = 8;
  err_triple_run(frames);

  // each start of frame must come while the frame before it still drains
  for (int i = 0; i + 1 < frames.size(); i++) begin
    longint unsigned last_beat;
    longint unsigned next_sof;
    if (frames[i].out_start < 0) continue;
    last_beat = out_beats[frames[i].out_start+frames[i].out_count-1].cycle;
    next_sof = in_sof_cycles[first_sof+i+1];
    tb_check(next_sof < last_beat, $sformatf("%s: next start of frame at cycle %0d, after its last beat at %0d",
                                             frames[i].name, next_sof, last_beat));
  end
  expect_counter(MSA_CNT_FRAME, 4, 4);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// a triple frame fed two exposures runs dual; fed the long exposure alone it runs linear
task automatic test_triple_err_fallback();
  msa_frame two = make_frame("fed_two", err_triple_cfg(64, 28, 6, 4), SCENE_NATURAL);
  msa_frame one = make_frame("fed_one", err_triple_cfg(64, 28, 6, 4), SCENE_NATURAL);
  msa_frame after = make_frame("after_fallback", err_triple_cfg(64, 28, 6, 4), SCENE_NATURAL);
  msa_frame frames[$];
  sink_ready_permille = 950;
  err_rebuild_lines(two, 0);
  two.triple = 0;
  err_rebuild_lines(one, 0, -1, 1);
  one.triple = 0;
  one.linear = 1;
  err_check_model_order(two, MSA_MODEL_DUAL, 0, 0, 1);
  err_check_model_order(one, MSA_MODEL_LINEAR, 0, 1, 0);
  frames = '{two};
  err_triple_run(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_events(event_bit(MSA_EV_DUAL), event_bit(MSA_EV_LINEAR) | ERROR_EVENTS | event_bit(MSA_EV_FRAME_BAD));
  frames = '{one};
  err_triple_run(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_events(event_bit(MSA_EV_LINEAR), event_bit(MSA_EV_DUAL) | ERROR_EVENTS | event_bit(MSA_EV_FRAME_BAD));
  frames = '{after};
  err_triple_run(frames);
  expect_counter(MSA_CNT_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERR_FALLBACK_EVENTS | ERROR_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// a very-short line after the fall back to dual, and a short line after the fall back to linear
task automatic test_triple_fallback_late();
  msa_frame late_vshort = make_frame("late_vshort", err_triple_cfg(64, 28, 6, 4), SCENE_ROW_UNIQUE);
  msa_frame late_short = make_frame("late_short", err_triple_cfg(64, 28, 6, 4), SCENE_ROW_UNIQUE);
  msa_frame frames[$];
  sink_ready_permille = 950;
  err_rebuild_lines(late_vshort, 0);
  err_insert_line(late_vshort, late_vshort.find_line(0, 14), 2, 0);
  late_vshort.triple = 0;
  late_vshort.expect_kind = EXPECT_BAD;
  err_check_model_order(late_vshort, MSA_MODEL_DUAL, 1, 0, 1);
  err_rebuild_lines(late_short, 0, -1, 1);
  err_insert_line(late_short, late_short.find_line(0, 12), 1, 0);
  late_short.triple = 0;
  late_short.linear = 1;
  late_short.expect_kind = EXPECT_BAD;
  err_check_model_order(late_short, MSA_MODEL_LINEAR, 1, 1, 0);
  frames = '{late_vshort};
  err_triple_run(frames);
  expect_counter(MSA_CNT_ORDER, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_FRAME_BAD),
                event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_GAP_ERR));
  frames = '{late_short};
  err_triple_run(frames);
  expect_counter(MSA_CNT_ORDER, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_FRAME_BAD),
                event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_GAP_ERR));
endtask

// D = 32 with the shortest and the longest very-short delay
task automatic test_triple_stagger_vs();
  msa_frame frames[$];
  sink_ready_permille = 950;
  frames.push_back(make_frame("delay32_vs1", err_triple_cfg(64, 40, 31, 1), SCENE_NATURAL));
  frames.push_back(make_frame("delay32_vs8", err_triple_cfg(64, 40, 24, 8), SCENE_NATURAL));
  err_triple_run(frames);
  expect_counter(MSA_CNT_FRAME, 2, 2);
  expect_counter(MSA_CNT_CFG, 0, 0);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// STAGGER 30 leaves room for two very-short lines of delay
task automatic test_triple_clamp();
  msa_frame f = make_frame("clamp_vs8", err_triple_cfg(64, 40, 30, 8), SCENE_NATURAL);
  msa_frame frames[$];
  sink_ready_permille = 950;
  err_rebuild_lines(f, 1, 2);
  tb_check(f.cfg_err && f.cfg.stagger_vs == 2, $sformatf("the model clamps STAGGER_VS 8 to %0d", f.cfg.stagger_vs));
  err_check_model_order(f, MSA_MODEL_TRIPLE, 0);
  frames = '{f};
  err_triple_run(frames);
  expect_counter(MSA_CNT_FRAME, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_CFG, 1, 1);
  expect_events(event_bit(MSA_EV_CFG_ERR) | event_bit(MSA_EV_FRAME_DONE),
                (ERROR_EVENTS & ~event_bit(MSA_EV_CFG_ERR)) | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
  u_apb.read_expect(MSA_REG_STAGGER_VS, 32'd8);
endtask

// STAGGER 32 leaves none, so the frame is committed as a dual frame and raises no fallback
task automatic test_triple_clamp_dual();
  msa_frame f = make_frame("clamp_s32", err_triple_cfg(64, 40, 32, 4), SCENE_NATURAL);
  msa_frame frames[$];
  sink_ready_permille = 950;
  err_rebuild_lines(f, 0);
  f.triple = 0;
  tb_check(f.cfg_err && !f.cfg.triple, "the model commits STAGGER 32 with TRIPLE as a triple frame");
  err_check_model_order(f, MSA_MODEL_DUAL, 0);
  frames = '{f};
  err_triple_run(frames);
  expect_counter(MSA_CNT_FRAME, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_CFG, 1, 1);
  expect_events(event_bit(MSA_EV_CFG_ERR) | event_bit(MSA_EV_FRAME_DONE),
                (ERROR_EVENTS & ~event_bit(MSA_EV_CFG_ERR)) | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
endtask

// very-short histogram across triple, dual and triple frames, then a frame that falls back to dual

typedef longint err_triple_hist_t[MSA_MODEL_HIST_BINS];

function automatic void err_vshort_histogram(msa_frame f, output err_triple_hist_t hist);
  longint hist_long[MSA_MODEL_HIST_BINS];
  longint hist_short[MSA_MODEL_HIST_BINS];
  longint zone_long[MSA_MODEL_ZONES];
  longint zone_short[MSA_MODEL_ZONES];
  msa_model_stats3(f.cfg, f.linear, f.triple, f.long_px, f.short_px, f.vshort_px, hist_long, hist_short, hist,
                   zone_long, zone_short);
endfunction

task automatic err_check_vshort_bank(string step, logic [31:0] valid_word, err_triple_hist_t expected);
  int mismatches = 0;
  longint total = 0;
  u_apb.read_expect(MSA_REG_STATS_BASE + 13'h0A00, valid_word);
  for (int bin = 0; bin < MSA_MODEL_HIST_BINS; bin++) begin
    logic [31:0] data;
    read_vshort_bin(bin, data);
    if (data !== 32'(expected[bin])) begin
      mismatches++;
      if (mismatches <= 8) tb_error($sformatf("%s: very-short bin %0d reads %0d, expected %0d", step, bin, data,
                                              expected[bin]));
    end
  end
  checks++;
  foreach (expected[bin]) total += expected[bin];
  $display("%s: 256 very-short bins read, %0d differ, %0d pixels expected", step, mismatches, total);
endtask

task automatic test_triple_vs_hist();
  msa_cfg_t triple = err_triple_cfg(64, 40, 6, 3);
  msa_cfg_t dual = base_cfg(64, 40, 6);
  msa_frame frames[$];
  err_triple_hist_t first_hist;
  err_triple_hist_t second_hist;
  err_triple_hist_t zero_hist;
  longint expected_beats = 0;
  sink_ready_permille = 950;
  triple.stats_en = 1;
  dual.stats_en = 1;
  frames.push_back(make_frame("hist_triple0", triple, SCENE_NATURAL));
  frames.push_back(make_frame("hist_dual", dual, SCENE_NATURAL));
  frames.push_back(make_frame("hist_triple1", triple, SCENE_NATURAL));
  frames.push_back(make_frame("hist_fell_to_dual", triple, SCENE_NATURAL));
  frames.push_back(make_frame("hist_last", dual, SCENE_NATURAL));
  err_rebuild_lines(frames[3], 0);
  frames[3].triple = 0;
  err_vshort_histogram(frames[0], first_hist);
  err_vshort_histogram(frames[2], second_hist);
  foreach (zero_hist[b]) zero_hist[b] = 0;
  foreach (frames[i]) begin
    frames[i].predict(FRONT);
    power_sizes.push_back(frames[i].width * frames[i].height);
  end
  clear_counters();
  write_cfg(frames[0].pending);
  foreach (frames[i]) begin
    longint unsigned sofs = in_sof_count;
    fork
      u_sensor.send_frame(frames[i]);
      begin
        while (in_sof_count == sofs) @(posedge aclk);
        repeat (4) @(posedge aclk);
        if (i + 1 < frames.size()) write_cfg(frames[i+1].pending);
        if (i == 1) err_check_vshort_bank("triple bank read in the dual frame", 32'h3, first_hist);
        if (i == 2) err_check_vshort_bank("dual bank read in the triple frame", 32'h1, zero_hist);
        if (i == 3) err_check_vshort_bank("triple bank read in the frame that fell back", 32'h3, second_hist);
        if (i == 4) err_check_vshort_bank("bank of the frame that fell back", 32'h1, zero_hist);
      end
    join
    // the next frame starts in blanking, once this one has left
    expected_beats += frames[i].width * frames[i].height;
    drain(expected_beats, 3000);
  end
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_FRAME, 5, 5);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  power_report("after the histogram frames");
  tb_check(power_name.size() != 0, "no power monitor is bound");
  foreach (power_name[k]) begin
    if (power_kind[k] == POWER_CLK_GATE) continue;
    tb_check(power_blank[k] == 0, $sformatf("%s accessed %0d times in blanking", power_name[k], power_blank[k]));
    tb_check(power_blank_awake[k] == 0, $sformatf("%s awake for %0d clocks in blanking", power_name[k],
                                                  power_blank_awake[k]));
  end
endtask

// a lost kept line among discarded lines of another exposure

task automatic err_gap_kept(msa_cfg_t cfg, bit send_vshort, int lost_exposure, int lost_row, logic [2:0] keep,
                        string name);
  msa_frame probe = make_frame("probe", cfg, SCENE_FLAT);
  msa_frame frames[$];
  msa_frame bad;
  int limit;
  err_rebuild_lines(probe, send_vshort);
  limit = err_gap_limit(probe, keep);
  cfg.line_gap_max = 20'(limit);
  frames.push_back(make_frame({name, "_clean"}, cfg, SCENE_ROW_UNIQUE));
  bad = make_frame(name, cfg, SCENE_ROW_UNIQUE);
  frames.push_back(bad);
  frames.push_back(make_frame({name, "_next"}, cfg, SCENE_NATURAL));
  foreach (frames[i]) err_rebuild_lines(frames[i], send_vshort);
  bad.drop_line(lost_exposure, lost_row);
  err_check_gap_opened(bad, keep, limit);
  err_check_model_order(bad, keep == ERR_KEEP_LONG ? MSA_MODEL_LINEAR : MSA_MODEL_DUAL, 0);
  bad.expect_kind = EXPECT_BAD;
  err_triple_run(frames);
  expect_counter(MSA_CNT_GAP, 1, 1);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_counter(MSA_CNT_FRAME, 2, 2);
  expect_counter(MSA_CNT_SOF_ERR, 1, 1);
  expect_events(event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_SOF_ERR),
                event_bit(MSA_EV_ORDER_ERR) | ERR_FALLBACK_EVENTS);
endtask

// a dual frame fed three exposures loses a short line of its short-only tail
task automatic test_triple_gap_kept_dual();
  msa_cfg_t cfg = base_cfg(64, 32, 8);
  sink_ready_permille = 950;
  cfg.stagger_vs = 4'd5;
  err_gap_kept(cfg, 1, 1, 32 - 3, ERR_KEEP_DUAL, "kept_dual");
endtask

// a forced linear frame fed two exposures loses a long line of its interleaved middle
task automatic test_triple_gap_kept_linear();
  msa_cfg_t cfg = base_cfg(64, 32, 8);
  sink_ready_permille = 950;
  cfg.linear_force = 1;
  cfg.triple = 1;
  err_gap_kept(cfg, 0, 0, 17, ERR_KEEP_LONG, "kept_linear");
endtask

// ECC errors

// an uncorrectable word of very-short row 0, pixels 0 to 7, lies among the taps of these pixels
function automatic void err_mark_first_word(msa_frame f);
  for (int row = 0; row <= 2; row += 2)
    for (int col = 0; col < 10; col++) f.error_mask[row*f.width+col] = 1;
endfunction

task automatic err_expect_ecc(string name, int stg_sec, int stg_ded, int lbuf_sec, int lbuf_ded);
  msa_counter_e counters[4] = '{MSA_CNT_STG_SEC, MSA_CNT_STG_DED, MSA_CNT_LBUF_SEC, MSA_CNT_LBUF_DED};
  int expected[4];
  logic [31:0] set_mask = 0;
  logic [31:0] clear_mask = 0;
  expected = '{stg_sec, stg_ded, lbuf_sec, lbuf_ded};
  foreach (counters[k]) begin
    int unsigned count;
    read_counter(counters[k], count);
    $display("%s: counter %s = %0d", name, counters[k].name(), count);
    tb_check(count == expected[k], $sformatf("%s: counter %s is %0d, expected %0d", name, counters[k].name(), count,
                                             expected[k]));
  end
  if (stg_sec + lbuf_sec != 0) set_mask |= event_bit(MSA_EV_ECC_SEC);
  else clear_mask |= event_bit(MSA_EV_ECC_SEC);
  if (stg_ded + lbuf_ded != 0) set_mask |= event_bit(MSA_EV_ECC_DED);
  else clear_mask |= event_bit(MSA_EV_ECC_DED);
  expect_events(set_mask | event_bit(MSA_EV_FRAME_DONE), clear_mask | event_bit(MSA_EV_FRAME_BAD));
  u_apb.read_expect(MSA_REG_ECC_INJECT, 32'h0);
endtask

// Line buffer errors, armed before the frame. Each very-short line buffer word is read by two
// head rows, so it is counted twice. With both bits armed the double error takes word 0 and the
// single error word 1.
task automatic test_triple_ecc_lbuf();
  logic [31:0] bits[3] = '{32'h10, 32'h20, 32'h30};
  sink_ready_permille = 950;
  for (int n = 0; n < 3; n++) begin
    msa_frame frames[$];
    msa_frame f = make_frame($sformatf("lbuf_vs_ecc%0d", n), err_triple_cfg(64, 16, 3, 2), SCENE_NATURAL);
    write_cfg(f.pending);
    clear_counters();
    err_clear_events();
    u_apb.write(MSA_REG_ECC_INJECT, bits[n]);
    f.predict(FRONT);
    if (n != 0) err_mark_first_word(f);
    frames.push_back(f);
    send_frames(frames, 0);
    drain(f.width * f.height, 2000);
    void'(check_output(frames, FRONT));
    case (n)
      0: err_expect_ecc(f.name, 0, 0, 2, 0);
      1: err_expect_ecc(f.name, 0, 0, 0, 2);
      default: err_expect_ecc(f.name, 0, 0, 2, 2);
    endcase
  end
endtask

// Stagger buffer errors on the first word of very-short row 0. The bit is armed in a widened gap
// before that line, once the long line before it has been written.
task automatic test_triple_ecc_stagger();
  sink_ready_permille = 950;
  for (int n = 0; n < 2; n++) begin
    msa_frame frames[$];
    msa_frame f = make_frame($sformatf("stg_vs_ecc%0d", n), err_triple_cfg(64, 16, 3, 2), SCENE_NATURAL);
    int first_vshort = f.find_line(2, 0);
    int unsigned base;
    bit armed_in_gap;
    f.lines[first_vshort].gap += 300;
    write_cfg(f.pending);
    clear_counters();
    err_clear_events();
    f.predict(FRONT);
    if (n == 1) err_mark_first_word(f);
    frames.push_back(f);
    base = u_sensor.lines_sent;
    fork
      u_sensor.send_frame_then_blank(f);
      begin
        while (u_sensor.lines_sent < base + first_vshort) @(posedge aclk);
        repeat (f.lines[first_vshort-1].beats + 40) @(posedge aclk);
        u_apb.write(MSA_REG_ECC_INJECT, n == 0 ? 32'h1 : 32'h2);
        armed_in_gap = (u_sensor.lines_sent == base + first_vshort) && !s_tvalid;
        tb_check(armed_in_gap, $sformatf("%s: the error was not armed in the gap before very-short row 0", f.name));
      end
    join
    drain(f.width * f.height, 2000);
    void'(check_output(frames, FRONT));
    if (n == 0) err_expect_ecc(f.name, 1, 0, 0, 0);
    else err_expect_ecc(f.name, 0, 1, 0, 0);
  end
endtask

// resets in the middle of a triple frame

// An APB access set up in the clock of the release has its first access clock in the first clock
// after it, and the beat driven with it is taken at the end of that clock.
task automatic err_release_access(logic [12:0] addr, output logic [31:0] data, output bit slverr);
  @(posedge aclk);
  u_apb.transfer(0, addr, 0, 0, data, slverr, 1);
  tb_check(u_apb.last_wait_states == 1, $sformatf("read of %03h after the release took %0d wait states", addr,
                                                  u_apb.last_wait_states));
endtask

// The next frame starts in the first clock after the release, or some clocks later, so that the
// rest of the case still runs when that beat is lost.
task automatic test_triple_reset_core(bit first_clock_beat);
  msa_cfg_t cfg = err_triple_cfg(64, 28, 6, 3);
  msa_frame cut = make_frame("cut_by_core_reset", cfg, SCENE_NATURAL);
  msa_frame after = make_frame("after_core_reset", cfg, SCENE_NATURAL);
  msa_frame recovered = make_frame("recovered", cfg, SCENE_NATURAL);
  msa_frame frames[$];
  int keep_lines = cut.lines.size() / 2;
  int unsigned base;
  longint unsigned lost_before;
  sink_ready_permille = 950;
  while (cut.lines.size() > keep_lines) void'(cut.lines.pop_back());
  cut.vblank = 0;
  cut.expect_kind = EXPECT_CUT;
  after.lines[0].gap = first_clock_beat ? 0 : 20;
  frames = '{cut, after, recovered};
  foreach (frames[i]) frames[i].predict(FRONT);
  clear_counters();
  write_cfg(cfg);
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame(cut);
    begin
      while (u_sensor.lines_sent < base + keep_lines - 2) @(posedge aclk);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      u_apb.expect_error(0, MSA_REG_STATUS);
      u_apb.read_expect(MSA_REG_STAGGER_VS, 32'd3);
    end
  join
  repeat (4) @(posedge aclk);
  tb_check(s_tready === 1'b0, "TREADY high while aresetn is asserted");
  lost_before = in_lost;

  // the pin rises at this edge and the synchronized reset two edges later
  aresetn <= 1'b1;
  fork
    begin
      @(posedge aclk);
      u_sensor.send_frame_then_blank(after);
    end
    begin
      logic [31:0] data;
      bit slverr;
      err_release_access(MSA_REG_STATUS, data, slverr);
      tb_check(!slverr, "STATUS read in the first clock after aresetn was released ended with PSLVERR");
    end
  join
  tb_check(in_lost == lost_before, $sformatf("%0d beats of the frame after the core reset were lost",
                                             in_lost - lost_before));
  err_drain(after.width * after.height, 3000);
  write_cfg(cfg);
  u_sensor.send_frame_then_blank(recovered);
  err_drain(recovered.width * recovered.height, 3000);
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_FRAME, 2, 2);
endtask

task automatic test_triple_reset_apb();
  msa_cfg_t cfg = err_triple_cfg(64, 28, 6, 3);
  msa_frame running = make_frame("running_on_presetn", cfg, SCENE_NATURAL);
  msa_frame after = make_frame("after_apb_reset", err_triple_cfg(64, 24, 4, 5), SCENE_NATURAL);
  msa_frame frames[$];
  int unsigned base;
  sink_ready_permille = 950;
  frames = '{running, after};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cfg);
  err_clear_events();
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(running);
    begin
      logic [31:0] data;
      bit slverr;
      bit beat_after;
      int unsigned started;
      while (u_sensor.lines_sent < base + running.lines.size() / 2) @(posedge aclk);
      presetn <= 1'b0;
      repeat (8) @(posedge aclk);
      // release two beats into a line, so the line still runs when the reset ends
      started = u_sensor.lines_sent;
      while (u_sensor.lines_sent == started) @(posedge aclk);
      repeat (2) @(posedge aclk);
      presetn <= 1'b1;
      fork
        begin
          repeat (2) @(posedge aclk);
          #1 beat_after = s_tvalid;
        end
        err_release_access(MSA_REG_CTRL, data, slverr);
      join
      tb_check(beat_after, "no stream beat in the first clock after presetn was released");
      tb_check(!slverr && data === 32'h0,
               $sformatf("CTRL read in the first clock after presetn was released: %08h, PSLVERR %0d", data, slverr));
    end
  join
  drain(running.width * running.height, 3000);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));

  // reset values of the release 1.1 registers
  u_apb.read_expect(MSA_REG_STAGGER_VS, 32'd8);
  u_apb.read_expect(MSA_REG_RATIO_VS, 32'h8000);
  u_apb.read_expect(MSA_REG_LEAN_LEVEL2, 32'h80_0000);
  u_apb.read_expect(MSA_REG_LFM, 32'd16);
  u_apb.read_expect(MSA_REG_ECC_INJECT, 32'h0);
  for (int ch = 0; ch < 4; ch++) begin
    u_apb.read_expect(MSA_REG_MOT2_A0 + 13'(4 * ch), 32'h0);
    u_apb.read_expect(MSA_REG_MOT2_B0 + 13'(4 * ch), 32'h0);
  end
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | ERR_FALLBACK_EVENTS | event_bit(MSA_EV_FRAME_BAD));
  u_apb.read_expect(MSA_REG_CNT0 + 13'(4 * MSA_CNT_FRAME), 32'd1);

  write_cfg(after.pending);
  u_sensor.send_frame_then_blank(after);
  drain(after.width * after.height, 3000);
  void'(check_output(frames, FRONT));
endtask

task automatic run_triple_err_test(string name);
  case (name)
    "triple_drop_head": fork test_triple_drop_head(); join
    "triple_drop_mid": fork test_triple_drop_mid(); join
    "triple_drop_tail": fork test_triple_drop_tail(); join
    "triple_drop_vs_tail": fork test_triple_drop_vs_tail(); join
    "triple_id3": fork test_triple_id3(); join
    "triple_vs_in_dual": fork test_triple_vs_in_dual(); join
    "triple_mode_seq": fork test_triple_mode_seq(); join
    "triple_fallback": fork test_triple_err_fallback(); join
    "triple_fallback_late": fork test_triple_fallback_late(); join
    "triple_stagger_vs": fork test_triple_stagger_vs(); join
    "triple_clamp": fork test_triple_clamp(); join
    "triple_clamp_dual": fork test_triple_clamp_dual(); join
    "triple_vs_hist": fork test_triple_vs_hist(); join
    "triple_gap_kept_dual": fork test_triple_gap_kept_dual(); join
    "triple_gap_kept_linear": fork test_triple_gap_kept_linear(); join
    "triple_ecc_lbuf": fork test_triple_ecc_lbuf(); join
    "triple_ecc_stagger": fork test_triple_ecc_stagger(); join
    "triple_reset_core": fork test_triple_reset_core(0); join
    "triple_reset_core_beat": fork test_triple_reset_core(1); join
    "triple_reset_apb": fork test_triple_reset_apb(); join
    default: run_triple_err2_test(name);
  endcase
endtask

function automatic bit is_triple_err_test(string name);
  case (name)
    "triple_drop_head", "triple_drop_mid", "triple_drop_tail", "triple_drop_vs_tail", "triple_id3",
    "triple_vs_in_dual", "triple_mode_seq", "triple_fallback", "triple_fallback_late", "triple_stagger_vs",
    "triple_clamp", "triple_clamp_dual", "triple_vs_hist", "triple_gap_kept_dual", "triple_gap_kept_linear",
    "triple_ecc_lbuf", "triple_ecc_stagger", "triple_reset_core", "triple_reset_core_beat", "triple_reset_apb":
      return 1;
    default: return is_triple_err2_test(name);
  endcase
endfunction
