// motion confidence against the sensor noise model

localparam int MOTION_WIDTH = 256;
localparam int MOTION_HEIGHT = 64;
localparam int MOTION_STAGGER = 4;

// moving bar, in columns: long exposure at MOTION_BAR, short exposure MOTION_SHIFT further right
localparam int MOTION_BAR = 64;
localparam int MOTION_BAR_WIDTH = 16;
localparam int MOTION_SHIFT = 8;
localparam real MOTION_BAR_STEP = 24000.0;

// sensor noise sigma^2 = a x + b per channel, in LSB of each exposure
real motion_noise_a[4] = '{2.0, 1.5, 1.5, 3.0};
real motion_noise_b[4] = '{16.0, 9.0, 9.0, 25.0};

// flagged pixels cluster where neighbours share taps, see motion_still_bound
localparam real MOTION_CORRELATION = 256.0 / 36.0;
localparam real MOTION_SIGMAS = 4.0;

// sensor companding with a 64 LSB pedestal
function automatic void motion_dec_table(ref msa_cfg_t cfg);
  int starts[7] = '{0, 1024, 1536, 2048, 2560, 3072, 3584};
  int values[7] = '{0, 1024, 2048, 4096, 8192, 16384, 32768};
  cfg.dec_nseg = 5'd7;
  for (int i = 0; i < 7; i++) begin
    cfg.dec[i].start_code = 12'(starts[i]);
    cfg.dec[i].start_value = 16'(values[i]);
    cfg.dec[i].shift = 4'(i);
  end
  for (int ch = 0; ch < 4; ch++) cfg.black_level[ch] = 16'd64;
endfunction

// plain leaves MOT_A and MOT_B at the sensor's a and b, without the ratio factors
function automatic msa_cfg_t motion_cfg(int ratio, bit plain);
  msa_cfg_t cfg = base_cfg(MOTION_WIDTH, MOTION_HEIGHT, MOTION_STAGGER);
  cfg.ratio = 16'(ratio * 128);
  cfg.clip_lo = 16'hE000;
  cfg.clip_hi = 16'hF000;
  cfg.clip_gain = 16'd1;
  cfg.clip_shift = 5'd4;
  motion_dec_table(cfg);
  for (int ch = 0; ch < 4; ch++) begin
    real scale_a = plain ? 1.0 : 1.0 + real'(ratio);
    real scale_b = plain ? 1.0 : 1.0 + real'(ratio) * real'(ratio);
    cfg.mot_a[ch] = 24'(longint'(scale_a * motion_noise_a[ch] * 256.0));
    cfg.mot_b[ch] = 32'(longint'(scale_b * motion_noise_b[ch]));
  end
  // the lowest z that can flag sits at 3.01 sigma of the mean difference, see motion_thresholds
  cfg.mot_gain.offset = 12'sd7;
  cfg.mot_gain.gain = 8'd2;
  cfg.mot_gain.shift = 4'd0;
  return cfg;
endfunction

function automatic msa_frame motion_frame(string name, int ratio, bit plain);
  msa_frame f = new(name, motion_cfg(ratio, plain));
  build_lines(f, slot_for(f.width), 4, 0);
  f.vblank = 2 * slot_for(f.width);
  return f;
endfunction

// radiance in long LSB above black for each exposure, equal where nothing moves
function automatic void motion_radiance(bit with_bar, ref real long_rad[], ref real short_rad[]);
  long_rad = new[MOTION_WIDTH * MOTION_HEIGHT];
  short_rad = new[MOTION_WIDTH * MOTION_HEIGHT];
  for (int row = 0; row < MOTION_HEIGHT; row++)
    for (int col = 0; col < MOTION_WIDTH; col++) begin
      int index = row * MOTION_WIDTH + col;
      real base = 14000.0 + 30000.0 * real'(col) / real'(MOTION_WIDTH - 1) + 2000.0 * $sin(0.3 * row + 0.2 * col);
      long_rad[index] = base;
      short_rad[index] = base;
      if (with_bar && col >= MOTION_BAR && col < MOTION_BAR + MOTION_BAR_WIDTH) long_rad[index] += MOTION_BAR_STEP;
      if (with_bar && col >= MOTION_BAR + MOTION_SHIFT && col < MOTION_BAR + MOTION_SHIFT + MOTION_BAR_WIDTH)
        short_rad[index] += MOTION_BAR_STEP;
    end
