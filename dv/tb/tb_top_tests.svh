// end to end

task automatic test_basic();
  msa_cfg_t cfg = base_cfg(64, 12, 4);
  msa_frame frames[$];
  logic [31:0] id;
  read_reg(MSA_REG_ID, id);
  tb_check(id == (FRONT ? MSA_ID_FRONT : MSA_ID_COMPANION), $sformatf("ID register reads %08h", id));
  u_apb.expect_error(0, 13'h0FC0);
  u_apb.expect_error(1, 13'h0FC4);
  frames.push_back(make_frame("basic0", cfg, SCENE_NATURAL));
  cfg.stagger = 2;
  cfg.ratio = 16'h0200;
  frames.push_back(make_frame("basic1", cfg, SCENE_NATURAL));
  // byte strobes, and bits outside the fields
  u_apb.write(MSA_REG_CLIP_LO, 32'h0000_1234);
  u_apb.write(MSA_REG_CLIP_LO, 32'hFFFF_ABCD, 4'b0010);
  u_apb.read_expect(MSA_REG_CLIP_LO, 32'h0000_AB34);
  u_apb.write(MSA_REG_STAGGER, 32'hFFFF_FFC5, 4'b0001);
  u_apb.read_expect(MSA_REG_STAGGER, 32'h0000_0005);
  write_cfg(frames[0].pending);
  check_pending(frames[0].pending);
  sink_ready_permille = 950;
  send_frames(frames, 0);
  drain(good_beats(frames), 4000);
  void'(check_output(frames, FRONT));
  expect_events(event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS);
  expect_counter(MSA_CNT_FRAME, 2, 2);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

task automatic test_random();
  int configs;
  msa_frame frames[$];
  bit any_cfg_err = 0;
  if (!$value$plusargs("configs=%d", configs)) configs = 6;
  sink_ready_permille = 950;
  for (int n = 0; n < configs; n++) begin
    msa_cfg_t cfg = random_cfg(FRONT, 16, 256, 6, 40);
    int scenes = stim_range(1, 2);
    for (int k = 0; k < scenes; k++) begin
      msa_frame f;
      msa_scene_e kind = msa_scene_e'(stim_range(0, 4));
      f = make_frame($sformatf("random%0d_%0d", n, k), cfg, kind);
      if (stim_range(0, 3) == 0) f.vblank = stim_range(2, 40);
      any_cfg_err |= f.cfg_err;
      $display("%s: %0dx%0d stagger %0d ratio %04h linear %0d motion %0d scene %s cfg_err %0d", f.name, f.width,
               f.height, f.cfg.stagger, f.cfg.ratio, f.cfg.linear_force, f.cfg.motion_en, kind.name(), f.cfg_err);
      frames.push_back(f);
    end
  end
  sensor_gap_permille = 50;
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_FRAME, frames.size(), frames.size());
  if (any_cfg_err) begin
    expect_events(event_bit(MSA_EV_CFG_ERR), 0);
    expect_counter(MSA_CNT_CFG, 1);
  end else begin
    expect_events(0, event_bit(MSA_EV_CFG_ERR));
  end
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

task automatic test_wide();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(3840, 6, 3);
  sink_ready_permille = 950;
  frames.push_back(make_frame("wide0", cfg, SCENE_NATURAL));
  cfg.stagger = 5;
  cfg.cfa_phase = 2'd3;
  frames.push_back(make_frame("wide1", cfg, SCENE_NATURAL));
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

// invariants

// every row of the output must be the one from long row r and short row r
task automatic test_pairing();
  msa_frame frames[$];
  int staggers[3] = '{1, 13, 32};
  sink_ready_permille = 950;
  foreach (staggers[s]) begin
    msa_cfg_t cfg = base_cfg(48, 40, staggers[s]);
    msa_frame f;
    cfg.clip_lo = 16'd0;
    cfg.clip_hi = 16'hFFFF;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd8;
    f = make_frame($sformatf("pairing_s%0d", staggers[s]), cfg, SCENE_ROW_UNIQUE);
    f.predict(FRONT);
    // a swapped or repeated row can only pass if two model rows are equal
    for (int row = 0; row + 1 < f.height; row++) begin
      bit same = 1;
      for (int col = 0; col < f.width; col++)
        if (f.beats[row*f.width+col] !== f.beats[(row+1)*f.width+col]) same = 0;
      tb_check(!same, $sformatf("%s: model rows %0d and %0d are equal, the scene is not row-unique", f.name, row,
                                row + 1));
    end
    frames.push_back(f);
  end
  run_and_check(frames);
  foreach (frames[i])
    tb_check(frames[i].out_count == frames[i].width * frames[i].height,
             $sformatf("%s: %0d rows seen", frames[i].name, frames[i].out_count / frames[i].width));
endtask

function automatic int sn_of(msa_frame f, int row, int col);
  int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
  longint s = longint'(msa_model_decode(f.cfg, f.short_px[row*f.width+col], 2'(ch)));
  return int'((s * longint'(f.cfg.ratio) + 64) >> 7);
endfunction

function automatic int lin_of(msa_frame f, bit short_exp, int row, int col);
  int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
  return int'(msa_model_decode(f.cfg, short_exp ? f.short_px[row*f.width+col] : f.long_px[row*f.width+col],
                               2'(ch)));
endfunction

function automatic int mirror(int index, int size);
  if (index < 0) return -index;
  if (index >= size) return 2 * size - 2 - index;
  return index;
endfunction

// largest same-colour long tap, from the model decode
function automatic int long_max(msa_frame f, int row, int col);
  int result = 0;
  for (int dr = -2; dr <= 2; dr += 2)
    for (int dc = -2; dc <= 2; dc += 2) begin
      int r = mirror(row + dr, f.height);
      int c = mirror(col + dc, f.width);
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row + dr), msa_col_idx_t'(col + dc)));
      int value = int'(msa_model_decode(f.cfg, f.long_px[r*f.width+c], 2'(ch)));
      if (value > result) result = value;
    end
  return result;
endfunction

