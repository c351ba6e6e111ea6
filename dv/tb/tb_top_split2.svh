// split-pixel frames: targets, invariants, statistics and cover stimulus

function automatic bit is_split2_test(string name);
  return name inside {"split_targets", "split_tnr_targets", "split_rows", "split_clip", "split_static",
                      "split_ramp", "split_review", "split_stats", "split_cover"};
endfunction

// merge terms of one split pixel

typedef struct {
  int channel;
  int long_px;
  int short_px;
  int vshort_px;
  longint short_norm;
  longint vshort_norm;
  int clip;
  int clip2;
  int weight;
  int weight2;
  int combined;
  longint stage1;
  longint value;
  bit black_long;
  bit black_short;
  bit black_vshort;
} split_terms_t;

// decode with the black level of each capture, written from the specification's Decode section
function automatic int split_decode(msa_cfg_t cfg, msa_code_t code, int ch, int exposure);
  int count = (cfg.dec_nseg == 0) ? 1 : (cfg.dec_nseg > 16) ? 16 : int'(cfg.dec_nseg);
  int segment = 0;
  int black = (exposure == 2) ? int'(cfg.black_vs[ch]) : (exposure == 1) ? int'(cfg.black_s[ch]) :
              int'(cfg.black_level[ch]);
  longint diff;
  longint value;
  for (int i = 0; i < count; i++) if (cfg.dec[i].start_code <= code) segment = i;
  diff = longint'(code) - longint'(cfg.dec[segment].start_code);
  if (diff < 0) diff = 0;
  value = longint'(cfg.dec[segment].start_value) + (diff << cfg.dec[segment].shift);
  if (value > 65535) value = 65535;
  value -= black;
  return value < 0 ? 0 : int'(value);
endfunction

function automatic int split_tap(msa_frame f, int exposure, int row, int col);
  int r = mirror(row, f.height);
  int c = mirror(col, f.width);
  int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
  msa_code_t code = (exposure == 2) ? f.vshort_px[r*f.width+c] : (exposure == 1) ? f.short_px[r*f.width+c] :
                    f.long_px[r*f.width+c];
  return split_decode(f.cfg, code, ch, exposure);
endfunction

function automatic int split_ramp_weight(int peak, int low, int high, int gain, int shift);
  longint ramp;
  if (peak >= high) return 256;
  if (peak <= low) return 0;
  ramp = (longint'(peak - low) * longint'(gain)) >> shift;
  return ramp > 256 ? 256 : int'(ramp);
endfunction