endfunction

// Shot noise is drawn from its normal approximation. The darkest short pixel at ratio 256 still
// collects about 15 electrons, and its read noise is as large as its shot noise.
function automatic void motion_expose(msa_frame f, real long_rad[], real short_rad[]);
  msa_scene scene = new(f.cfg);
  real ratio = ratio_real(f.cfg);
  foreach (long_rad[i]) begin
    int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(i / f.width), msa_col_idx_t'(i % f.width)));
    real a = motion_noise_a[ch];
    real b = motion_noise_b[ch];
    real short_signal = short_rad[i] / ratio;
    f.long_px[i] = scene.code_for(ch, long_rad[i] + gauss() * $sqrt(a * long_rad[i] + b));
    f.short_px[i] = scene.code_for(ch, short_signal + gauss() * $sqrt(a * short_signal + b));
  end
endfunction

// decode step at a linear level, the larger of the two around the nearest code
function automatic real motion_step(msa_scene scene, int ch, real level);
  int code = int'(scene.code_for(ch, level));
  int up = (code < 4095) ? scene.lut[ch][code+1] - scene.lut[ch][code] : 0;
  int down = (code > 0) ? scene.lut[ch][code] - scene.lut[ch][code-1] : 0;
  return real'(up > down ? up : down);
endfunction

// erfc after Abramowitz and Stegun 7.1.26, absolute error below 1.5e-7
function automatic real motion_erfc(real x);
  real t;
  real poly;
  if (x < 0.0) return 2.0 - motion_erfc(-x);
  t = 1.0 / (1.0 + 0.3275911 * x);
  poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 + t * 1.061405429))));
  return poly * $exp(-x * x);
endfunction

// MOTION is set when ((z - OFFSET) x GAIN) >>> SHIFT >= 1, that is when z >= z_min = OFFSET +
// ceil(2^SHIFT / GAIN). LOG2Q4(x) lies in (16 log2 x - g, 16 log2 x], where g = 16 (log2(1/ln 2) -
// 1/ln 2 + 1) + 1 = 2.377 covers the linear fraction and its truncation. z therefore lies in
// (16 log2(d^2/v) - 2g, 16 log2(d^2/v) + g], so a pixel can be flagged only if d > d_lo(v) =
// sqrt(v 2^((z_min - g) / 16)) and is always flagged if d >= d_hi(v) = sqrt(v 2^((z_min - 1 + 2g) / 16)).
function automatic int motion_z_min(msa_cfg_t cfg);
  int gain = int'(cfg.mot_gain.gain);
  if (gain == 0) return 1 << 20;
  return int'(cfg.mot_gain.offset) + ((1 << cfg.mot_gain.shift) + gain - 1) / gain;
endfunction

function automatic real motion_log_gap();
  real mu = 1.0 / $ln(2.0);
  return 16.0 * ($ln(mu) / $ln(2.0) - (mu - 1.0)) + 1.0;
endfunction