function automatic bit value_is(msa_frame f, logic [31:0] beat, int value);
  if (FRONT) return beat[23:0] == 24'(value);
  return beat[11:0] == msa_model_encode12(f.cfg, msa_out_t'(value));
endfunction

// a clipped long pixel never contributes: where CLIPPED is set the value is Sn
task automatic test_clip();
  msa_frame frames[$];
  sink_ready_permille = 950;
  for (int n = 0; n < 3; n++) begin
    msa_cfg_t cfg = base_cfg(64, 16, 1 + 5 * n);
    msa_frame f;
    cfg.ratio = (n == 0) ? 16'h0080 : (n == 1) ? 16'h0800 : 16'h8000;
    cfg.cfa_phase = 2'(n);
    f = make_frame($sformatf("clip%0d", n), cfg, SCENE_NATURAL);
    fill_natural(f, 1, 1, 1);
    // clipped blocks on the top-left corner and the right edge
    for (int row = 0; row < f.height; row++)
      for (int col = 0; col < f.width; col++)
        if ((row < 3 && col < 5) || (col >= f.width - 3 && row >= 6 && row < 11)) f.long_px[row*f.width+col] = 12'hFFF;
    frames.push_back(f);
  end
  run_and_check(frames);
  foreach (frames[i]) begin
    msa_frame f = frames[i];
    int clipped = 0;
    int border = 0;
    if (f.out_start < 0) continue;
    for (int row = 0; row < f.height; row++)
      for (int col = 0; col < f.width; col++) begin
        logic [31:0] beat = out_pixel(f, row, col);
        bit flag = FRONT ? beat[24+MSA_SIDE_CLIPPED] : beat[12];
        if (flag) begin
          clipped++;
          if (row == 0 || col == 0 || row == f.height - 1 || col == f.width - 1) border++;
          tb_check(value_is(f, beat, sn_of(f, row, col)),
                   $sformatf("%s (%0d, %0d): CLIPPED but %s is not Sn %06h", f.name, row, col, beat_text(beat, FRONT),
                             sn_of(f, row, col)));
        end
      end
    $display("%s: %0d clipped pixels, %0d on the border", f.name, clipped, border);
    tb_check(clipped > 0 && border > 0, $sformatf("%s: the scene has no clipped pixel on the border", f.name));
  end
endtask

// a static unclipped pixel with no motion equals the long exposure
task automatic test_static();
  msa_frame frames[$];
  sink_ready_permille = 950;
  for (int n = 0; n < 2; n++) begin
    msa_cfg_t cfg = base_cfg(64, 16, 3);
    msa_frame f;
    cfg.motion_en = n;
    cfg.ratio = 16'h0400;
    f = make_frame($sformatf("static%0d", n), cfg, SCENE_STATIC);
    fill_static(f, 52000.0);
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
endtask

// decode table of the ramp test: unit steps up to code 1023, then 4, 16 and 64
function automatic void ramp_table(ref msa_cfg_t cfg);
  int starts[4] = '{0, 1024, 2048, 3072};
  int values[4] = '{0, 1024, 5120, 21504};
  int shifts[4] = '{0, 2, 4, 6};
  cfg.dec_nseg = 5'd4;
  for (int i = 0; i < 4; i++) begin
    cfg.dec[i].start_code = 12'(starts[i]);
    cfg.dec[i].start_value = 16'(values[i]);
    cfg.dec[i].shift = 4'(shifts[i]);
  end
  cfg.black_level = '0;
endfunction

// a static ramp stays monotone within the bound of the specification
task automatic test_ramp();
  int ratio_q7[7] = '{16'h0080, 16'h0080, 16'h0800, 16'h0800, 16'h8000, 16'h8000, 16'h8000};
  // at ratio 16 the clip level sits where the long code steps by one, finer than the short step E
  int clip_lo[7] = '{8000, 8000, 512, 512, 32768, 16384, 49152};
  int width_log2[7] = '{8, 10, 8, 10, 14, 15, 10};
  string label[7] = '{"at", "above", "at", "above", "wide", "wider", "steep"};
  sink_ready_permille = 950;
  for (int n = 0; n < 7; n++) begin
    msa_frame frames[$];
    msa_cfg_t cfg = base_cfg(256, 6, 2);
    msa_scene scene;
    real ratio = real'(ratio_q7[n]) / 128.0;
    int wc = 1 << width_log2[n];
    int short_code;
    int qs;
    longint e;
    int bound;
    int model_bound;
    int worst = 0;
    cfg.motion_en = 0;
    cfg.ratio = 16'(ratio_q7[n]);
    cfg.clip_lo = 16'(clip_lo[n]);
    cfg.clip_hi = 16'(clip_lo[n] + wc > 65535 ? 65535 : clip_lo[n] + wc);
    wc = int'(cfg.clip_hi) - int'(cfg.clip_lo);
    cfg.clip_gain = 16'(width_log2[n] >= 8 ? 1 : 1 << (8 - width_log2[n]));
    cfg.clip_shift = 5'(width_log2[n] >= 8 ? width_log2[n] - 8 : 0);
    ramp_table(cfg);
    scene = new(cfg);
    short_code = scene.code_for(0, real'(clip_lo[n]) / ratio);
    qs = scene.lut[0][short_code+1] - scene.lut[0][short_code];
    e = longint'(ratio * real'(qs));
    bound = ceil_div(e * e * 256 + e * longint'(wc), longint'(wc) * 256);
    model_bound = msa_model_ramp_bound(cfg, int'(e));
    $display("ramp %0d (%s): ratio %0.3f, clip width %0d, E %0d, E^2 %0d, bound %0d (model %0d)", n, label[n], ratio,
             wc, e, e * e, bound, model_bound);
    tb_check(model_bound == bound, $sformatf("ramp %0d: the model gives bound %0d, the formula %0d", n, model_bound,
                                             bound));
    for (int k = 0; k < 4; k++) begin
      msa_frame f = new($sformatf("ramp%0d_%0d", n, k), cfg);
      real low = real'(clip_lo[n]) - real'(wc) / 8.0;
      real step = (real'(wc) * 1.25) / real'(f.width);
      for (int row = 0; row < f.height; row++)
        for (int col = 0; col < f.width; col++) begin
          real rad = low + step * (real'(col) + real'(k) / 4.0);
          f.long_px[row*f.width+col] = scene.code_for(0, rad);
          f.short_px[row*f.width+col] = scene.code_for(0, rad / ratio);
        end
      build_lines(f, slot_for(f.width), 4, 0);
      f.vblank = slot_for(f.width);
      frames.push_back(f);
    end
    run_and_check(frames);
    foreach (frames[i]) begin
      msa_frame f = frames[i];
      if (f.out_start < 0 || !FRONT) continue;
      for (int row = 0; row < f.height; row++)
        for (int parity = 0; parity < 2; parity++) begin
          int peak = -1;
          for (int col = parity; col < f.width; col += 2) begin
            int value = int'(out_pixel(f, row, col) & 32'h00FF_FFFF);
            if (peak >= 0 && peak - value > worst) worst = peak - value;
            tb_check(peak < 0 || value >= peak - bound,
                     $sformatf("%s (%0d, %0d): value %0d falls more than %0d below %0d", f.name, row, col, value,
                               bound, peak));
            if (value > peak) peak = value;
          end
        end
    end
    $display("ramp %0d (%s): largest drop %0d against bound %0d%s", n, label[n], worst, bound,
             e * e > wc ? ", clip ramp narrower than E^2" : "");
  end
endtask

// corner cases

task automatic test_ratio_edges();
  msa_frame frames[$];
  logic [15:0] ratios[4] = '{16'h0080, 16'h8000, 16'h0040, 16'hC000};
  sink_ready_permille = 950;
  clear_events();
  foreach (ratios[i]) begin
    msa_cfg_t cfg = base_cfg(64, 12, 3);
    cfg.ratio = ratios[i];
    frames.push_back(make_frame($sformatf("ratio_%04h", ratios[i]), cfg, SCENE_NATURAL));
    fill_natural(frames[$], 1, 1, i == 1);
  end
  run_and_check(frames);
  tb_check(!frames[0].cfg_err && !frames[1].cfg_err && frames[2].cfg_err && frames[3].cfg_err,
           "model commit flags the wrong ratios as clamped");
  tb_check(frames[2].cfg.ratio == 16'h0080 && frames[3].cfg.ratio == 16'h8000, "model clamps the ratio wrongly");
  expect_events(event_bit(MSA_EV_CFG_ERR), 0);
  expect_counter(MSA_CNT_CFG, 2, 2);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
endtask

task automatic test_stagger_change();
  msa_frame frames[$];
  int staggers[3] = '{32, 1, 17};
  sink_ready_permille = 950;
  foreach (staggers[i]) frames.push_back(make_frame($sformatf("stagger%0d", staggers[i]),
                                                    base_cfg(64, 40, staggers[i]), SCENE_NATURAL));
  frames[1].vblank = 20;
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
endtask

// a frame with one fault, then a good frame
task automatic fault_then_good(msa_frame bad, msa_counter_e counter, msa_event_e ev, int next_stagger = 4);
  msa_frame frames[$];
  frames.push_back(bad);
  frames.push_back(make_frame({bad.name, "_next"}, base_cfg(64, 24, next_stagger), SCENE_NATURAL));
  clear_counters();
  clear_events();
  run_and_check(frames);
  expect_counter(counter, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_events(event_bit(ev) | event_bit(MSA_EV_FRAME_BAD), 0);
endtask

task automatic test_drop_short_mid();
  msa_frame f = make_frame("drop_short_mid", base_cfg(64, 24, 4), SCENE_ROW_UNIQUE);
  sink_ready_permille = 950;
  f.drop_line(1, 10);
  f.expect_kind = EXPECT_BAD;
  fault_then_good(f, MSA_CNT_ORDER, MSA_EV_ORDER_ERR);
endtask

task automatic test_drop_long();
  msa_frame head = make_frame("drop_long_head", base_cfg(64, 24, 8), SCENE_ROW_UNIQUE);
  msa_frame middle = make_frame("drop_long_mid", base_cfg(64, 24, 8), SCENE_ROW_UNIQUE);
  sink_ready_permille = 950;
  head.drop_line(0, 3);
  head.expect_kind = EXPECT_BAD;
  fault_then_good(head, MSA_CNT_ORDER, MSA_EV_ORDER_ERR);
  middle.drop_line(0, 15);
  middle.expect_kind = EXPECT_BAD;
  fault_then_good(middle, MSA_CNT_ORDER, MSA_EV_ORDER_ERR);
endtask

// a lost line in the short-only tail leaves a legal prefix; only the line-gap watchdog sees it
task automatic test_drop_short_tail();
  msa_cfg_t cfg = base_cfg(64, 24, 8);
  msa_frame frames[$];
  msa_frame bad;
  sink_ready_permille = 950;
  cfg.line_gap_max = 20'(slot_for(64) * 3 / 2);
  frames.push_back(make_frame("gap_clean", cfg, SCENE_ROW_UNIQUE));
  bad = make_frame("drop_short_tail", cfg, SCENE_ROW_UNIQUE);
  bad.drop_line(1, 20);
  bad.expect_kind = EXPECT_BAD;
  frames.push_back(bad);
  frames.push_back(make_frame("gap_next", cfg, SCENE_NATURAL));
  clear_counters();
  clear_events();
  run_and_check(frames);
  expect_counter(MSA_CNT_GAP, 1, 1);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_FRAME_BAD), event_bit(MSA_EV_ORDER_ERR));
endtask

task automatic test_line_length();
  msa_frame trunc = make_frame("truncated", base_cfg(64, 24, 4), SCENE_NATURAL);
  msa_frame over = make_frame("over_long", base_cfg(64, 24, 4), SCENE_NATURAL);
  msa_frame untermed = make_frame("no_tlast", base_cfg(64, 24, 4), SCENE_NATURAL);
  int index;
  sink_ready_permille = 950;
  index = trunc.find_line(0, 9);
  trunc.lines[index].beats -= 3;
  trunc.expect_kind = EXPECT_BAD;
  fault_then_good(trunc, MSA_CNT_TRUNC, MSA_EV_TRUNC_LINE);
  index = over.find_line(1, 6);
  over.lines[index].beats += 2;
  over.expect_kind = EXPECT_BAD;
  fault_then_good(over, MSA_CNT_LONG, MSA_EV_LONG_LINE);
  index = untermed.find_line(0, 11);
  untermed.lines[index].tlast = 0;
  untermed.expect_kind = EXPECT_BAD;
  fault_then_good(untermed, MSA_CNT_LONG, MSA_EV_LONG_LINE);
