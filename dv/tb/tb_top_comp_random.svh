// constrained-random frames with compressed reference rows

function automatic bit is_comp_random_test(string name);
  return name inside {"comprand_rows", "comprand_modes", "comprand_switch", "comprand_q", "comprand_commit",
                      "comprand_demand"};
endfunction

// row content
typedef enum int {
  COMPRAND_FLAT,
  COMPRAND_RAMP,
  COMPRAND_SLOPE,
  COMPRAND_GRAIN,
  COMPRAND_NOISE,
  COMPRAND_SATURATED
} comprand_row_e;

// the gain of every pixel: follow the input (k 256), keep the reference (k 0), or a blend that keeps
// at least 96/256 of the reference, so that a wrongly decoded code shows in the output
typedef enum int {
  COMPRAND_FOLLOW,
  COMPRAND_HOLD,
  COMPRAND_BLEND
} comprand_gain_e;

// memory and sink timing of one group of frames
typedef struct {
  int read_min;
  int read_max;
  int write_min;
  int write_max;
  int ready_permille;
  int beat_permille;
  int sink_permille;
  int hold_clocks;
  int hold_period;
} comprand_timing_t;

// reference validity and the key of the frame before, kept apart from the model
bit comprand_valid;
bit comprand_have_prev;
msa_cfg_t comprand_prev;

// what the rows of the test exercised
int comprand_rows_seen;
int comprand_one_beat_rows;
int comprand_full_rows;
int comprand_coded_rows;
int comprand_raw_start_rows;
int comprand_varied_frames;
int comprand_block_widths[17];
int comprand_plain_blocks;
int comprand_filtering_frames;
int comprand_reference_shown;
int comprand_frames_done;
int comprand_irq_clocks;

function automatic int comprand_clip(int code);
  return (code < 0) ? 0 : (code > 4095) ? 4095 : code;
endfunction

function automatic comprand_row_e comprand_draw_row(int flat_weight, int noise_weight);
  int pick = stim_range(0, 99);
  if (pick < flat_weight) return COMPRAND_FLAT;
  pick -= flat_weight;
  if (pick < noise_weight) return COMPRAND_NOISE;
  case (stim_range(0, 6))
    0, 1: return COMPRAND_RAMP;
    2, 3: return COMPRAND_GRAIN;
    4, 5: return COMPRAND_SLOPE;
    default: return COMPRAND_SATURATED;
  endcase
endfunction

// Every row gets a kind of its own. The short and very-short codes are the long radiance over the
// ratios, so that the merge sees no motion outside noisy and saturated rows. A slope falls by one
// code every few pixels, so that neighbours of a colour differ by one or two reference codes.
function automatic void comprand_fill(msa_frame f, int flat_weight, int noise_weight);
  msa_scene scene = new(f.cfg);
  real ratio = ratio_real(f.cfg);
  real ratio_vs = ratio_vs_real(f.cfg);
  for (int row = 0; row < f.height; row++) begin
    comprand_row_e kind = comprand_draw_row(flat_weight, noise_weight);
    int level = stim_range(40, 2400);
    int magnitude = stim_range(1, 400);
    int slope = (stim_range(0, 1) == 0) ? magnitude : -magnitude;
    int run = stim_range(6, 40);
    int grain = stim_range(1, 48);
    for (int col = 0; col < f.width; col++) begin
      int i = row * f.width + col;
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      int code;
      real radiance;
      case (kind)
        COMPRAND_FLAT: code = level;
        COMPRAND_RAMP: code = comprand_clip(level + (slope * col) / 100);
        COMPRAND_SLOPE: code = comprand_clip(level - col / run);
        COMPRAND_GRAIN: code = comprand_clip(level + stim_range(0, 2 * grain) - grain);
        COMPRAND_SATURATED: code = 4095 - stim_range(0, 3);
        default: code = stim_range(0, 4095);
      endcase
      f.long_px[i] = msa_code_t'(code);
      radiance = real'(scene.lut[ch][code]);
      case (kind)
        COMPRAND_NOISE: begin
          f.short_px[i] = msa_code_t'(stim_range(0, 4095));
          f.vshort_px[i] = msa_code_t'(stim_range(0, 4095));
        end
        COMPRAND_SATURATED: begin
          f.short_px[i] = msa_code_t'(stim_range(2000, 4095));
          f.vshort_px[i] = msa_code_t'(stim_range(500, 2000));
        end
        default: begin
          f.short_px[i] = scene.code_for(ch, radiance / ratio);
          f.vshort_px[i] = scene.code_for(ch, radiance / ratio_vs);
        end
      endcase
    end
  end
endfunction