function automatic void motion_thresholds(msa_cfg_t cfg, output real lowest, output real certain);
  int z_min = motion_z_min(cfg);
  real gap = motion_log_gap();
  lowest = 2.0 ** ((real'(z_min) - gap) / 16.0);
  certain = 2.0 ** ((real'(z_min) - 1.0 + 2.0 * gap) / 16.0);
endfunction

function automatic bit motion_bit(logic [31:0] beat);
  return FRONT ? beat[24+MSA_SIDE_MOTION] : beat[12+MSA_SIDE_MOTION-4];
endfunction

typedef struct {
  int  still;
  int  still_flagged;
  real flag_most;
  real flag_least;
  real flag_least_var;
  int  edges;
  int  edges_flagged;
  real miss_most;
} motion_tally_t;

// Interior pixels only, so that no tap is mirrored. A still pixel sees the same radiance at all 18
// taps. d is taken as Gaussian with sigma_d^2 = sum w^2 (sensor noise + step^2 / 12) over the taps
// of both exposures in long LSB, plus (1 + R'^2) / 12 for the rounding of the two means. v is
// taken at the noise-free long mean, and its noise moves d_lo by well under 1%. Then a still pixel
// is flagged with probability at most erfc(d_lo / (sigma_d sqrt 2)) and at least
// erfc(d_hi / (sigma_d sqrt 2)). A moving pixel with noise-free difference d0 >= d_hi + 4 sigma_d
// is an edge pixel and is missed with probability at most Q((d0 - d_hi) / sigma_d).
function automatic motion_tally_t motion_measure(msa_frame f, real long_rad[], real short_rad[]);
  motion_tally_t tally = '{default: 0};
  msa_scene scene = new(f.cfg);
  real ratio = ratio_real(f.cfg);
  real tap_var[] = new[f.width * f.height];
  real lowest;
  real certain;
  motion_thresholds(f.cfg, lowest, certain);

  foreach (tap_var[i]) begin
    int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(i / f.width), msa_col_idx_t'(i % f.width)));
    real a = motion_noise_a[ch];
    real b = motion_noise_b[ch];
    real short_signal = short_rad[i] / ratio;
    real step_long = motion_step(scene, ch, long_rad[i]);
    real step_short = motion_step(scene, ch, short_signal);
    tap_var[i] = a * long_rad[i] + b + step_long * step_long / 12.0 +
                 ratio * ratio * (a * short_signal + b + step_short * step_short / 12.0);
  end

  for (int row = 2; row < f.height - 2; row++)
    for (int col = 2; col < f.width - 2; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      real mean_long = 0.0;
      real mean_short = 0.0;
      real var_d = (1.0 + ratio * ratio) / 12.0;
      bit still = 1;
      real sigma_root2;
      real v;
      real d_lo;
      real d_hi;
      real d0;
      bit flagged;
      for (int i = 0; i < 3; i++)
        for (int j = 0; j < 3; j++) begin
          int index = (row + 2 * i - 2) * f.width + col + 2 * j - 2;
          real weight = real'((i == 1 ? 2 : 1) * (j == 1 ? 2 : 1)) / 16.0;
          mean_long += weight * long_rad[index];
          mean_short += weight * short_rad[index];
          var_d += weight * weight * tap_var[index];
          if (long_rad[index] != short_rad[index]) still = 0;
        end
      sigma_root2 = $sqrt(2.0 * var_d);
      v = real'(f.cfg.mot_a[ch]) / 256.0 * mean_long + real'(f.cfg.mot_b[ch]);
      d_lo = $sqrt(v * lowest);
      d_hi = $sqrt(v * certain);
      d0 = mean_short > mean_long ? mean_short - mean_long : mean_long - mean_short;
      flagged = motion_bit(out_pixel(f, row, col));
      if (still) begin
        real p_least = motion_erfc(d_hi / sigma_root2);
        tally.still++;
        tally.still_flagged += flagged;
        tally.flag_most += motion_erfc(d_lo / sigma_root2);
        tally.flag_least += p_least;
        tally.flag_least_var += p_least * (1.0 - p_least);
      end else if (d0 >= d_hi + MOTION_SIGMAS * $sqrt(var_d)) begin
        tally.edges++;
        tally.edges_flagged += flagged;
        tally.miss_most += 0.5 * motion_erfc((d0 - d_hi) / sigma_root2);
      end
    end
  return tally;
endfunction

function automatic real motion_percent(real count, int total);
  return total == 0 ? 0.0 : 100.0 * count / real'(total);
endfunction

// The correlation of d between two pixels is the overlap of their kernels, and summed over all
// same-colour neighbours it is (sum K)^2 / sum K^2 = 256/36. Any functions of two jointly Gaussian
// values correlate at most as much as the values do, so the variance of a count of flagged pixels is
// at most 256/36 times the sum of the per-pixel variances. Each limit below is the expected count
// plus or minus MOTION_SIGMAS standard deviations.
function automatic real motion_still_bound(msa_frame f, motion_tally_t tally);
  real bound = (tally.flag_most + MOTION_SIGMAS * $sqrt(MOTION_CORRELATION * tally.flag_most)) / real'(tally.still);
  $display("%s: MOTION on %0d of %0d still pixels (%0.3f%%), expected at most %0.3f%%, bound %0.3f%%", f.name,
           tally.still_flagged, tally.still, motion_percent(tally.still_flagged, tally.still),
           motion_percent(tally.flag_most, tally.still), 100.0 * bound);
  tb_check(tally.still != 0, $sformatf("%s: no still pixel", f.name));
  tb_check(real'(tally.still_flagged) <= bound * real'(tally.still),
           $sformatf("%s: %0d still pixels carry MOTION, bound %0.1f", f.name, tally.still_flagged,
                     bound * real'(tally.still)));
  return bound;
endfunction

function automatic real motion_plain_limit(msa_frame f, motion_tally_t tally);
  real limit = (tally.flag_least - MOTION_SIGMAS * $sqrt(MOTION_CORRELATION * tally.flag_least_var)) /
               real'(tally.still);
  $display("%s: MOTION on %0d of %0d still pixels (%0.3f%%), expected at least %0.3f%%, lower limit %0.3f%%",
           f.name, tally.still_flagged, tally.still, motion_percent(tally.still_flagged, tally.still),
           motion_percent(tally.flag_least, tally.still), 100.0 * limit);
  tb_check(tally.still != 0, $sformatf("%s: no still pixel", f.name));
  tb_check(real'(tally.still_flagged) >= limit * real'(tally.still),
           $sformatf("%s: only %0d still pixels carry MOTION with the unscaled noise model, limit %0.1f", f.name,
                     tally.still_flagged, limit * real'(tally.still)));
  return limit;
endfunction

// every interior row crosses two strips MOTION_SHIFT wide where one exposure has the bar and the
// other not, and the centre MOTION_SHIFT - 4 columns of each see the full step at every tap
function automatic void motion_edge_check(msa_frame f, motion_tally_t tally);
  int least_edge = 2 * (MOTION_SHIFT - 4) * (f.height - 4);
  real allowed = tally.miss_most + MOTION_SIGMAS * $sqrt(MOTION_CORRELATION * tally.miss_most);
  $display("%s: MOTION on %0d of %0d edge pixels, expected misses %0.4f, allowed %0.2f", f.name, tally.edges_flagged,
           tally.edges, tally.miss_most, allowed);
  tb_check(tally.edges >= least_edge, $sformatf("%s: %0d edge pixels, expected at least %0d", f.name, tally.edges,
                                               least_edge));
  tb_check(real'(tally.edges - tally.edges_flagged) <= allowed,
           $sformatf("%s: %0d of %0d edge pixels without MOTION", f.name, tally.edges - tally.edges_flagged,
                     tally.edges));
endfunction

// bit-exact run; the fractions are still measured if the comparison fails, as long as every beat came
task automatic motion_run(msa_frame frames[$]);
  int first = out_beats.size();
  int offset = 0;
  sink_ready_permille = 950;
  run_and_check(frames);
  foreach (frames[i]) begin
    if (frames[i].out_start < 0 && out_beats.size() - first == good_beats(frames))
      frames[i].out_start = first + offset;
    offset += frames[i].width * frames[i].height;
  end
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

function automatic bit motion_measurable(msa_frame f);
  if (f.out_start >= 0) return 1;
  tb_error($sformatf("%s: output frame missing, the MOTION fractions cannot be measured", f.name));
  return 0;
endfunction

function automatic int motion_ratio_arg();
  int ratio;
  if (!$value$plusargs("ratio=%d", ratio)) ratio = 16;
  if (ratio < 1 || ratio > 256) begin
    tb_error($sformatf("ratio %0d is outside 1 to 256", ratio));
    ratio = 16;
  end
  return ratio;
endfunction

function automatic void motion_report_thresholds(msa_cfg_t cfg);
  real lowest;
  real certain;
  motion_thresholds(cfg, lowest, certain);
  $display("MOT_PARAM offset %0d gain %0d shift %0d: z_min %0d, LOG2Q4 gap %0.3f", cfg.mot_gain.offset,
           cfg.mot_gain.gain, cfg.mot_gain.shift, motion_z_min(cfg), motion_log_gap());
  $display("MOTION possible from %0.3f and certain from %0.3f sigma of the programmed model (36/256) v",
           $sqrt(lowest * 256.0 / 36.0), $sqrt(certain * 256.0 / 36.0));
endfunction

// one static noisy scene, first with the ratio-scaled noise model, then with the same codes and the
// unscaled one
task automatic test_motion_noise();
  int ratio = motion_ratio_arg();
  msa_frame frames[$];
  real long_rad[];
  real short_rad[];
  motion_tally_t tally;
  real bound;
  real limit;

  motion_radiance(0, long_rad, short_rad);
  frames.push_back(motion_frame($sformatf("motion_scaled_r%0d", ratio), ratio, 0));
  frames.push_back(motion_frame($sformatf("motion_plain_r%0d", ratio), ratio, 1));
  motion_expose(frames[0], long_rad, short_rad);
  frames[1].long_px = frames[0].long_px;
  frames[1].short_px = frames[0].short_px;
  foreach (frames[i])
    $display("%s: MOT_A %06h %06h %06h %06h, MOT_B %08h %08h %08h %08h", frames[i].name, frames[i].cfg.mot_a[0],
             frames[i].cfg.mot_a[1], frames[i].cfg.mot_a[2], frames[i].cfg.mot_a[3], frames[i].cfg.mot_b[0],
             frames[i].cfg.mot_b[1], frames[i].cfg.mot_b[2], frames[i].cfg.mot_b[3]);
  motion_report_thresholds(frames[0].cfg);

  motion_run(frames);
  if (!motion_measurable(frames[0]) || !motion_measurable(frames[1])) return;

  tally = motion_measure(frames[0], long_rad, short_rad);
  tb_check(tally.still == (frames[0].width - 4) * (frames[0].height - 4),
           $sformatf("%s: %0d still pixels", frames[0].name, tally.still));
  bound = motion_still_bound(frames[0], tally);
  tally = motion_measure(frames[1], long_rad, short_rad);
  limit = motion_plain_limit(frames[1], tally);

  // at ratio 1 the two models differ by a factor of 2 only, too little to separate on this frame
  if (ratio >= 16)
    tb_check(limit > bound, $sformatf("ratio %0d: lower limit %0.3f%% of the unscaled model is below the bound %0.3f%%",
                                      ratio, 100.0 * limit, 100.0 * bound));
endtask

// the bar moves between the exposures, at ratios 1, 16 and 256 in turn with MOT_A and MOT_B
// rewritten for each frame
task automatic test_motion_edge();
  int ratios[3] = '{1, 16, 256};
  msa_frame frames[$];
  real long_rad[];
  real short_rad[];

  motion_radiance(1, long_rad, short_rad);
  foreach (ratios[i]) begin
    frames.push_back(motion_frame($sformatf("motion_edge_r%0d", ratios[i]), ratios[i], 0));
    motion_expose(frames[i], long_rad, short_rad);
  end
  motion_report_thresholds(frames[0].cfg);

  motion_run(frames);
  foreach (frames[i]) begin
    motion_tally_t tally;
    if (!motion_measurable(frames[i])) continue;
    tally = motion_measure(frames[i], long_rad, short_rad);
    void'(motion_still_bound(frames[i], tally));
    motion_edge_check(frames[i], tally);
  end
endtask