endtask

// the last line has no TLAST and the next frame follows at once; its start of frame ends the discard
task automatic test_no_tlast_sof();
  msa_frame first = make_frame("last_no_tlast", base_cfg(64, 16, 4), SCENE_NATURAL);
  msa_frame frames[$];
  sink_ready_permille = 950;
  first.lines[first.lines.size()-1].tlast = 0;
  first.expect_kind = EXPECT_BAD;
  first.vblank = 0;
  frames.push_back(first);
  frames.push_back(make_frame("after_no_tlast", base_cfg(64, 16, 2), SCENE_NATURAL));
  frames[1].lines[0].gap = 0;
  clear_counters();
  run_and_check(frames);
  expect_counter(MSA_CNT_LONG, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_counter(MSA_CNT_FRAME, 1, 2);
endtask

// a start of frame while the output row of a bad frame is being filled
task automatic test_sof_in_fill();
  msa_frame frames[$];
  int first_sof = in_sof_cycles.size();
  int hits = 0;
  for (int n = 0; n < 3; n++) begin
    msa_frame bad = make_frame($sformatf("fill%0d", n), base_cfg(128, 20, 2), SCENE_NATURAL);
    int index = bad.find_line(0, 12 + n);
    bad.lines[index].beats = 5;
    while (bad.lines.size() > index + 1) void'(bad.lines.pop_back());
    bad.expect_kind = EXPECT_BAD;
    bad.vblank = 100 + 30 * n;
    frames.push_back(bad);
  end
  frames.push_back(make_frame("after_fill", base_cfg(128, 20, 2), SCENE_NATURAL));
  sink_ready_permille = 500;
  clear_counters();
  run_and_check(frames);
  expect_counter(MSA_CNT_TRUNC, 3, 3);
  expect_counter(MSA_CNT_BAD_FRAME, 3, 3);
  // the scenario needs the next start of frame to fall inside the fill of a bad frame
  for (int n = 0; n < 3; n++) begin
    msa_frame f = frames[n];
    if (f.out_start >= 0 && f.fill_from >= 0 && first_sof + n + 1 < in_sof_cycles.size()) begin
      longint unsigned fill_first = out_beats[f.out_start+f.fill_from].cycle;
      longint unsigned fill_last = out_beats[f.out_start+f.out_count-1].cycle;
      longint unsigned sof = in_sof_cycles[first_sof+n+1];
      $display("%s: fill from cycle %0d to %0d, next start of frame at %0d", f.name, fill_first, fill_last, sof);
      if (sof >= fill_first && sof <= fill_last) hits++;
    end
  end
  tb_check(hits != 0, "no start of frame arrived during a fill, so the case was not exercised");
endtask

task automatic test_single_exposure();
  msa_frame frames[$];
  int staggers[2] = '{1, 32};
  sink_ready_permille = 950;
  foreach (staggers[i]) begin
    msa_frame f = make_frame($sformatf("single_s%0d", staggers[i]), base_cfg(64, 40, staggers[i]), SCENE_NATURAL);
    build_lines(f, slot_for(f.width), 4, 1);
    f.linear = 1;
    frames.push_back(f);
  end
  frames.push_back(make_frame("after_single", base_cfg(64, 40, 32), SCENE_NATURAL));
  clear_counters();
  clear_events();
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_events(event_bit(MSA_EV_LINEAR), event_bit(MSA_EV_FRAME_BAD));
endtask

task automatic test_linear_forced();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(64, 20, 6);
  sink_ready_permille = 950;
  cfg.linear_force = 1;
  frames.push_back(make_frame("forced_linear", cfg, SCENE_NATURAL));
  cfg.linear_force = 0;
  frames.push_back(make_frame("after_forced", cfg, SCENE_NATURAL));
  clear_events();
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_events(0, event_bit(MSA_EV_LINEAR) | ERROR_EVENTS);
endtask

// without short row 0 at stagger 32, long row 32 enters linear mode and short row 1 then breaks it
task automatic test_lost_first_short();
  msa_frame bad = make_frame("lost_short0", base_cfg(64, 40, 32), SCENE_NATURAL);
  sink_ready_permille = 950;
  bad.drop_line(1, 0);
  bad.linear = 1;
  bad.expect_kind = EXPECT_BAD;
  fault_then_good(bad, MSA_CNT_ORDER, MSA_EV_ORDER_ERR, 32);
endtask

task automatic test_overflow();
  msa_frame frames[$];
  msa_frame stalled = make_frame("stalled", base_cfg(64, 40, 4), SCENE_NATURAL);
  msa_frame after = make_frame("after_stall", base_cfg(64, 40, 4), SCENE_NATURAL);
  stalled.expect_kind = EXPECT_BAD;
  frames.push_back(stalled);
  frames.push_back(after);
  sink_ready_permille = 950;
  clear_counters();
  clear_events();
  sink_stall = 1;
  send_frames(frames[0:0]);
  tb_check(in_lost == 0, "input beats lost while the sink stalled");
  sink_stall = 0;
  drain(0, 2000);
  send_frames(frames[1:1]);
  drain(after.width * after.height, 4000);
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_OVERFLOW, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_OVERFLOW) | event_bit(MSA_EV_FRAME_BAD), 0);
endtask

// a frame whose first line is dropped whole is reordered, extra or cut by an early start of frame
task automatic test_order_faults();
  msa_frame frames[$];
  msa_frame swapped = make_frame("swapped", base_cfg(64, 24, 4), SCENE_ROW_UNIQUE);
  msa_frame extra = make_frame("extra_row", base_cfg(64, 24, 4), SCENE_ROW_UNIQUE);
  msa_frame early = make_frame("early_sof", base_cfg(64, 24, 4), SCENE_ROW_UNIQUE);
  msa_line_t line;
  int index;
  sink_ready_permille = 950;
  index = swapped.find_line(1, 6);
  line = swapped.lines[index];
  swapped.lines[index] = swapped.lines[index+1];
  swapped.lines[index+1] = line;
  swapped.expect_kind = EXPECT_BAD;
  line = extra.lines[extra.lines.size()-1];
  line.short_exp = 0;
  extra.lines.push_back(line);
  extra.expect_kind = EXPECT_GOOD_OR_BAD;
  while (early.lines.size() > 30) void'(early.lines.pop_back());
  early.expect_kind = EXPECT_BAD;
  early.vblank = 10;
  frames = '{swapped, extra, early};
  frames.push_back(make_frame("after_order", base_cfg(64, 24, 4), SCENE_NATURAL));
  clear_counters();
  clear_events();
  run_and_check(frames);
  expect_counter(MSA_CNT_ORDER, 1, 1);
  expect_counter(MSA_CNT_SOF_ERR, 2, 2);
  expect_counter(MSA_CNT_BAD_FRAME, 2, 3);
  expect_events(event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_SOF_ERR), 0);
endtask