// The merge of a split frame as the specification reduces it (w1 = c, w2 = 0 where w1 is 0 and c2
// elsewhere), kept apart from the model that the output is compared with.
function automatic split_terms_t split_terms(msa_frame f, int row, int col);
  msa_cfg_t cfg = f.cfg;
  split_terms_t t;
  int peak = 0;
  int peak2 = 0;
  t = '{default: 0};
  t.channel = int'(msa_channel(cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
  for (int dr = -2; dr <= 2; dr += 2)
    for (int dc = -2; dc <= 2; dc += 2) begin
      int long_tap = split_tap(f, 0, row + dr, col + dc);
      int short_tap = split_tap(f, 1, row + dr, col + dc);
      if (long_tap > peak) peak = long_tap;
      if (short_tap > peak2) peak2 = short_tap;
    end
  t.long_px = split_tap(f, 0, row, col);
  t.clip = split_ramp_weight(peak, int'(cfg.clip_lo), int'(cfg.clip_hi), int'(cfg.clip_gain), int'(cfg.clip_shift));
  t.stage1 = t.long_px;
  t.value = t.long_px;
  if (f.linear) return t;

  t.short_px = split_tap(f, 1, row, col);
  t.short_norm = (longint'(t.short_px) * longint'(cfg.ratio) + 64) >> 7;
  t.weight = t.clip;
  t.stage1 = (longint'(256 - t.weight) * t.long_px + longint'(t.weight) * t.short_norm + 128) >> 8;
  t.value = t.stage1;
  t.combined = t.weight;
  if (f.triple) begin
    t.vshort_px = split_tap(f, 2, row, col);
    t.vshort_norm = (longint'(t.vshort_px) * longint'(cfg.ratio_vs) + 64) >> 7;
    t.clip2 = split_ramp_weight(peak2, int'(cfg.clip2_lo), int'(cfg.clip2_hi), int'(cfg.clip2_gain),
                                int'(cfg.clip2_shift));
    t.weight2 = (t.weight == 0) ? 0 : t.clip2;
    t.value = (longint'(256 - t.weight2) * t.stage1 + longint'(t.weight2) * t.vshort_norm + 128) >> 8;
    t.combined = 256 - (((256 - t.weight) * (256 - t.weight2)) >> 8);
  end

  // a capture whose own black level is not zero and which weighs in the value
  t.black_long = cfg.black_level[t.channel] != 0 && t.weight != 256 && t.weight2 != 256;
  t.black_short = cfg.black_s[t.channel] != 0 && t.weight != 0 && t.weight2 != 256;
  t.black_vshort = f.triple && cfg.black_vs[t.channel] != 0 && t.weight2 != 0;
  return t;
endfunction

function automatic bit beat_motion(logic [31:0] beat);
  return FRONT ? beat[24+MSA_SIDE_MOTION] : beat[13];
endfunction

function automatic bit beat_clipped(logic [31:0] beat);
  return FRONT ? beat[24+MSA_SIDE_CLIPPED] : beat[12];
endfunction

// Terms of the split pixel of each accepted output beat for the cover points, driven only when the
// beat carries the value computed here. Tests queue every frame that they send, in order.
msa_frame split_cover_frames[$];
msa_frame split_cover_current;
int split_cover_index;
split_terms_t split_cover;
logic split_cover_valid = 1'b0;

always @(posedge aclk) begin
  split_cover_valid <= 1'b0;
  if (m_tvalid && m_tready && aresetn) begin
    if (m_tuser) begin
      split_cover_current = (split_cover_frames.size() != 0) ? split_cover_frames.pop_front() : null;
      split_cover_index = 0;
    end
    if (split_cover_current != null && split_cover_index < split_cover_current.width * split_cover_current.height) begin
      automatic split_terms_t t = split_terms(split_cover_current, split_cover_index / split_cover_current.width,
                                              split_cover_index % split_cover_current.width);
      if (split_cover_current.split && beat_is(split_cover_current, 32'(m_tdata), t.value)) begin
        split_cover <= t;
        split_cover_valid <= 1'b1;
      end
      split_cover_index++;
    end
  end
end

// exposure id of the line last started at the input port, for the lost-line cover points
logic [1:0] split_input_exposure = 2'd0;
logic split_input_in_line = 1'b0;

always @(posedge aclk) begin
  if (!aresetn) split_input_in_line <= 1'b0;
  else if (s_tvalid && s_tready) begin
    if (!split_input_in_line || s_tuser[0]) split_input_exposure <= s_tuser[2:1];
    split_input_in_line <= !s_tlast;
  end
end

// shared steps

// Mostly below CLIP_LO: a ramp across the row, a clipped bar that moves by seven columns a frame and
// a disc that blinks, seen alike by every capture, with noise of its own in each.
function automatic void split_fill_moving(msa_frame f, int index);
  msa_scene high_gain = new(f.cfg, 0);
  msa_scene low_gain = new(f.cfg, 1);
  msa_scene small_pd = new(f.cfg, 2);
  real ratio = ratio_real(f.cfg);
  real ratio_vs = ratio_vs_real(f.cfg);
  int bar = (8 + 7 * index) % f.width;
  real disc_x = real'(f.width / 3);
  real disc_y = real'(f.height / 2);
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      real rad = 1500.0 + 30000.0 * real'(col) / real'(f.width) + 2000.0 * $sin(0.5 * col + 0.3 * row);
      real dx = col - disc_x;
      real dy = row - disc_y;
      real low;
      real vshort;
      if (col >= bar && col < bar + 3) rad += 60000.0;
      if (index % 2 == 1 && dx * dx + dy * dy <= 9.0) rad += 30000.0;
      low = rad / ratio + gauss() * 2.0;
      vshort = rad / ratio_vs + gauss() * 2.0;
      rad += gauss() * $sqrt(4.0 + rad / 16.0);
      if (low > SPLIT_FULL_WELL) low = SPLIT_FULL_WELL;
      f.long_px[row*f.width+col] = high_gain.code_for(ch, rad);
      f.short_px[row*f.width+col] = low_gain.code_for(ch, low);
      f.vshort_px[row*f.width+col] = small_pd.code_for(ch, vshort);
    end
endfunction

// the bright scene of fill_split, or the moving one above
function automatic msa_frame split_frame(string name, msa_cfg_t cfg, bit with_vshort, bit bright = 0,
                                         int index = 0);
  msa_frame f = new(name, cfg);
  if (bright) fill_split(f, SPLIT_FULL_WELL, 1, 1);
  else split_fill_moving(f, index);
  f.send_vshort = f.triple || with_vshort;
  build_split_lines(f, slot_for(f.width), 4, f.send_vshort);
  f.vblank = 2 * slot_for(f.width);
  return f;
endfunction

// every clock gate but the input's and the control's, and every SRAM, idle in blanking
function automatic void split_check_blanking();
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
endfunction

// a split frame's MOTION bits are all 0 and every pixel with c = 0 equals the high-gain capture
function automatic int split_check_static(msa_frame f);
  int tested = 0;
  int motion = 0;
  if (f.out_start < 0) begin
    tb_error($sformatf("%s never reached the output", f.name));
    return 0;
  end
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      logic [31:0] beat = out_pixel(f, row, col);
      split_terms_t t = split_terms(f, row, col);
      if (beat_motion(beat)) begin
        motion++;
        if (motion <= 8) tb_error($sformatf("%s (%0d, %0d): MOTION set in a split frame", f.name, row, col));
      end
      if (t.clip == 0) begin
        tested++;
        tb_check(value_is(f, beat, t.long_px), $sformatf("%s (%0d, %0d): unclipped, %s is not the high-gain value %04h",
                                                         f.name, row, col, beat_text(beat, FRONT), t.long_px));
      end
    end
  tb_check(motion == 0, $sformatf("%s: %0d pixels with MOTION set", f.name, motion));
  $display("%s: %0d unclipped pixels compared with the high-gain capture, %0d with MOTION set", f.name, tested,
           motion);
  return tested;
endfunction

// targets

// Split dual (sent very-short lines) and split triple at 3840 wide, one 4,259-clock line time per
// row, sink ready 95%: throughput, input loss, the gates of both detectors and the triple-only
// units in each frame, and blanking.
task automatic test_split_targets();
  int height;
  msa_frame frames[$];
  int triple_seen = 0;
  real rate;
  if (!$value$plusargs("height=%d", height)) height = 24;
  sink_ready_permille = 950;
  for (int n = 0; n < 2; n++) begin
    msa_cfg_t cfg = split_cfg(3840, height, n);
    msa_frame f;
    cfg.stats_en = 1;
    f = new(n == 0 ? "split_dual_targets" : "split_triple_targets", cfg);
    fill_split(f, SPLIT_FULL_WELL, 1, 1);
    f.send_vshort = 1;
    build_split_lines(f, 4259, 4, 1);
    f.vblank = 8 * 4259;
    frames.push_back(f);
    power_sizes.push_back(f.width * f.height);
  end
  $display("split targets: 3840x%0d (height cut from 2160 for run time), 4,259 clocks a row, sink ready 95%%", height);
  foreach (frames[i]) frames[i].predict(FRONT);
  clear_counters();
  clear_events();
  write_cfg(frames[0].pending);
  throughput_enable = 1;
  foreach (frames[i]) begin
    longint unsigned sofs = in_sof_count;
    fork
      u_sensor.send_frame_then_blank(frames[i]);
      begin
        while (in_sof_count == sofs) @(posedge aclk);
        power_clear_window();
        power_in_window = 1;
        if (i + 1 < frames.size()) write_cfg(frames[i+1].pending);
        wait_frame_end(frames[i]);
        power_in_window = 0;
        check_split_window(frames[i], triple_seen);
      end
    join
  end
  drain(0, 500);
  throughput_enable = 0;
  void'(check_output(frames, FRONT));
  rate = throughput_ready_cycles == 0 ? 0.0 : real'(throughput_beats) / real'(throughput_ready_cycles);
  $display("FIGURE split_rows %0d", throughput_rows);
  $display("FIGURE split_row_bubbles %0d", throughput_bubbles);
  $display("FIGURE split_worst_row_bubbles %0d", throughput_worst_row_bubbles);
  $display("FIGURE split_pixels_per_ready_clock %0.4f", rate);
  $display("FIGURE split_input_beats_lost %0d", in_lost);
  power_report("after split dual and split triple frames at 3840 wide");
  tb_check(frames[0].split && !frames[0].triple && frames[1].split && frames[1].triple,
           "the frames are not committed as split dual and split triple");
  tb_check(throughput_rows == 2 * height, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, $sformatf("%0d ready clocks without a pixel inside rows", throughput_bubbles));
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
  tb_check(triple_seen != 0, "no very-short or stage-2 instance was active in the split triple frame");
  foreach (frames[i])
    tb_check(frames[i].out_count == frames[i].width * frames[i].height, $sformatf("%s incomplete", frames[i].name));
  split_check_blanking();
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR));
endtask

// the same frames with the temporal filter on, read and write latency 50 to 1,000 clocks
task automatic test_split_tnr_targets();
  int height;
  msa_tnr_frame frames[$];
  msa_filter_e filter[3] = '{FILTER_NONE, FILTER_ALL, FILTER_ALL};
  real rate;
  if (!FRONT) begin
    tb_error("the temporal filter is in the front variant only");
    return;
  end
  if (!$value$plusargs("height=%d", height)) height = 24;
  tnr_begin(950);
  u_mem.set_latency(50, 1000, 50, 1000);
  for (int i = 0; i < 3; i++) begin
    msa_cfg_t cfg = tnr_cfg(3840, height, 32);
    msa_cfg_t split_set = split_cfg(3840, height, i == 1);
    msa_tnr_frame f;
    cfg.split = 1;
    cfg.triple = split_set.triple;
    cfg.lfm = split_set.lfm;
    cfg.stagger = split_set.stagger;
    cfg.stagger_vs = split_set.stagger_vs;
    cfg.ratio = split_set.ratio;
    cfg.ratio_vs = split_set.ratio_vs;
    cfg.mot2_a = split_set.mot2_a;
    cfg.mot2_b = split_set.mot2_b;
    cfg.clip2_lo = split_set.clip2_lo;
    cfg.clip2_hi = split_set.clip2_hi;
    cfg.clip2_gain = split_set.clip2_gain;
    cfg.clip2_shift = split_set.clip2_shift;
    cfg.black_level = split_set.black_level;
    cfg.black_s = split_set.black_s;
    cfg.black_vs = split_set.black_vs;
    f = tnr_frame($sformatf("split_tput%0d", i), cfg, "natural", i, 4259, filter[i], -1);
    fill_split(f, SPLIT_FULL_WELL, 1, 1);
    f.send_vshort = 1;
    build_split_lines(f, 4259, 4, 1);
    f.vblank = 8 * 4259;
    frames.push_back(f);
  end
  $display("split targets with the filter: 3840x%0d (height cut from 2160 for run time), read and write latency 50 to 1,000, sink ready 95%%",
           height);
  throughput_enable = 1;
  tnr_send_sequence(frames);
  drain(tnr_good_beats(frames), 64);
  throughput_enable = 0;
  tnr_settle();
  tnr_check_sequence(frames);
  rate = throughput_ready_cycles == 0 ? 0.0 : real'(throughput_beats) / real'(throughput_ready_cycles);
  $display("FIGURE split_tnr_rows %0d", throughput_rows);
  $display("FIGURE split_tnr_row_bubbles %0d", throughput_bubbles);
  $display("FIGURE split_tnr_worst_row_bubbles %0d", throughput_worst_row_bubbles);
  $display("FIGURE split_tnr_pixels_per_ready_clock %0.4f", rate);
  $display("FIGURE split_tnr_input_beats_lost %0d", in_lost);
  tb_check(frames[0].split && !frames[0].triple && frames[1].split && frames[1].triple,
           "the frames are not committed as split dual and split triple");
  tb_check(throughput_rows == 3 * height, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, $sformatf("%0d ready clocks without a pixel inside rows", throughput_bubbles));
  foreach (frames[i]) tb_check(frames[i].out_count == 3840 * height, $sformatf("%s incomplete", frames[i].name));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR));
  tnr_end();
