// split-pixel frames

function automatic bit is_split_test(string name);
  return name inside {"split_basic", "split_accuracy", "split_power"};
endfunction

// configurations

// Split frame over the directed defaults, with CTRL.MOTION and CTRL.LFM set and STAGGER and
// STAGGER_VS at 0, which a staggered frame would clamp. The low gain's full well is 30000 in its own
// LSB, above CLIP2_HI.
localparam real SPLIT_FULL_WELL = 30000.0;

function automatic msa_cfg_t split_cfg(int width, int height, bit triple);
  msa_cfg_t cfg = triple_cfg(width, height, 4, 2, 16'h0800, 16'h8000);
  cfg.split = 1;
  cfg.triple = triple;
  cfg.lfm = 1;
  cfg.lfm_min = 6'd1;
  cfg.stagger = 6'd0;
  cfg.stagger_vs = 4'd0;
  cfg.clip2_lo = 16'd24000;
  cfg.clip2_hi = 16'd28096;
  cfg.clip2_gain = 16'd1;
  cfg.clip2_shift = 5'd4;
  for (int ch = 0; ch < 4; ch++) begin
    cfg.black_level[ch] = 16'(64 + 4 * ch);
    cfg.black_s[ch] = 16'(40 + 8 * ch);
    cfg.black_vs[ch] = 16'(90 - 6 * ch);
  end
  return cfg;
endfunction

// release 1.2 registers of a configuration, whatever their values
task automatic write_split_regs(msa_cfg_t cfg);
  int unsigned addr[$];
  int unsigned data[$];
  split_regs(cfg, addr, data);
  foreach (addr[i]) u_apb.write(13'(addr[i]), data[i]);
endtask

task automatic read_status_split(output bit split, output bit triple);
  logic [31:0] data;
  u_apb.read(MSA_REG_STATUS, data);
  split = data[7];
  triple = data[6];
endtask

function automatic msa_frame make_split_frame(string name, msa_cfg_t pending, bit with_noise);
  msa_frame f = new(name, pending);
  fill_split(f, SPLIT_FULL_WELL, with_noise, 1);
  build_lines(f, slot_for(f.width), 4, 0);
  f.vblank = 2 * slot_for(f.width);
  return f;
endfunction

// Pixels of a split frame where either motion detector would give a nonzero confidence if it ran. A
// design that did not force m and m2 to 0 would differ from the model at least in their MOTION bit.
function automatic int split_motion_pixels(msa_frame f);
  msa_lin_t           long_lin[];
  msa_lin_t           short_lin[];
  msa_lin_t           vshort_lin[];
  msa_model_pixel_t   pixel;
  logic signed [15:0] log_ratio;
  int                 count = 0;
  msa_model_decode_frame(f.cfg, f.long_px, long_lin, 0);
  msa_model_decode_frame(f.cfg, f.short_px, short_lin, 1);
  msa_model_decode_frame(f.cfg, f.vshort_px, vshort_lin, 2);
  for (int row = 0; row < f.height; row++) begin
    for (int col = 0; col < f.width; col++) begin
      int m;
      int m2 = 0;
      pixel = msa_model_pixel3(f.cfg, 1'b0, f.triple, msa_model_channel(f.cfg, row, col),
                               msa_model_taps(long_lin, f.width, f.height, row, col),
                               msa_model_taps(short_lin, f.width, f.height, row, col),
                               msa_model_taps(vshort_lin, f.width, f.height, row, col));
      m = int'(msa_model_confidence(f.cfg, longint'(pixel.motion_diff), longint'(pixel.noise_var), log_ratio));
      if (f.triple)
        m2 = int'(msa_model_confidence(f.cfg, longint'(pixel.motion_diff2), longint'(pixel.noise_var2), log_ratio));
      if (m != 0 || m2 != 0) count++;
    end
  end
  return count;
endfunction

// scene files

function automatic string split_scene_dir();
  string dir;
  int fd;
  if ($value$plusargs("split_scene_dir=%s", dir)) return dir;
  dir = "build/scenes/split";
  fd = $fopen({dir, "/scenes.txt"}, "r");
  if (fd != 0) begin
    $fclose(fd);
    return dir;
  end
  return "../../scenes/split";
endfunction

// a split frame from the scene files, with the temporal filter off
function automatic msa_frame split_scene_frame(string dir, string name);
  msa_cfg_t cfg;
  msa_frame f;
  int width;
  int height;
  if (msa_model_read_registers({dir, "/", name, ".cfg"}, msa_model_default_cfg(), cfg) <= 0) begin
    tb_error($sformatf("cannot read the register file of scene %s", name));
    return null;
  end
  cfg.tnr_en = 0;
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

// As run_and_check, but a frame that sends fewer beats than expected ends the wait once the output
// has been quiet for the drain time, so that the comparison reports it
task automatic split_run_and_check(msa_frame frames[$]);
  int widest = 8;
  int quiet = 0;
  longint expected = good_beats(frames);
  send_frames(frames);
  foreach (frames[i]) if (frames[i].width > widest) widest = frames[i].width;
  while (longint'(out_beats.size() - out_consumed) < expected && quiet < 8 * widest + 2000) begin
    @(posedge aclk);
    if (m_tvalid && m_tready) quiet = 0;
    else quiet++;
  end
  drain(0, 8 * widest + 2000);
  void'(check_output(frames, FRONT));
endtask

// basic frames

// Split dual first after reset, then split frames after staggered frames that leave both motion
// detectors with motion and flicker, every beat against the model
task automatic test_split_basic();
  msa_frame frames[$];
  msa_cfg_t cfg;
  int forced = 0;
  sink_ready_permille = 950;

  frames.push_back(make_split_frame("split_dual_first", split_cfg(96, 20, 0), 1));
  cfg = base_cfg(96, 20, 4);
  cfg.lfm = 1;
  cfg.lfm_min = 6'd1;
  frames.push_back(make_frame("dual_motion", cfg, SCENE_NATURAL));
  add_flicker(frames[$], 3);
  frames.push_back(make_split_frame("split_triple", split_cfg(96, 20, 1), 1));
  cfg = triple_cfg(96, 20, 4, 2, 16'h0800, 16'h8000);
  cfg.lfm = 1;
  cfg.lfm_min = 6'd1;
  frames.push_back(make_frame("triple_motion", cfg, SCENE_NATURAL));
  add_flicker(frames[$], 3);
  frames.push_back(make_split_frame("split_triple_after", split_cfg(96, 20, 1), 1));
  frames.push_back(make_split_frame("split_dual_after", split_cfg(96, 20, 0), 1));

  foreach (frames[i]) begin
    tb_check(!frames[i].cfg_err, $sformatf("%s: the model clamps its configuration", frames[i].name));
    if (frames[i].split) begin
      int count = split_motion_pixels(frames[i]);
      $display("%s: %0d pixels where a running motion detector would flag motion", frames[i].name, count);
      forced += count;
    end
  end
  tb_check(frames[0].split && !frames[0].triple && frames[2].split && frames[2].triple,
           "the split frames are not committed as split dual and split triple");
  tb_check(forced != 0, "no pixel of the split frames would see motion, so the scene cannot show the forced zero");

  clear_events();
  split_run_and_check(frames);
  foreach (frames[i])
    tb_check(frames[i].out_count == frames[i].width * frames[i].height, $sformatf("%s incomplete", frames[i].name));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR));