// geometry: narrow, odd-looking and full widths, the full width with few rows
function automatic msa_cfg_t comprand_geometry(msa_cfg_t cfg, bit wide_allowed, bit tall, int pick = -1);
  int width;
  int height;
  if (pick < 0) pick = stim_range(0, 11);
  case (pick)
    0: width = 8;
    1: width = 16;
    2: width = 8 * stim_range(3, 19);
    3: width = 136;
    4: width = 8 * stim_range(17, 47);
    5: width = wide_allowed ? 3840 : 1000;
    6: width = wide_allowed ? 8 * stim_range(240, 479) : 8 * stim_range(48, 127);
    7: width = 1000;
    default: width = 8 * stim_range(2, 95);
  endcase
  if (width > 1024) height = stim_range(3, 4);
  else if (tall) height = stim_range(10, 18);
  else height = stim_range(3, (width > 256) ? 10 : 16);
  cfg.width = 12'(width);
  cfg.height = 12'(height);
  cfg.stagger = 6'(stim_range(1, height - 1 < 32 ? height - 1 : 32));
  cfg.ref_stride = 24'(((2 * width + 255) / 256) * 256 + 256 * stim_range(0, 2));
  return cfg;
endfunction

function automatic msa_cfg_t comprand_gain(msa_cfg_t cfg, comprand_gain_e gain);
  case (gain)
    COMPRAND_FOLLOW: comp_fixed_k(cfg, 256);
    COMPRAND_HOLD: comp_fixed_k(cfg, 0);
    default: begin
      cfg.k_min = 9'(stim_range(0, 64));
      cfg.k_max = 9'(stim_range(96, 160));
    end
  endcase
  return cfg;
endfunction

function automatic comprand_gain_e comprand_draw_gain(int follow_weight);
  int pick = stim_range(0, 99);
  if (pick < follow_weight) return COMPRAND_FOLLOW;
  if (pick < follow_weight + 15) return COMPRAND_HOLD;
  return COMPRAND_BLEND;
endfunction

