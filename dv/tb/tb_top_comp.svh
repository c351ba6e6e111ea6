// compressed reference

function automatic bit is_comp_test(string name);
  return name.len() > 5 && name.substr(0, 4) == "comp_";
endfunction

// K_MAX 160 keeps at least 96/256 of the reference in every filtered pixel, so that a code decoded
// wrongly always shows in the output, random codes included
function automatic msa_cfg_t comp_cfg(int width, int height, int stagger);
  msa_cfg_t cfg = tnr_cfg(width, height, stagger);
  cfg.ref_comp = 1;
  cfg.k_max = 9'd160;
  return cfg;
endfunction

// k of every pixel fixed: 0 keeps the reference as it was, so random codes stay random and the
// output is the decoded reference itself; 256 makes the reference follow the input, so that rows
// change length from frame to frame as the scene does
function automatic void comp_fixed_k(ref msa_cfg_t cfg, input int k);
  cfg.k_min = 9'(k);
  cfg.k_max = 9'(k);
endfunction

// reference content: flat, a noise-free ramp, random codes, or the static scene of the temporal
// filter tests with fresh noise in every frame
function automatic void comp_fill(msa_frame f, string scene, int index);
  msa_scene lut = new(f.cfg);
  real ratio = ratio_real(f.cfg);
  case (scene)
    "flat": begin
      foreach (f.long_px[i]) begin
        f.long_px[i] = 12'd1000;
        f.short_px[i] = 12'd500;
      end
    end
    "ramp": begin
      for (int row = 0; row < f.height; row++) begin
        for (int col = 0; col < f.width; col++) begin
          int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
          real rad = 500.0 + 30000.0 * real'(col) / real'(f.width) + 2000.0 * real'(row) / real'(f.height);
          f.long_px[row*f.width+col] = lut.code_for(ch, rad);
          f.short_px[row*f.width+col] = lut.code_for(ch, rad / ratio);
        end
      end
    end
    "random": fill_random(f, 100);
    default: tnr_fill(f, "natural", index);
  endcase
endfunction

function automatic msa_tnr_frame comp_frame(string name, msa_cfg_t cfg, string scene, int index, int slot,
                                            msa_filter_e filter, int valid_after);
  msa_tnr_frame f = new(name, cfg);
  comp_fill(f, scene, index);
  build_lines(f, slot, 4, 0);
  f.vblank = slot;
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

// the same frame under another name, with REF_COMP as given
function automatic msa_tnr_frame comp_copy(msa_tnr_frame from, string name, bit ref_comp);
  msa_cfg_t pending = from.pending;
  msa_tnr_frame f;
  pending.ref_comp = ref_comp;
  f = new(name, pending);
  f.long_px = from.long_px;
  f.short_px = from.short_px;
  f.vshort_px = from.vshort_px;
  f.lines = from.lines;
  f.vblank = from.vblank;
  f.filter = from.filter;
  f.ref_valid_after = from.ref_valid_after;
  return f;
endfunction

// checked compressed rows of a frame that are shorter than W/8 beats
function automatic int comp_short_rows(msa_tnr_frame f);
  int count = 0;
  if (f.ref_frame == null || !f.ref_frame.table_set) return -1;
  foreach (f.ref_frame.lengths[row]) count += (f.ref_frame.lengths[row] != f.width / 8);
  return count;
endfunction

// rows of W/8 beats in the model's table and in the bursts the design wrote
function automatic void comp_expect_raw_rows(msa_tnr_frame frames[$]);
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    int written_short = 0;
    if (r == null) continue;
    tb_check(comp_short_rows(frames[i]) == 0,
             $sformatf("%s: %0d rows of its random codes are shorter than W/8 beats", frames[i].name,
                       comp_short_rows(frames[i])));
    if (r.comp) foreach (r.row_write_beats[row]) written_short += (r.row_write_beats[row] != frames[i].width / 8);
    tb_check(r.comp && written_short == 0,
             $sformatf("%s: %0d rows written in other than W/8 beats", frames[i].name, written_short));
  end
endfunction