endtask

// accuracy

// merge accuracy of the noise-free static split scenes against the double model; the moving, LED
// and noisy scenes are compared with the bit-exact model only
task automatic test_split_accuracy();
  string dir = split_scene_dir();
  triple_scene_t scenes[$];
  longint total = 0;
  longint outside = 0;
  int modes[2] = '{0, 0};
  if (!FRONT) begin
    tb_error("the accuracy target is measured on the 24-bit front output only");
    return;
  end
  triple_scene_list(dir, "s", scenes);
  tb_check(scenes.size() != 0, "no split scene listed");
  sink_ready_permille = 950;
  foreach (scenes[n]) begin
    msa_frame frames[$];
    msa_frame f = split_scene_frame(dir, scenes[n].name);
    int expected[];
    int first_beat;
    int printed = 0;
    longint scene_outside = 0;
    if (f == null) continue;
    if (!read_words({dir, "/", scenes[n].name, ".expect.hex"}, f.width * f.height, expected)) continue;
    tb_check(f.split, $sformatf("%s is not committed as a split frame", f.name));
    frames.push_back(f);
    first_beat = out_beats.size();
    split_run_and_check(frames);
    if (f.out_start < 0 && out_beats.size() - first_beat == f.width * f.height) f.out_start = first_beat;
    if (f.out_start < 0 || scenes[n].kind != "static") continue;
    modes[f.triple]++;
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
  $display("split accuracy: %0d of %0d pixels within the bound (%0.4f%%), target 99.9%%", total - outside, total,
           total == 0 ? 0.0 : 100.0 * real'(total - outside) / real'(total));
  tb_check(modes[0] != 0 && modes[1] != 0, "static scenes of both split modes must run");
  tb_check(total != 0 && real'(outside) <= 0.001 * real'(total), "split merge accuracy below the target");