// errors injected into the first word written after the frame starts: long row 0, pixels 0 to 7
task automatic test_ecc();
  msa_inject_t kinds[4];
  msa_counter_e counters[4] = '{MSA_CNT_STG_SEC, MSA_CNT_STG_DED, MSA_CNT_LBUF_SEC, MSA_CNT_LBUF_DED};
  logic [31:0] bits[4] = '{32'h1, 32'h2, 32'h4, 32'h8};
  sink_ready_permille = 950;
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_ECC_DED));
  for (int n = 0; n < 4; n++) begin
    msa_frame frames[$];
    msa_frame f = make_frame($sformatf("ecc%0d", n), base_cfg(64, 12, 3), SCENE_NATURAL);
    bit double_error = (n % 2 == 1);
    logic [31:0] value;
    write_cfg(f.pending);
    clear_counters();
    clear_events();
    tb_check(irq === 1'b0, "irq high with no enabled event");
    u_apb.write(MSA_REG_ECC_INJECT, bits[n]);
    f.predict(FRONT);
    if (double_error)
      for (int row = 0; row <= 2; row += 2)
        for (int col = 0; col < 10; col++) f.error_mask[row*f.width+col] = 1;
    frames.push_back(f);
    send_frames(frames, 0);
    drain(f.width * f.height, 2000);
    void'(check_output(frames, FRONT));
    foreach (counters[k]) begin
      int unsigned count;
      read_counter(counters[k], count);
      $display("%s: counter %s = %0d", f.name, counters[k].name(), count);
      if (k == n) tb_check(count >= 1, $sformatf("%s: counter %s did not count", f.name, counters[k].name()));
      else if (!(n == 1 && k == 3)) tb_check(count == 0, $sformatf("%s: counter %s is %0d", f.name,
                                                                       counters[k].name(), count));
      else tb_check(count == 0, $sformatf("%s: the poisoned word was counted again by the line buffer", f.name));
    end
    if (double_error) begin
      expect_events(event_bit(MSA_EV_ECC_DED), event_bit(MSA_EV_ECC_SEC));
      tb_check(irq === 1'b1, "irq low with ECC_DED set and enabled");
      clear_events();
      repeat (2) @(posedge aclk);
      tb_check(irq === 1'b0, "irq still high after the event was cleared");
    end else begin
      expect_events(event_bit(MSA_EV_ECC_SEC), event_bit(MSA_EV_ECC_DED));
    end
    read_reg(MSA_REG_ECC_INJECT, value);
    tb_check(value == 0, $sformatf("ECC_INJECT reads %h after the frame", value));
  end
endtask

// two frames whose blanking is shorter than the drain, with a different configuration each
task automatic test_short_blank();
  msa_frame frames[$];
  msa_cfg_t first = base_cfg(64, 16, 4);
  msa_cfg_t second = base_cfg(48, 12, 2);
  sink_ready_permille = 950;
  second.ratio = 16'h0180;
  second.cfa_phase = 2'd1;
  second.clip_lo = 16'd20000;
  second.black_level[2] = 16'd300;
  frames.push_back(make_frame("short_blank0", first, SCENE_NATURAL));
  frames.push_back(make_frame("short_blank1", second, SCENE_NATURAL));
  frames.push_back(make_frame("short_blank2", first, SCENE_RANDOM));
  foreach (frames[i]) frames[i].vblank = 8;
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_FRAME, 3, 3);
endtask

// resets

task automatic pulse_reset(bit core, int clocks);
  @(posedge aclk);
  if (core) aresetn <= 1'b0;
  else presetn <= 1'b0;
  repeat (clocks) @(posedge aclk);
  if (core) aresetn <= 1'b1;
  else presetn <= 1'b1;
endtask

task automatic test_reset_core();
  msa_frame frames[$];
  msa_frame cut = make_frame("cut_by_reset", base_cfg(64, 24, 4), SCENE_NATURAL);
  msa_frame after = make_frame("after_core_reset", base_cfg(64, 24, 6), SCENE_NATURAL);
  sink_ready_permille = 950;
  cut.expect_kind = EXPECT_CUT;
  frames = '{cut, after};
  foreach (frames[i]) frames[i].predict(FRONT);
  write_cfg(cut.pending);
  fork
    u_sensor.send_frame_then_blank(cut);
    begin
      logic [31:0] data;
      bit slverr;
      while (u_sensor.lines_sent < 24) @(posedge aclk);
      write_cfg(after.pending);
      @(posedge aclk);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      u_apb.expect_error(0, MSA_REG_STATUS);
      u_apb.read_expect(MSA_REG_WIDTH, 32'(after.pending.width));
      repeat (2) @(posedge aclk);
      // the reset is released two edges after the pin rises, and this read starts in the first
      // clock after that
      aresetn <= 1'b1;
      repeat (2) @(posedge aclk);
      u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr, 1);
      tb_check(!slverr, "STATUS read in the first clock after the core reset was released ended with PSLVERR");
      repeat (3) @(posedge aclk);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      aresetn <= 1'b1;
      u_apb.transfer(0, MSA_REG_WIDTH, 0, 0, data, slverr, 1);
      tb_check(!slverr && data == 32'(after.pending.width),
               $sformatf("WIDTH read in the first clock after aresetn rose: %08h, PSLVERR %0d", data, slverr));
    end
  join
  u_sensor.send_frame_then_blank(after);
  drain(after.width * after.height, 4000);
  void'(check_output(frames, FRONT));
endtask

task automatic test_reset_apb();
  msa_frame frames[$];
  msa_frame running = make_frame("running_on_presetn", base_cfg(64, 24, 4), SCENE_NATURAL);
  msa_frame dropped;
  msa_frame after = make_frame("after_apb_reset", base_cfg(64, 24, 5), SCENE_NATURAL);
  msa_cfg_t defaults = msa_model_default_cfg();
  sink_ready_permille = 950;
  // the sensor sends a few full-width rows; the block takes the frame on its reset values
  defaults.height = 12'd6;
  defaults.stagger = 6'd2;
  dropped = make_frame("reset_values", defaults, SCENE_FLAT);
  tb_check(dropped.expect_kind == EXPECT_NONE, "the reset configuration has ENABLE set in the model");
  dropped.expect_kind = EXPECT_NONE;
  running.predict(FRONT);
  write_cfg(running.pending);
  clear_events();
  fork
    u_sensor.send_frame_then_blank(running);
    begin
      logic [31:0] data;
      bit slverr;
      longint unsigned released;
      while (u_sensor.lines_sent < 20) @(posedge aclk);
      @(posedge aclk);
      presetn <= 1'b0;
      repeat (4) @(posedge aclk);
      fork
        begin
          u_apb.transfer(0, MSA_REG_ID, 0, 0, data, slverr);
          tb_check(cycle > released && released != 0, "APB transfer completed while presetn was asserted");
        end
        begin
          repeat (12) @(posedge aclk);
          presetn <= 1'b1;
          released = cycle;
        end
      join
      // the first clock after release
      @(posedge aclk);
      presetn <= 1'b0;
      repeat (6) @(posedge aclk);
      presetn <= 1'b1;
      u_apb.transfer(0, MSA_REG_CTRL, 0, 0, data, slverr, 1);
      tb_check(!slverr && data === 32'h0,
               $sformatf("CTRL read in the first clock after presetn rose: %08h, PSLVERR %0d", data, slverr));
    end
  join
  drain(running.width * running.height, 3000);
  // reset values, read back; the running frame ends after the reset, so FRAME_DONE and its counter are set
  u_apb.read_expect(MSA_REG_EVENT, event_bit(MSA_EV_FRAME_DONE));
  u_apb.read_expect(MSA_REG_WIDTH, 32'd3840);
  u_apb.read_expect(MSA_REG_HEIGHT, 32'd2160);
  u_apb.read_expect(MSA_REG_STAGGER, 32'd32);
  u_apb.read_expect(MSA_REG_RATIO, 32'h0800);
  u_apb.read_expect(MSA_REG_CLIP_LO, 32'hE000);
  u_apb.read_expect(MSA_REG_CLIP_HI, 32'hF000);
  u_apb.read_expect(MSA_REG_CLIP_GAIN, 32'h0004_0001);
  u_apb.read_expect(MSA_REG_LEAN_LEVEL, 32'h8000);
  u_apb.read_expect(MSA_REG_TNR_K, 32'h0100_0040);
  u_apb.read_expect(MSA_REG_REF_STRIDE, 32'h0000_1E00);
  u_apb.read_expect(MSA_REG_DMA_LIMIT, 32'h0000_0808);
  u_apb.read_expect(MSA_REG_STATS_ZONE, 32'h010E_01E0);
  u_apb.read_expect(MSA_REG_PWL_NSEG, 32'h0001_0101);
  u_apb.read_expect(MSA_REG_DEC_SEG0, 32'h0004_0000);
  u_apb.read_expect(MSA_REG_ENC_SEG0, 32'h000C_0000);
  u_apb.read_expect(MSA_REG_REF_SEG0, 32'h000C_0000);
  for (int n = 0; n < MSA_NUM_COUNTERS; n++) u_apb.read_expect(MSA_REG_CNT0 + 13'(4 * n), n == MSA_CNT_FRAME);
  // the next commit takes the reset values, so the frame is dropped without an SRAM access
  power_clear_window();
  power_in_window = 1;
  u_sensor.send_frame_then_blank(dropped);
  drain(0, 2000);
  power_in_window = 0;
  foreach (power_name[i])
    if (power_kind[i] != POWER_CLK_GATE)
      tb_check(power_window[i] == 0, $sformatf("%s accessed %0d times in a frame with ENABLE 0", power_name[i],
                                              power_window[i]));
  tb_check(power_name.size() != 0, "no SRAM monitor is bound");
  frames = '{running, dropped, after};
  after.predict(FRONT);
  write_cfg(after.pending);
  u_sensor.send_frame_then_blank(after);
  drain(after.width * after.height, 3000);
  void'(check_output(frames, FRONT));
endtask

// aresetn while a statistics window read waits, and a window read in blanking
task automatic test_reset_stats();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(64, 24, 4);
  sink_ready_permille = 950;
  cfg.stats_en = 1;
  frames.push_back(make_frame("stats_first", cfg, SCENE_NATURAL));
  send_frames(frames);
  drain(frames[0].width * frames[0].height, 2000);
  u_apb.expect_error(0, 13'h1A00);
  for (int offset = 0; offset < 4; offset++) begin
    msa_frame cut = make_frame($sformatf("stats_cut%0d", offset), cfg, SCENE_NATURAL);
    int unsigned base = u_sensor.lines_sent;
    cut.expect_kind = EXPECT_CUT;
    cut.predict(FRONT);
    frames.push_back(cut);
    fork
      u_sensor.send_frame_then_blank(cut);
      begin
        logic [31:0] data;
        bit slverr;
        while (u_sensor.lines_sent < base + 12) @(posedge aclk);
        // the bank of the previous good frame is readable from this start of frame on
        if (offset == 0) u_apb.read_expect(13'h1A00, 32'h1);
        fork
          u_apb.transfer(0, 13'h1000 + 13'(4 * offset), 0, 0, data, slverr);
          begin
            repeat (offset) @(posedge aclk);
            aresetn <= 1'b0;
          end
        join
        tb_check(!slverr || data === 32'h0, $sformatf("window read ended with PSLVERR and data %08h", data));
        $display("window read, aresetn %0d clocks after the read began: PSLVERR %0d, %0d wait states", offset,
                 slverr, u_apb.last_wait_states);
        u_apb.expect_error(0, 13'h1004);
        repeat (3) @(posedge aclk);
        aresetn <= 1'b1;
        u_apb.transfer(0, MSA_REG_ID, 0, 0, data, slverr, 1);
        tb_check(!slverr && data === (FRONT ? MSA_ID_FRONT : MSA_ID_COMPANION),
                 $sformatf("ID read in the first clock after aresetn rose: %08h, PSLVERR %0d", data, slverr));
      end
    join
  end
  frames.push_back(make_frame("stats_last", cfg, SCENE_NATURAL));
  send_frames(frames[frames.size()-1:frames.size()-1]);
  drain(frames[$].width * frames[$].height, 2000);
  void'(check_output(frames, FRONT));
endtask

// presetn falls in the clock of a commit: the frame runs on one whole configuration
task automatic test_reset_at_commit();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(64, 16, 4);
  sink_ready_permille = 950;
  frames.push_back(make_frame("before_commit_reset", cfg, SCENE_NATURAL));
  send_frames(frames);
  for (int offset = -1; offset <= 1; offset++) begin
    msa_frame at = make_frame($sformatf("commit_reset%0d", offset + 1), cfg, SCENE_NATURAL);
    msa_frame next = make_frame($sformatf("after_commit_reset%0d", offset + 1), cfg, SCENE_NATURAL);
    at.expect_kind = EXPECT_GOOD_OR_NONE;
    at.predict(FRONT);
    next.predict(FRONT);
    write_cfg(cfg);
    fork
      u_sensor.send_frame_then_blank(at);
      begin
        longint unsigned sofs = in_sof_count;
        // the start of frame beat is driven at the edge where the count rises and taken at the next
        while (in_sof_count == sofs) @(posedge aclk);
        if (offset < 0) presetn <= 1'b0;
        @(posedge aclk);
        if (offset == 0) presetn <= 1'b0;
        @(posedge aclk);
        if (offset > 0) presetn <= 1'b0;
        repeat (6) @(posedge aclk);
        presetn <= 1'b1;
      end
    join
    frames.push_back(at);
    // no new write, so the next commit takes the reset values
    next.expect_kind = EXPECT_NONE;
    frames.push_back(next);
    u_sensor.send_frame_then_blank(next);
  end
  frames.push_back(make_frame("recovered", cfg, SCENE_NATURAL));
  send_frames(frames[frames.size()-1:frames.size()-1]);
  drain(good_beats(frames[frames.size()-1:frames.size()-1]), 3000);
  void'(check_output(frames, FRONT));
endtask

// Q-channel

task automatic test_q_frame_end();
  msa_frame frames[$];
  bit accepted;
  sink_ready_permille = 950;
  frames.push_back(make_frame("q_before", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames.push_back(make_frame("q_after", base_cfg(64, 16, 4), SCENE_NATURAL));
  send_frames(frames[0:0]);
  drain(frames[0].width * frames[0].height, 500);
  q_request(accepted);
  tb_check(accepted, "quiescence request at frame end was denied");
  power_clear_window();
  power_in_window = 1;
  repeat (300) @(posedge aclk);
  tb_check(s_tready === 1'b0, "TREADY high while stopped");
  power_in_window = 0;
  foreach (power_name[i])
    tb_check(power_kind[i] == POWER_CLK_GATE || power_window[i] == 0,
             $sformatf("%s accessed %0d times while stopped", power_name[i], power_window[i]));
  q_exit();
  send_frames(frames[1:1]);
  drain(frames[1].width * frames[1].height, 2000);
  void'(check_output(frames, FRONT));
  expect_events(0, event_bit(MSA_EV_Q_DENY) | ERROR_EVENTS);
endtask

task automatic test_q_late_wake();
  msa_frame frames[$];
  bit accepted;
  sink_ready_permille = 950;
  frames.push_back(make_frame("q_good", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames.push_back(make_frame("q_late", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames.push_back(make_frame("q_next", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames[1].expect_kind = EXPECT_BAD;
  send_frames(frames[0:0]);
  drain(frames[0].width * frames[0].height, 500);
  write_cfg(frames[1].pending);
  clear_counters();
  clear_events();
  q_request(accepted);
  tb_check(accepted, "quiescence request at frame end was denied");
  fork
    send_frames(frames[1:1], 0);
    begin
      int waited = 0;
      while (!s_tvalid) @(posedge aclk);
      while (qactive !== 1'b1 && waited < 4) begin
        waited++;
        @(posedge aclk);
      end
      tb_check(qactive === 1'b1, "QACTIVE did not rise for a sensor beat while stopped");
      repeat (20) @(posedge aclk);
      q_exit();
    end
  join
  send_frames(frames[2:2]);
  drain(frames[2].width * frames[2].height, 2000);
  void'(check_output(frames, FRONT));
  tb_check(in_lost > 0, "no beat was lost although the frame started while stopped");
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_events(event_bit(MSA_EV_FRAME_BAD), 0);
endtask

task automatic test_q_mid_frame();
  msa_frame frames[$];
  int unsigned base = u_sensor.lines_sent;
  sink_ready_permille = 950;
  frames.push_back(make_frame("q_mid", base_cfg(64, 16, 4), SCENE_NATURAL));
  clear_events();
  fork
    send_frames(frames);
    begin
      bit accepted;
      while (u_sensor.lines_sent < base + 10) @(posedge aclk);
      q_request(accepted);
      tb_check(!accepted && qdeny === 1'b1, "quiescence request mid-frame was not denied");
      repeat (5) @(posedge aclk);
      tb_check(qdeny === 1'b1 && qacceptn === 1'b1, "QDENY fell or QACCEPTn fell while QREQn was low");
      q_exit();
    end
  join
  drain(frames[0].width * frames[0].height, 2000);
  void'(check_output(frames, FRONT));
  expect_events(event_bit(MSA_EV_Q_DENY), ERROR_EVENTS & ~event_bit(MSA_EV_Q_DENY));
endtask

task automatic test_q_apb_wake();
  msa_frame frames[$];
  bit accepted;
  sink_ready_permille = 950;
  frames.push_back(make_frame("q_apb0", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames.push_back(make_frame("q_apb1", base_cfg(64, 16, 4), SCENE_NATURAL));
  send_frames(frames[0:0]);
  drain(frames[0].width * frames[0].height, 500);
  q_request(accepted);
  tb_check(accepted, "quiescence request at frame end was denied");
  repeat (20) @(posedge aclk);
  fork
    u_apb.read_expect(MSA_REG_ID, FRONT ? MSA_ID_FRONT : MSA_ID_COMPANION);
    begin
      while (!apb_req.psel) @(posedge aclk);
      repeat (2) @(posedge aclk);
      tb_check(qactive === 1'b1, "QACTIVE low for an APB access while stopped");
      tb_check(!(apb_req.penable && apb_rsp.pready), "APB access completed while stopped");
      q_exit();
    end
  join
  send_frames(frames[1:1]);
  drain(frames[1].width * frames[1].height, 2000);
  void'(check_output(frames, FRONT));
endtask

task automatic test_q_apb_deny();
  msa_frame frames[$];
  bit accepted;
  sink_ready_permille = 950;
  frames.push_back(make_frame("q_deny0", base_cfg(64, 16, 4), SCENE_NATURAL));
  frames.push_back(make_frame("q_deny1", base_cfg(64, 16, 4), SCENE_NATURAL));
  send_frames(frames[0:0]);
  drain(frames[0].width * frames[0].height, 500);
  clear_events();
  fork
    u_apb.read_chain(MSA_REG_ID, 40);
    begin
      repeat (10) @(posedge aclk);
      q_request(accepted);
      tb_check(!accepted, "quiescence request during an APB transfer was accepted");
      q_exit();
    end
  join
  expect_events(event_bit(MSA_EV_Q_DENY), 0);
  repeat (5) @(posedge aclk);
  q_request(accepted);
  tb_check(accepted, "quiescence request after the APB transfers was denied");
  q_exit();
  send_frames(frames[1:1]);
  drain(frames[1].width * frames[1].height, 2000);
  void'(check_output(frames, FRONT));
endtask

// targets

task automatic test_throughput();
  msa_frame frames[$];
  msa_frame f;
  msa_cfg_t cfg = base_cfg(3840, 36, 32);
  real rate;
  sink_ready_permille = 950;
  f = make_frame("throughput", cfg, SCENE_NATURAL);
  build_lines(f, 4259, 4, 0);
  frames.push_back(f);
  clear_counters();
  clear_events();
  throughput_enable = 1;
  run_and_check(frames);
  throughput_enable = 0;
  rate = throughput_ready_cycles == 0 ? 0.0 : real'(throughput_beats) / real'(throughput_ready_cycles);
  $display("throughput: %0d rows, %0d beats in %0d ready clocks within rows, %0.4f pixel per ready clock",
           throughput_rows, throughput_beats, throughput_ready_cycles, rate);
  $display("throughput: %0d ready clocks without a beat inside rows, worst row %0d; input beats %0d, lost %0d",
           throughput_bubbles, throughput_worst_row_bubbles, in_beats, in_lost);
  tb_check(throughput_rows == 36, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, "output missed ready clocks inside active rows");
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS);
endtask

// apply one register write to a configuration, as the pending set would
function automatic void apply_reg(ref msa_cfg_t cfg, int unsigned addr, logic [31:0] data);
  if (addr >= 32'h100 && addr < 32'h180) begin
    int i = (addr - 32'h100) / 8;
    if (addr[2]) cfg.dec[i].start_value = data[15:0];
    else begin
      cfg.dec[i].start_code = data[11:0];
      cfg.dec[i].shift = data[19:16];
    end
  end else if (addr >= 32'h180 && addr < 32'h200) begin
    int i = (addr - 32'h180) / 8;
    if (addr[2]) cfg.enc[i].start_value = data[23:0];
    else begin
      cfg.enc[i].start_code = data[11:0];
      cfg.enc[i].shift = data[20:16];
    end
  end else if (addr >= 32'h200 && addr < 32'h280) begin
    int i = (addr - 32'h200) / 8;
    if (addr[2]) cfg.refc[i].start_value = data[27:0];
    else begin
      cfg.refc[i].start_code = data[15:0];
      cfg.refc[i].shift = data[20:16];
    end
  end else if (addr >= 32'h50 && addr < 32'h60) cfg.mot_a[(addr-32'h50)/4] = data[23:0];
  else if (addr >= 32'h60 && addr < 32'h70) cfg.mot_b[(addr-32'h60)/4] = data;
  else begin
    case (addr)
      32'h004: {cfg.motion_en, cfg.stats_en, cfg.tnr_en, cfg.linear_force, cfg.enable} = data[4:0];
      32'h020: cfg.width = data[11:0];
      32'h024: cfg.height = data[11:0];
      32'h028: cfg.stagger = data[5:0];
      32'h02C: cfg.line_gap_max = data[19:0];
      32'h030: begin
        cfg.cfa_pattern = msa_cfa_pattern_e'(data[0]);
        cfg.cfa_phase = data[2:1];
      end
      32'h034: cfg.ratio = data[15:0];
      32'h038: {cfg.black_level[1], cfg.black_level[0]} = data;
      32'h03C: {cfg.black_level[3], cfg.black_level[2]} = data;
      32'h040: cfg.clip_lo = data[15:0];
      32'h044: cfg.clip_hi = data[15:0];
      32'h048: {cfg.clip_shift, cfg.clip_gain} = data[20:0];
      32'h070: begin
        cfg.mot_gain.offset = data[11:0];
        cfg.mot_gain.gain = data[23:16];
        cfg.mot_gain.shift = data[27:24];
      end
      32'h074: cfg.lean_level = data[15:0];
      32'h080: cfg.tnr_a = data[23:0];
      32'h084: cfg.tnr_b = data;
      32'h088: begin
        cfg.tnr_gain.offset = data[11:0];
        cfg.tnr_gain.gain = data[23:16];
        cfg.tnr_gain.shift = data[27:24];
      end
      32'h08C: begin
        cfg.k_min = data[8:0];
        cfg.k_max = data[24:16];
      end
      32'h090: cfg.ref_base = {data[31:8], 8'h0};
      32'h094: cfg.ref_stride = {data[23:8], 8'h0};
      32'h098: begin
        cfg.la_max = data[3:0];
        cfg.wr_max = data[11:8];
      end
      32'h0A0: begin
        cfg.zone_width = data[11:0];
        cfg.zone_height = data[27:16];
      end
      32'h0B0: begin
        cfg.dec_nseg = data[4:0];
        cfg.enc_nseg = data[12:8];
        cfg.ref_nseg = data[20:16];
      end
      default: tb_error($sformatf("scene register file writes unknown offset %03h", addr));
    endcase
  end
endfunction

// reads a code file: a header line with width and height, then one hex code a line
function automatic bit read_codes(string path, output int width, output int height, output msa_code_t codes[]);
  int fd = $fopen(path, "r");
  int value;
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return 0;
  end
  if ($fscanf(fd, "%d %d", width, height) != 2) begin
    tb_error($sformatf("%s: no width and height header", path));
    $fclose(fd);
    return 0;
  end
  codes = new[width * height];
  foreach (codes[i]) begin
    if ($fscanf(fd, "%h", value) != 1) begin
      tb_error($sformatf("%s: only %0d of %0d codes", path, i, width * height));
      $fclose(fd);
      return 0;
    end
    codes[i] = msa_code_t'(value);
  end
  $fclose(fd);
  return 1;
endfunction

// merge accuracy against the double model on the noise-free static scenes; moving scenes are compared
// with the bit-exact model only
task automatic test_accuracy();
  string dir;
  string names[$];
  string kinds[$];
  int fd;
  longint total = 0;
  longint outside = 0;
  if (!FRONT) begin
    tb_error("the accuracy target is measured on the 24-bit front output only");
    return;
  end
  // the scenes are written under build/, which a test folder may see from two levels down
  if (!$value$plusargs("scene_dir=%s", dir)) begin
    dir = "build/scenes";
    fd = $fopen({dir, "/scenes.txt"}, "r");
    if (fd == 0) dir = "../../scenes";
    else $fclose(fd);
  end
  fd = $fopen({dir, "/scenes.txt"}, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open the scene list %s/scenes.txt", dir));
    return;
  end
  while (!$feof(fd)) begin
    string name;
    string kind;
    int ratio;
    int width;
    int height;
    if ($fscanf(fd, "%s %s %d %d %d", name, kind, ratio, width, height) == 5 && kind != "noisy") begin
      names.push_back(name);
      kinds.push_back(kind);
    end
  end
  $fclose(fd);
  tb_check(names.size() != 0, "no static scene listed");
  sink_ready_permille = 950;
  foreach (names[n]) begin
    msa_cfg_t cfg = msa_model_default_cfg();
    msa_frame frames[$];
    msa_frame f;
    int width;
    int height;
    msa_code_t expected_codes[];
    int expected[];
    int unsigned addr;
    logic [31:0] data;
    int printed = 0;
    int first_beat;
    longint scene_outside = 0;
    fd = $fopen({dir, "/", names[n], ".cfg"}, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open the register file of scene %s", names[n]));
      continue;
    end
    while ($fscanf(fd, "%h %h", addr, data) == 2) begin
      // the merge is measured with the temporal filter off
      if (addr == MSA_REG_CTRL) data[2] = 1'b0;
      apply_reg(cfg, addr, data);
    end
    $fclose(fd);
    f = new(names[n], cfg);
    if (!read_codes({dir, "/", names[n], ".long.hex"}, width, height, f.long_px)) continue;
    if (!read_codes({dir, "/", names[n], ".short.hex"}, width, height, f.short_px)) continue;
    tb_check(width == f.width && height == f.height, $sformatf("%s: code files are %0dx%0d, registers %0dx%0d",
                                                               names[n], width, height, f.width, f.height));
    if (width != f.width || height != f.height) continue;
    expected = new[width * height];
    fd = $fopen({dir, "/", names[n], ".expect.hex"}, "r");
    if (fd == 0 || $fscanf(fd, "%d %d", width, height) != 2) begin
      tb_error($sformatf("cannot read the expected merge of scene %s", names[n]));
      continue;
    end
    foreach (expected[i]) if ($fscanf(fd, "%h", expected[i]) != 1) tb_error($sformatf("%s: merge file short", names[n]));
    $fclose(fd);
    build_lines(f, slot_for(f.width), 4, 0);
    frames.push_back(f);
    first_beat = out_beats.size();
    run_and_check(frames);
    // the accuracy figure does not depend on the bit-exact comparison above
    if (f.out_start < 0 && out_beats.size() - first_beat == width * height) f.out_start = first_beat;
    if (f.out_start < 0 || kinds[n] != "static") continue;
    for (int i = 0; i < width * height; i++) begin
      real seen = real'(out_beats[f.out_start+i].data[23:0]);
      real exact = real'(expected[i]) / 256.0;
      real limit = exact / 4096.0 > 1.0 ? exact / 4096.0 : 1.0;
      total++;
      if (seen - exact > limit || exact - seen > limit) begin
        outside++;
        scene_outside++;
        if (printed < 20)
          $display("%s (%0d, %0d): merge %0.0f, double model %0.3f", names[n], i / width, i % width, seen, exact);
        printed++;
      end
    end
    $display("%s: %0d of %0d pixels outside 1 LSB or 2^-12", names[n], scene_outside, width * height);
  end
  $display("accuracy: %0d of %0d pixels within the bound (%0.4f%%), target 99.9%%", total - outside, total,
           total == 0 ? 0.0 : 100.0 * real'(total - outside) / real'(total));
  tb_check(total != 0 && real'(outside) <= 0.001 * real'(total), "merge accuracy below the target");
endtask

// zero SRAM accesses and no unit clock in blanking; stopped units count zero in their frames
task automatic check_frame_window(msa_frame f);
  int stopped = 0;
  foreach (power_name[i]) begin
    string name = power_name[i];
    bit must_stop = 0;
    // the short-exposure half of the line buffers is plane 1 of the hierarchy
    if (f.linear && (contains(name, "short") || contains(name, "plane[1]") || contains(name, "motion"))) must_stop = 1;
    if (!f.triple && (contains(name, "stage2") || contains(name, "vshort") || contains(name, "plane[2]"))) must_stop = 1;
    if (!f.cfg.stats_en && contains(name, "stats")) must_stop = 1;
    if (!f.cfg.tnr_en && (contains(name, "tnr") || contains(name, "refdma"))) must_stop = 1;
    if (must_stop) begin
      stopped++;
      $display("%s: stopped unit %s counted %0d", f.name, name, power_window[i]);
      tb_check(power_window[i] == 0, $sformatf("%s: %s counted %0d in a frame that stops it", f.name, name,
                                               power_window[i]));
    end
  end
  tb_check(!f.linear || stopped != 0, $sformatf("%s: no short line buffer or motion instance found", f.name));
endtask

task automatic test_power();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(64, 16, 4);
  sink_ready_permille = 950;
  cfg.stats_en = 1;
  frames.push_back(make_frame("power_full", cfg, SCENE_NATURAL));
  cfg.linear_force = 1;
  frames.push_back(make_frame("power_linear", cfg, SCENE_NATURAL));
  cfg.linear_force = 0;
  cfg.stats_en = 0;
  cfg.motion_en = 0;
  frames.push_back(make_frame("power_lean", cfg, SCENE_NATURAL));
  run_power_frames(frames);
endtask

// each frame in a window of its own, then no unit clock and no SRAM access in blanking
task automatic run_power_frames(msa_frame frames[$]);
  foreach (frames[i]) begin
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
        check_frame_window(frames[i]);
      end
    join
  end
  drain(0, 500);
  void'(check_output(frames, FRONT));
  power_report("after three frames");
  tb_check(power_name.size() != 0, "no power monitor is bound");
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

// three exposures end to end

localparam int unsigned TRIPLE_BASIC_SEED = 1;

function automatic msa_cfg_t triple_base_cfg(int width, int height, int stagger, int stagger_vs);
  msa_cfg_t cfg = base_cfg(width, height, stagger);
  cfg.triple = 1;
  cfg.stagger_vs = 4'(stagger_vs);
  cfg.ratio_vs = 16'h8000;
  for (int ch = 0; ch < 4; ch++) begin
    cfg.mot2_a[ch] = 24'h00_4400;
    cfg.mot2_b[ch] = 32'd200000;
  end
  return cfg;
endfunction

function automatic void show_triple(msa_frame f);
  $display("%s: %0dx%0d stagger %0d stagger_vs %0d ratio %04h ratio_vs %04h mode %s lfm %0d min %0d motion %0d vs lines %0d cfg_err %0d",
           f.name, f.width, f.height, f.cfg.stagger, f.cfg.stagger_vs, f.cfg.ratio, f.cfg.ratio_vs,
           f.linear ? "linear" : (f.triple ? "triple" : "dual"), f.cfg.lfm, f.cfg.lfm_min, f.cfg.motion_en,
           f.send_vshort, f.cfg_err);
endfunction

// pixels where a triple frame's model output differs from the dual merge of the same codes
function automatic int stage2_pixels(msa_frame f, bit front);
  logic [31:0] dual[];
  int count = 0;
  if (!f.triple) return 0;
  msa_model_frame3(f.cfg, front, 0, 0, f.long_px, f.short_px, f.vshort_px, dual);
  if (f.beats.size() != dual.size()) f.predict(front);
  foreach (dual[i]) if (dual[i] !== f.beats[i]) count++;
  return count;
endfunction

// pixels that LFM changes in a frame's model output
function automatic int lfm_pixels(msa_frame f, bit front);
  logic [31:0] plain[];
  msa_cfg_t cfg = f.cfg;
  int count = 0;
  if (!cfg.lfm) return 0;
  cfg.lfm = 0;
  msa_model_frame3(cfg, front, f.linear, f.triple, f.long_px, f.short_px, f.vshort_px, plain);
  if (f.beats.size() != plain.size()) f.predict(front);
  foreach (plain[i]) if (plain[i] !== f.beats[i]) count++;
  return count;
endfunction

// Triple frames with LFM off and on, then a dual and a linear frame that discard very-short lines.
// The scenes come from the test's own generator, so that stage 2 and LFM change pixels in every
// simulator and whatever the testbench drew before.
task automatic test_triple_basic();
  msa_cfg_t cfg = triple_base_cfg(64, 16, 4, 3);
  msa_draw draw = new(TRIPLE_BASIC_SEED);
  msa_frame frames[$];
  msa_frame f;
  logic [31:0] ctrl;
  frames.push_back(make_natural_frame("triple0", cfg, draw));
  cfg.lfm = 1;
  cfg.lfm_min = 6'd4;
  cfg.stagger_vs = 4'd8;
  cfg.ratio_vs = 16'h2000;
  f = make_natural_frame("triple1", cfg, draw);
  add_flicker(f, 4, draw);
  frames.push_back(f);
  cfg.triple = 0;
  f = make_natural_frame("dual_vs", cfg, draw);
  f.send_vshort = 1;
  build_lines(f, slot_for(f.width), 4, 0);
  frames.push_back(f);
  cfg.triple = 1;
  cfg.lfm = 0;
  cfg.linear_force = 1;
  f = make_natural_frame("linear_vs", cfg, draw);
  f.send_vshort = 1;
  build_lines(f, slot_for(f.width), 4, 0);
  frames.push_back(f);
  foreach (frames[i]) begin
    void'(frames[i].follow_order());
    tb_check(frames[i].expect_kind == EXPECT_GOOD, $sformatf("%s: the sensor's line order is not legal", frames[i].name));
    tb_check(frames[i].triple == (i < 2), $sformatf("%s: run mode %0d", frames[i].name, frames[i].triple));
    show_triple(frames[i]);
  end
  foreach (frames[i]) frames[i].predict(FRONT);
  for (int i = 0; i < 3; i++)
    $display("%s: stage 2 changes %0d pixels, LFM %0d", frames[i].name, stage2_pixels(frames[i], FRONT),
             lfm_pixels(frames[i], FRONT));
  for (int i = 0; i < 2; i++)
    tb_check(stage2_pixels(frames[i], FRONT) != 0, $sformatf("%s: stage 2 changes no pixel", frames[i].name));
  tb_check(lfm_pixels(frames[1], FRONT) != 0, "triple1: LFM changes no pixel");
  tb_check(lfm_pixels(frames[2], FRONT) != 0, "dual_vs: LFM changes no pixel");
  write_cfg(frames[0].pending);
  read_reg(MSA_REG_CTRL, ctrl);
  tb_check(ctrl[6:5] == 2'b01, $sformatf("CTRL reads %08h, TRIPLE set and LFM clear expected", ctrl));
  u_apb.read_expect(MSA_REG_STAGGER_VS, 32'd3);
  u_apb.read_expect(MSA_REG_RATIO_VS, 32'h8000);
  sink_ready_permille = 950;
  send_frames(frames, 0);
  drain(good_beats(frames), 4000);
  void'(check_output(frames, FRONT));
  expect_events(event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE),
                ERROR_EVENTS | event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL));
  expect_counter(MSA_CNT_FRAME, frames.size(), frames.size());
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

// stage 2, the very-short plane and its histogram stop in dual and linear frames that carry
// very-short lines
task automatic test_triple_power();
  msa_frame frames[$];
  msa_frame f;
  msa_cfg_t cfg = triple_base_cfg(64, 16, 4, 2);
  sink_ready_permille = 950;
  cfg.stats_en = 1;
  cfg.lfm = 1;
  frames.push_back(make_frame("power_triple", cfg, SCENE_NATURAL));
  cfg.triple = 0;
  f = make_frame("power_dual_vs", cfg, SCENE_NATURAL);
  f.send_vshort = 1;
  build_lines(f, slot_for(f.width), 4, 0);
  frames.push_back(f);
  cfg.triple = 1;
  cfg.linear_force = 1;
  f = make_frame("power_linear_vs", cfg, SCENE_NATURAL);
  f.send_vshort = 1;
  build_lines(f, slot_for(f.width), 4, 0);
  frames.push_back(f);
  run_power_frames(frames);
  tb_check(power_unit_instances("stage2", 1) + power_unit_instances("vshort", 1) + power_unit_instances("plane[2]", 1) +
           power_unit_instances("vshort", 0) + power_unit_instances("plane[2]", 0) != 0,
           "no stage-2 or very-short instance is monitored");
endtask

// pixels of a frame whose stage-1 and stage-2 flicker floors raise the merge input
function automatic void floors_taken(msa_frame f, output int first, output int second);
  msa_lin_t long_lin[];
  msa_lin_t short_lin[];
  msa_lin_t vshort_lin[];
  msa_model_pixel_t pixel;
  first = 0;
  second = 0;
  msa_model_decode_frame(f.cfg, f.long_px, long_lin);
  msa_model_decode_frame(f.cfg, f.short_px, short_lin);
  msa_model_decode_frame(f.cfg, f.vshort_px, vshort_lin);
  for (int row = 0; row < f.height; row++)
    for (int col = 0; col < f.width; col++) begin
      pixel = msa_model_pixel3(f.cfg, f.linear, f.triple, msa_model_channel(f.cfg, row, col),
                               msa_model_taps(long_lin, f.width, f.height, row, col),
                               msa_model_taps(short_lin, f.width, f.height, row, col),
                               msa_model_taps(vshort_lin, f.width, f.height, row, col));
      if (pixel.short_floor != pixel.short_norm) first++;
      if (pixel.vshort_floor != pixel.vshort_norm) second++;
    end
endfunction

// LED discs, bright and clipped in the long exposure, dark in the short or the very short, so
// that both flicker floors are taken
task automatic test_triple_lfm();
  msa_frame frames[$];
  msa_cfg_t cfg = triple_base_cfg(96, 24, 3, 2);
  sink_ready_permille = 950;
  cfg.lfm = 1;
  cfg.lfm_min = 6'd2;
  cfg.ratio = 16'h0800;
  cfg.ratio_vs = 16'h4000;
  for (int n = 0; n < 2; n++) begin
    msa_frame f = make_frame($sformatf("lfm%0d", n), cfg, SCENE_STATIC);
    msa_scene scene = new(f.cfg);
    int first;
    int second;
    for (int k = 0; k < 6; k++) begin
      int centre_row = 3 + 4 * (k % 4);
      int centre_col = 8 + 15 * k;
      for (int row = 0; row < f.height; row++)
        for (int col = 0; col < f.width; col++) begin
          int ch = int'(msa_model_channel(f.cfg, row, col));
          if ((row - centre_row) * (row - centre_row) + (col - centre_col) * (col - centre_col) > 9) continue;
          f.long_px[row*f.width+col] = scene.code_for(ch, 65535.0);
          f.short_px[row*f.width+col] = scene.code_for(ch, (k % 2 == 0) ? 100.0 : 65535.0);
          f.vshort_px[row*f.width+col] = scene.code_for(ch, (k % 2 == 0) ? 2000.0 : 50.0);
        end
    end
    floors_taken(f, first, second);
    $display("%s: stage-1 floor on %0d pixels, stage-2 floor on %0d pixels", f.name, first, second);
    tb_check(first != 0 && second != 0, $sformatf("%s: a flicker floor is never taken", f.name));
    frames.push_back(f);
    cfg.cfa_phase = 2'd1;
    cfg.lfm_min = 6'd0;
  end
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

// A triple frame without very-short lines runs dual and one with the long exposure alone runs
// linear, each for itself. The triple frame after them runs triple again.
task automatic test_triple_fallback();
  msa_frame frames[$];
  msa_frame f;
  msa_model_order_t order;
  msa_cfg_t cfg = triple_base_cfg(64, 20, 5, 4);
  sink_ready_permille = 950;
  cfg.lfm = 1;
  f = make_frame("fallback_dual", cfg, SCENE_NATURAL);
  for (int row = 0; row < f.height; row++) f.drop_line(2, row);
  order = f.follow_order();
  tb_check(order.dual_event && !order.linear_event && !f.triple && !f.linear, "fallback_dual: model runs it dual");
  frames.push_back(f);
  f = make_frame("fallback_linear", cfg, SCENE_NATURAL);
  build_lines(f, slot_for(f.width), 4, 1);
  order = f.follow_order();
  tb_check(order.linear_event && !order.dual_event && f.linear, "fallback_linear: model runs it linear");
  frames.push_back(f);
  f = make_frame("fallback_triple_again", cfg, SCENE_NATURAL);
  void'(f.follow_order());
  tb_check(f.triple, "fallback_triple_again: model runs it triple");
  frames.push_back(f);
  foreach (frames[i]) tb_check(frames[i].expect_kind == EXPECT_GOOD, $sformatf("%s: not a good frame", frames[i].name));
  clear_events();
  run_and_check(frames);
  expect_events(event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR), ERROR_EVENTS);
  expect_counter(MSA_CNT_FRAME, 3, 3);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_ORDER, 0, 0);
endtask

// random triple configurations, some clamped to dual at commit, some linear, some dual frames that
// carry very-short lines
task automatic test_triple_random();
  int configs;
  msa_frame frames[$];
  bit any_cfg_err = 0;
  int stage2_total = 0;
  int lfm_total = 0;
  if (!$value$plusargs("configs=%d", configs)) configs = 6;
  sink_ready_permille = 950;
  for (int n = 0; n < configs; n++) begin
    msa_cfg_t cfg = random_triple_cfg(FRONT, 16, 192, 6, 40);
    int scenes = stim_range(1, 2);
    if (stim_range(0, 5) == 0) cfg.triple = 0;
    for (int k = 0; k < scenes; k++) begin
      msa_frame f;
      msa_scene_e kind = msa_scene_e'(stim_range(0, 4));
      f = make_frame($sformatf("triple_random%0d_%0d", n, k), cfg, kind);
      if (cfg.lfm) add_flicker(f, stim_range(1, 4));
      if (!f.triple && stim_range(0, 1) == 0) begin
        f.send_vshort = 1;
        build_lines(f, slot_for(f.width), 4, 0);
      end
      if (stim_range(0, 3) == 0) f.vblank = stim_range(2, 40);
      void'(f.follow_order());
      tb_check(f.expect_kind == EXPECT_GOOD, $sformatf("%s: the sensor's line order is not legal", f.name));
      any_cfg_err |= f.cfg_err;
      show_triple(f);
      frames.push_back(f);
    end
  end
  foreach (frames[i]) begin
    frames[i].predict(FRONT);
    stage2_total += stage2_pixels(frames[i], FRONT);
    lfm_total += lfm_pixels(frames[i], FRONT);
  end
  $display("%0d pixels differ from the dual merge, %0d from the merge without LFM", stage2_total, lfm_total);
  tb_check(stage2_total != 0, "stage 2 changes no pixel of any frame");
  sensor_gap_permille = 50;
  run_and_check(frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_FRAME, frames.size(), frames.size());
  if (any_cfg_err) begin
    expect_events(event_bit(MSA_EV_CFG_ERR), event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL));
    expect_counter(MSA_CNT_CFG, 1);
  end else begin
    expect_events(0, event_bit(MSA_EV_CFG_ERR) | event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL));
  end
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

task automatic run_test(string name);
  // each test runs as a process of its own, which fork-join waits for as for a call; verilator
  // then compiles every test as a function of its own rather than one function for all of them
  case (name)
    "basic": fork test_basic(); join
    "random": fork test_random(); join
    "wide": fork test_wide(); join
    "pairing": fork test_pairing(); join
    "clip": fork test_clip(); join
    "static": fork test_static(); join
    "ramp": fork test_ramp(); join
    "ratio_edges": fork test_ratio_edges(); join
    "stagger_change": fork test_stagger_change(); join
    "drop_short_mid": fork test_drop_short_mid(); join
    "drop_long": fork test_drop_long(); join
    "drop_short_tail": fork test_drop_short_tail(); join
    "line_length": fork test_line_length(); join
    "no_tlast_sof": fork test_no_tlast_sof(); join
    "sof_in_fill": fork test_sof_in_fill(); join
    "single_exposure": fork test_single_exposure(); join
    "linear_forced": fork test_linear_forced(); join
    "lost_first_short": fork test_lost_first_short(); join
    "overflow": fork test_overflow(); join
    "order_faults": fork test_order_faults(); join
    "ecc": fork test_ecc(); join
    "short_blank": fork test_short_blank(); join
    "reset_core": fork test_reset_core(); join
    "reset_apb": fork test_reset_apb(); join
    "reset_stats": fork test_reset_stats(); join
    "reset_at_commit": fork test_reset_at_commit(); join
    "q_frame_end": fork test_q_frame_end(); join
    "q_late_wake": fork test_q_late_wake(); join
    "q_mid_frame": fork test_q_mid_frame(); join
    "q_apb_wake": fork test_q_apb_wake(); join
    "q_apb_deny": fork test_q_apb_deny(); join
    "throughput": fork test_throughput(); join
    "accuracy": fork test_accuracy(); join
    "power": fork test_power(); join
    "regs_reset", "regs_access", "regs_decode", "regs_stats", "regs_commit", "regs_commit_edge", "regs_clamp",
    "regs_clamp_height", "regs_irq", "regs_stats_triple": run_regs_test(name);
    "motion_noise": fork test_motion_noise(); join
    "motion_edge": fork test_motion_edge(); join
    "hdr3_basic": fork test_triple_basic(); join
    "hdr3_random": fork test_triple_random(); join
    "hdr3_power": fork test_triple_power(); join
    "hdr3_lfm": fork test_triple_lfm(); join
    "hdr3_fallback": fork test_triple_fallback(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask

`include "tb_top_regs.svh"
`include "tb_top_motion.svh"