// Frame mode on top of a configuration; STAGGER and STAGGER_VS are drawn so that no value is clamped.
function automatic msa_cfg_t comprand_mode(msa_cfg_t cfg, string mode);
  int top = (int'(cfg.height) - 1 < 32) ? int'(cfg.height) - 1 : 32;
  msa_cfg_t split_set = split_cfg(int'(cfg.width), int'(cfg.height), mode == "split_triple");
  msa_cfg_t reset = msa_model_default_cfg();
  cfg.triple = 0;
  cfg.split = 0;
  cfg.lfm = 0;
  cfg.linear_force = 0;
  cfg.stagger_vs = reset.stagger_vs;
  cfg.ratio_vs = reset.ratio_vs;
  cfg.clip2_lo = reset.clip2_lo;
  cfg.clip2_hi = reset.clip2_hi;
  cfg.clip2_gain = reset.clip2_gain;
  cfg.clip2_shift = reset.clip2_shift;
  cfg.black_s = reset.black_s;
  cfg.black_vs = reset.black_vs;
  for (int ch = 0; ch < 4; ch++) cfg.black_level[ch] = 16'd0;
  cfg.stagger = 6'(stim_range(1, top));
  case (mode)
    "linear": cfg.linear_force = 1;
    "triple": begin
      msa_cfg_t triple_set;
      int stagger = stim_range(1, top - 1);
      int room = top - stagger;
      int stagger_vs = stim_range(1, room < 8 ? room : 8);
      logic [15:0] ratio_vs = 16'(stim_range(int'(cfg.ratio), 16'h8000));
      triple_set = triple_cfg(int'(cfg.width), int'(cfg.height), stagger, stagger_vs, cfg.ratio, ratio_vs);
      cfg.triple = 1;
      cfg.lfm = stim_range(0, 1);
      cfg.stagger = 6'(stagger);
      cfg.stagger_vs = 4'(stagger_vs);
      cfg.ratio_vs = ratio_vs;
      cfg.mot2_a = triple_set.mot2_a;
      cfg.mot2_b = triple_set.mot2_b;
    end
    "split_dual", "split_triple": begin
      cfg.split = 1;
      cfg.triple = split_set.triple;
      cfg.lfm = stim_range(0, 1);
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
    end
    default: ;
  endcase
  return cfg;
endfunction

function automatic comprand_timing_t comprand_draw_timing(bit holds);
  comprand_timing_t t;
  case (stim_range(0, 5))
    0: {t.read_min, t.read_max} = {32'd1, 32'd4};
    1: {t.read_min, t.read_max} = {32'd1000, 32'd1000};
    2: {t.read_min, t.read_max} = {32'd1, 32'd2000};
    3: {t.read_min, t.read_max} = {32'd1500, 32'd4000};
    default: {t.read_min, t.read_max} = {32'd50, 32'd1000};
  endcase
  case (stim_range(0, 5))
    0: {t.write_min, t.write_max} = {32'd1, 32'd4};
    1: {t.write_min, t.write_max} = {32'd1000, 32'd1000};
    2: {t.write_min, t.write_max} = {32'd1, 32'd2000};
    3: {t.write_min, t.write_max} = {32'd2000, 32'd5000};
    default: {t.write_min, t.write_max} = {32'd50, 32'd1000};
  endcase
  t.ready_permille = (stim_range(0, 2) == 0) ? 300 : (stim_range(0, 1) == 0) ? 900 : 1000;
  t.beat_permille = (stim_range(0, 2) == 0) ? 400 : (stim_range(0, 1) == 0) ? 950 : 1000;
  t.sink_permille = (stim_range(0, 2) == 0) ? 1000 : (stim_range(0, 1) == 0) ? 950 : 700;
  t.hold_clocks = (holds && stim_range(0, 2) == 0) ? stim_range(100, 1500) : 0;
  t.hold_period = 4 * t.hold_clocks + stim_range(0, 4 * t.hold_clocks);
  return t;
endfunction

function automatic comprand_timing_t comprand_fast_timing(comprand_timing_t t);
  t.read_min = 1;
  t.read_max = 4;
  t.write_min = 1;
  t.write_max = 4;
  t.ready_permille = 1000;
  t.beat_permille = 1000;
  t.hold_clocks = 0;
  return t;
endfunction

// Line slot at half the rate that the memory allows, so that the stagger buffer never fills: reads
// run at most LA_MAX + 1 bursts ahead, writes WR_MAX bursts (four at most fit the write room), each
// over its longest latency, and held writes take their share of the time.
function automatic int comprand_slot(msa_cfg_t cfg, comprand_timing_t t);
  int burst_pixels = (int'(cfg.width) < 128) ? int'(cfg.width) : 128;
  int row_bursts = (int'(cfg.width) + 127) / 128;
  int reads = (cfg.la_max == 0 ? 1 : int'(cfg.la_max)) + 1;
  int writes = (cfg.wr_max == 0 ? 1 : int'(cfg.wr_max));
  int bus = (t.ready_permille < t.beat_permille) ? t.ready_permille : t.beat_permille;
  real rate = 1.0;
  if (reads > 2 * row_bursts) reads = 2 * row_bursts;
  if (writes > 4) writes = 4;
  if (real'(reads * burst_pixels) / real'(t.read_max + 64) < rate)
    rate = real'(reads * burst_pixels) / real'(t.read_max + 64);
  if (real'(writes * burst_pixels) / real'(t.write_max + 64) < rate)
    rate = real'(writes * burst_pixels) / real'(t.write_max + 64);
  if (8.0 * real'(bus) / 1000.0 < rate) rate = 8.0 * real'(bus) / 1000.0;
  rate = rate * real'(t.sink_permille) / 1000.0 / 2.0;
  if (t.hold_clocks != 0) rate = rate * real'(t.hold_period - t.hold_clocks) / real'(t.hold_period);
  return int'(real'(cfg.width) / rate) + 800;
endfunction

function automatic int comprand_frame_clocks(msa_tnr_frame f, int slot);
  int slots = f.split ? f.height : f.height + int'(f.cfg.stagger) + (f.triple ? int'(f.cfg.stagger_vs) : 0);
  return slots * slot + f.vblank;
endfunction

// filtering expected of a frame entering the pipeline after every frame before it ended good
function automatic msa_filter_e comprand_expect_filter(msa_cfg_t cfg);
  bit same = comprand_have_prev && cfg.width == comprand_prev.width && cfg.height == comprand_prev.height &&
             cfg.ref_base == comprand_prev.ref_base && cfg.ref_stride == comprand_prev.ref_stride &&
             cfg.ref_nseg == comprand_prev.ref_nseg && cfg.refc == comprand_prev.refc &&
             cfg.ref_comp == comprand_prev.ref_comp;
  bit filters = cfg.enable && cfg.tnr_en && comprand_valid && same;
  comprand_prev = cfg;
  comprand_have_prev = 1;
  comprand_valid = cfg.tnr_en;
  return filters ? FILTER_ALL : FILTER_NONE;
endfunction

function automatic msa_tnr_frame comprand_frame(string name, msa_cfg_t pending, int flat_weight,
                                                int noise_weight);
  msa_tnr_frame f = new(name, pending);
  tb_check(!f.cfg_err, $sformatf("%s: the test drew a configuration that the commit clamps", name));
  comprand_fill(f, flat_weight, noise_weight);
  f.filter = comprand_expect_filter(f.cfg);
  f.ref_valid_after = f.cfg.tnr_en;
  return f;
endfunction

function automatic void comprand_apply_timing(comprand_timing_t t);
  u_mem.set_latency(t.read_min, t.read_max, t.write_min, t.write_max);
  u_mem.ready_permille = t.ready_permille;
  u_mem.beat_permille = t.beat_permille;
  sink_ready_permille = t.sink_permille;
endfunction

// Frames back to back. The next frame's registers are written after each start of frame, and with
// a decoy, CTRL is first written with REF_COMP inverted, which the full write then takes back
// before the next start of frame.
task automatic comprand_send(msa_tnr_frame frames[$], bit decoys[$]);
  foreach (frames[i]) tnr_prepare(frames[i]);
  write_cfg(frames[0].pending);
  for (int i = 0; i < frames.size(); i++) begin
    longint unsigned sofs = in_sof_count;
    bit running = 1;
    fork
      begin
        u_sensor.send_frame_then_blank(frames[i]);
        running = 0;
      end
      if (i + 1 < frames.size()) begin
        while (in_sof_count == sofs && running) @(posedge aclk);
        if (decoys[i+1]) begin
          msa_cfg_t decoy = frames[i+1].pending;
          decoy.ref_comp = !decoy.ref_comp;
          u_apb.write(MSA_REG_CTRL, refcomp_ctrl(decoy));
          repeat (stim_range(1, 200)) @(posedge aclk);
        end
        write_cfg(frames[i+1].pending);
      end
    join
  end
endtask

// AWREADY and WREADY held low for a while in every period, until stopped
task automatic comprand_hold_writes(comprand_timing_t t, ref bit running);
  while (running) begin
    int wait_clocks = t.hold_period - t.hold_clocks;
    if (t.hold_clocks == 0) begin
      @(posedge aclk);
      continue;
    end
    for (int c = 0; c < wait_clocks && running; c++) @(posedge aclk);
    u_mem.hold_writes = running;
    for (int c = 0; c < t.hold_clocks && running; c++) @(posedge aclk);
    u_mem.hold_writes = 0;
  end
  u_mem.hold_writes = 0;
endtask

// stored rows of a checked compressed frame, by the model's table and the block widths of its codes
function automatic void comprand_tally(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  int blocks = f.width / 8;
  int shortest = blocks;
  int longest = 0;
  logic [15:0] codes[];
  if (r == null || !r.comp || !r.table_set) return;
  refcomp_written_codes(f, codes);
  for (int row = 0; row < f.height; row++) begin
    refcomp_row encoded = refcomp_encode(codes, row * f.width, f.width);
    tb_check(encoded.length == r.lengths[row] && encoded.raw_start == r.raw_starts[row],
             $sformatf("%s: row %0d encodes to %0d beats, raw start %0d, and in the model to %0d, %0d", f.name, row,
                       encoded.length, encoded.raw_start, r.lengths[row], r.raw_starts[row]));
    void'(refcomp_model_agrees(encoded, codes, row * f.width, $sformatf("%s: row %0d", f.name, row)));
    comprand_rows_seen++;
    comprand_one_beat_rows += (r.lengths[row] == 1);
    comprand_full_rows += (r.lengths[row] == blocks);
    comprand_coded_rows += (r.raw_starts[row] == blocks);
    comprand_raw_start_rows += (r.raw_starts[row] < blocks);
    if (r.lengths[row] < shortest) shortest = r.lengths[row];
    if (r.lengths[row] > longest) longest = r.lengths[row];
    foreach (encoded.block_width[k]) begin
      if (encoded.block_width[k] < 0) comprand_plain_blocks++;
      else comprand_block_widths[encoded.block_width[k]]++;
    end
  end
  comprand_varied_frames += (shortest != longest);
  $display("%s: rows of %0d to %0d beats of %0d", f.name, shortest, longest, blocks);
endfunction

// one group of frames sent back to back, then drained and checked
task automatic comprand_group(msa_tnr_frame frames[$], bit decoys[$], comprand_timing_t t, bit q_probe);
  bit running = 1;
  msa_tnr_frame last = frames[frames.size()-1];
  comprand_apply_timing(t);
  foreach (frames[i]) begin
    msa_tnr_frame f = frames[i];
    $display("%s: %0dx%0d %s%s%s, STAGGER %0d STAGGER_VS %0d, TNR_EN %0d REF_COMP %0d, K %0d to %0d, LA_MAX %0d WR_MAX %0d, stride %0h, %s%s",
             f.name, f.width, f.height, f.split ? "split " : "", f.linear ? "linear" : f.triple ? "triple" : "dual",
             f.cfg.lfm ? " LFM" : "", f.cfg.stagger, f.cfg.stagger_vs, f.cfg.tnr_en, f.cfg.ref_comp, f.cfg.k_min,
             f.cfg.k_max, f.cfg.la_max, f.cfg.wr_max, f.cfg.ref_stride, filter_name(f.filter),
             decoys[i] ? ", REF_COMP decoy" : "");
  end
  $display("timing: read %0d to %0d, write %0d to %0d, ready %0d, beats %0d, sink %0d, writes held %0d in %0d",
           t.read_min, t.read_max, t.write_min, t.write_max, t.ready_permille, t.beat_permille, t.sink_permille,
           t.hold_clocks, t.hold_period);
  fork
    begin
      fork
        comprand_send(frames, decoys);
        // right after the last beat, in the last frame's blanking, the last rows' writes are still
        // outstanding
        if (q_probe) begin
          int unsigned outstanding;
          bit accepted;
          drain(tnr_good_beats(frames), 0);
          outstanding = axi_writes_outstanding;
          q_request(accepted);
          $display("quiescence request after the last beat: %0d writes outstanding, %s", outstanding,
                   accepted ? "accepted" : "denied");
          tb_check(outstanding != 0, "no write outstanding after the last beat, so the case was not exercised");
          tb_check(!accepted, "quiescence accepted while write responses were outstanding");
          q_exit();
          expect_events(event_bit(MSA_EV_Q_DENY), 0);
          u_apb.write(MSA_REG_EVENT, event_bit(MSA_EV_Q_DENY));
        end
      join
      drain(tnr_good_beats(frames), 64);
      tnr_settle();
      running = 0;
    end
    comprand_hold_writes(t, running);
  join
  axi_quiet = 1;
  tnr_check_sequence(frames);
  comp_check_row_starts(frames);
  foreach (frames[i]) begin
    comprand_tally(frames[i]);
    if (frames[i].filter == FILTER_ALL) begin
      int shown = 0;
      foreach (frames[i].beats[k]) shown += (frames[i].beats[k] !== frames[i].merged[k]);
      comprand_filtering_frames++;
      comprand_reference_shown += (shown != 0);
    end
  end
  comprand_frames_done += frames.size();
  tnr_check_status(last);
  expect_events(event_bit(MSA_EV_FRAME_DONE) | event_bit(MSA_EV_FRAME_START),
                ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_Q_DENY) |
                event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL));
  tb_check(irq === 1'b0 && comprand_irq_clocks == 0, $sformatf("irq high for %0d clocks", comprand_irq_clocks));
  clear_events();
endtask

// a quiescence request between groups, with the tracker empty
task automatic comprand_q_stop();
  bit accepted;
  q_request(accepted);
  tb_check(accepted, "quiescence request between compressed frames, with the tracker empty, was denied");
  if (accepted) begin
    tnr_stopped_window();
    repeat (stim_range(0, 2000)) @(posedge aclk);
  end
  q_exit();
  axi_quiet = 1;
endtask

task automatic test_comprand(string focus);
  int groups;
  int frame_index = 0;
  int q_stops = 0;
  int q_probes = 0;
  int format_changes = 0;
  int decoy_count = 0;
  int settled_changes = 0;
  int last_change = -2;
  bit stop_watch = 0;
  bit wide = (focus == "rows" || focus == "switch");
  msa_cfg_t cfg;
  if (!FRONT) begin
    tb_error("reference compression is in the front variant only");
    return;
  end
  if (!$value$plusargs("groups=%d", groups)) groups = 5;
  tnr_begin();
  tnr_expect_change = 0;
  comprand_valid = 0;
  comprand_have_prev = 0;
  refcomp_stored = null;
  u_apb.write(MSA_REG_IRQ_ENABLE, ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  fork
    while (!stop_watch) begin
      @(posedge aclk);
      comprand_irq_clocks += (irq === 1'b1);
    end
  join_none
  // the rows test starts narrow and mostly flat, where rows take one beat, and ends at the full width
  cfg = comprand_geometry(comp_cfg(64, 8, 2), wide, focus == "modes", (focus == "rows") ? stim_range(0, 2) : -1);

  for (int g = 0; g < groups; g++) begin
    msa_tnr_frame frames[$];
    bit decoys[$];
    comprand_timing_t t = comprand_draw_timing(focus != "q");
    int count = (focus == "q") ? stim_range(1, 2) : stim_range(2, 4);
    bit q_probe = (focus == "q") && (g % 2 == 1);
    int longest = 0;
    if (focus == "rows" && g == groups - 1) cfg = comprand_geometry(cfg, 1, 0, stim_range(5, 6));
    else if (g > 0 && stim_range(0, 2) == 0) cfg = comprand_geometry(cfg, wide, focus == "modes");
    if (q_probe) begin
      t.write_min = 1000;
      t.write_max = 2000;
    end

    for (int i = 0; i < count; i++) begin
      msa_cfg_t frame_cfg = cfg;
      msa_tnr_frame f;
      string modes[5] = '{"dual", "triple", "split_dual", "split_triple", "linear"};
      string mode = "dual";
      bit changed;
      frame_cfg.la_max = 4'(stim_range(0, 15));
      frame_cfg.wr_max = 4'(stim_range(0, 15));
      frame_cfg = comprand_gain(frame_cfg, comprand_draw_gain(focus == "rows" ? 30 : 15));
      if (focus == "modes") mode = modes[stim_range(0, 9) == 0 ? 4 : stim_range(0, 3)];
      else if (stim_range(0, 5) == 0) mode = modes[stim_range(1, 3)];
      frame_cfg = comprand_mode(frame_cfg, mode);
      if (focus == "switch") begin
        if (stim_range(0, 2) == 0) cfg.ref_comp = !cfg.ref_comp;
        frame_cfg.ref_comp = cfg.ref_comp;
        frame_cfg.tnr_en = (stim_range(0, 9) != 0);
        if (stim_range(0, 19) == 0) begin
          int entry = stim_range(1, 14);
          frame_cfg.refc[entry].shift = 5'(stim_range(2, 14));
        end
      end
      changed = comprand_have_prev && frame_cfg.ref_comp != comprand_prev.ref_comp;
      f = comprand_frame($sformatf("%s%0d", focus, frame_index), frame_cfg,
                         (focus == "rows") ? ((g == 0) ? 70 : 35) : 25, (focus == "rows") ? 20 : 10);
      frame_index++;
      format_changes += changed;
      // the frame after a change filters in the new format
      if (f.filter == FILTER_ALL && last_change == frame_index - 2) settled_changes++;
      if (changed) last_change = frame_index - 1;
      frames.push_back(f);
      decoys.push_back(focus == "switch" && i > 0 && stim_range(0, 2) == 0);
      decoy_count += decoys[i];
    end

    // slots for the group's timing, or fast memory when the frames would run too long
    foreach (frames[i]) begin
      int clocks = comprand_frame_clocks(frames[i], comprand_slot(frames[i].cfg, t));
      if (clocks > longest) longest = clocks;
    end
    if (longest > 200000 && !q_probe) t = comprand_fast_timing(t);
    foreach (frames[i]) begin
      int slot = comprand_slot(frames[i].cfg, t);
      build_lines(frames[i], slot, 4, 0);
      // a short blanking makes the next start of frame commit while this frame still drains
      frames[i].vblank = (stim_range(0, 1) == 0) ? stim_range(64, 400) : slot;
    end
    comprand_group(frames, decoys, t, q_probe);
    q_probes += q_probe;
    if (focus == "q" || stim_range(0, 5) == 0) begin
      comprand_q_stop();
      q_stops++;
    end
  end
  stop_watch = 1;

  // what the stimulus reached
  $display("rows: %0d checked, %0d of one beat, %0d at full length, %0d coded throughout, %0d with a raw start",
           comprand_rows_seen, comprand_one_beat_rows, comprand_full_rows, comprand_coded_rows,
           comprand_raw_start_rows);
  $display("blocks: %0d plain, coded by width 0 to 16: %p", comprand_plain_blocks, comprand_block_widths);
  $display("frames: %0d, %0d filtering, %0d with the reference seen in the output, %0d with rows of varied length, %0d format changes (%0d followed by a filtering frame), %0d decoys, %0d quiescence stops, %0d denied probes",
           comprand_frames_done, comprand_filtering_frames, comprand_reference_shown, comprand_varied_frames,
           format_changes, settled_changes, decoy_count, q_stops, q_probes);
  tb_check(comprand_reference_shown != 0, "no filtering frame showed its decoded reference in the output");
  tb_check(comprand_rows_seen != 0 && comprand_varied_frames != 0, "no compressed frame held rows of varied length");
  case (focus)
    "rows": begin
      tb_check(comprand_one_beat_rows != 0, "no row of one beat, so the case was not exercised");
      tb_check(comprand_raw_start_rows != 0 && comprand_coded_rows != 0,
               "rows were not both coded throughout and with a raw start");
    end
    "switch":
      tb_check(format_changes >= 2 && settled_changes != 0 && decoy_count != 0,
               "REF_COMP did not change between frames, or no frame filtered in the new format");
    "q": tb_check(q_stops == groups && q_probes != 0, "the quiescence requests were not made");
    default: ;
  endcase
  expect_counter(MSA_CNT_FRAME, comprand_frames_done, comprand_frames_done);
  expect_counter(MSA_CNT_CFG, 0, 0);
  expect_counter(MSA_CNT_REF_FMT, 0, 0);
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  comp_end();
endtask

// CTRL written with REF_COMP inverted so that the write completes from one clock before to one clock
// after the start of frame's commit. A write that completes in a clock before the commit is part of
// it, and one that completes in the clock of the commit or later goes to the next frame.
task automatic comprand_aimed(msa_tnr_frame written, msa_tnr_frame aimed, int offset, output msa_tnr_frame taken,
                              output longint distance);
  logic [31:0] rdata;
  bit slverr;
  int lead;
  longint landed;
  int sofs;
  write_cfg(written.pending);
  // a write of the value held measures the wait states
  u_apb.transfer(1, MSA_REG_CTRL, refcomp_ctrl(written.pending), 4'hF, rdata, slverr);
  lead = offset - int'(u_apb.last_wait_states);
  sofs = in_sof_cycles.size();
  taken = null;
  @(posedge aclk);
  fork
    begin
      repeat ((lead < 0) ? -lead : 0) @(posedge aclk);
      u_sensor.send_frame_then_blank(written);
    end
    begin
      repeat ((lead > 0) ? lead : 0) @(posedge aclk);
      u_apb.transfer(1, MSA_REG_CTRL, refcomp_ctrl(aimed.pending), 4'hF, rdata, slverr, 1);
      landed = longint'(cycle);
      tb_check(!slverr, "aimed write of CTRL ended with PSLVERR");
      while (in_sof_cycles.size() == sofs) @(posedge aclk);
      distance = landed - longint'(in_sof_cycles[sofs]);
      // The frame does not filter, so its first request is a write of row 0, well after this point.
      taken = (distance < 0) ? aimed : written;
      taken.filter = comprand_expect_filter(taken.cfg);
      tb_check(taken.filter == FILTER_NONE, "the aimed frame was drawn to filter");
      tnr_prepare(taken);
      tnr_enter(taken);
      $display("%s: CTRL write completed %0d clocks from the commit, REF_COMP %0d committed", taken.name, distance,
               taken.cfg.ref_comp);
    end
  join
  tnr_wait(taken);
  tnr_finish(taken);
endtask

// rounds of three frames: one without TNR_EN, so that the next does not filter whatever its format,
// the aimed frame, and a frame written with the aimed format, which filters only if the aimed frame
// took it
task automatic test_comprand_commit();
  int rounds;
  int taken_count[2];
  msa_cfg_t cfg;
  if (!FRONT) begin
    tb_error("reference compression is in the front variant only");
    return;
  end
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  tnr_begin();
  tnr_expect_change = 0;
  comprand_valid = 0;
  comprand_have_prev = 0;
  refcomp_stored = null;
  cfg = comprand_geometry(comp_cfg(64, 8, 2), 0, 0, stim_range(0, 4));
  for (int round = 0; round < rounds; round++) begin
    comprand_timing_t t = comprand_draw_timing(0);
    bit format = stim_range(0, 1);
    int offset = stim_range(0, 2) - 1;
    msa_cfg_t off = cfg;
    msa_cfg_t written = cfg;
    msa_cfg_t aimed;
    msa_tnr_frame opener;
    msa_tnr_frame as_written;
    msa_tnr_frame as_aimed;
    msa_tnr_frame taken;
    msa_tnr_frame after;
    longint distance;
    int slot;
    if (round > 0 && stim_range(0, 2) == 0) cfg = comprand_geometry(cfg, 0, 0);
    t = comprand_fast_timing(t);
    comprand_apply_timing(t);
    off = cfg;
    off.tnr_en = 0;
    off.ref_comp = !format;
    written = comprand_gain(cfg, comprand_draw_gain(15));
    written.ref_comp = format;
    aimed = written;
    aimed.ref_comp = !format;
    slot = comprand_slot(written, t);

    opener = comprand_frame($sformatf("round%0d_off", round), off, 25, 10);
    build_lines(opener, slot, 4, 0);
    opener.vblank = slot;
    tnr_run(opener);

    as_written = new($sformatf("round%0d_aimed", round), written);
    as_aimed = new($sformatf("round%0d_aimed", round), aimed);
    comprand_fill(as_written, 25, 10);
    as_aimed.long_px = as_written.long_px;
    as_aimed.short_px = as_written.short_px;
    as_aimed.vshort_px = as_written.vshort_px;
    build_lines(as_written, slot, 4, 0);
    as_written.vblank = slot;
    as_aimed.lines = as_written.lines;
    as_aimed.vblank = slot;
    as_written.ref_valid_after = 1;
    as_aimed.ref_valid_after = 1;
    comprand_aimed(as_written, as_aimed, offset, taken, distance);
    tb_check(distance >= -3 && distance <= 3, $sformatf("the aimed write completed %0d clocks from the commit",
                                                        distance));
    taken_count[distance < 0]++;

    // the pending set keeps the aimed format
    after = comprand_frame($sformatf("round%0d_after", round), aimed, 25, 10);
    build_lines(after, slot, 4, 0);
    after.vblank = slot;
    tb_check(after.filter == ((distance < 0) ? FILTER_ALL : FILTER_NONE),
             $sformatf("%s: %s expected after the aimed frame took REF_COMP %0d", after.name, filter_name(after.filter),
                       taken.cfg.ref_comp));
    tnr_run(after);
  end
  $display("aimed writes: %0d part of the commit, %0d after it", taken_count[1], taken_count[0]);
  tb_check(taken_count[0] != 0 && taken_count[1] != 0, "the aimed writes did not fall on both sides of the commit");
  expect_counter(MSA_CNT_FRAME, 3 * rounds, 3 * rounds);
  expect_counter(MSA_CNT_CFG, 0, 0);
  comp_end();
endtask

// Rows of one beat and write responses after 15,000 to 25,000 clocks, so that writes hold 15 tracker
// entries while look-ahead reads may take none of them, and the head asks for the demand read of
// the next row, which must take the last entry.
task automatic test_comprand_demand();
  int frames_count;
  int width = 8 * stim_range(1, 19);
  int reserved = 0;
  msa_cfg_t cfg = comp_cfg(width, 40, stim_range(1, 8));
  msa_tnr_frame frames[$];
  if (!FRONT) begin
    tb_error("reference compression is in the front variant only");
    return;
  end
  if (!$value$plusargs("frames=%d", frames_count)) frames_count = 3;
  tnr_begin();
  tnr_expect_change = 0;
  comprand_valid = 0;
  comprand_have_prev = 0;
  refcomp_stored = null;
  cfg.la_max = 4'd15;
  cfg.wr_max = 4'd15;
  cfg = comprand_gain(cfg, COMPRAND_BLEND);
  u_mem.set_latency(1, 50, 15000, 25000);
  sink_ready_permille = 1000;
  $display("demand reads: %0dx40, STAGGER %0d, flat rows, LA_MAX and WR_MAX 15, writes answered after 15,000 to 25,000 clocks",
           width, cfg.stagger);
  for (int i = 0; i < frames_count; i++) begin
    msa_tnr_frame f = comprand_frame($sformatf("demand%0d", i), cfg, 100, 0);
    build_lines(f, 600, 4, 0);
    // the frame ends only with its last write response, so the next one waits in blanking
    f.vblank = 30000;
    tnr_run(f);
    comprand_tally(f);
    frames.push_back(f);
  end
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    $display("%s: at most %0d writes and %0d bursts outstanding, %0d reads granted with 15 entries taken",
             frames[i].name, r.max_writes_outstanding, r.max_outstanding, r.full_tracker_reads);
    if (frames[i].filter == FILTER_ALL) begin
      int shown = 0;
      foreach (frames[i].beats[k]) shown += (frames[i].beats[k] !== frames[i].merged[k]);
      reserved += r.full_tracker_reads;
      comprand_reference_shown += (shown != 0);
    end
  end
  tb_check(comprand_reference_shown != 0, "no filtering frame showed its decoded reference in the output");
  tb_check(comprand_rows_seen != 0 && comprand_one_beat_rows == comprand_rows_seen,
           $sformatf("%0d of %0d checked rows of one beat", comprand_one_beat_rows, comprand_rows_seen));
  tb_check(reserved != 0, "no read of a filtering frame took the last tracker entry, so the case was not exercised");
  expect_counter(MSA_CNT_FRAME, frames_count, frames_count);
  expect_counter(MSA_CNT_CFG, 0, 0);
  comp_end();
endtask

task automatic run_comp_random_test(string name);
  if (name == "comprand_commit") fork test_comprand_commit(); join
  else if (name == "comprand_demand") fork test_comprand_demand(); join
  else fork test_comprand(name.substr(9, name.len() - 1)); join
endtask