endtask

// invariants

// Each capture a geometric progression over the rows of its own, a few percent a row, so that rows
// stay apart after the companion's output curve too.
function automatic void split_fill_rows(msa_frame f);
  msa_scene high_gain = new(f.cfg, 0);
  msa_scene low_gain = new(f.cfg, 1);
  msa_scene small_pd = new(f.cfg, 2);
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      real ripple = 1.0 + 0.01 * real'(col % 5);
      f.long_px[row*f.width+col] = high_gain.code_for(ch, 400.0 * $pow(1.07, row) * ripple);
      f.short_px[row*f.width+col] = low_gain.code_for(ch, 40000.0 * $pow(0.95, row) * ripple);
      f.vshort_px[row*f.width+col] = small_pd.code_for(ch, 1000.0 * $pow(1.06, row) * ripple);
    end
endfunction

// Row-unique captures with both clip ramps over the whole range, so that every capture weighs in
// almost every pixel: each output row must come from the captures of its own row exactly once.
task automatic test_split_rows();
  msa_frame frames[$];
  sink_ready_permille = 950;
  for (int n = 0; n < 4; n++) begin
    msa_cfg_t cfg = split_cfg(48, 40, n % 2);
    msa_frame f;
    int weighted = 0;
    cfg.ratio = (n < 2) ? 16'h0100 : 16'h0400;
    cfg.ratio_vs = (n < 2) ? 16'h0200 : 16'h1000;
    cfg.cfa_phase = 2'(n);
    cfg.clip_lo = 16'd0;
    cfg.clip_hi = 16'hFFFF;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd8;
    cfg.clip2_lo = 16'd0;
    cfg.clip2_hi = 16'hFFFF;
    cfg.clip2_gain = 16'd1;
    cfg.clip2_shift = 5'd8;
    f = new($sformatf("split_rows_%s%0d", n % 2 ? "t" : "d", n), cfg);
    split_fill_rows(f);
    f.send_vshort = f.triple;
    build_split_lines(f, slot_for(f.width), 4, f.send_vshort);
    f.vblank = 2 * slot_for(f.width);
    f.predict(FRONT);
    for (int row = 0; row + 1 < f.height; row++) begin
      bit same = 1;
      for (int col = 0; col < f.width; col++)
        if (f.beats[row*f.width+col] !== f.beats[(row+1)*f.width+col]) same = 0;
      tb_check(!same, $sformatf("%s: model rows %0d and %0d are equal, the scene is not row-unique", f.name, row,
                                row + 1));
    end
    for (int i = 0; i < f.width * f.height; i++) begin
      split_terms_t t = split_terms(f, i / f.width, i % f.width);
      if (t.weight > 0 && t.weight < 256 && (!f.triple || (t.weight2 > 0 && t.weight2 < 256))) weighted++;
    end
    $display("%s: %0d of %0d pixels weigh every capture", f.name, weighted, f.width * f.height);
    tb_check(weighted > f.width * f.height / 2, $sformatf("%s: only %0d pixels weigh every capture", f.name,
                                                          weighted));
    frames.push_back(f);
  end
  foreach (frames[i]) split_cover_frames.push_back(frames[i]);
  run_and_check(frames);
  foreach (frames[i]) begin
    msa_frame f = frames[i];
    int wrong = 0;
    tb_check(f.out_count == f.width * f.height, $sformatf("%s: %0d rows seen", f.name, f.out_count / f.width));
    if (f.out_start < 0) continue;
    for (int row = 0; row < f.height; row++)
      for (int col = 0; col < f.width; col++) begin
        logic [31:0] beat = out_pixel(f, row, col);
        split_terms_t t = split_terms(f, row, col);
        if (!beat_is(f, beat, t.value)) begin
          wrong++;
          if (wrong <= 8) tb_error($sformatf("%s (%0d, %0d): %s, the captures of row %0d give %06h", f.name, row, col,
                                             beat_text(beat, FRONT), row, t.value));
        end
      end
    tb_check(wrong == 0, $sformatf("%s: %0d pixels differ from the captures of their own row", f.name, wrong));
  end
