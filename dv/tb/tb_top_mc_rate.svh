// targets of motion compensation: output rate and denoising with a vector

function automatic bit is_mc_rate_test(string name);
  return name inside {"mc_throughput", "mc_denoise"};
endfunction

// One pixel per ready clock on every output row at 3840 wide, STAGGER 32, latency 50 to 1,000 and
// sink ready 95%, with the vector of +dx and +dy, on the moving noisy scene or on random codes. The
// first frame after reset writes buffer 1 and does not filter, and the two after it filter against
// the buffer written before. The default height gives 40 rows with a reference position, as the
// targets without MC measure.
task automatic test_mc_throughput();
  int dx;
  int dy;
  int height;
  int shift_x = 0;
  int shift_y = 0;
  bit comp;
  string scene;
  string label;
  msa_cfg_t cfg;
  msa_tnr_frame frames[$];
  real rate;
  if (!$value$plusargs("dx=%d", dx)) dx = 0;
  if (!$value$plusargs("dy=%d", dy)) dy = 0;
  if (!$value$plusargs("comp=%d", comp)) comp = 0;
  if (!$value$plusargs("scene=%s", scene)) scene = "noisy";
  if (!$value$plusargs("height=%d", height)) height = 40 + 2 * (dy < 0 ? -dy : dy);
  cfg = comp ? comp_cfg(3840, height, 32) : tnr_cfg(3840, height, 32);
  cfg.mc = 1'b1;
  cfg.mc_dx = MSA_MC_DX_W'(dx);
  cfg.mc_dy = MSA_MC_DY_W'(dy);
  cfg.ref_base_b = cfg.ref_base + MC_BUFFER_B_OFFSET;
  label = $sformatf("mc_%s_%s_dx%s%0d_dy%s%0d", comp ? "comp" : "plain", scene, dx < 0 ? "m" : "", dx < 0 ? -dx : dx,
                    dy < 0 ? "m" : "", dy < 0 ? -dy : dy);
  mc_begin(950);
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("MC throughput, %s scene, REF_COMP %0d, %s: 3840x%0d (height cut from 2160 for run time), STAGGER 32, latency 50 to 1,000, sink ready 95%%",
           scene, comp, mc_vector_text(cfg), height);
  for (int i = 0; i < 3; i++) begin
    msa_tnr_frame f = new($sformatf("tput%0d", i), cfg);
    if (scene == "random") fill_random(f, 100);
    else mc_fill(f, shift_x, shift_y);
    build_lines(f, 4259, 4, 0);
    f.vblank = 8 * 4259;
    f.filter = (i == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = -1;
    frames.push_back(f);
    shift_x += 2 * dx;
    shift_y += 2 * dy;
  end
  throughput_enable = 1;
  mc_run_sequence(frames);
  throughput_enable = 0;
  rate = throughput_ready_cycles == 0 ? 0.0 : real'(throughput_beats) / real'(throughput_ready_cycles);
  $display("a bubble is a clock inside an output row in which the sink is ready and no pixel is offered");
  $display("FIGURE %s_rows %0d", label, throughput_rows);
  $display("FIGURE %s_row_bubbles %0d", label, throughput_bubbles);
  $display("FIGURE %s_worst_row_bubbles %0d", label, throughput_worst_row_bubbles);
  $display("FIGURE %s_pixels_per_ready_clock %0.4f", label, rate);
  $display("FIGURE %s_input_beats_lost %0d", label, in_lost);
  tnr_traffic_figures(frames, label);
  tb_check(throughput_rows == 3 * height, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, $sformatf("%0d ready clocks without a pixel inside rows", throughput_bubbles));
  foreach (frames[i]) tb_check(frames[i].out_count == 3840 * height, $sformatf("%s incomplete", frames[i].name));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS);
  mc_end();
endtask

