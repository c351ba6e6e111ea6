// three-exposure tests

function automatic bit is_triple_test(string name);
  return name inside {"triple_throughput", "triple_tnr_throughput", "triple_accuracy", "triple_power",
                      "triple_pairing", "triple_clip", "triple_static", "triple_ramp", "triple_lfm_led",
                      "triple_lfm_neighbours", "triple_lfm_duty", "triple_cover"};
endfunction

// merge terms of one pixel

typedef struct {
  int long_px;
  int short_px;
  int vshort_px;
  longint short_norm;
  longint vshort_norm;
  longint mean_long;
  longint mean_short_norm;
  longint mean_vshort_norm;
  int clip;
  int confidence;
  bit flicker;
  int weight;
  bit floor;
  bit floor_raised;
  longint stage1;
  int clip2;
  int confidence2;
  bit flicker2;
  int weight2;
  bit floor2;
  bit floor2_raised;
  longint value;
  int combined;
} triple_terms_t;

function automatic int triple_clip_weight(msa_cfg_t cfg, int peak);
  longint ramp;
  if (peak >= int'(cfg.clip_hi)) return 256;
  if (peak <= int'(cfg.clip_lo)) return 0;
  ramp = (longint'(peak - int'(cfg.clip_lo)) * longint'(cfg.clip_gain)) >> cfg.clip_shift;
  return ramp > 256 ? 256 : int'(ramp);
endfunction

function automatic int triple_confidence(msa_cfg_t cfg, longint diff, longint variance);
  int z;
  longint t;
  if (diff == 0 || !cfg.motion_en) return 0;
  z = 2 * int'(msa_log2q4(48'(diff))) - int'(msa_log2q4(48'(variance)));
  t = (longint'(z) - longint'(cfg.mot_gain.offset)) * longint'(cfg.mot_gain.gain);
  t = t >>> cfg.mot_gain.shift;
  return t < 0 ? 0 : (t > 63 ? 63 : int'(t));
endfunction

function automatic int triple_lean(int clip, int confidence, bit up);
  if (clip == 256) return 256;
  if (up) return clip + (((256 - clip) * confidence) >> 6);
  return clip - ((clip * confidence) >> 6);
endfunction

function automatic int triple_tap(msa_frame f, int exposure, int row, int col);
  int r = mirror(row, f.height);
  int c = mirror(col, f.width);
  int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
  msa_code_t code = (exposure == 2) ? f.vshort_px[r*f.width+c] : (exposure == 1) ? f.short_px[r*f.width+c] :
                    f.long_px[r*f.width+c];
  return int'(msa_model_decode(f.cfg, code, 2'(ch)));
endfunction