endtask

// Clipped blocks in the high gain alone and in both gains, each touching a border, over a block
// across the CLIP2 ramp. The scene is built without fill_split, whose random slopes can miss the
// ramp for a given seed and simulator.
function automatic void split_clip_scene(msa_frame f, int index);
  split_fill_moving(f, index);
  split_light_block(f);
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      int i = row * f.width + col;
      bit high_block = (row < 3 && col < 6) || (col >= f.width - 3 && row >= 5 && row < 9) ||
                       (row >= f.height - 2 && col >= 20 && col < 26);
      bit low_block = (row < 2 && col >= 30 && col < 38) || (col < 3 && row >= 8 && row < 13) ||
                      (row >= f.height - 3 && col >= f.width - 8) || (col >= 44 && col < 50 && row >= 6 && row < 10);
      if (high_block || low_block) f.long_px[i] = 12'hFFF;
      if (low_block) f.short_px[i] = 12'hFFF;
    end
endfunction

// A clipped high-gain pixel and, in split triple, a clipped low-gain pixel (c2 = 256) never
// contribute: the value is Sn, or the stage-2 merge of Sn, or VSn.
task automatic test_split_clip();
  msa_frame frames[$];
  int below = 0;
  int ramp = 0;
  sink_ready_permille = 950;
  for (int n = 0; n < 4; n++) begin
    msa_cfg_t cfg = split_cfg(64, 18, n >= 2);
    msa_frame f;
    cfg.cfa_phase = 2'(n);
    cfg.ratio = (n % 2 == 0) ? 16'h0800 : 16'h0200;
    cfg.ratio_vs = (n % 2 == 0) ? 16'h8000 : 16'h1000;
    f = new($sformatf("split_clip_%s%0d", n >= 2 ? "t" : "d", n), cfg);
    split_clip_scene(f, n);
    f.send_vshort = f.triple;
    build_split_lines(f, slot_for(f.width), 4, f.send_vshort);
    f.vblank = 2 * slot_for(f.width);
    frames.push_back(f);
  end
  foreach (frames[i]) split_cover_frames.push_back(frames[i]);
  run_and_check(frames);
  foreach (frames[i]) begin
    msa_frame f = frames[i];
    int high_clipped = 0;
    int high_border = 0;
    int low_clipped = 0;
    int low_border = 0;
    if (f.out_start < 0) begin
      tb_error($sformatf("%s never reached the output", f.name));
      continue;
    end
    for (int row = 0; row < f.height; row++)
      for (int col = 0; col < f.width; col++) begin
        logic [31:0] beat = out_pixel(f, row, col);
        split_terms_t t = split_terms(f, row, col);
        bit border = (row == 0 || col == 0 || row == f.height - 1 || col == f.width - 1);
        bit flag = beat_clipped(beat);
        tb_check(flag == (t.clip == 256), $sformatf("%s (%0d, %0d): CLIPPED %0d with a clip weight of %0d", f.name,
                                                    row, col, flag, t.clip));
        if (f.triple && t.clip2 == 0) below++;
        if (f.triple && t.clip2 != 0 && t.clip2 != 256) ramp++;
        // the low gain clips: the small photodiode alone
        if (f.triple && t.clip2 == 256 && t.weight != 0) begin
          low_clipped++;
          if (border) low_border++;
          tb_check(beat_is(f, beat, t.vshort_norm), $sformatf("%s (%0d, %0d): the low gain clips but %s is not VSn %06h",
                                                              f.name, row, col, beat_text(beat, FRONT), t.vshort_norm));
        // the high gain clips: Sn, merged in split triple with VSn by c2 alone
        end else if (t.clip == 256) begin
          longint without_long = f.triple ? (longint'(256 - t.weight2) * t.short_norm +
                                             longint'(t.weight2) * t.vshort_norm + 128) >> 8 : t.short_norm;
          high_clipped++;
          if (border) high_border++;
          tb_check(beat_is(f, beat, without_long), $sformatf("%s (%0d, %0d): the high gain clips but %s is not %06h",
                                                             f.name, row, col, beat_text(beat, FRONT), without_long));
        end
      end
    $display("%s: %0d pixels with the high gain clipped (%0d on the border), %0d with the low gain clipped (%0d on the border)",
             f.name, high_clipped, high_border, low_clipped, low_border);
    tb_check(high_border > 0, $sformatf("%s: no pixel with the high gain clipped on the border", f.name));
    if (f.triple)
      tb_check(low_border > 0, $sformatf("%s: no pixel with the low gain clipped on the border", f.name));
  end
  $display("split triple pixels with c2 below its ramp %0d, inside %0d", below, ramp);
  tb_check(below > 0 && ramp > 0, "c2 does not reach below and inside its ramp");
endtask

// Moving bars and a blinking disc, seen alike by every capture, in split dual and split triple with
// CTRL.MOTION and CTRL.LFM set: MOTION is 0 and every unclipped pixel equals the high-gain capture.
task automatic test_split_static();
  msa_frame frames[$];
  sink_ready_permille = 950;
  for (int n = 0; n < 6; n++) begin
    frames.push_back(split_frame($sformatf("split_moving_%s%0d", n >= 3 ? "t" : "d", n % 3), split_cfg(64, 20, n >= 3),
                                 0, 0, n));
  end
  run_and_check(frames);
  foreach (frames[i]) begin
    int tested = split_check_static(frames[i]);
    tb_check(tested > frames[i].width * frames[i].height / 4,
             $sformatf("%s: only %0d pixels tested", frames[i].name, tested));
  end
  // the scene moves: consecutive frames differ in their captures
  for (int i = 1; i < frames.size(); i++) begin
    int differ = 0;
    foreach (frames[i].long_px[p]) if (frames[i].long_px[p] != frames[i-1].long_px[p]) differ++;
    tb_check(differ != 0, $sformatf("%s repeats the scene of the frame before it", frames[i].name));
  end
endtask

// A static ramp through both transitions of split triple at RATIO 1, 4, 16 and 256 with RATIO_VS at
// RATIO and at 256, against the bounds of the specification with the split
// thresholds. CLIP2 is offset from CLIP by a quarter of the ramp width.
task automatic test_split_ramp();
  int ratio_q7[4] = '{16'h0080, 16'h0200, 16'h0800, 16'h8000};
  int clip_lo[4] = '{8000, 2048, 512, 24576};
  int width_log2[4] = '{10, 10, 10, 14};
  if (!FRONT) begin
    tb_error("the ramp bound is measured on the 24-bit front output only");
    return;
  end
  sink_ready_permille = 950;
  for (int n = 0; n < 8; n++) begin
    msa_frame frames[$];
    int r = n / 2;
    logic [15:0] ratio_vs_q7 = (n % 2 == 0) ? 16'(ratio_q7[r]) : 16'h8000;
    msa_cfg_t cfg = split_cfg(256, 6, 1);
    msa_scene low_gain;
    msa_scene small_pd;
    msa_scene high_gain;
    real ratio = real'(ratio_q7[r]) / 128.0;
    real ratio_vs = real'(ratio_vs_q7) / 128.0;
    int wc = 1 << width_log2[r];
    int wc2;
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
    if (n % 2 == 1 && ratio_vs_q7 == 16'(ratio_q7[r])) continue;
    cfg.ratio = 16'(ratio_q7[r]);
    cfg.ratio_vs = ratio_vs_q7;
    cfg.clip_lo = 16'(clip_lo[r]);
    cfg.clip_hi = 16'(clip_lo[r] + wc > 65535 ? 65535 : clip_lo[r] + wc);
    wc = int'(cfg.clip_hi) - int'(cfg.clip_lo);
    cfg.clip_gain = 16'(width_log2[r] >= 8 ? 1 : 1 << (8 - width_log2[r]));
    cfg.clip_shift = 5'(width_log2[r] >= 8 ? width_log2[r] - 8 : 0);
    cfg.clip2_lo = 16'(clip_lo[r] + (1 << width_log2[r]) / 4);
    cfg.clip2_hi = 16'(int'(cfg.clip2_lo) + (1 << width_log2[r]) > 65535 ? 65535 :
                       int'(cfg.clip2_lo) + (1 << width_log2[r]));
    wc2 = int'(cfg.clip2_hi) - int'(cfg.clip2_lo);
    cfg.clip2_gain = cfg.clip_gain;
    cfg.clip2_shift = cfg.clip_shift;
    ramp_table(cfg);
    high_gain = new(cfg, 0);
    low_gain = new(cfg, 1);
    small_pd = new(cfg, 2);

    // E at the high-gain clip level and E2 at the low-gain clip level, in long LSB
    code = low_gain.code_for(0, real'(cfg.clip_lo) / ratio);
    e = longint'(ratio * real'(low_gain.lut[0][code+1] - low_gain.lut[0][code]));
    code = small_pd.code_for(0, real'(cfg.clip2_lo) * ratio / ratio_vs);
    e2 = longint'(ratio_vs * real'(small_pd.lut[0][code+1] - small_pd.lut[0][code]));
    w2 = longint'(ratio * real'(wc2));
    bound = ceil_div(e * e * 256 + e * longint'(wc), longint'(wc) * 256);
    bound2 = ceil_div(e2 * e2 * 256 + e2 * w2, w2 * 256);
    overlap = ratio * real'(cfg.clip2_lo) < real'(cfg.clip_hi);
    limit = overlap ? bound + bound2 : (bound > bound2 ? bound : bound2);
    $display("split ramp %0d: ratios %0.3f and %0.3f, CLIP width %0d, E %0d, E2 %0d, W2 %0d, bounds %0d and %0d, %s, limit %0d",
             n, ratio, ratio_vs, wc, e, e2, w2, bound, bound2, overlap ? "overlapping" : "disjoint", limit);

    // one sweep over each transition in long units, or one over both where they overlap
    sweeps[0][0] = real'(cfg.clip_lo) - real'(wc) / 8.0;
    sweeps[0][1] = real'(wc) * 1.25;
    sweeps[1][0] = ratio * real'(cfg.clip2_lo) - real'(w2) / 8.0;
    sweeps[1][1] = real'(w2) * 1.25;
    if (overlap) begin
      sweeps[0][1] = sweeps[1][0] + sweeps[1][1] - sweeps[0][0];
      sweeps[1] = sweeps[0];
    end
    for (int sweep = 0; sweep < 2; sweep++)
      for (int k = 0; k < 2; k++) begin
        msa_frame f = new($sformatf("split_ramp%0d_%0d_%0d", n, sweep, k), cfg);
        real step = sweeps[sweep][1] / real'(f.width);
        for (int row = 0; row < f.height; row++)
          for (int col = 0; col < f.width; col++) begin
            int ch = int'(msa_channel(cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
            real rad = sweeps[sweep][0] + step * (real'(col) + real'(k) / 2.0);
            f.long_px[row*f.width+col] = high_gain.code_for(ch, rad);
            f.short_px[row*f.width+col] = low_gain.code_for(ch, rad / ratio);
            f.vshort_px[row*f.width+col] = small_pd.code_for(ch, rad / ratio_vs);
          end
        build_split_lines(f, slot_for(f.width), 4, 1);
        f.vblank = slot_for(f.width);
        frames.push_back(f);
      end
    run_and_check(frames);
    foreach (frames[i]) begin
      msa_frame f = frames[i];
      if (f.out_start < 0) begin
        tb_error($sformatf("%s never reached the output", f.name));
        continue;
      end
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
    $display("FIGURE split_ramp_drop_r%0d_rvs%0d %0d bound %0d", int'(ratio), int'(ratio_vs), worst, limit);
  end
endtask

// Darker short (and very-short) captures over the last rows of a staggered frame, so that both
// detectors end the frame with a large confidence and the flicker sign set.
function automatic void split_darken_tail(msa_frame f);
  msa_scene scene = new(f.cfg);
  real level = 20000.0;
  real short_level = 0.2 * level / ratio_real(f.cfg);
  real vshort_level = 0.2 * short_level * ratio_real(f.cfg) / ratio_vs_real(f.cfg);
  for (int row = f.height - 6; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      f.long_px[row*f.width+col] = scene.code_for(ch, level);
      f.short_px[row*f.width+col] = scene.code_for(ch, short_level);
      f.vshort_px[row*f.width+col] = scene.code_for(ch, vshort_level);
    end
endfunction

// staggered frames with motion and flicker, each followed by a split frame; a split frame first
task automatic test_split_review();
  msa_frame frames[$];
  msa_cfg_t cfg;
  sink_ready_permille = 950;
  frames.push_back(split_frame("review_split_first", split_cfg(64, 20, 0), 0));
  for (int n = 0; n < 4; n++) begin
    msa_frame f;
    cfg = triple_cfg(64, 20, 4, 2, 16'h0800, 16'h8000);
    cfg.triple = n[0];
    cfg.lfm = 1;
    cfg.lfm_min = 6'd1;
    f = make_frame($sformatf("review_%s%0d", n[0] ? "triple" : "dual", n), cfg, SCENE_NATURAL);
    add_flicker(f, 3);
    split_darken_tail(f);
    frames.push_back(f);
    frames.push_back(split_frame($sformatf("review_split_%s%0d", n[1] ? "triple" : "dual", n),
                                 split_cfg(64, 20, n[1]), 0, 0, n + 1));
  end
  foreach (frames[i]) begin
    tb_check(!frames[i].cfg_err, $sformatf("%s: the model clamps its configuration", frames[i].name));
    if (!frames[i].split) begin
      triple_terms_t t = triple_terms(frames[i], frames[i].height - 1, frames[i].width - 1);
      $display("%s ends with m %0d, f1 %0d, m2 %0d, f2 %0d", frames[i].name, t.confidence, t.flicker, t.confidence2,
               t.flicker2);
      tb_check(t.confidence >= 32 && t.flicker, $sformatf("%s does not end with motion and flicker", frames[i].name));
      if (frames[i].triple)
        tb_check(t.confidence2 >= 32 && t.flicker2, $sformatf("%s does not end with stage-2 motion and flicker",
                                                              frames[i].name));
    end
  end
  clear_events();
  run_and_check(frames);
  foreach (frames[i]) begin
    if (!frames[i].split) continue;
    tb_check(split_check_static(frames[i]) > frames[i].width * frames[i].height / 4,
             $sformatf("%s: too few unclipped pixels", frames[i].name));
  end
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR));
endtask