endtask

// power

function automatic bit stage1_motion_gate(int index);
  return power_kind[index] == POWER_CLK_GATE && contains(power_name[index], "u_motion_gate");
endfunction

function automatic bit stage2_motion_gate(int index);
  return power_kind[index] == POWER_CLK_GATE && contains(power_name[index], "u_stage2_motion_gate");
endfunction

// Both motion detectors stop in split frames, and split dual frames stop the triple-only units too.
// A missing gate of either detector fails the window.
task automatic check_split_window(msa_frame f, ref int triple_seen);
  int stage1 = 0;
  int stage2 = 0;
  int stage2_merge = 0;
  check_triple_window(f, triple_seen);
  if (!f.split || f.linear) return;
  foreach (power_name[i]) begin
    if (stage1_motion_gate(i) || stage2_motion_gate(i)) begin
      if (stage1_motion_gate(i)) stage1++;
      else stage2++;
      $display("%s: motion detector gate %s counted %0d", f.name, power_name[i], power_window[i]);
      tb_check(power_window[i] == 0, $sformatf("%s: %s enabled for %0d clocks in a split frame", f.name,
                                               power_name[i], power_window[i]));
    end
    if (f.triple && power_kind[i] == POWER_CLK_GATE && contains(power_name[i], "u_stage2_gate") &&
        power_window[i] != 0)
      stage2_merge++;
  end
  tb_check(stage1 != 0, $sformatf("%s: no stage-1 motion detector gate (u_motion_gate) found", f.name));
  tb_check(stage2 != 0, $sformatf("%s: no stage-2 motion detector gate (u_stage2_motion_gate) found", f.name));
  if (f.triple) tb_check(stage2_merge != 0, $sformatf("%s: the stage-2 merge never ran in a split triple frame", f.name));
endtask

// A frame that goes bad raises no frame end, so the wait is bounded by four times the frame's input time
// and a missing end fails the window.
task automatic wait_frame_end(msa_frame f);
  bit ended = 0;
  longint limit = 4 * longint'(f.height + 4) * slot_for(f.width) + 10000;
  longint waited = 0;
  fork
    begin
      @(power_frame_end);
      ended = 1;
    end
  join_none
  while (!ended && waited < limit) begin
    @(posedge aclk);
    waited++;
  end
  tb_check(ended, $sformatf("%s: no frame end within %0d clocks of its start", f.name, limit));
endtask

// split dual with very-short lines sent, split triple, triple, split dual again, dual and split triple
task automatic test_split_power();
  msa_frame frames[$];
  msa_cfg_t cfg;
  int triple_seen = 0;
  sink_ready_permille = 950;
  cfg = split_cfg(64, 20, 0);
  cfg.stats_en = 1;
  frames.push_back(make_split_frame("power_split_dual", cfg, 1));
  cfg.triple = 1;
  frames.push_back(make_split_frame("power_split_triple", cfg, 1));
  cfg = triple_cfg(64, 20, 4, 3, 16'h0800, 16'h2000);
  cfg.stats_en = 1;
  cfg.lfm = 1;
  frames.push_back(make_frame("power_triple", cfg, SCENE_NATURAL));
  cfg = split_cfg(64, 20, 0);
  cfg.stats_en = 1;
  frames.push_back(make_split_frame("power_split_dual_again", cfg, 1));
  cfg = triple_cfg(64, 20, 4, 3, 16'h0800, 16'h2000);
  cfg.stats_en = 1;
  cfg.triple = 0;
  frames.push_back(make_frame("power_dual", cfg, SCENE_NATURAL));
  cfg = split_cfg(64, 20, 1);
  cfg.stats_en = 1;
  frames.push_back(make_split_frame("power_split_triple_again", cfg, 1));
  foreach (frames[i]) begin
    if (frames[i].split && !frames[i].triple) begin
      frames[i].send_vshort = 1;
      build_split_lines(frames[i], slot_for(frames[i].width), 4, 1);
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
        wait_frame_end(frames[i]);
        power_in_window = 0;
        check_split_window(frames[i], triple_seen);
      end
    join
  end
  drain(0, 500);
  void'(check_output(frames, FRONT));
  power_report("after split and staggered frames");
  tb_check(triple_seen != 0, "no very-short or stage-2 instance was active in the split triple and triple frames");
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

task automatic run_split_test(string name);
  case (name)
    "split_basic": fork test_split_basic(); join
    "split_accuracy": fork test_split_accuracy(); join
    "split_power": fork test_split_power(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