// the merge of the specification, written again here so that the invariant checks and the cover
// points do not rest on the model that the output is compared with
function automatic triple_terms_t triple_terms(msa_frame f, int row, int col);
  msa_cfg_t cfg = f.cfg;
  triple_terms_t t;
  int peak = 0;
  int peak2 = 0;
  longint sum[3] = '{0, 0, 0};
  int ch = int'(msa_channel(cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
  longint variance;
  longint short_floor;
  longint vshort_floor;
  t = '{default: 0};
  for (int dr = -2; dr <= 2; dr += 2)
    for (int dc = -2; dc <= 2; dc += 2) begin
      int weight = (dr == 0 ? 2 : 1) * (dc == 0 ? 2 : 1);
      int long_tap = triple_tap(f, 0, row + dr, col + dc);
      int short_tap = triple_tap(f, 1, row + dr, col + dc);
      if (long_tap > peak) peak = long_tap;
      if (short_tap > peak2) peak2 = short_tap;
      sum[0] += weight * long_tap;
      sum[1] += weight * short_tap;
      if (f.triple) sum[2] += weight * triple_tap(f, 2, row + dr, col + dc);
    end
  t.long_px = triple_tap(f, 0, row, col);
  t.short_px = triple_tap(f, 1, row, col);
  t.clip = triple_clip_weight(cfg, peak);
  t.stage1 = t.long_px;
  t.value = t.long_px;
  if (f.linear) return t;

  // stage 1
  t.short_norm = (longint'(t.short_px) * longint'(cfg.ratio) + 64) >> 7;
  t.mean_long = (sum[0] + 8) >> 4;
  t.mean_short_norm = ((((sum[1] + 8) >> 4) * longint'(cfg.ratio)) + 64) >> 7;
  variance = ((longint'(cfg.mot_a[ch]) * t.mean_long) >> 8) + longint'(cfg.mot_b[ch]);
  t.confidence = triple_confidence(cfg, t.mean_short_norm > t.mean_long ? t.mean_short_norm - t.mean_long :
                                   t.mean_long - t.mean_short_norm, variance);
  t.flicker = cfg.lfm && t.mean_short_norm < t.mean_long && t.confidence >= (cfg.lfm_min == 0 ? 1 : int'(cfg.lfm_min));
  t.weight = triple_lean(t.clip, t.confidence, t.mean_long >= longint'(cfg.lean_level) && !t.flicker);
  t.floor = t.flicker && t.long_px >= int'(cfg.clip_hi);
  t.floor_raised = t.floor && t.short_norm < longint'(cfg.clip_hi);
  short_floor = t.floor_raised ? longint'(cfg.clip_hi) : t.short_norm;
  t.stage1 = (longint'(256 - t.weight) * t.long_px + longint'(t.weight) * short_floor + 128) >> 8;
  t.value = t.stage1;
  t.combined = t.weight;
  if (!f.triple) return t;

  // stage 2
  t.vshort_px = triple_tap(f, 2, row, col);
  t.vshort_norm = (longint'(t.vshort_px) * longint'(cfg.ratio_vs) + 64) >> 7;
  t.mean_vshort_norm = ((((sum[2] + 8) >> 4) * longint'(cfg.ratio_vs)) + 64) >> 7;
  t.clip2 = triple_clip_weight(cfg, peak2);
  variance = ((longint'(cfg.mot2_a[ch]) * t.mean_short_norm) >> 8) + longint'(cfg.mot2_b[ch]);
  t.confidence2 = triple_confidence(cfg, t.mean_vshort_norm > t.mean_short_norm ?
                                    t.mean_vshort_norm - t.mean_short_norm : t.mean_short_norm - t.mean_vshort_norm,
                                    variance);
  t.flicker2 = cfg.lfm && t.mean_vshort_norm < t.mean_short_norm &&
               t.confidence2 >= (cfg.lfm_min == 0 ? 1 : int'(cfg.lfm_min));
  t.weight2 = (t.weight == 0) ? 0 : triple_lean(t.clip2, t.confidence2,
                                                t.mean_short_norm >= longint'(cfg.lean_level2) && !t.flicker2);
  t.floor2 = t.flicker2 && t.short_px >= int'(cfg.clip_hi);
  vshort_floor = t.vshort_norm;
  if (t.floor2) begin
    longint level = (longint'(cfg.clip_hi) * longint'(cfg.ratio) + 64) >> 7;
    t.floor2_raised = level > vshort_floor;
    if (t.floor2_raised) vshort_floor = level;
  end
  t.value = (longint'(256 - t.weight2) * t.stage1 + longint'(t.weight2) * vshort_floor + 128) >> 8;
  t.combined = 256 - (((256 - t.weight) * (256 - t.weight2)) >> 8);
  return t;
endfunction

function automatic longint beat_value(logic [31:0] beat);
  return longint'(beat[23:0]);
endfunction

// the beat carries this value: the front compares values, the companion their codes
function automatic bit beat_is(msa_frame f, logic [31:0] beat, longint value);
  if (FRONT) return beat[23:0] == 24'(value);
  return beat[11:0] == msa_model_encode12(f.cfg, msa_out_t'(value));
endfunction

// the beat carries at least this value; the output code is monotone in the value
function automatic bit beat_at_least(msa_frame f, logic [31:0] beat, longint value);
  if (value <= 0) return 1;
  if (FRONT) return beat_value(beat) >= value;
  return beat[11:0] >= msa_model_encode12(f.cfg, msa_out_t'(value));
endfunction

// configurations

// second noise model for the real ratios, scaled from the first as the scenes scale it
function automatic msa_cfg_t triple_cfg(int width, int height, int stagger, int stagger_vs, logic [15:0] ratio,
                                        logic [15:0] ratio_vs);
  msa_cfg_t cfg = base_cfg(width, height, stagger);
  real long_short = real'(ratio) / 128.0;
  real long_vshort = real'(ratio_vs) / 128.0;
  cfg.triple = 1;
  cfg.stagger_vs = 4'(stagger_vs);
  cfg.ratio = ratio;
  cfg.ratio_vs = ratio_vs;
  for (int ch = 0; ch < 4; ch++) begin
    cfg.mot2_a[ch] = 24'(int'(real'(cfg.mot_a[ch]) * (long_short + long_vshort) / (1.0 + long_short)));
    cfg.mot2_b[ch] = 32'(longint'(real'(cfg.mot_b[ch]) * (long_short * long_short + long_vshort * long_vshort) /
                                  (1.0 + long_short * long_short)));
  end
  return cfg;
endfunction

// release 1.1 registers on top of apply_reg, which knows the release 1.0 map
function automatic void triple_apply_reg(ref msa_cfg_t cfg, int unsigned addr, logic [31:0] data);
  if (addr >= 32'h0D0 && addr < 32'h0E0) cfg.mot2_a[(addr-32'h0D0)/4] = data[23:0];
  else if (addr >= 32'h0E0 && addr < 32'h0F0) cfg.mot2_b[(addr-32'h0E0)/4] = data;
  else begin
    case (addr)
      32'h004: begin
        apply_reg(cfg, addr, data);
        {cfg.lfm, cfg.triple} = data[6:5];
      end
      32'h0C0: cfg.stagger_vs = data[3:0];
      32'h0C4: cfg.ratio_vs = data[15:0];
      32'h0C8: cfg.lean_level2 = data[23:0];
      32'h0CC: cfg.lfm_min = data[5:0];
      default: apply_reg(cfg, addr, data);
    endcase
  end
endfunction

// scene files

function automatic string triple_scene_dir();
  string dir;
  int fd;
  if ($value$plusargs("triple_scene_dir=%s", dir)) return dir;
  dir = "build/scenes/triple";
  fd = $fopen({dir, "/scenes.txt"}, "r");
  if (fd != 0) begin
    $fclose(fd);
    return dir;
  end
  return "../../scenes/triple";
endfunction

typedef struct {
  string name;
  string kind;
} triple_scene_t;

function automatic void triple_scene_list(string dir, string prefix, ref triple_scene_t scenes[$]);
  int fd = $fopen({dir, "/scenes.txt"}, "r");
  scenes.delete();
  if (fd == 0) begin
    tb_error($sformatf("cannot open the scene list %s/scenes.txt", dir));
    return;
  end
  while (!$feof(fd)) begin
    triple_scene_t scene;
    real ratio;
    real ratio_vs;
    int width;
    int height;
    if ($fscanf(fd, "%s %s %f %f %d %d", scene.name, scene.kind, ratio, ratio_vs, width, height) == 6 &&
        (prefix == "" || (scene.name.len() >= prefix.len() && scene.name.substr(0, prefix.len() - 1) == prefix)))
      scenes.push_back(scene);
  end
  $fclose(fd);
endfunction

// a frame from the scene files; lfm -1 keeps the file's CTRL.LFM
function automatic msa_frame triple_scene_frame(string dir, string name, int lfm = -1);
  msa_cfg_t cfg = msa_model_default_cfg();
  msa_frame f;
  int width;
  int height;
  int unsigned addr;
  logic [31:0] data;
  int fd = $fopen({dir, "/", name, ".cfg"}, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open the register file of scene %s", name));
    return null;
  end
  while ($fscanf(fd, "%h %h", addr, data) == 2) begin
    if (addr == MSA_REG_CTRL) begin
      data[2] = 1'b0;
      if (lfm >= 0) data[6] = lfm[0];
    end
    triple_apply_reg(cfg, addr, data);
  end
  $fclose(fd);
  f = new(name, cfg);
  if (!read_codes({dir, "/", name, ".long.hex"}, width, height, f.long_px) ||
      !read_codes({dir, "/", name, ".short.hex"}, width, height, f.short_px) ||
      !read_codes({dir, "/", name, ".vshort.hex"}, width, height, f.vshort_px))
    return null;
  if (width != f.width || height != f.height) begin
    tb_error($sformatf("%s: code files are %0dx%0d, registers %0dx%0d", name, width, height, f.width, f.height));
    return null;
  end
  build_lines(f, slot_for(f.width), 4, 0);
  f.vblank = 2 * slot_for(f.width);
  return f;
endfunction

function automatic bit read_words(string path, int count, ref int values[]);
  int width;
  int height;
  int fd = $fopen(path, "r");
  if (fd == 0 || $fscanf(fd, "%d %d", width, height) != 2 || width * height != count) begin
    tb_error($sformatf("cannot read %s", path));
    if (fd != 0) $fclose(fd);
    return 0;
  end
  values = new[count];
  foreach (values[i])
    if ($fscanf(fd, "%h", values[i]) != 1) begin
      tb_error($sformatf("%s ends early", path));
      $fclose(fd);
      return 0;
    end
  $fclose(fd);
  return 1;
endfunction

// cover terms at the output port

// The stage-2 terms are at no port of the contract, so the terms of the pixel in each accepted
// beat are driven here for the cover points, and only when the beat carries the value of
// triple_terms; the frame is compared with the model as well.
msa_frame cover_frames[$];
msa_frame cover_current;
int cover_index;
triple_terms_t cover_terms;
logic cover_terms_valid = 1'b0;
logic cover_triple = 1'b0;

always @(posedge aclk) begin
  cover_terms_valid <= 1'b0;
  if (m_tvalid && m_tready && aresetn) begin
    if (m_tuser) begin
      cover_current = (cover_frames.size() != 0) ? cover_frames.pop_front() : null;
      cover_index = 0;
    end
    if (cover_current != null && cover_index < cover_current.width * cover_current.height) begin
      automatic triple_terms_t t = triple_terms(cover_current, cover_index / cover_current.width,
                                      cover_index % cover_current.width);
      if (beat_is(cover_current, 32'(m_tdata), t.value)) begin
        cover_terms <= t;
        cover_triple <= cover_current.triple;
        cover_terms_valid <= 1'b1;
      end
      cover_index++;
    end
  end
end

// targets

// 3840 wide at STAGGER 24 and STAGGER_VS 8: one pixel per ready clock inside every row, no input loss
task automatic test_triple_throughput();
  msa_frame frames[$];
  msa_frame f;
  msa_cfg_t cfg = triple_cfg(3840, 40, 24, 8, 16'h0800, 16'h4000);
  real rate;
  sink_ready_permille = 950;
  cfg.lfm = 1;
  f = make_frame("triple_throughput", cfg, SCENE_NATURAL);
  build_lines(f, 4259, 4, 0);
  frames.push_back(f);
  clear_counters();
  clear_events();
  throughput_enable = 1;
  run_and_check(frames);
  throughput_enable = 0;
  rate = throughput_ready_cycles == 0 ? 0.0 : real'(throughput_beats) / real'(throughput_ready_cycles);
  $display("triple throughput: %0d rows, %0d beats in %0d ready clocks within rows, %0.4f pixel per ready clock",
           throughput_rows, throughput_beats, throughput_ready_cycles, rate);
  $display("triple throughput: %0d ready clocks without a beat inside rows, worst row %0d; input beats %0d, lost %0d",
           throughput_bubbles, throughput_worst_row_bubbles, in_beats, in_lost);
  tb_check(f.triple && f.cfg.stagger == 24 && f.cfg.stagger_vs == 8, "the frame is not a triple frame at 24 and 8");
  tb_check(throughput_rows == 40, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, "output missed ready clocks inside active rows");
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR));
endtask

localparam int unsigned TRIPLE_TNR_SCENE_SEED = 17;

// the same with the temporal filter on, read and write latency 50 to 1,000 clocks
task automatic test_triple_tnr_throughput();
  msa_tnr_frame frames[$];
  msa_cfg_t cfg = tnr_cfg(3840, 36, 24);
  if (!FRONT) begin
    tb_error("the temporal filter is in the front variant only");
    return;
  end
  cfg.triple = 1;
  cfg.stagger_vs = 4'd8;
  cfg.ratio_vs = 16'h4000;
  cfg.mot2_a = triple_cfg(8, 36, 24, 8, cfg.ratio, cfg.ratio_vs).mot2_a;
  cfg.mot2_b = triple_cfg(8, 36, 24, 8, cfg.ratio, cfg.ratio_vs).mot2_b;
  tnr_begin(950);
  u_mem.set_latency(50, 1000, 50, 1000);
  // one scene with fresh noise in each frame, from generators of the test's own, so that the filter
  // changes pixels of the second frame in every build
  for (int i = 0; i < 2; i++) begin
    msa_tnr_frame f = tnr_frame($sformatf("triple_tput%0d", i), cfg, "natural", i, 4259,
                                i == 0 ? FILTER_NONE : FILTER_ALL, -1);
    msa_draw shape = new(TRIPLE_TNR_SCENE_SEED);
    msa_draw noise = new(TRIPLE_TNR_SCENE_SEED + 1 + i);
    fill_natural(f, 1, 1, 0, shape, noise);
    f.vblank = 8 * 4259;
    frames.push_back(f);
  end
  throughput_enable = 1;
  tnr_send_sequence(frames);
  drain(tnr_good_beats(frames), 64);
  throughput_enable = 0;
  tnr_settle();
  tnr_check_sequence(frames);
  $display("triple throughput with the filter: %0d rows, %0d ready clocks without a pixel inside rows, %0d input beats lost",
           throughput_rows, throughput_bubbles, in_lost);
  tb_check(throughput_rows == 2 * 36, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, $sformatf("%0d ready clocks without a pixel inside rows", throughput_bubbles));
  foreach (frames[i]) tb_check(frames[i].out_count == 3840 * 36, $sformatf("%s incomplete", frames[i].name));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR));
  tnr_end();
endtask

// merge accuracy of the noise-free static triple scenes against the double model
task automatic test_triple_accuracy();
  string dir = triple_scene_dir();
  triple_scene_t scenes[$];
  longint total = 0;
  longint outside = 0;
  if (!FRONT) begin
    tb_error("the accuracy target is measured on the 24-bit front output only");
    return;
  end
  triple_scene_list(dir, "t", scenes);
  tb_check(scenes.size() != 0, "no triple scene listed");
  sink_ready_permille = 950;
  foreach (scenes[n]) begin
    msa_frame frames[$];
    msa_frame f = triple_scene_frame(dir, scenes[n].name);
    int expected[];
    int first_beat;
    int printed = 0;
    longint scene_outside = 0;
    if (f == null) continue;
    if (!read_words({dir, "/", scenes[n].name, ".expect.hex"}, f.width * f.height, expected)) continue;
    tb_check(f.triple, $sformatf("%s is not committed as a triple frame", f.name));
    frames.push_back(f);
    first_beat = out_beats.size();
    run_and_check(frames);
    if (f.out_start < 0 && out_beats.size() - first_beat == f.width * f.height) f.out_start = first_beat;
    if (f.out_start < 0 || scenes[n].kind != "static") continue;
    for (int i = 0; i < f.width * f.height; i++) begin
      real seen = real'(out_beats[f.out_start+i].data[23:0]);
      real exact = real'(expected[i]) / 256.0;
      real limit = exact / 4096.0 > 1.0 ? exact / 4096.0 : 1.0;
      total++;
      if (seen - exact > limit || exact - seen > limit) begin
        outside++;
        scene_outside++;
        if (printed < 20)
          $display("%s (%0d, %0d): merge %0.0f, double model %0.3f", f.name, i / f.width, i % f.width, seen, exact);
        printed++;
      end
    end
    $display("%s: %0d of %0d pixels outside 1 LSB or 2^-12", f.name, scene_outside, f.width * f.height);
  end
  $display("triple accuracy: %0d of %0d pixels within the bound (%0.4f%%), target 99.9%%", total - outside, total,
           total == 0 ? 0.0 : 100.0 * real'(total - outside) / real'(total));
  tb_check(total != 0 && real'(outside) <= 0.001 * real'(total), "triple merge accuracy below the target");
endtask

// power

// the very-short plane, its decoders, stage 2 and the very-short histogram stop outside triple frames
function automatic bit triple_only_unit(string name);
  return contains(name, "stage2") || contains(name, "vshort") || contains(name, "plane[2]");
endfunction

// both motion detectors: the stage-1 gate and the stage-2 detector's own gate (u_stage2_motion_gate)
function automatic bit motion_unit(string name);
  return contains(name, "motion") || contains(name, "u_stage2_motion_gate");
endfunction

task automatic check_triple_window(msa_frame f, ref int triple_seen);
  int stopped = 0;
  int used = 0;
  foreach (power_name[i]) begin
    string name = power_name[i];
    bit must_stop = !f.triple && triple_only_unit(name);
    if (f.linear && (contains(name, "short") || contains(name, "plane[1]") || motion_unit(name))) must_stop = 1;
    if (!f.cfg.stats_en && contains(name, "stats")) must_stop = 1;
    if (!f.cfg.tnr_en && (contains(name, "tnr") || contains(name, "refdma"))) must_stop = 1;
    if (f.triple && triple_only_unit(name) && power_window[i] != 0) used++;
    if (must_stop) begin
      if (triple_only_unit(name)) stopped++;
      if (power_window[i] != 0 || triple_only_unit(name))
        $display("%s: stopped unit %s counted %0d", f.name, name, power_window[i]);
      tb_check(power_window[i] == 0, $sformatf("%s: %s counted %0d in a frame that stops it", f.name, name,
                                               power_window[i]));
    end
  end
  if (f.triple) triple_seen += used;
  tb_check(f.triple || stopped != 0, $sformatf("%s: no very-short or stage-2 instance found", f.name));
endtask

// triple, dual, linear and triple again, with very-short lines sent in the dual and linear frames
task automatic test_triple_scene_power();
  msa_frame frames[$];
  msa_cfg_t cfg = triple_cfg(64, 20, 4, 3, 16'h0800, 16'h2000);
  int triple_seen = 0;
  sink_ready_permille = 950;
  cfg.stats_en = 1;
  cfg.lfm = 1;
  frames.push_back(make_frame("power_triple", cfg, SCENE_NATURAL));
  cfg.triple = 0;
  frames.push_back(make_frame("power_dual", cfg, SCENE_NATURAL));
  cfg.lfm = 0;
  frames.push_back(make_frame("power_dual_lfm_off", cfg, SCENE_NATURAL));
  cfg.triple = 1;
  cfg.linear_force = 1;
  frames.push_back(make_frame("power_linear", cfg, SCENE_NATURAL));
  cfg.linear_force = 0;
  cfg.lfm = 1;
  frames.push_back(make_frame("power_triple_again", cfg, SCENE_NATURAL));
  foreach (frames[i]) begin
    if (!frames[i].triple) begin
      frames[i].send_vshort = 1;
      fill_natural(frames[i], 1, 1, 0);
      build_lines(frames[i], slot_for(frames[i].width), 4, 0);
    end
    frames[i].vblank = 3000;
    power_sizes.push_back(frames[i].width * frames[i].height);
  end
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(frames[0].pending);
  foreach (frames[i]) begin
    longint unsigned sofs = in_sof_count;
    fork
      u_sensor.send_frame_then_blank(frames[i]);
      begin
        while (in_sof_count == sofs) @(posedge aclk);
        power_clear_window();
        power_in_window = 1;
        if (i + 1 < frames.size()) write_cfg(frames[i+1].pending);
        @(power_frame_end);
        power_in_window = 0;
        check_triple_window(frames[i], triple_seen);
      end
    join
  end
  drain(0, 500);
  void'(check_output(frames, FRONT));
  power_report("after triple, dual, linear and triple frames");
  tb_check(triple_seen != 0, "no very-short or stage-2 instance was active in the triple frames");
  foreach (power_name[i]) begin
    if (power_kind[i] == POWER_CLK_GATE) begin
      if (!contains(power_name[i], "rx") && !contains(power_name[i], "ctrl"))
        tb_check(power_blank[i] == 0, $sformatf("%s enabled for %0d clocks in blanking", power_name[i],
                                                power_blank[i]));
    end else begin
      tb_check(power_blank[i] == 0, $sformatf("%s accessed %0d times in blanking", power_name[i], power_blank[i]));
      tb_check(power_blank_awake[i] == 0, $sformatf("%s awake for %0d clocks in blanking", power_name[i],
                                                    power_blank_awake[i]));
    end
  end
endtask

// invariants

// every output row comes from long, short and very-short row r exactly once; a clip ramp over the
// whole code range gives every exposure a weight in every pixel
task automatic test_triple_pairing();
  msa_frame frames[$];
  int staggers[4] = '{1, 24, 13, 4};
  int staggers_vs[4] = '{1, 8, 3, 8};
  sink_ready_permille = 950;
  foreach (staggers[s]) begin
    msa_cfg_t cfg = triple_cfg(48, 40, staggers[s], staggers_vs[s], 16'h0100, 16'h0200);
    msa_frame f;
    int both = 0;
    cfg.clip_lo = 16'd0;
    cfg.clip_hi = 16'hFFFF;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd8;
    cfg.motion_en = 0;
    f = make_frame($sformatf("triple_pairing_%0d_%0d", staggers[s], staggers_vs[s]), cfg, SCENE_ROW_UNIQUE);
    f.predict(FRONT);
    for (int row = 0; row + 1 < f.height; row++) begin
      bit same = 1;
      for (int col = 0; col < f.width; col++)
        if (f.beats[row*f.width+col] !== f.beats[(row+1)*f.width+col]) same = 0;
      tb_check(!same, $sformatf("%s: model rows %0d and %0d are equal, the scene is not row-unique", f.name, row,
                                row + 1));
    end
    // a very-short row taken from elsewhere changes the output only where both stages weigh in
    for (int i = 0; i < f.width * f.height; i++) begin
      triple_terms_t t = triple_terms(f, i / f.width, i % f.width);
      if (t.weight > 0 && t.weight < 256 && t.weight2 > 0 && t.weight2 < 256) both++;
    end
    tb_check(both > f.width * f.height / 2, $sformatf("%s: only %0d pixels weigh all three exposures", f.name, both));
    frames.push_back(f);
  end
  run_and_check(frames);
  foreach (frames[i])
    tb_check(frames[i].out_count == frames[i].width * frames[i].height,
             $sformatf("%s: %0d rows seen", frames[i].name, frames[i].out_count / frames[i].width));
endtask

// clipped blocks in the long alone and in the short as well, each touching a border
function automatic void triple_clip_scene(msa_frame f);
  fill_natural(f, 1, 1, 0);
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      int i = row * f.width + col;
      bit long_block = (row < 3 && col < 6) || (col >= f.width - 3 && row >= 5 && row < 9) ||
                       (row >= f.height - 2 && col >= 20 && col < 26);
      bit short_block = (row < 2 && col >= 30 && col < 38) || (col < 3 && row >= 8 && row < 13) ||
                        (row >= f.height - 3 && col >= f.width - 8) || (col >= 44 && col < 50 && row >= 6 && row < 10);
      if (long_block || short_block) f.long_px[i] = 12'hFFF;
      if (short_block) f.short_px[i] = 12'hFFF;
    end
endfunction

// a clipped long pixel and a clipped short pixel never contribute
task automatic test_triple_clip();
  msa_frame frames[$];
  sink_ready_permille = 950;
  for (int n = 0; n < 4; n++) begin
    msa_cfg_t cfg = triple_cfg(64, 18, 1 + 4 * n, 1 + 2 * n, n == 0 ? 16'h0080 : 16'h0800,
                               n == 0 ? 16'h0080 : 16'h8000);
    msa_frame f;
    cfg.cfa_phase = 2'(n);
    cfg.lfm = n[0];
    f = new($sformatf("triple_clip%0d", n), cfg);
    triple_clip_scene(f);
    build_lines(f, slot_for(f.width), 4, 0);
    f.vblank = 2 * slot_for(f.width);
    frames.push_back(f);
  end
  run_and_check(frames);
  foreach (frames[i]) begin
    msa_frame f = frames[i];
    int long_clipped = 0;
    int long_border = 0;
    int short_clipped = 0;
    int short_border = 0;
    if (f.out_start < 0) continue;
    for (int row = 0; row < f.height; row++)
      for (int col = 0; col < f.width; col++) begin
        logic [31:0] beat = out_pixel(f, row, col);
        triple_terms_t t = triple_terms(f, row, col);
        bit border = (row == 0 || col == 0 || row == f.height - 1 || col == f.width - 1);
        bit flag = FRONT ? beat[24+MSA_SIDE_CLIPPED] : beat[12];
        longint short_value = t.floor ? (t.short_norm > f.cfg.clip_hi ? t.short_norm : f.cfg.clip_hi) : t.short_norm;
        tb_check(flag == (t.clip == 256), $sformatf("%s (%0d, %0d): CLIPPED %0d with a clip weight of %0d", f.name,
                                                    row, col, flag, t.clip));
        // the short clips: the very short alone
        if (t.clip2 == 256 && t.weight != 0) begin
          longint vshort_value = t.vshort_norm;
          short_clipped++;
          if (border) short_border++;
          if (t.floor2) vshort_value = ((longint'(f.cfg.clip_hi) * f.cfg.ratio + 64) >> 7) > vshort_value ?
                                       ((longint'(f.cfg.clip_hi) * f.cfg.ratio + 64) >> 7) : vshort_value;
          tb_check(beat_is(f, beat, vshort_value), $sformatf("%s (%0d, %0d): the short clips but %s is not VSn %06h",
                                                             f.name, row, col, beat_text(beat, FRONT), vshort_value));
        // the long clips and stage 2 passes its input: the short alone
        end else if (flag && t.weight2 == 0) begin
          long_clipped++;
          if (border) long_border++;
          tb_check(beat_is(f, beat, short_value), $sformatf("%s (%0d, %0d): the long clips but %s is not Sn %06h",
                                                            f.name, row, col, beat_text(beat, FRONT), short_value));
        end
      end
    $display("%s: %0d pixels with the long clipped (%0d on the border), %0d with the short clipped (%0d on the border)",
             f.name, long_clipped, long_border, short_clipped, short_border);
    tb_check(long_border > 0 && short_border > 0, $sformatf("%s: a clipped kind has no pixel on the border", f.name));
  end
endtask

// a static unclipped pixel with no motion equals L, with LFM on and off, and LFM changes nothing
// on a static scene without LEDs
task automatic test_triple_static();
  msa_frame frames[$];
  sink_ready_permille = 950;
  for (int n = 0; n < 6; n++) begin
    msa_cfg_t cfg = triple_cfg(64, 16, 3, 2, 16'h0400, 16'h2000);
    msa_frame f;
    cfg.motion_en = (n % 3) != 0;
    cfg.lfm = (n % 3) == 2;
    cfg.triple = (n < 3);
    f = make_frame($sformatf("triple_static_%s%0d", cfg.triple ? "t" : "d", n % 3), cfg, SCENE_STATIC);
    if (cfg.triple) fill_static(f, 52000.0);
    else begin
      f.long_px = frames[n-3].long_px;
      f.short_px = frames[n-3].short_px;
    end
    frames.push_back(f);
  end
  run_and_check(frames);
  foreach (frames[i]) begin
    msa_frame f = frames[i];
    int tested = 0;
    if (f.out_start < 0) continue;
    for (int row = 0; row < f.height; row++)
      for (int col = 0; col < f.width; col++) begin
        logic [31:0] beat = out_pixel(f, row, col);
        bit motion = FRONT ? beat[24+MSA_SIDE_MOTION] : beat[13];
        if (long_max(f, row, col) <= int'(f.cfg.clip_lo) && !motion) begin
          tested++;
          tb_check(value_is(f, beat, lin_of(f, 0, row, col)),
                   $sformatf("%s (%0d, %0d): unclipped and still, %s is not the long value %04h", f.name, row, col,
                             beat_text(beat, FRONT), lin_of(f, 0, row, col)));
        end
      end
    $display("%s: %0d unclipped still pixels compared with the long exposure", f.name, tested);
    tb_check(tested > f.width * f.height / 4, $sformatf("%s: only %0d pixels tested", f.name, tested));
  end
  // frames 1 and 2 (and 4 and 5) differ in CTRL.LFM alone
  for (int base = 1; base < 6; base += 3) begin
    int differ = 0;
    if (frames[base].out_start < 0 || frames[base+1].out_start < 0) continue;
    for (int i = 0; i < frames[base].width * frames[base].height; i++)
      if (out_beats[frames[base].out_start+i].data !== out_beats[frames[base+1].out_start+i].data) differ++;
    $display("%s and %s: %0d pixels differ with LFM on", frames[base].name, frames[base+1].name, differ);
    tb_check(differ == 0, $sformatf("%s: LFM on changes %0d pixels of a static scene", frames[base+1].name, differ));
  end
endtask

// a static ramp stays monotone through both transitions within the bound of the specification
task automatic test_triple_ramp();
  int ratio_q7[5] = '{16'h0080, 16'h0080, 16'h0800, 16'h0800, 16'h8000};
  int ratio_vs_q7[5] = '{16'h0080, 16'h8000, 16'h0800, 16'h8000, 16'h8000};
  // at 256 both clip ramps of the short lie within one decode segment of the ramp table
  int clip_lo[5] = '{8000, 8000, 512, 512, 24576};
  int width_log2[5] = '{10, 10, 10, 10, 14};
  if (!FRONT) begin
    tb_error("the ramp bound is measured on the 24-bit front output only");
    return;
  end
  sink_ready_permille = 950;
  for (int n = 0; n < 5; n++) begin
    msa_frame frames[$];
    msa_cfg_t cfg = triple_cfg(256, 6, 2, 2, 16'(ratio_q7[n]), 16'(ratio_vs_q7[n]));
    msa_scene scene;
    real ratio = real'(ratio_q7[n]) / 128.0;
    real ratio_vs = real'(ratio_vs_q7[n]) / 128.0;
    int wc = 1 << width_log2[n];
    longint w2;
    int code;
    longint e;
    longint e2;
    int bound;
    int bound2;
    int limit;
    bit overlap;
    int worst = 0;
    real sweeps[2][2];
    cfg.motion_en = 0;
    cfg.clip_lo = 16'(clip_lo[n]);
    cfg.clip_hi = 16'(clip_lo[n] + wc > 65535 ? 65535 : clip_lo[n] + wc);
    wc = int'(cfg.clip_hi) - int'(cfg.clip_lo);
    cfg.clip_gain = 16'(width_log2[n] >= 8 ? 1 : 1 << (8 - width_log2[n]));
    cfg.clip_shift = 5'(width_log2[n] >= 8 ? width_log2[n] - 8 : 0);
    ramp_table(cfg);
    scene = new(cfg);

    // E at the long clip level and E2 at the short clip level, in long LSB
    code = scene.code_for(0, real'(clip_lo[n]) / ratio);
    e = longint'(ratio * real'(scene.lut[0][code+1] - scene.lut[0][code]));
    code = scene.code_for(0, real'(clip_lo[n]) * ratio / ratio_vs);
    e2 = longint'(ratio_vs * real'(scene.lut[0][code+1] - scene.lut[0][code]));
    w2 = longint'(ratio * real'(wc));
    bound = ceil_div(e * e * 256 + e * longint'(wc), longint'(wc) * 256);
    bound2 = ceil_div(e2 * e2 * 256 + e2 * w2, w2 * 256);
    overlap = ratio * real'(cfg.clip_lo) < real'(cfg.clip_hi);
    limit = overlap ? bound + bound2 : (bound > bound2 ? bound : bound2);
    $display("triple ramp %0d: ratios %0.3f and %0.3f, clip width %0d, E %0d, E2 %0d, W2 %0d, bounds %0d and %0d, %s, limit %0d",
             n, ratio, ratio_vs, wc, e, e2, w2, bound, bound2, overlap ? "overlapping" : "disjoint", limit);

    // one sweep over each transition in long units, or one over both where they overlap
    sweeps[0][0] = real'(clip_lo[n]) - real'(wc) / 8.0;
    sweeps[0][1] = real'(wc) * 1.25;
    sweeps[1][0] = ratio * real'(clip_lo[n]) - real'(w2) / 8.0;
    sweeps[1][1] = real'(w2) * 1.25;
    if (overlap) begin
      sweeps[0][1] = sweeps[1][0] + sweeps[1][1] - sweeps[0][0];
      sweeps[1] = sweeps[0];
    end
    for (int sweep = 0; sweep < 2; sweep++)
      for (int k = 0; k < 2; k++) begin
        msa_frame f = new($sformatf("triple_ramp%0d_%0d_%0d", n, sweep, k), cfg);
        real step = sweeps[sweep][1] / real'(f.width);
        for (int row = 0; row < f.height; row++)
          for (int col = 0; col < f.width; col++) begin
            real rad = sweeps[sweep][0] + step * (real'(col) + real'(k) / 2.0);
            f.long_px[row*f.width+col] = scene.code_for(0, rad);
            f.short_px[row*f.width+col] = scene.code_for(0, rad / ratio);
            f.vshort_px[row*f.width+col] = scene.code_for(0, rad / ratio_vs);
          end
        build_lines(f, slot_for(f.width), 4, 0);
        f.vblank = slot_for(f.width);
        frames.push_back(f);
      end
    run_and_check(frames);
    foreach (frames[i]) begin
      msa_frame f = frames[i];
      if (f.out_start < 0) continue;
      for (int row = 0; row < f.height; row++)
        for (int parity = 0; parity < 2; parity++) begin
          longint peak = -1;
          for (int col = parity; col < f.width; col += 2) begin
            longint value = beat_value(out_pixel(f, row, col));
            if (peak >= 0 && int'(peak - value) > worst) worst = int'(peak - value);
            tb_check(peak < 0 || value >= peak - limit,
                     $sformatf("%s (%0d, %0d): %0d falls more than %0d below %0d", f.name, row, col, value, limit,
                               peak));
            if (value > peak) peak = value;
          end
        end
    end
    $display("triple ramp %0d: largest drop %0d against %0d", n, worst, limit);
  end
endtask

// LED flicker

// the LED sequences of the scene files, each frame with LFM as the file has it
task automatic run_led_sequence(string stem, ref msa_frame frames[$], ref int masks[$][]);
  string dir = triple_scene_dir();
  triple_scene_t scenes[$];
  triple_scene_list(dir, stem, scenes);
  tb_check(scenes.size() != 0, $sformatf("no scene %s_f* listed", stem));
  frames.delete();
  masks.delete();
  foreach (scenes[n]) begin
    msa_frame f = triple_scene_frame(dir, scenes[n].name);
    int mask[];
    if (f == null) continue;
    if (!read_words({dir, "/", scenes[n].name, ".led.hex"}, f.width * f.height, mask)) continue;
    frames.push_back(f);
    masks.push_back(mask);
  end
  sink_ready_permille = 950;
  foreach (frames[i]) cover_frames.push_back(frames[i]);
  run_and_check(frames);
endtask

// interior LED pixels that the long saw lit leave no darker than min(L, CLIP_HI); without LFM the
// same scene shows dark LED pixels
task automatic test_triple_lfm_led();
  string stems[2] = '{"led_r16_vs256_lfm0_f", "led_r16_vs256_lfm1_f"};
  foreach (stems[s]) begin
    msa_frame frames[$];
    int masks[$][];
    int dark_total = 0;
    int interior_total = 0;
    run_led_sequence(stems[s], frames, masks);
    foreach (frames[i]) begin
      msa_frame f = frames[i];
      int dark = 0;
      int interior = 0;
      if (f.out_start < 0) continue;
      tb_check(f.cfg.lfm == s[0] && f.triple, $sformatf("%s: LFM %0d, triple %0d", f.name, f.cfg.lfm, f.triple));
      for (int p = 0; p < f.width * f.height; p++) begin
        int row = p / f.width;
        int col = p % f.width;
        longint floor;
        longint tolerance;
        logic [31:0] beat;
        if (!masks[i][p][0]) continue;
        interior++;
        floor = lin_of(f, 0, row, col);
        if (floor > f.cfg.clip_hi) floor = f.cfg.clip_hi;
        tolerance = (floor / 4096 > 1) ? floor / 4096 : 1;
        beat = out_pixel(f, row, col);
        if (!beat_at_least(f, beat, floor - tolerance)) begin
          dark++;
          if (s == 1 && dark <= 8)
            tb_error($sformatf("%s (%0d, %0d): LED pixel left at %s, below min(L, CLIP_HI) = %0d", f.name, row, col,
                               beat_text(beat, FRONT), floor));
        end
      end
      $display("%s: %0d of %0d interior LED pixels darker than min(L, CLIP_HI)", f.name, dark, interior);
      if (s == 1) tb_check(dark == 0, $sformatf("%s: %0d dark LED pixels with LFM on", f.name, dark));
      dark_total += dark;
      interior_total += interior;
    end
    $display("LFM %s: %0d of %0d interior LED pixels dark over %0d frames", s ? "on" : "off", dark_total,
             interior_total, frames.size());
    tb_check(interior_total != 0, "the LED scene has no interior LED pixel");
    if (s == 0) tb_check(dark_total != 0, "with LFM off the LED scene shows no dark LED pixel, so it cannot show LFM");
  end
endtask

// a one-pixel LED that the long clips and the short misses: its neighbours keep their own value
task automatic test_triple_lfm_neighbours();
  string stems[2] = '{"led_dual_r16_lfm1_f", "led_r16_vs256_lfm1_f"};
  foreach (stems[s]) begin
    msa_frame frames[$];
    int masks[$][];
    int tested = 0;
    run_led_sequence(stems[s], frames, masks);
    foreach (frames[i]) begin
      msa_frame f = frames[i];
      if (f.out_start < 0) continue;
      for (int p = 0; p < f.width * f.height; p++) begin
        int row = p / f.width;
        int col = p % f.width;
        if (!masks[i][p][1]) continue;
        if (lin_of(f, 0, row, col) < int'(f.cfg.clip_hi) || sn_of(f, row, col) >= int'(f.cfg.clip_hi)) continue;
        for (int dr = -2; dr <= 2; dr += 2)
          for (int dc = -2; dc <= 2; dc += 2) begin
            logic [31:0] beat;
            if (dr == 0 && dc == 0) continue;
            beat = out_pixel(f, row + dr, col + dc);
            tested++;
            tb_check(lin_of(f, 0, row + dr, col + dc) < int'(f.cfg.clip_hi) && value_is(f, beat, sn_of(f, row + dr, col + dc)),
                     $sformatf("%s (%0d, %0d): neighbour of a one-pixel LED gives %s, its own short value is %06h",
                               f.name, row + dr, col + dc, beat_text(beat, FRONT), sn_of(f, row + dr, col + dc)));
          end
      end
    end
    $display("%s*: %0d neighbours of clipped one-pixel LEDs that the short missed", stems[s], tested);
    tb_check(tested != 0, $sformatf("%s*: no one-pixel LED clipped in the long and missed by the short", stems[s]));
  end
endtask

// 5% duty at RATIO 8: the long averages the LED below CLIP_LO, the short catches and clips, the
// very short misses; the output is L in every frame
task automatic test_triple_lfm_duty();
  msa_frame frames[$];
  int masks[$][];
  run_led_sequence("led_duty5_r8_f", frames, masks);
  tb_check(frames.size() >= 4, $sformatf("%0d frames of the 5%% duty LED", frames.size()));
  foreach (frames[i]) begin
    msa_frame f = frames[i];
    int tested = 0;
    int centre = -1;
    if (f.out_start < 0) continue;
    tb_check(f.triple && f.cfg.lfm && f.cfg.ratio == 16'h0400, $sformatf("%s: not a triple LFM frame at RATIO 8", f.name));
    for (int p = 0; p < f.width * f.height; p++) begin
      int row = p / f.width;
      int col = p % f.width;
      if (!masks[i][p][3]) continue;
      if (centre < 0 || lin_of(f, 1, row, col) > lin_of(f, 1, centre / f.width, centre % f.width)) centre = p;
      tested++;
      tb_check(value_is(f, out_pixel(f, row, col), lin_of(f, 0, row, col)),
               $sformatf("%s (%0d, %0d): %s is not L %04h", f.name, row, col, beat_text(out_pixel(f, row, col), FRONT),
                         lin_of(f, 0, row, col)));
    end
    // the scene must hold the case: long below CLIP_LO and LEAN_LEVEL, short clipped, very short dark
    if (centre >= 0) begin
      int row = centre / f.width;
      int col = centre % f.width;
      triple_terms_t t = triple_terms(f, row, col);
      $display("%s: %0d pixels, LED centre L %0d, S %0d, VS %0d", f.name, tested, t.long_px, t.short_px, t.vshort_px);
      tb_check(long_max(f, row, col) < int'(f.cfg.clip_lo) && t.mean_long < f.cfg.lean_level &&
               t.short_px >= int'(f.cfg.clip_hi) && t.vshort_norm < t.long_px,
               $sformatf("%s: the LED is not the 5%% duty case (L %0d, S %0d, VS %0d)", f.name, t.long_px, t.short_px,
                         t.vshort_px));
    end
    tb_check(tested != 0, $sformatf("%s: no LED pixel", f.name));
  end
endtask

// cover points of stage 2 that no other test reaches: the floors and flags at each stage, w2 and
// m2 at their ends, c2 below, on and above the ramp, and RATIO_VS at RATIO and at 256
task automatic test_triple_cover();
  msa_frame frames[$];
  msa_cfg_t cfg;
  int counts[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
  sink_ready_permille = 950;
  for (int n = 0; n < 3; n++) begin
    msa_frame f;
    cfg = triple_cfg(64, n == 2 ? 40 : 16, n == 2 ? 24 : 3, n == 2 ? 8 : 1, 16'h0800, n == 0 ? 16'h0800 : 16'h8000);
    cfg.lfm = 1;
    cfg.lfm_min = 6'd4;
    cfg.lean_level2 = 24'd200000;
    f = make_frame($sformatf("triple_cover%0d", n), cfg, SCENE_NATURAL);
    triple_clip_scene(f);
    // an LED the short misses and one the very short misses, each on clipped and unclipped ground
    for (int row = 4; row < 9; row++)
      for (int col = 8; col < 14; col++) begin
        f.long_px[row*f.width+col] = 12'hFFF;
        f.short_px[row*f.width+col] = 12'd40;
        f.long_px[row*f.width+col+16] = 12'hFFF;
        f.short_px[row*f.width+col+16] = 12'hFFF;
        f.vshort_px[row*f.width+col+16] = 12'd30;
      end
    // a short inside its clip ramp under a clipped long
    for (int row = 10; row < 14; row++)
      for (int col = 36; col < 42; col++) begin
        f.long_px[row*f.width+col] = 12'hFFF;
        f.short_px[row*f.width+col] = 12'd3000;
        f.vshort_px[row*f.width+col] = 12'(int'(3000.0 * real'(cfg.ratio) / real'(cfg.ratio_vs)));
      end
    frames.push_back(f);
  end
  foreach (frames[i]) cover_frames.push_back(frames[i]);
  run_and_check(frames);
  foreach (frames[i])
    for (int p = 0; p < frames[i].width * frames[i].height; p++) begin
      triple_terms_t t = triple_terms(frames[i], p / frames[i].width, p % frames[i].width);
      counts[0] += t.floor_raised;
      counts[1] += t.floor2_raised;
      counts[2] += t.flicker;
      counts[3] += t.flicker2;
      counts[4] += (t.weight2 == 256);
      counts[5] += (t.confidence2 == 63);
      counts[6] += (t.clip2 > 0 && t.clip2 < 256);
      counts[7] += (t.value != t.stage1);
    end
  $display("triple cover scenes: floor %0d, floor2 %0d, flicker %0d, flicker2 %0d, w2 256 %0d, m2 63 %0d, c2 on the ramp %0d, stage 2 changes %0d",
           counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], counts[7]);
  foreach (counts[k]) tb_check(counts[k] != 0, $sformatf("triple cover scenes: case %0d never occurs", k));
endtask

task automatic run_triple_test(string name);
  case (name)
    "triple_throughput": fork test_triple_throughput(); join
    "triple_tnr_throughput": fork test_triple_tnr_throughput(); join
    "triple_accuracy": fork test_triple_accuracy(); join
    "triple_power": fork test_triple_scene_power(); join
    "triple_pairing": fork test_triple_pairing(); join
    "triple_clip": fork test_triple_clip(); join
    "triple_static": fork test_triple_static(); join
    "triple_ramp": fork test_triple_ramp(); join
    "triple_lfm_led": fork test_triple_lfm_led(); join
    "triple_lfm_neighbours": fork test_triple_lfm_neighbours(); join
    "triple_lfm_duty": fork test_triple_lfm_duty(); join
    "triple_cover": fork test_triple_cover(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