// statistics

function automatic regs_stats_t split_model_stats(msa_frame f);
  regs_stats_t stats;
  longint hist_long[MSA_MODEL_HIST_BINS];
  longint hist_short[MSA_MODEL_HIST_BINS];
  longint hist_vshort[MSA_MODEL_HIST_BINS];
  longint zone_long[MSA_MODEL_ZONES];
  longint zone_short[MSA_MODEL_ZONES];
  msa_model_stats3(f.cfg, f.linear, f.triple, f.long_px, f.short_px, f.vshort_px, hist_long, hist_short, hist_vshort,
                   zone_long, zone_short);
  foreach (stats.long_hist[b]) begin
    stats.long_hist[b] = 32'(hist_long[b]);
    stats.short_hist[b] = 32'(hist_short[b]);
    stats.vshort_hist[b] = 32'(hist_vshort[b]);
  end
  foreach (stats.zone_clip[z]) begin
    stats.zone_clip[z] = 32'(zone_long[z]);
    stats.zone_short[z] = 32'(zone_short[z]);
  end
  stats.valid = 1;
  stats.vs_valid = f.triple && !f.linear;
  return stats;
endfunction

// a block whose low gain runs from below CLIP2_HI to its full well, above it
function automatic void split_light_block(msa_frame f);
  msa_scene high_gain = new(f.cfg, 0);
  msa_scene low_gain = new(f.cfg, 1);
  msa_scene small_pd = new(f.cfg, 2);
  for (int row = 0; row < f.height / 2; row++)
    for (int col = f.width / 2; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      real low = real'(f.cfg.clip2_hi) - 2000.0 + 6000.0 * real'(col - f.width / 2) / real'(f.width / 2);
      real rad = low * ratio_real(f.cfg);
      if (low > SPLIT_FULL_WELL) low = SPLIT_FULL_WELL;
      f.long_px[row*f.width+col] = high_gain.code_for(ch, rad);
      f.short_px[row*f.width+col] = low_gain.code_for(ch, low);
      f.vshort_px[row*f.width+col] = small_pd.code_for(ch, rad / ratio_vs_real(f.cfg));
    end
endfunction

// Short pixels at or above CLIP2_HI and at or above CLIP_HI, and short histogram bins that the
// high gain's black level would move: the scene must tell the split rules from the staggered ones.
function automatic void split_stats_contrast(msa_frame f, output int at_clip2, output int at_clip, output int moved);
  at_clip2 = 0;
  at_clip = 0;
  moved = 0;
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      int own = split_decode(f.cfg, f.short_px[row*f.width+col], ch, 1);
      int shared = split_decode(f.cfg, f.short_px[row*f.width+col], ch, 0);
      if (own >= int'(f.cfg.clip2_hi)) at_clip2++;
      if (own >= int'(f.cfg.clip_hi)) at_clip++;
      if (msa_log2q4(48'(own)) != msa_log2q4(48'(shared))) moved++;
    end
endfunction

// split triple, split dual sent very-short lines, split triple and a dual frame, each bank read
// through the window during the next frame
task automatic test_split_stats();
  msa_frame frames[4];
  regs_stats_t expected[3];
  msa_cfg_t cfg;
  sink_ready_permille = 950;
  for (int n = 0; n < 3; n++) begin
    int at_clip2;
    int at_clip;
    int moved;
    cfg = split_cfg(64, 48, n != 1);
    cfg.stats_en = 1;
    cfg.zone_width = 12'd16;
    cfg.zone_height = 12'd12;
    frames[n] = split_frame($sformatf("split_stats%0d_%s", n, n != 1 ? "triple" : "dual"), cfg, 1, 0, n);
    split_light_block(frames[n]);
    split_stats_contrast(frames[n], at_clip2, at_clip, moved);
    $display("%s: %0d short pixels at CLIP2_HI, %0d at CLIP_HI, %0d short bins moved by the capture's black level",
             frames[n].name, at_clip2, at_clip, moved);
    tb_check(at_clip2 != at_clip && moved != 0, $sformatf("%s cannot tell the split statistics rules", frames[n].name));
    expected[n] = split_model_stats(frames[n]);
  end
  cfg = base_cfg(64, 48, 4);
  cfg.stats_en = 1;
  frames[3] = make_frame("split_stats_next", cfg, SCENE_NATURAL);
  foreach (frames[i]) frames[i].predict(FRONT);

  write_cfg(frames[0].pending);
  for (int n = 0; n < 4; n++) begin
    longint unsigned sofs = in_sof_count;
    clear_events();
    fork
      u_sensor.send_frame_then_blank(frames[n]);
      begin
        logic [31:0] data;
        while (in_sof_count == sofs) @(posedge aclk);
        repeat (2) @(posedge aclk);
        if (n + 1 < 4) write_cfg(frames[n+1].pending);
        if (n > 0) begin
          regs_check_window(expected[n-1], $sformatf("bank of %s read during %s", frames[n-1].name, frames[n].name));
          u_apb.read(MSA_REG_EVENT, data);
          tb_check(data[MSA_EV_FRAME_DONE] == 0,
                   $sformatf("%s ended before the window reads did, so they are not all from its frame time",
                             frames[n].name));
        end
      end
    join
    regs_check_frame(frames[n]);
    expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR));
  end
endtask

// cover stimulus

// Lost lines of each capture, both fallbacks, and STATUS.SPLIT through split dual, split triple and
// a staggered frame. Each frame's run mode and verdict come from the model's line checks.
task automatic test_split_cover();
  msa_frame frames[$];
  msa_frame f;
  int bad = 0;
  sink_ready_permille = 950;
  frames.push_back(split_frame("cover_split_triple", split_cfg(64, 16, 1), 0));
  for (int exposure = 0; exposure < 3; exposure++) begin
    f = split_frame($sformatf("cover_lost_%s", exposure_prefix(exposure)), split_cfg(64, 16, 1), 0);
    f.drop_line(exposure, 5 + 2 * exposure);
    frames.push_back(f);
  end
  f = split_frame("cover_dual_lost_S", split_cfg(64, 16, 0), 0);
  f.drop_line(1, 6);
  frames.push_back(f);

  // a split dual frame fed the high gain alone, a split triple frame fed two captures
  f = split_frame("cover_to_linear", split_cfg(64, 16, 0), 0);
  build_lines(f, slot_for(f.width), 4, 1);
  frames.push_back(f);
  f = split_frame("cover_to_dual", split_cfg(64, 16, 1), 0);
  f.send_vshort = 0;
  build_split_lines(f, slot_for(f.width), 4, 0);
  frames.push_back(f);
  frames.push_back(make_frame("cover_staggered", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames.push_back(split_frame("cover_split_dual", split_cfg(64, 16, 0), 0));

  foreach (frames[i]) begin
    void'(frames[i].follow_order());
    if (frames[i].expect_kind == EXPECT_BAD) bad++;
    $display("%s: %s, %s", frames[i].name, expect_name(frames[i].expect_kind),
             frames[i].linear ? "linear" : frames[i].triple ? "triple" : "dual");
  end
  tb_check(bad == 4, $sformatf("the model finds %0d bad frames, 4 lost lines were planned", bad));
  tb_check(frames[5].linear && !frames[6].linear && !frames[6].triple,
           "the model does not take the fallbacks to linear and to split dual");
  clear_counters();
  clear_events();
  run_and_check(frames);
  expect_counter(MSA_CNT_ORDER, 4, 4);
  expect_counter(MSA_CNT_BAD_FRAME, 4, 4);
  expect_events(event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_ORDER_ERR) |
                event_bit(MSA_EV_FRAME_BAD), event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_CFG_ERR));
endtask

task automatic run_split2_test(string name);
  case (name)
    "split_targets": fork test_split_targets(); join
    "split_tnr_targets": fork test_split_tnr_targets(); join
    "split_rows": fork test_split_rows(); join
    "split_clip": fork test_split_clip(); join
    "split_static": fork test_split_static(); join
    "split_ramp": fork test_split_ramp(); join
    "split_review": fork test_split_review(); join
    "split_stats": fork test_split_stats(); join
    "split_cover": fork test_split_cover(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