// Denoising of the translated scene of the scene generator (folder mc_denoise) at K_MIN = K_MAX = 64,
// measured as in the static test over the pixels of the last frame whose 15 earlier positions lie
// inside the frame, against the same scene points in the first frame. With +mc=0 the same frames
// run with CTRL.MC clear; that residual is printed and must miss the upper bound of the target.
task automatic test_mc_denoise();
  string dir;
  string line;
  string word;
  msa_cfg_t pending;
  msa_tnr_frame frames[$];
  int starts[16];
  int counts[16];
  logic [31:0] values[];
  logic [31:0] clean_first[];
  logic [31:0] clean_last[];
  int width;
  int height;
  int ratio;
  int dx;
  int dy;
  int fd;
  int slot;
  int span_x;
  int span_y;
  int row_first;
  int row_last;
  int col_first;
  int col_last;
  bit mc;
  real k;
  real target;
  real residual;
  real first_std;
  real last_std;
  string label;
  if (!$value$plusargs("mc=%d", mc)) mc = 1;
  label = mc ? "mc_denoise" : "mc_denoise_off";
  if (!$value$plusargs("scene_dir=%s", dir)) begin
    dir = "build/scenes/mc_denoise";
    fd = $fopen({dir, "/README"}, "r");
    if (fd == 0) dir = "../../scenes/mc_denoise";
    else $fclose(fd);
  end
  fd = $fopen({dir, "/README"}, "r");
  if (fd == 0 || $fgets(line, fd) == 0 ||
      $sscanf(line, "%s noisy %d %d %d %d %d", word, ratio, width, height, dx, dy) != 6) begin
    tb_error($sformatf("cannot read the vector of the MC denoise scene in %s", dir));
    if (fd != 0) $fclose(fd);
    return;
  end
  $fclose(fd);
  if (msa_model_read_registers({dir, "/registers.txt"}, msa_model_default_cfg(), pending) <= 0) begin
    tb_error($sformatf("cannot read the MC denoise registers in %s", dir));
    return;
  end
  tb_check(pending.k_min == 9'd64 && pending.k_max == 9'd64,
           $sformatf("MC denoise registers give K_MIN %0d and K_MAX %0d, not 64", pending.k_min, pending.k_max));
  tb_check(pending.mc && int'(pending.mc_dx) == dx && int'(pending.mc_dy) == dy,
           $sformatf("MC denoise registers give MC %0d, DX %0d, DY %0d, the scene moves by DX %0d, DY %0d", pending.mc,
                     pending.mc_dx, pending.mc_dy, dx, dy));
  pending.mc = mc;
  // the line slot of the static test, scaled to the width
  slot = (int'(pending.width) * 4259) / 3840;
  mc_begin(950);
  for (int n = 0; n < 16; n++) begin
    msa_tnr_frame f = new($sformatf("mc_denoise%02d", n), pending);
    int w;
    int h;
    if (!msa_model_read_hex($sformatf("%s/frame_%02d.hex", dir, n), w, h, values) || w != f.width ||
        h != f.height) begin
      tb_error($sformatf("frame %0d of the MC denoise scene is missing or %0dx%0d against %0dx%0d", n, w, h, f.width,
                         f.height));
      return;
    end
    foreach (values[i]) begin
      f.long_px[i] = values[i][11:0];
      f.short_px[i] = values[i][23:12];
    end
    build_lines(f, slot, 4, 0);
    f.vblank = slot;
    f.filter = (n == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    frames.push_back(f);
  end
  $display("MC denoise: %0dx%0d, CTRL.MC %0d, scene moving by DX %0d DY %0d a frame, STAGGER %0d, 16 frames, K_MIN %0d K_MAX %0d, latency 50 to 1,000, sink ready 95%%",
           width, height, mc, dx, dy, pending.stagger, pending.k_min, pending.k_max);
  // output segments of their own, so that the figure is measured even when the model check fails
  foreach (frames[i]) begin
    int first = out_beats.size();
    mc_run(frames[i]);
    starts[i] = first;
    counts[i] = out_beats.size() - first;
  end

  // noise-free merge of the first and the last frame
  for (int n = 0; n < 16; n += 15) begin
    msa_code_t clean_long[];
    msa_code_t clean_short[];
    int w;
    int h;
    if (!msa_model_read_hex($sformatf("%s/clean_%02d.hex", dir, n), w, h, values) || w != width || h != height) begin
      tb_error($sformatf("cannot read the clean frame %0d of the MC denoise scene", n));
      return;
    end
    clean_long = new[values.size()];
    clean_short = new[values.size()];
    foreach (values[i]) begin
      clean_long[i] = values[i][11:0];
      clean_short[i] = values[i][23:12];
    end
    if (n == 0) msa_model_frame(frames[0].cfg, 1'b1, 1'b0, clean_long, clean_short, clean_first);
    else msa_model_frame(frames[0].cfg, 1'b1, 1'b0, clean_long, clean_short, clean_last);
  end

  // pixels of the last frame with 15 earlier reference positions inside the frame
  span_x = 2 * dx * 15;
  span_y = 2 * dy * 15;
  row_first = span_y < 0 ? -span_y : 0;
  row_last = span_y > 0 ? height - 1 - span_y : height - 1;
  col_first = span_x < 0 ? -span_x : 0;
  col_last = span_x > 0 ? width - 1 - span_x : width - 1;
  foreach (frames[n]) begin
    if (counts[n] != width * height) begin
      tb_error($sformatf("%s: %0d output beats, no complete frame to measure", frames[n].name, counts[n]));
      return;
    end
  end
  if (row_first > row_last || col_first > col_last) begin
    tb_error("no pixel of the last frame keeps its history inside the frame");
    return;
  end

  // population standard deviation of out - clean
  for (int pass = 0; pass < 2; pass++) begin
    int n = (pass == 0) ? 0 : 15;
    msa_tnr_frame f = frames[n];
    real sum = 0.0;
    real squares = 0.0;
    longint count = 0;
    real variance;
    for (int row = row_first; row <= row_last; row++) begin
      for (int col = col_first; col <= col_last; col++) begin
        // the first frame is measured at the scene points of the last frame's pixels
        int index = (pass == 0) ? (row + span_y) * width + col + span_x : row * width + col;
        real diff = real'(out_beats[starts[n]+index].data[23:0]) -
            real'(pass == 0 ? clean_first[index][23:0] : clean_last[index][23:0]);
        sum += diff;
        squares += diff * diff;
        count++;
      end
    end
    variance = squares / real'(count) - (sum / real'(count)) ** 2;
    if (pass == 0) first_std = $sqrt(variance);
    else last_std = $sqrt(variance);
    $display("%s: std(out - clean) %0.3f over %0d pixels", f.name, $sqrt(variance), count);
  end
  $display("measured rows %0d to %0d and columns %0d to %0d of the last frame", row_first, row_last, col_first,
           col_last);
  k = real'(pending.k_min) / 256.0;
  target = $sqrt(k / (2.0 - k));
  residual = first_std == 0.0 ? 0.0 : last_std / first_std;
  $display("FIGURE %s_residual %0.4f", label, residual);
  $display("FIGURE %s_target %0.4f", label, target);
  $display("FIGURE %s_ratio_to_target %0.4f", label, residual / target);
  tb_check(first_std > 0.0, "the first frame shows no noise, so nothing is measured");
  if (mc)
    tb_check(residual >= 0.9 * target && residual <= 1.1 * target,
             $sformatf("residual %0.4f outside 10%% of %0.4f", residual, target));
  else
    tb_check(residual > 1.1 * target,
             $sformatf("with MC clear the residual %0.4f meets the bound %0.4f of the frames with MC", residual,
                       1.1 * target));
  mc_end();
endtask

task automatic run_mc_rate_test(string name);
`ifdef MSA_TB_COMPANION
  tb_error($sformatf("%s runs on the front variant only", name));
`else
  case (name)
    "mc_throughput": fork test_mc_throughput(); join
    "mc_denoise": fork test_mc_denoise(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
`endif
endtask