// The first pixel of a row of a filtering frame enters the pipeline only after every read of the
// row has returned, so its output beat comes later still.
function automatic void comp_check_row_starts(msa_tnr_frame frames[$]);
  foreach (frames[i]) begin
    msa_tnr_frame f = frames[i];
    int early = 0;
    if (f.ref_frame == null || !f.ref_frame.comp || f.filter != FILTER_ALL || f.out_start < 0) continue;
    for (int row = 0; row < f.out_count / f.width; row++) begin
      longint unsigned first = out_beats[f.out_start+row*f.width].cycle;
      if (f.ref_frame.row_last_return[row] < 0 || longint'(first) <= f.ref_frame.row_last_return[row]) begin
        early++;
        if (early <= 4)
          tb_error($sformatf("%s: row %0d starts at cycle %0d, its last read returned at cycle %0d", f.name, row,
                             first, f.ref_frame.row_last_return[row]));
      end
    end
    checks++;
  end
endfunction

// In a frame whose rows all take W/8 beats the encoder gives no charge back, so the head has
// charged a beat for every block it issued and the 64 beats of room are freed only by W beats.
// Output pixel i was issued before it was accepted, so ceil((i + 1) / 8) may exceed the W beats
// accepted by then by at most 64. An uncompressed frame's four bursts of write buffer give the same
// bound. Returns the largest excess, or -1 for a compressed frame with short rows.
function automatic int comp_check_write_room(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  int sent = 0;
  int worst = 0;
  if (r == null || f.out_start < 0 || (r.comp && comp_short_rows(f) != 0)) return -1;
  for (int i = 0; i < f.out_count; i++) begin
    longint accepted = longint'(out_beats[f.out_start+i].cycle);
    int ahead;
    while (sent < r.w_cycles.size() && r.w_cycles[sent] <= accepted) sent++;
    ahead = (i + 8) / 8 - sent;
    if (ahead > worst) worst = ahead;
  end
  $display("%s: the output ran at most %0d blocks ahead of the beats written (room 64)", f.name, worst);
  tb_check(worst <= 64, $sformatf("%s: %0d blocks output ahead of the W beats, beyond the 64 beats of room", f.name,
                                  worst));
  return worst;
endfunction

task automatic comp_check_errors();
  expect_events(0, event_bit(MSA_EV_REF_FMT) | event_bit(MSA_EV_AXI_ERR));
  expect_counter(MSA_CNT_REF_FMT, 0, 0);
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  expect_counter(MSA_CNT_AXI_WR, 0, 0);
  tb_check(u_mem.violations == 0, $sformatf("%0d AXI violations", u_mem.violations));
endtask

task automatic comp_end(bit allow_loss = 0);
  comp_check_errors();
  tnr_end(allow_loss);
endtask

// frames sent back to back are not checked one by one, so STATUS is read after the last
task automatic comp_expect_ref_valid(msa_tnr_frame last, bit expected);
  logic [31:0] status;
  bit model_valid = msa_model_ref_valid(tnr_state);
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[4] == expected && model_valid == expected,
           $sformatf("%s: STATUS.REF_VALID %0d after the last frame (model %0d), expected %0d", last.name, status[4],
                     model_valid, expected));
endtask

task automatic comp_run_sequence(msa_tnr_frame frames[$]);
  tnr_send_sequence(frames);
  drain(tnr_good_beats(frames), 64);
  tnr_settle();
  tnr_check_sequence(frames);
  comp_check_row_starts(frames);
  comp_expect_ref_valid(frames[frames.size()-1], 1'b1);
endtask

// The same frames with REF_COMP clear and then set give the same output, frame by frame. The
// output is split here rather than where the model check matched it, so that the two runs are
// compared even when they disagree with the model.
task automatic test_comp_equal();
  int width;
  string scenes[8] = '{"natural", "flat", "ramp", "random", "natural", "natural", "ramp", "flat"};
  bit tnr_on[8] = '{1, 1, 1, 1, 0, 1, 1, 1};
  msa_filter_e filter[8] = '{FILTER_NONE, FILTER_ALL, FILTER_ALL, FILTER_ALL, FILTER_NONE, FILTER_NONE, FILTER_ALL,
                             FILTER_ALL};
  msa_tnr_frame plain[$];
  msa_tnr_frame compressed[$];
  int differ_frames = 0;
  int plain_first;
  int compressed_first;
  int plain_starts[$];
  int plain_counts[$];
  int compressed_starts[$];
  int compressed_counts[$];
  if (!$value$plusargs("width=%d", width)) width = 384;
  tnr_begin();
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("output equality: %0d x 12, STAGGER 4, eight frames with REF_COMP clear, then the same eight with it set",
           width);
  for (int i = 0; i < 8; i++) begin
    msa_cfg_t cfg = comp_cfg(width, 12, 4);
    msa_tnr_frame f;
    cfg.tnr_en = tnr_on[i];
    cfg.ref_comp = 0;
    f = comp_frame($sformatf("plain%0d_%s", i, scenes[i]), cfg, scenes[i], i, tnr_slot(width), filter[i], -1);
    plain.push_back(f);
    compressed.push_back(comp_copy(f, $sformatf("comp%0d_%s", i, scenes[i]), 1'b1));
  end

  // the first compressed frame follows an uncompressed one, so it does not filter either
  plain_first = out_beats.size();
  comp_run_sequence(plain);
  compressed_first = out_beats.size();
  comp_run_sequence(compressed);
  tnr_output_frames(plain_first, compressed_first, plain_starts, plain_counts);
  tnr_output_frames(compressed_first, out_beats.size(), compressed_starts, compressed_counts);
  tb_check(plain_starts.size() == 8 && compressed_starts.size() == 8,
           $sformatf("%0d output frames with REF_COMP clear and %0d with it set, expected 8 each",
                     plain_starts.size(), compressed_starts.size()));

  foreach (plain[i]) begin
    int differ = 0;
    int plain_count;
    int compressed_count;
    if (i >= plain_starts.size() || i >= compressed_starts.size()) break;
    plain_count = plain_counts[i];
    compressed_count = compressed_counts[i];
    tb_check(plain_count == width * 12 && compressed_count == width * 12,
             $sformatf("%s and %s: %0d and %0d output beats", plain[i].name, compressed[i].name, plain_count,
                       compressed_count));
    for (int k = 0; k < plain_count && k < compressed_count; k++) begin
      logic [31:0] a = out_beats[plain_starts[i]+k].data;
      logic [31:0] b = out_beats[compressed_starts[i]+k].data;
      if (a !== b) begin
        differ++;
        if (differ <= 4)
          tb_error($sformatf("%s pixel %0d: %08h with REF_COMP clear, %08h with it set", compressed[i].name, k, a, b));
      end
    end
    differ_frames += (differ != 0);
    $display("%s against %s: %0d beats, %0d differ", compressed[i].name, plain[i].name, compressed_count, differ);
  end
  tb_check(differ_frames == 0, $sformatf("%0d frames differ between REF_COMP clear and set", differ_frames));
  comp_end();
endtask

// one pixel per clock on every active row at 3840 wide, STAGGER 32, latency 50 to 1,000, sink 95%
task automatic test_comp_throughput();
  int height;
  string scene;
  msa_cfg_t cfg;
  msa_tnr_frame frames[$];
  real rate;
  if (!$value$plusargs("height=%d", height)) height = 40;
  if (!$value$plusargs("scene=%s", scene)) scene = "natural";
  cfg = comp_cfg(3840, height, 32);
  tnr_begin(950);
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("compressed throughput, %s scene: 3840x%0d (height cut from 2160 for run time), STAGGER 32, latency 50 to 1,000, sink ready 95%%",
           scene, height);
  for (int i = 0; i < 3; i++) begin
    msa_tnr_frame f = comp_frame($sformatf("tput%0d", i), cfg, scene, i, 4259, i == 0 ? FILTER_NONE : FILTER_ALL,
                                 -1);
    f.vblank = 8 * 4259;
    frames.push_back(f);
  end
  throughput_enable = 1;
  tnr_send_sequence(frames);
  drain(tnr_good_beats(frames), 64);
  throughput_enable = 0;
  tnr_settle();
  tnr_check_sequence(frames);
  comp_check_row_starts(frames);
  comp_expect_ref_valid(frames[2], 1'b1);
  rate = throughput_ready_cycles == 0 ? 0.0 : real'(throughput_beats) / real'(throughput_ready_cycles);
  $display("FIGURE comp_%s_rows %0d", scene, throughput_rows);
  $display("FIGURE comp_%s_row_bubbles %0d", scene, throughput_bubbles);
  $display("FIGURE comp_%s_pixels_per_ready_clock %0.4f", scene, rate);
  $display("FIGURE comp_%s_input_beats_lost %0d", scene, in_lost);
  tnr_traffic_figures(frames, $sformatf("comp_%s", scene));
  tb_check(throughput_rows == 3 * height, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, $sformatf("%0d ready clocks without a pixel inside rows", throughput_bubbles));
  foreach (frames[i]) tb_check(frames[i].out_count == 3840 * height, $sformatf("%s incomplete", frames[i].name));
  if (scene == "random") comp_expect_raw_rows(frames);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS);
  comp_end();
endtask

// Random codes store every row at W/8 beats. At uniform latency the output keeps one pixel per
// ready clock, and at a constant 1,000 clocks (+latency=1000) the head keeps the rate of
// uncompressed frames on the same frames, measured with every memory handshake and the sink always
// ready.
task automatic test_comp_raw_rows();
  int height;
  msa_cfg_t cfg;
  msa_tnr_frame uniform[$];
  string latency;
  if (!$value$plusargs("height=%d", height)) height = 40;
  if (!$value$plusargs("latency=%s", latency)) latency = "uniform";
  cfg = comp_cfg(3840, height, 32);
  comp_fixed_k(cfg, 0);
  if (latency == "1000") begin
    comp_raw_rows_1000(cfg);
    return;
  end
  tnr_begin(950);
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("random codes: 3840x%0d, STAGGER 32, latency 50 to 1,000, sink ready 95%%", height);
  for (int i = 0; i < 3; i++) begin
    msa_tnr_frame f = comp_frame($sformatf("uniform%0d", i), cfg, "random", i, 4259, i == 0 ? FILTER_NONE :
                                 FILTER_ALL, -1);
    f.vblank = 8 * 4259;
    uniform.push_back(f);
  end
  throughput_enable = 1;
  tnr_send_sequence(uniform);
  drain(tnr_good_beats(uniform), 64);
  throughput_enable = 0;
  tnr_settle();
  tnr_check_sequence(uniform);
  comp_check_row_starts(uniform);
  comp_expect_ref_valid(uniform[2], 1'b1);
  $display("FIGURE comp_random_uniform_row_bubbles %0d", throughput_bubbles);
  tb_check(throughput_rows == 3 * height, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, $sformatf("%0d ready clocks without a pixel inside rows at uniform latency",
                                              throughput_bubbles));
  comp_expect_raw_rows(uniform);
  foreach (uniform[i]) void'(comp_check_write_room(uniform[i]));
  comp_end();
endtask

// the same random frames with REF_COMP clear and then set at a constant latency of 1,000 clocks;
// the first frame of each run does not filter
task automatic comp_raw_rows_1000(msa_cfg_t cfg);
  msa_tnr_frame plain[$];
  msa_tnr_frame compressed[$];
  msa_tnr_frame plain_filtering[$];
  msa_tnr_frame compressed_filtering[$];
  real plain_rate;
  real compressed_rate;
  tnr_begin(1000);
  $display("random codes: 3840x%0d, STAGGER 32, latency 1,000 on both channels, every handshake and the sink ready",
           cfg.height);
  sink_ready_permille = 1000;
  u_mem.ready_permille = 1000;
  u_mem.beat_permille = 1000;
  u_mem.set_latency(1000, 1000, 1000, 1000);
  for (int i = 0; i < 3; i++) begin
    msa_cfg_t plain_cfg = cfg;
    msa_tnr_frame f;
    plain_cfg.ref_comp = 0;
    f = comp_frame($sformatf("plain%0d", i), plain_cfg, "random", 3 + i, 4259, i == 0 ? FILTER_NONE : FILTER_ALL,
                   -1);
    f.vblank = 8 * 4259;
    plain.push_back(f);
    compressed.push_back(comp_copy(f, $sformatf("compressed%0d", i), 1'b1));
    if (i != 0) begin
      plain_filtering.push_back(plain[i]);
      compressed_filtering.push_back(compressed[i]);
    end
  end
  comp_run_sequence(plain);
  comp_run_sequence(compressed);
  plain_rate = tnr_row_rate(plain_filtering);
  compressed_rate = tnr_row_rate(compressed_filtering);
  $display("FIGURE comp_random_head_pixels_per_clock_latency1000_uncompressed %0.4f", plain_rate);
  $display("FIGURE comp_random_head_pixels_per_clock_latency1000_compressed %0.4f", compressed_rate);
  tb_check(plain_rate > 0.0 && compressed_rate > 0.0, "no head rate measured");
  tb_check(compressed_rate >= plain_rate, $sformatf("compressed head rate %0.4f below the uncompressed %0.4f",
                                                compressed_rate, plain_rate));
  comp_expect_raw_rows(compressed);
  foreach (plain[i]) void'(comp_check_write_room(plain[i]));
  foreach (compressed[i]) void'(comp_check_write_room(compressed[i]));
  comp_end();
endtask

// WIDTH 3688, flat and random rows in turn, with AWREADY and WREADY held low three clocks in four
task automatic test_comp_write_stall();
  int width = 3688;
  int slot = 4 * 3688;
  msa_cfg_t cfg = comp_cfg(width, 8, 4);
  string scenes[4] = '{"flat", "random", "flat", "random"};
  msa_tnr_frame frames[$];
  bit stalling = 1;
  longint unsigned held = 0;
  longint unsigned held_with_data = 0;
  comp_fixed_k(cfg, 256);
  tnr_begin(950);
  tnr_expect_change = 0;
  u_mem.set_latency(50, 1000, 1000, 4000);
  $display("write stall: %0dx8, STAGGER 4, write channel held for 3,000 clocks in every 4,000, write responses after 1,000 to 4,000",
           width);
  for (int i = 0; i < 4; i++) begin
    msa_tnr_frame f = comp_frame($sformatf("stall%0d_%s", i, scenes[i]), cfg, scenes[i], i, slot,
                                 i == 0 ? FILTER_NONE : FILTER_ALL, -1);
    frames.push_back(f);
  end
  fork
    begin
      tnr_send_sequence(frames);
      drain(tnr_good_beats(frames), 64);
      tnr_settle();
      stalling = 0;
    end
    while (stalling) begin
      u_mem.hold_writes = 1;
      for (int t = 0; t < 3000 && stalling; t++) begin
        @(posedge aclk);
        held++;
        held_with_data += (axi_req.aw_valid || axi_req.w_valid);
      end
      u_mem.hold_writes = 0;
      repeat (1000) @(posedge aclk);
    end
  join
  u_mem.hold_writes = 0;
  tnr_check_sequence(frames);
  comp_check_row_starts(frames);
  comp_expect_ref_valid(frames[3], 1'b1);
  $display("write channel held for %0d clocks, in %0d of them with a write request waiting", held, held_with_data);
  tb_check(held_with_data > 1000, $sformatf("the master had a write waiting in only %0d held clocks", held_with_data));
  foreach (frames[i]) begin
    int short_rows = comp_short_rows(frames[i]);
    $display("%s: %0d of 8 rows shorter than W/8 beats", frames[i].name, short_rows);
    if (scenes[i] == "flat") begin
      tb_check(short_rows == 8, $sformatf("%s: the flat rows are not short", frames[i].name));
    end else begin
      comp_expect_raw_rows('{frames[i]});
      // the held writes must fill the room, or the stall tested nothing
      tb_check(comp_check_write_room(frames[i]) > 32, $sformatf("%s: the write room never filled", frames[i].name));
    end
  end
  comp_end();
endtask

// core reset in the middle of a row of a compressed frame that filters
task automatic test_comp_reset();
  int width = 512;
  msa_cfg_t cfg = comp_cfg(width, 16, 4);
  msa_tnr_frame cut;
  msa_tnr_frame after;
  tnr_begin();
  u_mem.set_latency(200, 1000, 200, 1000);
  tnr_run(comp_frame("before0", cfg, "natural", 0, tnr_slot(width), FILTER_NONE, 1));
  tnr_run(comp_frame("before1", cfg, "natural", 1, tnr_slot(width), FILTER_ALL, 1));
  cut = comp_frame("cut", cfg, "natural", 2, tnr_slot(width), FILTER_ALL, 0);
  cut.expect_kind = EXPECT_CUT;
  cut.cut = 1;
  tnr_prepare(cut);
  tnr_enter(cut);
  write_cfg(cut.pending);
  fork
    u_sensor.send_frame_then_blank(cut);
    begin
      int waited = 0;
      int column;
      while (!(out_frame_beats > 5 * width && out_frame_beats % width > width / 4 &&
               out_frame_beats % width < 3 * width / 4 && u_mem.w_beat > 0 && axi_outstanding >= 2) &&
             waited < 400000) begin
        @(posedge aclk);
        waited++;
      end
      tb_check(waited < 400000, "no write burst in progress in the middle of a row");
      column = int'(out_frame_beats % width);
      $display("core reset at cycle %0d: output row %0d column %0d, %0d bursts outstanding, write beat %0d", cycle,
               out_frame_beats / width, column, axi_outstanding, u_mem.w_beat);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      aresetn <= 1'b1;
    end
  join
  tnr_settle();
  axi_quiet = 1;
  tnr_finish(cut, 0);
  msa_model_ref_event(tnr_state, 1'b1, 1'b0, 1'b0);
  tnr_run(comp_frame("after0", cfg, "natural", 3, tnr_slot(width), FILTER_NONE, 1));
  after = comp_frame("after1", cfg, "natural", 4, tnr_slot(width), FILTER_ALL, 1);
  tnr_run(after);
  comp_check_row_starts('{after});
  tb_check(after.ref_frame.read_bytes != 0, "after1 read nothing");
  comp_end(1);
endtask

// rows that shrink from full length to a few bursts and grow back, read one burst ahead
task automatic test_comp_order();
  int width = 1024;
  msa_cfg_t cfg = comp_cfg(width, 12, 3);
  string scenes[6] = '{"flat", "random", "flat", "random", "ramp", "random"};
  msa_tnr_frame frames[$];
  cfg.la_max = 4'd1;
  comp_fixed_k(cfg, 256);
  tnr_begin();
  tnr_expect_change = 0;
  u_mem.set_latency(1000, 1000, 1000, 1000);
  u_mem.comp_order_check = 1;
  $display("in-place order: %0dx12, LA_MAX 1, latency 1,000, frames of flat and random rows in turn", width);
  for (int i = 0; i < 6; i++) begin
    msa_tnr_frame f = comp_frame($sformatf("order%0d_%s", i, scenes[i]), cfg, scenes[i], i, 8 * width,
                                 i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    tnr_run(f);
    frames.push_back(f);
  end
  comp_check_row_starts(frames);
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    int bursts = 0;
    foreach (r.row_writes[row]) bursts += r.row_writes[row];
    $display("%s: %0d write bursts, %0d rows shorter than W/8 beats, %0d order violations", frames[i].name, bursts,
             comp_short_rows(frames[i]), r.order_violations);
    tb_check(r.order_violations == 0, $sformatf("%s: %0d order violations", frames[i].name, r.order_violations));
  end
  tb_check(comp_short_rows(frames[0]) == 12 && comp_short_rows(frames[1]) == 0,
           "the flat rows are not short or the random rows not full length, so the order is not exercised");
  comp_end();
endtask

// bytes per pixel of the third frame on a noise-free scene or random codes; the noisy static scene
// is the denoising scene, whose test prints its figures
task automatic test_comp_traffic();
  string scene;
  int count;
  int height = 16;
  msa_cfg_t cfg;
  msa_tnr_frame frames[$];
  msa_tnr_frame last;
  real pixels;
  if (!$value$plusargs("scene=%s", scene)) scene = "flat";
  count = 3;
  cfg = comp_cfg(3840, height, 4);
  if (scene == "random") comp_fixed_k(cfg, 0);
  tnr_begin(950);
  // the flat and ramp frames repeat without noise, so filtering leaves them as they are
  tnr_expect_change = (scene == "random");
  u_mem.set_latency(50, 1000, 50, 1000);
  for (int i = 0; i < count; i++) begin
    msa_tnr_frame f = comp_frame($sformatf("%s%02d", scene, i), cfg, scene, i, 4259,
                                 i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    tnr_run(f);
    frames.push_back(f);
  end
  comp_check_row_starts(frames);
  if (scene == "random") comp_expect_raw_rows(frames);
  last = frames[count-1];
  pixels = real'(last.width * last.height);
  $display("traffic, %s scene: 3840x%0d, STAGGER 4, frame %0d of %0d, %0d rows shorter than W/8 beats", scene,
           height, count, count, comp_short_rows(last));
  $display("FIGURE comp_traffic_%s_read_bytes_per_pixel %0.3f", scene, real'(last.ref_frame.read_bytes) / pixels);
  $display("FIGURE comp_traffic_%s_write_bytes_per_pixel %0.3f", scene, real'(last.ref_frame.write_bytes) / pixels);
  tb_check(last.ref_frame.read_bytes != 0, "the last frame read nothing");
  tb_check(last.ref_frame.read_bytes == msa_model_ref_bytes(frames[count-2].ref_frame.lengths),
           "the last frame did not read 16 x sum of L of the frame before it");
  tb_check(last.ref_frame.write_bytes == msa_model_ref_bytes(last.ref_frame.lengths),
           "the last frame did not write 16 x sum of L");
  comp_end();
endtask

// Long codes decode to 4096 + code, and the reference table codes 4096 to 8191 at one code per
// LSB, so with the merge returning the long value (no clip weight, xL below LEAN_LEVEL) a reference
// residual is the step of the long code between pixels two columns apart.
function automatic msa_cfg_t comp_step_cfg(int width, int height, int stagger);
  msa_cfg_t cfg = comp_cfg(width, height, stagger);
  cfg.dec_nseg = 5'd1;
  cfg.dec[0].start_code = 12'd0;
  cfg.dec[0].start_value = 16'd4096;
  cfg.dec[0].shift = 4'd0;
  return cfg;
endfunction

// Block k of row r aims at width (k + r) mod (widest + 1): one predicted pixel takes a folded
// residual of exactly that bit length and the others no longer ones. The low bit of a folded
// residual is its sign, so it is flipped, where that keeps the length, to hold the codes near 2048.
function automatic void comp_step_fill(msa_frame f, msa_draw draw, int widest);
  for (int row = 0; row < f.height; row++) begin
    int marker = 0;
    for (int col = 0; col < f.width; col++) begin
      int i = row * f.width + col;
      int block = col / 8;
      int target = (block + row) % (widest + 1);
      int code;
      if (col % 8 == 0) marker = 8 * block + draw.range(block == 0 ? 2 : 0, 7);
      if (col < 2) begin
        code = 2048 + draw.range(-256, 256);
      end else begin
        int left = int'(f.long_px[i-2]);
        int low = (col == marker && target != 0) ? 1 << (target - 1) : 0;
        int folded = draw.range(low, (1 << target) - 1);
        int flipped = folded ^ 1;
        int step = folded[0] ? -(folded + 1) / 2 : folded / 2;
        if (((left + step > 3000 && step > 0) || (left + step < 1000 && step < 0)) &&
            msa_model_bitlen(16'(flipped)) <= target && flipped >= low)
          step = flipped[0] ? -(flipped + 1) / 2 : flipped / 2;
        code = left + step;
      end
      f.long_px[i] = msa_code_t'(code);
      f.short_px[i] = msa_code_t'(code / 16);
    end
  end
endfunction

function automatic void comp_flat_fill(msa_frame f, int level);
  foreach (f.long_px[i]) begin
    f.long_px[i] = msa_code_t'(level);
    f.short_px[i] = msa_code_t'(level / 16);
  end
endfunction

// coded blocks of each width in the rows that the model's encoder makes of the codes
function automatic void comp_block_widths(int width, logic [15:0] codes[], output int blocks_of[17]);
  int height = codes.size() / width;
  logic [15:0] row_codes[] = new[width];
  foreach (blocks_of[n]) blocks_of[n] = 0;
  for (int row = 0; row < height; row++) begin
    logic [127:0] beats[];
    int length;
    int raw_start;
    for (int col = 0; col < width; col++) row_codes[col] = codes[row*width+col];
    msa_model_ref_encode_row(row_codes, beats, length, raw_start);
    for (int k = 0; k < raw_start; k++) begin
      int n = 0;
      for (int j = (k == 0) ? 2 : 0; j < 8; j++) begin
        int size = msa_model_bitlen(msa_model_ref_fold(row_codes[8*k+j], row_codes[8*k+j-2]));
        if (size > n) n = size;
      end
      blocks_of[n]++;
    end
  end
endfunction

function automatic string comp_width_list(int blocks_of[17]);
  string text = "";
  foreach (blocks_of[n]) if (blocks_of[n] != 0) text = {text, $sformatf(" %0d:%0d", n, blocks_of[n])};
  return text;
endfunction

// coded blocks of width 1 to 5 written by the first frame and read back by the second
task automatic test_comp_widths();
  int width = 256;
  msa_cfg_t cfg = comp_step_cfg(width, 12, 3);
  msa_tnr_frame frames[$];
  tnr_begin();
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("block widths: %0dx12, STAGGER 3, residuals of 0 to 15 codes, three frames of fresh scenes", width);
  for (int i = 0; i < 3; i++) begin
    msa_draw draw = new(32'h0005_1000 + i);
    msa_tnr_frame f = new($sformatf("widths%0d", i), cfg);
    comp_step_fill(f, draw, 5);
    build_lines(f, tnr_slot(width), 4, 0);
    f.vblank = tnr_slot(width);
    f.filter = (i == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    tnr_run(f);
    frames.push_back(f);
  end
  comp_check_row_starts(frames);
  foreach (frames[i]) begin
    int blocks_of[17];
    comp_block_widths(width, frames[i].ref_expected, blocks_of);
    $display("%s: coded blocks by width%s", frames[i].name, comp_width_list(blocks_of));
    if (i == 0)
      for (int n = 1; n <= 5; n++)
        tb_check(blocks_of[n] != 0, $sformatf("%s stores no coded block of width %0d", frames[i].name, n));
  end
  comp_end();
endtask

// Flat rows of 152 pixels take 37 + 18 x 5 = 127 bits, one beat. The level changes from frame to
// frame, so the filter changes every pixel and the rows stay flat.
task automatic test_comp_one_beat();
  int width = 152;
  int levels[3] = '{1000, 1400, 700};
  msa_cfg_t cfg = comp_step_cfg(width, 10, 3);
  msa_tnr_frame frames[$];
  tnr_begin();
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("one-beat rows: %0dx10, STAGGER 3, flat frames at long codes 1000, 1400 and 700", width);
  foreach (levels[i]) begin
    msa_tnr_frame f = new($sformatf("flat%0d", i), cfg);
    comp_flat_fill(f, levels[i]);
    build_lines(f, tnr_slot(width), 4, 0);
    f.vblank = tnr_slot(width);
    f.filter = (i == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    tnr_run(f);
    frames.push_back(f);
  end
  comp_check_row_starts(frames);
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    int one_beat = 0;
    foreach (r.lengths[row]) one_beat += (r.lengths[row] == 1);
    $display("%s: %0d of %0d rows stored in one beat, %0d bytes read, %0d written", frames[i].name, one_beat,
             r.lengths.size(), r.read_bytes, r.write_bytes);
    tb_check(one_beat == frames[i].height, $sformatf("%s: %0d of %0d rows in one beat", frames[i].name, one_beat,
                                                     frames[i].height));
    if (i != 0)
      tb_check(r.read_bytes == 16 * frames[i].height, $sformatf("%s: %0d bytes read for %0d one-beat rows",
                                                               frames[i].name, r.read_bytes, frames[i].height));
  end
  comp_end();
endtask

// Rows of one burst at LA_MAX 1 and WR_MAX 15, with write responses after 60,000 clocks: the
// writes hold fifteen entries, look-ahead stops, and the head has to ask for its row with the last
// free entry. The head then runs far below the line rate, and the sensor slows down to match.
task automatic test_comp_demand_reserved();
  int width = 128;
  msa_cfg_t cfg = comp_step_cfg(width, 24, 3);
  msa_tnr_frame frames[$];
  cfg.la_max = 4'd1;
  cfg.wr_max = 4'd15;
  tnr_begin();
  u_mem.set_latency(1000, 1000, 60000, 60000);
  $display("demand read in the reserved entry: %0dx24, STAGGER 3, LA_MAX 1, WR_MAX 15, reads after 1,000 clocks, write responses after 60,000",
           width);
  for (int i = 0; i < 2; i++) begin
    msa_draw draw = new(32'h0005_2000 + i);
    msa_tnr_frame f = new($sformatf("reserved%0d", i), cfg);
    comp_step_fill(f, draw, 3);
    build_lines(f, 2000, 4, 0);
    f.vblank = 2000;
    f.filter = (i == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    tnr_run(f);
    frames.push_back(f);
  end
  comp_check_row_starts(frames);
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    int longest = 0;
    foreach (r.lengths[row]) if (r.lengths[row] > longest) longest = r.lengths[row];
    $display("%s: rows of at most %0d beats, at most %0d reads, %0d writes and %0d bursts outstanding, %0d reads took the last entry",
             frames[i].name, longest, r.max_reads_outstanding, r.max_writes_outstanding, r.max_outstanding,
             r.full_tracker_reads);
    tb_check(longest <= 16, $sformatf("%s: a row of %0d beats needs more than one burst", frames[i].name, longest));
    if (i != 0)
      tb_check(r.max_outstanding == 16 && r.full_tracker_reads != 0,
               $sformatf("%s: no read took the last tracker entry, so the case was not exercised", frames[i].name));
  end
  comp_end();
endtask

// Linear frames with long codes decoded to 16 x code, so that the reference code of a pixel follows
// its own long code alone, 64 codes a step at the bottom of the reference curve and one at the top.
function automatic msa_cfg_t comp_fit_cfg(int width, int height, int stagger);
  msa_cfg_t cfg = comp_cfg(width, height, stagger);
  cfg.linear_force = 1;
  cfg.dec_nseg = 5'd1;
  cfg.dec[0].start_code = 12'd0;
  cfg.dec[0].start_value = 16'd0;
  cfg.dec[0].shift = 4'd4;
  return cfg;
endfunction

function automatic logic [15:0] comp_fit_ref(msa_cfg_t cfg, int row, int col, int code);
  msa_lin_t value = msa_model_decode(cfg, msa_code_t'(code), msa_model_channel(cfg, row, col), 0);
  return msa_model_encode_ref(cfg, 28'(longint'(value) << 4));
endfunction

// Block widths of the four row kinds of a 64-pixel row. Block 3 of the first kind and block 5 of
// the third end exactly on their beat (512 and 768 bits). Block 2 of the second kind and block 4
// of the fourth would end one bit past theirs (385 and 641 bits), so the row turns plain there.
int comp_fit_widths[4][8] = '{'{14, 15, 16, 16, 0, 0, 0, 0}, '{15, 15, 16, 0, 0, 0, 0, 0},
                              '{15, 15, 15, 16, 15, 16, 0, 0}, '{12, 16, 16, 16, 16, 0, 0, 0}};

// Every pixel of a row holds the row's base code but one in each block of nonzero width, at column
// 8k + 2, whose reference code differs from the base's by a residual of exactly that width. Its
// residual back to the base at 8k + 4 is no wider, and both stay inside the block.
function automatic void comp_fit_fill(msa_frame f, msa_draw draw);
  for (int row = 0; row < f.height; row++) begin
    int kind = row % 4;
    int base = draw.range(40, 200);
    for (int col = 0; col < f.width; col++) f.long_px[row*f.width+col] = msa_code_t'(base);
    for (int k = 0; k < f.width / 8; k++) begin
      int width = (k < 8) ? comp_fit_widths[kind][k] : 0;
      int col = 8 * k + 2;
      logic [15:0] level = comp_fit_ref(f.cfg, row, col, base);
      int fits[$];
      if (width == 0) continue;
      for (int code = base + 1; code < 4096; code++) begin
        logic [15:0] spike = comp_fit_ref(f.cfg, row, col, code);
        if (msa_model_bitlen(msa_model_ref_fold(spike, level)) == width &&
            msa_model_bitlen(msa_model_ref_fold(level, spike)) <= width)
          fits.push_back(code);
      end
      if (fits.size() == 0) tb_error($sformatf("no long code gives a residual of %0d bits in row %0d", width, row));
      else f.long_px[row*f.width+col] = msa_code_t'(fits[draw.range(0, fits.size() - 1)]);
    end
  end
  foreach (f.short_px[i]) f.short_px[i] = msa_code_t'(f.long_px[i] / 16);
endfunction

function automatic string comp_fit_list(int values[]);
  string text = "";
  foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
  return text;
endfunction

// Rows of the model's encoding whose coded block k ends at exactly 128 (k + 1) bits, and rows whose
// raw start R is a block that would end one bit past 128 (R + 1), each also found in the row stored
// in memory: the width fields read back to the same positions, and block R held plain.
function automatic void comp_fit_tally(msa_tnr_frame f, output int exact, output int excess);
  int blocks = f.width / 8;
  exact = 0;
  excess = 0;
  for (int row = 0; row < f.height; row++) begin
    logic [15:0] codes[] = new[f.width];
    logic [127:0] words[];
    int widths[];
    int ends[];
    int stored_ends[] = new[blocks];
    int raw_start;
    int length;
    int position = 0;
    int fit = -1;
    int over = -1;
    bit stored_fit = 0;
    bit stored_over = 0;
    foreach (codes[i]) codes[i] = f.ref_expected[row*f.width+i];
    raw_start = msa_model_ref_layout(codes, widths, ends);
    length = (ends[blocks-1] + 127) / 128;
    for (int k = 0; k < raw_start; k++) if (ends[k] == 128 * (k + 1)) fit = k;
    if (raw_start < blocks && (raw_start == 0 ? 0 : ends[raw_start-1]) +
        msa_model_ref_coded_bits(raw_start, widths[raw_start]) == 128 * (raw_start + 1) + 1)
      over = raw_start;

    // the stored row, walked by its width fields
    words = new[length];
    foreach (words[j]) words[j] = u_mem.peek_word(f.ref_frame.pixel_addr(row, 0) + 16 * j);
    for (int k = 0; k < raw_start; k++) begin
      int width = int'(msa_model_ref_get(words, position, 5));
      position += msa_model_ref_coded_bits(k, width) - 5;
      stored_ends[k] = position;
      tb_check(width == widths[k], $sformatf("%s: stored row %0d block %0d has width %0d, the model's encoding %0d",
                                             f.name, row, k, width, widths[k]));
    end
    if (fit >= 0) stored_fit = (stored_ends[fit] == 128 * (fit + 1));
    if (over >= 0) begin
      stored_over = 1;
      for (int i = 0; i < 8; i++)
        if (msa_model_ref_get(words, position, 16) !== codes[8*over+i]) stored_over = 0;
    end
    $display("%s: row %0d, %0d beats, raw start %0d, block widths%s, %s%s", f.name, row, length, raw_start,
             comp_fit_list(widths),
             fit >= 0 ? $sformatf("block %0d ends at bit %0d%s", fit, ends[fit], stored_fit ? " (stored)" : "") : "",
             over >= 0 ? $sformatf("block %0d would end at bit %0d, raw from it%s", over, 128 * (over + 1) + 1,
                                   stored_over ? " (stored)" : "") : "");
    exact += (fit >= 0 && stored_fit);
    excess += (over >= 0 && stored_over);
  end
endfunction

// Rows whose coded blocks end exactly on a beat, and rows one bit too long for one, written by a
// frame that does not filter and decoded by the next, which filters a fresh scene against them
task automatic test_comp_exact_fit();
  int width = 64;
  int height = 8;
  msa_cfg_t cfg = comp_fit_cfg(width, height, 3);
  msa_draw draw = new(32'h0005_3000);
  msa_tnr_frame frames[$];
  int exact;
  int excess;
  tnr_begin();
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("exact fit: %0dx%0d linear, STAGGER 3, residuals of 12 to 16 bits, a fresh scene in each frame", width,
           height);
  for (int i = 0; i < 2; i++) begin
    msa_tnr_frame f = new($sformatf("fit%0d", i), cfg);
    comp_fit_fill(f, draw);
    build_lines(f, tnr_slot(width), 4, 0);
    f.vblank = tnr_slot(width);
    f.filter = (i == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    tnr_run(f);
    frames.push_back(f);
    // the next frame updates the rows in place, so they are read back now
    if (i == 0) comp_fit_tally(f, exact, excess);
  end
  comp_check_row_starts(frames);
  $display("FIGURE comp_exact_fit_rows %0d", exact);
  $display("FIGURE comp_one_bit_over_rows %0d", excess);
  tb_check(exact != 0, "no stored row has a coded block that ends exactly on its beat, so the case was not exercised");
  tb_check(excess != 0, "no stored row turns plain at a block one bit too long, so the case was not exercised");
  comp_end();
endtask

task automatic run_comp_test(string name);
  case (name)
    "comp_equal": fork test_comp_equal(); join
    "comp_throughput": fork test_comp_throughput(); join
    "comp_raw_rows": fork test_comp_raw_rows(); join
    "comp_write_stall": fork test_comp_write_stall(); join
    "comp_reset": fork test_comp_reset(); join
    "comp_order": fork test_comp_order(); join
    "comp_traffic": fork test_comp_traffic(); join
    "comp_widths": fork test_comp_widths(); join
    "comp_one_beat": fork test_comp_one_beat(); join
    "comp_demand_reserved": fork test_comp_demand_reserved(); join
    "comp_exact_fit": fork test_comp_exact_fit(); join
    "comp_denoise":
    fork
      begin
        test_tnr_denoise(1);
        comp_check_errors();
      end
    join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
