// temporal filter and reference DMA

msa_model_ref_state_t tnr_state;
int tnr_frames_checked;
int tnr_bad_frames;
// a filtering frame must change some pixel, unless it repeats a noise-free frame
bit tnr_expect_change = 1;

function automatic longint tnr_good_beats(msa_tnr_frame frames[$]);
  longint total = 0;
  foreach (frames[i]) if (frames[i].expect_kind == EXPECT_GOOD) total += frames[i].width * frames[i].height;
  return total;
endfunction

function automatic bit is_tnr_test(string name);
  return name.len() > 4 && name.substr(0, 3) == "tnr_";
endfunction

function automatic string filter_name(msa_filter_e filter);
  case (filter)
    FILTER_NONE: return "no filtering";
    FILTER_ALL: return "filtering throughout";
    default: return "filtering until BYPASS";
  endcase
endfunction

// reference curve: 4,096 codes an octave above 1,024 LSB, a step of 2^-12 of the value
function automatic void tnr_ref_table(ref msa_cfg_t cfg);
  cfg.ref_nseg = 5'd15;
  for (int i = 0; i < 15; i++) begin
    cfg.refc[i].start_code = 16'(4096 * i);
    cfg.refc[i].start_value = (i == 0) ? 28'd0 : 28'(longint'(1) << (13 + i));
    cfg.refc[i].shift = (i == 0) ? 5'd2 : 5'(i + 1);
  end
  cfg.refc[15].start_code = 16'hFFFF;
  cfg.refc[15].start_value = 28'hFFF_FFFF;
  cfg.refc[15].shift = 5'd0;
endfunction

// the noise model of the scenes below is var = 4 + x / 16 in long units
function automatic msa_cfg_t tnr_cfg(int width, int height, int stagger);
  msa_cfg_t cfg = base_cfg(width, height, stagger);
  cfg.tnr_en = 1;
  cfg.tnr_a = 24'd16;
  cfg.tnr_b = 32'd4;
  cfg.tnr_gain.offset = 12'sd0;
  cfg.tnr_gain.gain = 8'd32;
  cfg.tnr_gain.shift = 4'd3;
  cfg.k_min = 9'd32;
  cfg.k_max = 9'd256;
  cfg.ref_base = 32'h0200_0000;
  cfg.ref_stride = 24'(((2 * width + 255) / 256) * 256 + 256);
  cfg.la_max = 4'd8;
  cfg.wr_max = 4'd8;
  tnr_ref_table(cfg);
  return cfg;
endfunction

// one frame of a sequence: a fixed scene with fresh noise in every frame
function automatic void tnr_fill(msa_frame f, string kind, int index);
  msa_scene scene = new(f.cfg);
  real ratio = ratio_real(f.cfg);
  int bar = (12 + 9 * index) % f.width;
  for (int row = 0; row < f.height; row++) begin
    for (int col = 0; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      real rad;
      real long_rad;
      real short_rad;
      case (kind)
        "ramp": rad = 500.0 + 30000.0 * real'(col) / real'(f.width) + 2000.0 * real'(row) / real'(f.height);
        "moving": begin
          rad = 6000.0 + 3000.0 * $sin(0.21 * col + 0.13 * row);
          if (col >= bar && col < bar + 6) rad += 20000.0;
        end
        default: rad = 4000.0 + 20000.0 * real'(col) / real'(f.width) + 3000.0 * $sin(0.7 * col + 0.3 * row) +
                       1500.0 * $cos(0.11 * row);
      endcase
      long_rad = rad + gauss() * $sqrt(4.0 + rad / 16.0);
      short_rad = rad / ratio + gauss() * $sqrt(4.0 + rad / ratio / 16.0);
      if (long_rad < 0) long_rad = 0;
      if (short_rad < 0) short_rad = 0;
      f.long_px[row*f.width+col] = scene.code_for(ch, long_rad);
      f.short_px[row*f.width+col] = scene.code_for(ch, short_rad);
    end
  end
endfunction

function automatic msa_tnr_frame tnr_frame(string name, msa_cfg_t cfg, string scene, int index, int slot,
                                           msa_filter_e filter, int valid_after);
  msa_tnr_frame f = new(name, cfg);
  tnr_fill(f, scene, index);
  build_lines(f, slot, 4, 0);
  f.vblank = slot;
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

function automatic int tnr_slot(int width);
  return 2 * width + 800;
endfunction

// Truncate the frame's last line while the line before it is on the wire, so that the frame turns
// bad just before the sensor goes idle. With stall_reads, every read requested from then on takes
// 20,000 clocks, which leaves the head waiting for reference data when the frame turns bad.
task automatic tnr_send_bad(msa_tnr_frame f, bit stall_reads);
  int base = u_sensor.lines_sent;
  int last = f.lines.size() - 1;
  f.expect_kind = EXPECT_BAD;
  f.filter = FILTER_UNTIL_BYPASS;
  fork
    u_sensor.send_frame_then_blank(f);
    begin
      while (!(int'(u_sensor.lines_sent) - base == last && s_tvalid)) @(posedge aclk);
      f.lines[last].beats = f.width / 8;
      if (stall_reads) u_mem.set_latency(20000, 20000, u_mem.write_latency_min, u_mem.write_latency_max);
      $display("%s: last line truncated at cycle %0d, %0d pixels of the frame sent, %0d reads outstanding", f.name,
               cycle, out_frame_beats, axi_reads_outstanding);
    end
  join
endtask

// reference validity in the model, against the test's own reading of the specification

function automatic void tnr_enter(msa_tnr_frame f);
  bit filters;
  if (!FRONT) return;
  if (!f.cfg.enable) begin
    msa_model_ref_event(tnr_state, 1'b0, 1'b1, 1'b0);
    return;
  end
  filters = msa_model_ref_start(tnr_state, f.cfg, 1'b0);
  tb_check(filters == (f.filter != FILTER_NONE),
           $sformatf("model: %s %s, while the test expects %s", f.name, filters ? "filters" : "does not filter",
                     filter_name(f.filter)));
endfunction

function automatic void tnr_leave(msa_tnr_frame f, bit bad, bit write_error);
  if (!FRONT || !f.cfg.enable) return;
  if (f.cut) begin
    msa_model_ref_reset(tnr_state);
    return;
  end
  msa_model_ref_event(tnr_state, bad, 1'b0, write_error);
  msa_model_ref_end(tnr_state, !bad);
endfunction

// output beats of the frame sent when its error response arrived, from the running total; a
// response ahead of the frame's first beat, at start, gives 0
function automatic longint tnr_beats_at(longint total_at_error, int start);
  if (total_at_error < 0) return -1;
  return (total_at_error > start) ? total_at_error - start : 0;
endfunction

// expected stream of one frame from its output segment: the first BYPASS pixel sets how many
// pixels the model filters when an error or a bad frame stops the filter
function automatic void tnr_expect(msa_tnr_frame f, int start, int count);
  logic [31:0] beats[];
  logic [15:0] ref_out[];
  logic [15:0] prev[];
  int first = -1;
  int cleared = 0;
  for (int i = 0; i < count; i++) begin
    bit bypass = out_beats[start+i].data[24+MSA_SIDE_BYPASS];
    if (bypass && first < 0) first = i;
    if (!bypass && first >= 0) cleared++;
  end
  f.first_bypass = first;
  tb_check(cleared == 0, $sformatf("%s: BYPASS set from pixel %0d, then clear on %0d later pixels", f.name, first,
                                   cleared));
  case (f.filter)
    FILTER_ALL: begin
      f.filtered = f.width * f.height;
      tb_check(first < 0, $sformatf("%s: BYPASS on pixel %0d (row %0d, column %0d) of a frame that must filter",
                                    f.name, first, first / f.width, first % f.width));
    end
    FILTER_UNTIL_BYPASS: begin
      f.filtered = (first < 0) ? count : first;
      // a bad frame that stops between rows sends no fill and may show no BYPASS pixel
      tb_check(first >= 0 || (f.expect_kind == EXPECT_BAD && count % f.width == 0),
               $sformatf("%s: no BYPASS pixel after the fault", f.name));
    end
    default: f.filtered = 0;
  endcase
  if (f.ref_frame != null && f.ref_frame.started && f.ref_frame.comp && f.filtered > 0)
    u_mem.comp_prev_ref(f.ref_frame, prev);
  else if (f.ref_frame != null && f.ref_frame.started) prev = f.ref_frame.prev_ref;
  else prev = new[f.width * f.height];
  if (f.filtered > 0)
    tb_check(f.ref_frame != null && f.ref_frame.started,
             $sformatf("%s: expected to filter but made no reference access", f.name));

  // error timing: BYPASS from the next pixel issued after the response
  if (f.ref_frame != null) begin
    msa_ref_frame r = f.ref_frame;
    bit read_bound;
    bit write_bound;
    if (r.read_error_cycle >= 0) r.out_at_read_error = tnr_beats_at(r.out_total_at_read_error, start);
    if (r.write_error_cycle >= 0) r.out_at_write_error = tnr_beats_at(r.out_total_at_write_error, start);

    // The filter stops at the first error response, so with a read and a write error in one frame
    // only the bound of the earlier one holds. Both hold when they arrive in the same clock.
    read_bound = r.read_error_cycle >= 0 && (r.write_error_cycle < 0 || r.read_error_cycle <= r.write_error_cycle);
    write_bound = r.write_error_cycle >= 0 && (r.read_error_cycle < 0 || r.write_error_cycle <= r.read_error_cycle);

    if (read_bound && first >= 0) begin
      int limit = r.read_error_row * f.width + 128 * r.read_error_burst;
      tb_check(first >= r.out_at_read_error && first <= limit,
               $sformatf("%s: first BYPASS pixel %0d, expected from %0d (sent when the read error arrived) to %0d (first pixel of the failed burst)",
                         f.name, first, r.out_at_read_error, limit));
    end
    if (write_bound && first >= 0) begin
      // the pixels between the head and the output at the response are bounded here by one row
      longint limit = r.out_at_write_error + f.width;
      tb_check(first >= r.out_at_write_error && first <= limit,
               $sformatf("%s: first BYPASS pixel %0d, expected from %0d (sent when the write error arrived) to %0d",
                         f.name, first, r.out_at_write_error, limit));
    end
  end
  if (f.ref_frame != null && (f.ref_frame.read_error_row >= 0 || f.ref_frame.write_error_row >= 0))
    tb_check(f.ref_frame.read_error_cycle >= 0 || f.ref_frame.write_error_cycle >= 0,
             $sformatf("%s: the injected error burst was never requested", f.name));

  msa_model_tnr_frame(f.cfg, f.merged, prev, f.filtered, beats, ref_out);
  if (f.filter == FILTER_ALL) begin
    int changed = 0;
    foreach (beats[i]) changed += (beats[i][23:0] != f.merged[i][23:0]);
    $display("%s: the filter changes %0d of %0d pixels in the model", f.name, changed, beats.size());
    tb_check(changed != 0 || !tnr_expect_change,
             $sformatf("%s: the model's filter changes no pixel, so the frame tests nothing", f.name));
  end
  f.beats = beats;
  f.ref_expected = ref_out;
  // the next frame of a sequence decodes its reference with these lengths before this frame is checked
  if (f.ref_frame != null && f.ref_frame.comp && !f.cut) u_mem.comp_set_table(f.ref_frame, ref_out);
  $display("%s: %s, %0d pixels sent, first BYPASS pixel %0d, model filters %0d pixels", f.name, filter_name(f.filter),
           count, first, f.filtered);
endfunction

// the reference the frame wrote, and its byte counts
function automatic void tnr_check_written(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  int sent;
  int wrong = 0;
  int missing = 0;
  longint pixels = longint'(f.width) * f.height;
  logic [15:0] fill_code;
  if (r == null) return;
  sent = (f.out_start >= 0) ? f.out_count : 0;
  fill_code = msa_model_encode_ref(f.cfg, 28'd0);
  if (r.comp) begin
    logic [15:0] codes[] = new[f.width * f.height];
    foreach (codes[i]) codes[i] = (f.fill_from >= 0 && i >= f.fill_from) ? fill_code : f.ref_expected[i];
    u_mem.comp_check_frame(r, codes, f.filter, sent / f.width);
    return;
  end
  for (int i = 0; i < f.width * f.height; i++) begin
    logic [15:0] expected = (f.fill_from >= 0 && i >= f.fill_from) ? fill_code : f.ref_expected[i];
    bit should = (i < sent);
    if (!f.cut && r.written_mask[i] != should) begin
      missing++;
      if (missing <= 4)
        tb_error($sformatf("%s: reference pixel %0d (row %0d) %s", f.name, i, i / f.width,
                           should ? "not written" : "written although it was not sent"));
    end
    if (r.written_mask[i] && (f.cut ? i < sent : should)) begin
      checks++;
      if (r.written[i] !== expected) begin
        wrong++;
        if (wrong <= 8)
          tb_error($sformatf("%s: reference pixel (%0d, %0d) written %04h, expected %04h", f.name, i / f.width,
                             i % f.width, r.written[i], expected));
      end
    end
  end
  if (wrong > 8) tb_error($sformatf("%s: %0d reference codes wrong in all", f.name, wrong));
  if (missing > 4) tb_error($sformatf("%s: %0d reference pixels missing or extra in all", f.name, missing));
  $display("%s: reference read %0d bytes, wrote %0d bytes (%0d bursts), %0d read errors, %0d write errors, at most %0d reads, %0d writes, %0d bursts outstanding",
           f.name, r.read_bytes, r.write_bytes, r.writes, r.read_errors, r.write_errors, r.max_reads_outstanding,
           r.max_writes_outstanding, r.max_outstanding);
  if (f.cut) return;
  tb_check(r.write_bytes == 2 * longint'(sent), $sformatf("%s: %0d bytes written for %0d pixels sent", f.name,
                                                          r.write_bytes, sent));
  case (f.filter)
    FILTER_ALL:
      tb_check(r.read_bytes == 2 * pixels, $sformatf("%s: %0d bytes read by a filtering frame of %0d pixels", f.name,
                                                    r.read_bytes, pixels));
    FILTER_NONE:
      tb_check(r.read_bytes == 0, $sformatf("%s: %0d bytes read by a frame that does not filter", f.name,
                                            r.read_bytes));
    default:
      tb_check(r.read_bytes <= 2 * pixels, $sformatf("%s: %0d bytes read, more than 2 a pixel", f.name,
                                                     r.read_bytes));
  endcase
endfunction

// wait until no burst is outstanding and the master has been idle for a while
task automatic tnr_settle();
  int idle = 0;
  longint unsigned start = cycle;
  while (idle < 64) begin
    @(posedge aclk);
    if (axi_outstanding == 0 && !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid) idle++;
    else idle = 0;
    if (cycle - start > 600000) begin
      tb_error($sformatf("reference traffic still running %0d clocks after the frame, %0d bursts outstanding",
                         cycle - start, axi_outstanding));
      break;
    end
  end
endtask

task automatic tnr_begin(int unsigned sink_permille = 950);
  msa_model_ref_reset(tnr_state);
  axi_traffic_expected = 1;
  sink_ready_permille = sink_permille;
  clear_counters();
  clear_events();
endtask

function automatic void tnr_prepare(msa_tnr_frame f);
  f.predict(FRONT);
  f.merged = f.beats;
  if (FRONT && f.ref_frame != null) u_mem.expect_frame(f.ref_frame);
endfunction

task automatic tnr_check_status(msa_tnr_frame f);
  logic [31:0] status;
  bit model_valid = msa_model_ref_valid(tnr_state);
  read_reg(MSA_REG_STATUS, status);
  if (f.ref_valid_after >= 0) begin
    tb_check(status[4] == f.ref_valid_after[0], $sformatf("%s: STATUS.REF_VALID %0d after the frame, expected %0d",
                                                         f.name, status[4], f.ref_valid_after));
    tb_check(model_valid == f.ref_valid_after[0], $sformatf("model: REF_VALID %0d after %s, the test expects %0d",
                                                           model_valid, f.name, f.ref_valid_after));
  end
  $display("%s: STATUS %02h, REF_VALID %0d (model %0d)", f.name, status, status[4], model_valid);
endtask

// check one frame whose output starts at out_consumed
task automatic tnr_finish(msa_tnr_frame f, bit read_status = 1);
  msa_frame one[$];
  int count = out_beats.size() - out_consumed;
  bit bad;
  if (f.expect_kind != EXPECT_NONE && FRONT) tnr_expect(f, out_consumed, count);
  one.push_back(f);
  void'(check_output(one, FRONT));
  if (f.expect_kind == EXPECT_NONE) tb_check(count == 0, $sformatf("%s: %0d beats sent by a dropped frame", f.name,
                                                                   count));
  tnr_check_written(f);
  bad = (f.expect_kind == EXPECT_BAD);
  tnr_leave(f, bad, f.ref_frame != null && f.ref_frame.write_errors != 0);
  tnr_bad_frames += bad;
  tnr_frames_checked++;
  if (read_status) tnr_check_status(f);
endtask

// one frame on its own: configured in blanking, sent, drained and checked before the next
task automatic tnr_run(msa_tnr_frame f, bit write = 1);
  tnr_prepare(f);
  tnr_enter(f);
  if (write) write_cfg(f.pending);
  axi_forbidden = FRONT && !(f.cfg.enable && f.cfg.tnr_en);
  u_sensor.send_frame_then_blank(f);
  tnr_wait(f);
  tnr_finish(f);
endtask

task automatic tnr_wait(msa_tnr_frame f);
  drain(f.expect_kind == EXPECT_GOOD ? longint'(f.width) * f.height : 0, f.expect_kind == EXPECT_GOOD ? 64 : 8000);
  tnr_settle();
  axi_forbidden = 0;
  axi_quiet = FRONT;
endtask

// start and length of each output frame in beats first to last - 1, split at the start-of-frame beats
function automatic void tnr_output_frames(int first, int last, output int starts[$], output int counts[$]);
  starts.delete();
  counts.delete();
  for (int i = first; i < last; i++) begin
    if (out_beats[i].sof) begin
      starts.push_back(i);
      counts.push_back(0);
    end
    if (starts.size() != 0) counts[counts.size()-1]++;
  end
endfunction

// frames sent back to back: output frames split at their starts of frame, in order
task automatic tnr_check_sequence(msa_tnr_frame frames[$]);
  int starts[$];
  int counts[$];
  int next = 0;
  msa_frame all[$];
  tnr_output_frames(out_consumed, out_beats.size(), starts, counts);
  foreach (frames[i]) begin
    tnr_enter(frames[i]);
    if (frames[i].expect_kind != EXPECT_NONE && FRONT) begin
      if (next < starts.size()) tnr_expect(frames[i], starts[next], counts[next]);
      else tb_error($sformatf("%s: no output frame", frames[i].name));
      next++;
    end
    all.push_back(frames[i]);
    tnr_leave(frames[i], frames[i].expect_kind == EXPECT_BAD,
              frames[i].ref_frame != null && frames[i].ref_frame.write_errors != 0);
  end
  void'(check_output(all, FRONT));
  foreach (frames[i]) begin
    tnr_check_written(frames[i]);
    tnr_frames_checked++;
  end
endtask

task automatic tnr_send_sequence(msa_tnr_frame frames[$]);
  msa_frame list[$];
  foreach (frames[i]) begin
    tnr_prepare(frames[i]);
    list.push_back(frames[i]);
  end
  send_frames(list);
endtask

task automatic tnr_end(bit allow_loss = 0);
  tb_check(axi_frames.size() == 0, $sformatf("%0d frames expected to access the reference never did",
                                              axi_frames.size()));
  // a core reset discards the rest of the sensor frame, which the bad-frame count may include
  if (!allow_loss) begin
    tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
    expect_counter(MSA_CNT_BAD_FRAME, tnr_bad_frames, tnr_bad_frames);
  end
  expect_counter(MSA_CNT_OVERFLOW, 0, 0);
  tb_check(tnr_frames_checked != 0, "no frame checked");
  $display("temporal filter: %0d frames checked, %0d AXI port violations, %0d read and %0d write bytes in all",
           tnr_frames_checked, u_mem.violations, axi_read_bytes, axi_write_bytes);
endtask

// multi-frame filtering with TNR_EN changed between frames

task automatic test_tnr_multi();
  string scene;
  int width;
  bit tnr_on[6] = '{1, 1, 1, 0, 1, 1};
  msa_filter_e filter[6] = '{FILTER_NONE, FILTER_ALL, FILTER_ALL, FILTER_NONE, FILTER_NONE, FILTER_ALL};
  int valid_after[6] = '{1, 1, 1, 0, 1, 1};
  if (!$value$plusargs("scene=%s", scene)) scene = "natural";
  width = (scene == "ramp") ? 328 : (scene == "moving") ? 512 : 384;
  tnr_begin();
  for (int i = 0; i < 6; i++) begin
    msa_cfg_t cfg = tnr_cfg(width, 20, 4);
    cfg.tnr_en = tnr_on[i];
    // gains are not part of the reference key
    if (i == 2) begin
      cfg.k_min = 9'd16;
      cfg.tnr_gain.gain = 8'd64;
    end
    tnr_run(tnr_frame($sformatf("%s%0d", scene, i), cfg, scene, i, tnr_slot(width), filter[i], valid_after[i]));
  end
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  expect_counter(MSA_CNT_AXI_WR, 0, 0);
  tnr_end();
endtask

// every commit that changes the reference key, and a commit with ENABLE 0
task automatic test_tnr_invalid_commit();
  string changes[9] = '{"k_min", "ref_base", "ref_stride", "width", "height", "ref_table", "ref_nseg", "tnr_en",
                        "enable"};
  msa_cfg_t cfg = tnr_cfg(256, 12, 3);
  logic [31:0] status;
  tnr_begin();
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[4] == 1'b0, "STATUS.REF_VALID set before the first frame");
  tnr_run(tnr_frame("first", cfg, "natural", 0, tnr_slot(256), FILTER_NONE, 1));
  foreach (changes[n]) begin
    msa_cfg_t changed = cfg;
    string name = changes[n];
    int index = 2 * n + 1;
    case (name)
      "k_min": changed.k_min = 9'd48;
      "ref_base": changed.ref_base = cfg.ref_base + 32'h0010_0000;
      "ref_stride": changed.ref_stride = cfg.ref_stride + 24'h100;
      "width": changed.width = 12'd248;
      "height": changed.height = 12'd14;
      "ref_table": changed.refc[0].shift = 5'd3;
      "ref_nseg": changed.ref_nseg = 5'd14;
      "tnr_en": changed.tnr_en = 1'b0;
      default: changed.enable = 1'b0;
    endcase
    if (name == "k_min") begin
      tnr_run(tnr_frame(name, changed, "natural", index, tnr_slot(256), FILTER_ALL, 1));
    end else if (name == "tnr_en" || name == "enable") begin
      msa_tnr_frame off = tnr_frame({name, "_off"}, changed, "natural", index, tnr_slot(256), FILTER_NONE, 0);
      if (name == "enable") off.expect_kind = EXPECT_NONE;
      tnr_run(off);
      tnr_run(tnr_frame({name, "_back"}, cfg, "natural", index + 1, tnr_slot(256), FILTER_NONE, 1));
      changed = cfg;
    end else begin
      tnr_run(tnr_frame(name, changed, "natural", index, tnr_slot(256), FILTER_NONE, 1));
    end
    tnr_run(tnr_frame({name, "_same"}, changed, "natural", index + 1, tnr_slot(256), FILTER_ALL, 1));
    cfg = changed;
  end
  tnr_end();
endtask

// a bad frame: bypass from the fault, fill, the next frame runs unfiltered, then filters
task automatic test_tnr_bad();
  bit slow = $test$plusargs("slow");
  int width = slow ? 1024 : 256;
  msa_cfg_t cfg = tnr_cfg(width, 16, 4);
  msa_tnr_frame bad;
  int slot = tnr_slot(width);
  tnr_begin();
  if (slow) cfg.la_max = 4'd1;
  tnr_run(tnr_frame("before0", cfg, "natural", 0, slot, FILTER_NONE, 1));
  tnr_run(tnr_frame("before1", cfg, "natural", 1, slot, FILTER_ALL, 1));
  clear_events();
  bad = tnr_frame("bad", cfg, "natural", 2, slot, FILTER_UNTIL_BYPASS, 0);
  tnr_prepare(bad);
  tnr_enter(bad);
  write_cfg(bad.pending);
  tnr_send_bad(bad, slow);
  tnr_wait(bad);
  tnr_finish(bad);
  expect_events(event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_TRUNC_LINE), event_bit(MSA_EV_AXI_ERR));
  $display("bad frame: %0d pixels sent, fill from pixel %0d (column %0d)", bad.out_count, bad.fill_from,
           bad.fill_from < 0 ? -1 : bad.fill_from % width);
  if (slow)
    tb_check(bad.fill_from >= 0 && bad.fill_from % width != 0,
             $sformatf("fill from pixel %0d, not in mid-row, so the case was not exercised", bad.fill_from));
  u_mem.set_latency(50, 1000, 50, 1000);
  tnr_run(tnr_frame("after0", cfg, "natural", 3, slot, FILTER_NONE, 1));
  tnr_run(tnr_frame("after1", cfg, "natural", 4, slot, FILTER_ALL, 1));
  tnr_end();
endtask

// read error on the last burst of a row, read error in mid-row, write error
task automatic test_tnr_axi_error(string kind);
  bit write = (kind == "write");
  int width = (kind == "read_last") ? 328 : 384;
  msa_cfg_t cfg = tnr_cfg(width, 14, 3);
  msa_tnr_frame faulty;
  int bursts = (width + 127) / 128;
  tnr_begin();
  // a read error meets slow write responses, as in the requirements' corner case
  if (!write) u_mem.set_latency(50, 1000, 1000, 1000);
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_AXI_ERR));
  tnr_run(tnr_frame("clean0", cfg, "natural", 0, tnr_slot(width), FILTER_NONE, 1));
  tnr_run(tnr_frame("clean1", cfg, "natural", 1, tnr_slot(width), FILTER_ALL, 1));
  clear_events();
  clear_counters();
  tb_check(irq === 1'b0, "irq high before the error");
  faulty = tnr_frame({kind, "_error"}, cfg, "natural", 2, tnr_slot(width), FILTER_UNTIL_BYPASS, write ? 0 : 1);
  case (kind)
    "read_last": begin
      faulty.ref_frame.read_error_row = 5;
      faulty.ref_frame.read_error_burst = bursts - 1;
    end
    "read_mid": begin
      faulty.ref_frame.read_error_row = 4;
      faulty.ref_frame.read_error_burst = 1;
      faulty.ref_frame.error_resp = 2'b11;
    end
    default: begin
      faulty.ref_frame.write_error_row = 4;
      faulty.ref_frame.write_error_burst = 1;
    end
  endcase
  tnr_run(faulty);
  expect_events(event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_FRAME_DONE), event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_AXI_RD, write ? 0 : 1, write ? 0 : 1);
  expect_counter(MSA_CNT_AXI_WR, write ? 1 : 0, write ? 1 : 0);
  tb_check(irq === 1'b1, "irq low after an AXI error with its enable set");
  tb_check(faulty.ref_frame.late_reads == 0, "reads requested after the error response");
  if (!write)
    tb_check(faulty.ref_frame.read_bytes < 2 * width * cfg.height,
             $sformatf("%0d bytes read, so reads did not stop at the error", faulty.ref_frame.read_bytes));
  clear_events();
  repeat (3) @(posedge aclk);
  tb_check(irq === 1'b0, "irq still high after EVENT was cleared");
  // a read error stops filtering but leaves the reference valid; a write error invalidates it
  tnr_run(tnr_frame("next0", cfg, "natural", 3, tnr_slot(width), write ? FILTER_NONE : FILTER_ALL, 1));
  tnr_run(tnr_frame("next1", cfg, "natural", 4, tnr_slot(width), FILTER_ALL, 1));
  tnr_end();
endtask

// frame end with writes outstanding and the next start of frame close behind
task automatic test_tnr_late_writes();
  msa_cfg_t cfg = tnr_cfg(512, 16, 4);
  msa_tnr_frame frames[$];
  tnr_begin();
  u_mem.set_latency(50, 300, 1000, 1000);
  for (int i = 0; i < 4; i++) begin
    msa_tnr_frame f = tnr_frame($sformatf("late%0d", i), cfg, "moving", i, tnr_slot(512), i == 0 ? FILTER_NONE :
                                FILTER_ALL, -1);
    f.vblank = 16;
    frames.push_back(f);
  end
  tnr_send_sequence(frames);
  drain(tnr_good_beats(frames), 64);
  tnr_settle();
  tnr_check_sequence(frames);
  tnr_end();
endtask

// a bypassed frame with TNR_EN still writes, and the head waits for write room
task automatic test_tnr_bypass_writes();
  msa_cfg_t cfg = tnr_cfg(512, 16, 4);
  tnr_begin();
  cfg.wr_max = 4'd1;
  u_mem.set_latency(50, 1000, 1000, 1000);
  axi_check_write_room = 1;
  tnr_run(tnr_frame("bypass_writes", cfg, "natural", 0, 5000, FILTER_NONE, 1));
  tnr_run(tnr_frame("filter_writes", cfg, "natural", 1, 5000, FILTER_ALL, 1));
  $display("write room: the output ran at most %0d pixels ahead of the written reference (write buffer 512)",
           axi_write_room_worst);
  tb_check(axi_write_room_worst > 0, "the output never ran ahead of the written reference");
  tnr_end();
endtask

// DMA_LIMIT at its ends: the demand read always finds its entry
task automatic test_tnr_limits();
  int la;
  int wr;
  msa_cfg_t cfg;
  msa_tnr_frame frames[$];
  bit narrow;
  if (!$value$plusargs("la=%d", la)) la = 1;
  if (!$value$plusargs("wr=%d", wr)) wr = 1;
  // With rows of one burst the read buffer holds only two bursts, so look-ahead stops early and
  // the writes, far slower still, can take fifteen entries before the head needs its next burst.
  narrow = $test$plusargs("narrow");
  cfg = narrow ? tnr_cfg(128, 40, 3) : tnr_cfg(1024, 12, 3);
  cfg.la_max = 4'(la);
  cfg.wr_max = 4'(wr);
  tnr_begin();
  // Write responses far slower than reads hold most entries while the head still outruns its
  // look-ahead, so that the head has to ask for its burst with the last free entry. The head then
  // runs at about 0.1 pixel a clock, and the sensor slows down to match.
  if ($test$plusargs("slow")) u_mem.set_latency(1000, 1000, 20000, 20000);
  if (narrow) u_mem.set_latency(1000, 1000, 60000, 60000);
  for (int i = 0; i < 3; i++) begin
    msa_tnr_frame f = tnr_frame($sformatf("limits%0d", i), cfg, "natural", i,
                                narrow ? 2000 : $test$plusargs("slow") ? 12000 : 4 * 1024,
                                i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    tnr_run(f);
    frames.push_back(f);
  end
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    $display("%s: LA_MAX %0d WR_MAX %0d, at most %0d reads, %0d writes and %0d bursts outstanding, %0d reads took the last entry",
             frames[i].name, la, wr, r.max_reads_outstanding, r.max_writes_outstanding, r.max_outstanding,
             r.full_tracker_reads);
    if (i != 0 && ($test$plusargs("slow") || narrow))
      tb_check(r.max_outstanding == 16 && r.full_tracker_reads != 0,
               $sformatf("%s: the tracker never filled with a read in its last entry, so the case was not exercised",
                         frames[i].name));
  end
  tnr_end();
endtask

// core reset in mid-burst, with the memory reset along with it
task automatic test_tnr_reset_core();
  msa_cfg_t cfg = tnr_cfg(256, 16, 4);
  msa_tnr_frame cut;
  tnr_begin();
  u_mem.set_latency(200, 1000, 200, 1000);
  tnr_run(tnr_frame("before0", cfg, "natural", 0, tnr_slot(256), FILTER_NONE, 1));
  tnr_run(tnr_frame("before1", cfg, "natural", 1, tnr_slot(256), FILTER_ALL, 1));
  cut = tnr_frame("cut", cfg, "natural", 2, tnr_slot(256), FILTER_ALL, 0);
  cut.expect_kind = EXPECT_CUT;
  cut.cut = 1;
  tnr_prepare(cut);
  tnr_enter(cut);
  write_cfg(cut.pending);
  fork
    u_sensor.send_frame_then_blank(cut);
    begin
      logic [31:0] data;
      bit slverr;
      int waited = 0;
      int sent;
      while (!(out_beats.size() - out_consumed > 3 * 256 && ((u_mem.r_busy && u_mem.r_beat > 0) || u_mem.w_beat > 0) &&
               axi_outstanding >= 2) && waited < 200000) begin
        @(posedge aclk);
        waited++;
      end
      tb_check(waited < 200000, "no burst in progress to cut");
      sent = out_beats.size() - out_consumed;
      tb_check(sent > 3 * 256 && sent < 256 * 16 && out_beats[out_consumed].sof,
               $sformatf("cut: %0d beats of its own sent at the core reset, so the reset does not cut its output",
                         sent));
      $display("core reset at cycle %0d: %0d beats of the cut frame sent, %0d bursts outstanding, read beat %0d, write beat %0d",
               cycle, sent, axi_outstanding, u_mem.r_beat, u_mem.w_beat);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      aresetn <= 1'b1;
      repeat (2) @(posedge aclk);
      u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr, 1);
      tb_check(!slverr && data[4] == 1'b0,
               $sformatf("STATUS read in the first clock after the core reset: %08h, PSLVERR %0d", data, slverr));
    end
  join
  tnr_settle();
  axi_quiet = 1;
  tnr_finish(cut, 0);
  // beats of the cut frame that follow the reset are discarded, which raises FRAME_BAD once
  msa_model_ref_event(tnr_state, 1'b1, 1'b0, 1'b0);
  tnr_run(tnr_frame("after0", cfg, "natural", 3, tnr_slot(256), FILTER_NONE, 1));
  tnr_run(tnr_frame("after1", cfg, "natural", 4, tnr_slot(256), FILTER_ALL, 1));
  tnr_end(1);
endtask

// APB reset alone while a frame filters
task automatic test_tnr_reset_apb();
  msa_cfg_t cfg = tnr_cfg(256, 16, 4);
  msa_cfg_t defaults = msa_model_default_cfg();
  msa_tnr_frame running;
  msa_tnr_frame dropped;
  tnr_begin();
  tnr_run(tnr_frame("before0", cfg, "natural", 0, tnr_slot(256), FILTER_NONE, 1));
  running = tnr_frame("running", cfg, "natural", 1, tnr_slot(256), FILTER_ALL, 1);
  tnr_prepare(running);
  tnr_enter(running);
  write_cfg(running.pending);
  fork
    u_sensor.send_frame_then_blank(running);
    begin
      logic [31:0] data;
      bit slverr;
      int sent;
      while (out_beats.size() - out_consumed < 4 * 256) @(posedge aclk);
      sent = out_beats.size() - out_consumed;
      tb_check(sent != 0 && sent < 256 * 16 && out_beats[out_consumed].sof,
               $sformatf("running: %0d beats of its own sent at presetn, so the reset does not land in its output",
                         sent));
      $display("presetn asserted at cycle %0d after %0d beats of the running frame", cycle, sent);
      presetn <= 1'b0;
      repeat (6) @(posedge aclk);
      presetn <= 1'b1;
      repeat (2) @(posedge aclk);
      u_apb.transfer(0, MSA_REG_CTRL, 0, 0, data, slverr, 1);
      tb_check(!slverr && data === 32'h0,
               $sformatf("CTRL read in the first clock after presetn rose: %08h, PSLVERR %0d", data, slverr));
    end
  join
  tnr_wait(running);
  tnr_finish(running);
  // the counters were reset with the registers
  tnr_bad_frames = 0;
  // the next commit takes the reset values: ENABLE 0, so the frame is dropped and the reference invalid
  defaults.height = 12'd6;
  defaults.stagger = 6'd2;
  dropped = new("reset_values", defaults);
  fill_scene(dropped, SCENE_FLAT);
  build_lines(dropped, slot_for(dropped.width), 4, 0);
  dropped.vblank = 2 * slot_for(dropped.width);
  dropped.ref_valid_after = 0;
  tnr_run(dropped, 0);
  tnr_run(tnr_frame("after0", cfg, "natural", 2, tnr_slot(256), FILTER_NONE, 1));
  tnr_run(tnr_frame("after1", cfg, "natural", 3, tnr_slot(256), FILTER_ALL, 1));
  tnr_end();
endtask

// Q-channel against the tracker
task automatic test_tnr_q();
  msa_cfg_t cfg = tnr_cfg(256, 16, 4);
  msa_tnr_frame first;
  msa_tnr_frame bad;
  bit accepted;
  int unsigned outstanding;
  tnr_begin();
  u_mem.set_latency(50, 1000, 1000, 1000);

  // right after the last output beat, with write responses outstanding
  first = tnr_frame("q_first", cfg, "natural", 0, tnr_slot(256), FILTER_NONE, 1);
  tnr_prepare(first);
  tnr_enter(first);
  write_cfg(first.pending);
  fork
    u_sensor.send_frame_then_blank(first);
    begin
      drain(first.width * first.height, 0);
      outstanding = axi_writes_outstanding;
      q_request(accepted);
      $display("quiescence request after the last beat: %0d writes outstanding, %s", outstanding,
               accepted ? "accepted" : "denied");
      tb_check(outstanding != 0, "no write outstanding after the last beat, so the case was not exercised");
      tb_check(!accepted, "quiescence accepted while write responses were outstanding");
      q_exit();
    end
  join
  expect_events(event_bit(MSA_EV_Q_DENY), 0);
  tnr_settle();
  q_request(accepted);
  tb_check(accepted, "quiescence request with an empty tracker was denied");
  tnr_stopped_window();
  q_exit();
  axi_quiet = 1;
  tnr_finish(first);
  tnr_run(tnr_frame("q_filter", cfg, "natural", 1, tnr_slot(256), FILTER_ALL, 1));

  // a bad frame ends with reads outstanding
  clear_events();
  bad = tnr_frame("q_bad", cfg, "natural", 2, tnr_slot(256), FILTER_UNTIL_BYPASS, 0);
  tnr_prepare(bad);
  tnr_enter(bad);
  write_cfg(bad.pending);
  tnr_send_bad(bad, 1);
  outstanding = axi_reads_outstanding;
  q_request(accepted);
  $display("quiescence request after the bad frame's last beat: %0d reads outstanding, %s", outstanding,
           accepted ? "accepted" : "denied");
  tb_check(outstanding != 0, "no read outstanding after the bad frame's last beat, so the case was not exercised");
  tb_check(!accepted || axi_outstanding == 0, "quiescence accepted while reads were outstanding");
  q_exit();
  tnr_settle();
  q_request(accepted);
  tb_check(accepted, "quiescence request after the last read returned was denied");
  tnr_stopped_window();
  q_exit();
  axi_quiet = 1;
  tnr_finish(bad);
  u_mem.set_latency(50, 1000, 50, 1000);
  tnr_run(tnr_frame("q_after0", cfg, "natural", 3, tnr_slot(256), FILTER_NONE, 1));
  tnr_run(tnr_frame("q_after1", cfg, "natural", 4, tnr_slot(256), FILTER_ALL, 1));
  tnr_end();
endtask

// no AXI request and no SRAM access while stopped
task automatic tnr_stopped_window();
  axi_forbidden = 1;
  power_clear_window();
  power_in_window = 1;
  repeat (300) @(posedge aclk);
  power_in_window = 0;
  axi_forbidden = 0;
  foreach (power_name[i])
    tb_check(power_kind[i] == POWER_CLK_GATE || power_window[i] == 0,
             $sformatf("%s accessed %0d times while stopped", power_name[i], power_window[i]));
endtask

// targets

// output pixels per clock over the rows of the given frames, from the acceptance cycles
function automatic real tnr_row_rate(msa_tnr_frame frames[$]);
  longint pixels = 0;
  longint clocks = 0;
  foreach (frames[i]) begin
    msa_tnr_frame f = frames[i];
    if (f.out_start < 0) continue;
    for (int row = 0; row < f.out_count / f.width; row++) begin
      int first = f.out_start + row * f.width;
      pixels += f.width;
      clocks += longint'(out_beats[first+f.width-1].cycle - out_beats[first].cycle) + 1;
    end
  end
  return clocks == 0 ? 0.0 : real'(pixels) / real'(clocks);
endfunction

function automatic void tnr_traffic_figures(msa_tnr_frame frames[$], string label);
  foreach (frames[i]) begin
    msa_tnr_frame f = frames[i];
    real pixels = real'(f.width * f.height);
    string kind = (f.filter == FILTER_ALL) ? "filtering" : "bypassed";
    if (f.ref_frame == null) continue;
    $display("FIGURE %s_%s_read_bytes_per_pixel %0.3f", label, f.name, real'(f.ref_frame.read_bytes) / pixels);
    $display("FIGURE %s_%s_write_bytes_per_pixel %0.3f", label, f.name, real'(f.ref_frame.write_bytes) / pixels);
    $display("%s: %s frame, %0d bytes read and %0d written for %0.0f pixels", f.name, kind, f.ref_frame.read_bytes,
             f.ref_frame.write_bytes, pixels);
  end
endfunction

// throughput and reference traffic at 3840 wide, STAGGER 32, read latency 50 to 1,000, sink 95%
task automatic test_tnr_throughput();
  int height;
  msa_cfg_t cfg;
  msa_tnr_frame frames[$];
  msa_tnr_frame filtering[$];
  real rate;
  if (!$value$plusargs("height=%d", height)) height = 40;
  cfg = tnr_cfg(3840, height, 32);
  tnr_begin(950);
  u_mem.set_latency(50, 1000, 50, 1000);
  $display("throughput with the temporal filter: 3840x%0d (height cut from 2160 for run time), STAGGER 32, read and write latency 50 to 1,000, sink ready 95%%",
           height);
  for (int i = 0; i < 3; i++) begin
    msa_tnr_frame f = tnr_frame($sformatf("tput%0d", i), cfg, "natural", i, 4259, i == 0 ? FILTER_NONE : FILTER_ALL,
                                -1);
    f.vblank = 8 * 4259;
    frames.push_back(f);
    if (i != 0) filtering.push_back(f);
  end
  throughput_enable = 1;
  tnr_send_sequence(frames);
  drain(tnr_good_beats(frames), 64);
  throughput_enable = 0;
  tnr_settle();
  tnr_check_sequence(frames);
  rate = throughput_ready_cycles == 0 ? 0.0 : real'(throughput_beats) / real'(throughput_ready_cycles);
  $display("a bubble is a clock inside an output row in which the sink is ready and no pixel is offered");
  $display("FIGURE tnr_rows %0d", throughput_rows);
  $display("FIGURE tnr_row_bubbles %0d", throughput_bubbles);
  $display("FIGURE tnr_worst_row_bubbles %0d", throughput_worst_row_bubbles);
  $display("FIGURE tnr_pixels_per_ready_clock %0.4f", rate);
  $display("FIGURE tnr_input_beats_lost %0d", in_lost);
  tnr_traffic_figures(frames, "tnr");
  tb_check(throughput_rows == 3 * height, $sformatf("%0d rows measured", throughput_rows));
  tb_check(throughput_bubbles == 0, $sformatf("%0d ready clocks without a pixel inside rows", throughput_bubbles));
  foreach (frames[i]) tb_check(frames[i].out_count == 3840 * height, $sformatf("%s incomplete", frames[i].name));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS);
  tnr_end();
endtask

// head rate at a constant 1,000-clock latency on both channels; only input loss fails
task automatic test_tnr_rate();
  int height;
  int unsigned sink;
  msa_cfg_t cfg;
  msa_tnr_frame frames[$];
  msa_tnr_frame filtering[$];
  if (!$value$plusargs("height=%d", height)) height = 40;
  if (!$value$plusargs("sink=%d", sink)) sink = 950;
  cfg = tnr_cfg(3840, height, 32);
  tnr_begin(sink);
  u_mem.set_latency(1000, 1000, 1000, 1000);
  $display("head rate: 3840x%0d (height cut from 2160 for run time), STAGGER 32, latency 1,000 on both channels, sink ready %0d per mille",
           height, sink);
  for (int i = 0; i < 3; i++) begin
    msa_tnr_frame f = tnr_frame($sformatf("rate%0d", i), cfg, "natural", i, 4259, i == 0 ? FILTER_NONE : FILTER_ALL,
                                -1);
    f.vblank = 8 * 4259;
    frames.push_back(f);
    if (i != 0) filtering.push_back(f);
  end
  tnr_send_sequence(frames);
  drain(tnr_good_beats(frames), 64);
  tnr_settle();
  tnr_check_sequence(frames);
  $display("FIGURE tnr_head_pixels_per_clock_latency1000_sink%0d %0.4f", sink, tnr_row_rate(filtering));
  $display("FIGURE tnr_input_beats_lost_latency1000_sink%0d %0d", sink, in_lost);
  expect_events(0, event_bit(MSA_EV_OVERFLOW) | event_bit(MSA_EV_FRAME_BAD));
  tnr_end();
endtask

// denoising on the static noisy scene: residual of frame 16 against frame 1, with the reference
// compressed when comp is set
task automatic test_tnr_denoise(bit comp = 0);
  string dir;
  msa_cfg_t pending;
  msa_tnr_frame frames[$];
  logic [31:0] values[];
  logic [31:0] clean[];
  msa_code_t clean_long[];
  msa_code_t clean_short[];
  int width;
  int height;
  int fd;
  real k;
  real target;
  real first_var;
  real last_var;
  real residual;
  string label = comp ? "comp" : "tnr";
  if (!$value$plusargs("scene_dir=%s", dir)) begin
    dir = "build/scenes/denoise";
    fd = $fopen({dir, "/registers.txt"}, "r");
    if (fd == 0) dir = "../../scenes/denoise";
    else $fclose(fd);
  end
  if (msa_model_read_registers({dir, "/registers.txt"}, msa_model_default_cfg(), pending) <= 0) begin
    tb_error($sformatf("cannot read the denoise registers in %s", dir));
    return;
  end
  pending.ref_comp = comp;
  tb_check(pending.k_min == 9'd64 && pending.k_max == 9'd64,
           $sformatf("denoise registers give K_MIN %0d and K_MAX %0d, not 64", pending.k_min, pending.k_max));
  tnr_begin(950);
  for (int n = 0; n < 16; n++) begin
    msa_tnr_frame f = new($sformatf("denoise%02d", n), pending);
    if (!msa_model_read_hex($sformatf("%s/frame_%02d.hex", dir, n), width, height, values) ||
        width != f.width || height != f.height) begin
      tb_error($sformatf("frame %0d of the denoise scene is missing or %0dx%0d against %0dx%0d", n, width, height,
                         f.width, f.height));
      return;
    end
    foreach (values[i]) begin
      f.long_px[i] = values[i][11:0];
      f.short_px[i] = values[i][23:12];
    end
    build_lines(f, 4259, 4, 0);
    f.vblank = 4259;
    f.filter = (n == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    frames.push_back(f);
  end
  $display("denoise: %0dx%0d, REF_COMP %0d, STAGGER %0d, 16 frames, K_MIN %0d K_MAX %0d, latency 50 to 1,000, sink ready 95%%",
           width, height, comp, pending.stagger, pending.k_min, pending.k_max);
  foreach (frames[i]) tnr_run(frames[i]);

  if (!msa_model_read_hex({dir, "/clean.hex"}, width, height, values)) begin
    tb_error("cannot read the clean denoise scene");
    return;
  end
  clean_long = new[values.size()];
  clean_short = new[values.size()];
  foreach (values[i]) begin
    clean_long[i] = values[i][11:0];
    clean_short[i] = values[i][23:12];
  end
  msa_model_frame(frames[0].cfg, 1'b1, 1'b0, clean_long, clean_short, clean);

  // population variance of out - clean over the frame
  foreach (frames[n]) begin
    msa_tnr_frame f = frames[n];
    real sum = 0.0;
    real squares = 0.0;
    real variance;
    if (f.out_start < 0 || f.out_count != width * height) begin
      tb_error($sformatf("%s: no complete output to measure", f.name));
      return;
    end
    for (int i = 0; i < width * height; i++) begin
      real diff = real'(out_beats[f.out_start+i].data[23:0]) - real'(clean[i][23:0]);
      sum += diff;
      squares += diff * diff;
    end
    variance = squares / real'(width * height) - (sum / real'(width * height)) ** 2;
    if (n == 0) first_var = variance;
    if (n == frames.size() - 1) last_var = variance;
    $display("%s: std(out - clean) %0.3f", f.name, $sqrt(variance));
  end
  k = real'(pending.k_min) / 256.0;
  target = $sqrt(k / (2.0 - k));
  residual = $sqrt(last_var) / $sqrt(first_var);
  $display("FIGURE %s_denoise_residual %0.4f", label, residual);
  $display("FIGURE %s_denoise_target %0.4f", label, target);
  $display("FIGURE %s_denoise_ratio_to_target %0.4f", label, residual / target);
  tb_check(residual >= 0.9 * target && residual <= 1.1 * target,
           $sformatf("residual %0.4f outside 10%% of %0.4f", residual, target));
  // traffic of the last frame, whose byte counts the memory model has checked against the model
  if (comp) begin
    msa_tnr_frame last = frames[frames.size()-1];
    real pixels = real'(width * height);
    $display("FIGURE comp_traffic_noisy_read_bytes_per_pixel %0.3f", real'(last.ref_frame.read_bytes) / pixels);
    $display("FIGURE comp_traffic_noisy_write_bytes_per_pixel %0.3f", real'(last.ref_frame.write_bytes) / pixels);
    tb_check(last.ref_frame.read_bytes != 0 && last.ref_frame.table_set, "the last frame read nothing");
  end
  tnr_end();
endtask

// power: the temporal filter and the DMA stay off without TNR_EN and in blanking
task automatic test_tnr_power();
  msa_cfg_t cfg = tnr_cfg(256, 12, 3);
  msa_tnr_frame frames[$];
  bit tnr_on[4] = '{0, 1, 1, 0};
  msa_filter_e filter[4] = '{FILTER_NONE, FILTER_NONE, FILTER_ALL, FILTER_NONE};
  int gates = power_unit_instances("u_tnr", 1) + power_unit_instances("u_refdma", 1);
  int rams = power_unit_instances("u_tnr", 0) + power_unit_instances("u_refdma", 0);
  tnr_begin(950);
  cfg.stats_en = 1;
  $display("temporal filter and DMA: %0d clock gates and %0d SRAMs monitored", gates, rams);
  foreach (power_name[i])
    if (contains(power_name[i], "u_tnr") || contains(power_name[i], "u_refdma")) $display("  %s", power_name[i]);
  if (FRONT) begin
    tb_check(power_unit_instances("u_tnr_gate", 1) == 1 && power_unit_instances("u_refdma_gate", 1) == 1,
             "the clock gates u_tnr_gate and u_refdma_gate are not both monitored");
  end else begin
    tb_check(gates + rams == 0, $sformatf("the companion holds %0d temporal filter or DMA instances", gates + rams));
  end
  for (int i = 0; i < 4; i++) begin
    msa_cfg_t c = cfg;
    msa_tnr_frame f;
    c.tnr_en = tnr_on[i];
    f = tnr_frame($sformatf("power%0d", i), c, "natural", i, tnr_slot(256), FRONT ? filter[i] : FILTER_NONE, -1);
    f.vblank = 3000;
    if (!FRONT && f.ref_frame != null) f.ref_frame = null;
    frames.push_back(f);
    power_sizes.push_back(f.width * f.height);
  end
  foreach (frames[i]) tnr_prepare(frames[i]);
  write_cfg(frames[0].pending);
  foreach (frames[i]) begin
    longint unsigned sofs = in_sof_count;
    fork
      u_sensor.send_frame_then_blank(frames[i]);
      begin
        longint unsigned gate_clocks = 0;
        while (in_sof_count == sofs) @(posedge aclk);
        power_clear_window();
        power_in_window = 1;
        if (i + 1 < frames.size()) write_cfg(frames[i+1].pending);
        @(power_frame_end);
        power_in_window = 0;
        foreach (power_name[n]) begin
          if (!contains(power_name[n], "u_tnr") && !contains(power_name[n], "u_refdma")) continue;
          if (power_kind[n] == POWER_CLK_GATE) gate_clocks += power_window[n];
          if (!frames[i].cfg.tnr_en || !FRONT)
            tb_check(power_window[n] == 0, $sformatf("%s: %s counted %0d in a frame without the temporal filter",
                                                     frames[i].name, power_name[n], power_window[n]));
        end
        $display("%s: TNR_EN %0d, temporal filter and DMA clock gates enabled for %0d clocks", frames[i].name,
                 frames[i].cfg.tnr_en, gate_clocks);
        if (FRONT && frames[i].cfg.tnr_en)
          tb_check(gate_clocks != 0, $sformatf("%s: the temporal filter gates never opened", frames[i].name));
      end
    join
  end
  drain(tnr_good_beats(frames), 500);
  tnr_settle();
  tnr_check_sequence(frames);
  power_report("temporal filter power");
  foreach (power_name[i]) begin
    if (!contains(power_name[i], "u_tnr") && !contains(power_name[i], "u_refdma")) continue;
    tb_check(power_blank[i] == 0, $sformatf("%s counted %0d in blanking", power_name[i], power_blank[i]));
    if (power_kind[i] != POWER_CLK_GATE)
      tb_check(power_blank_awake[i] == 0, $sformatf("%s awake for %0d clocks in blanking", power_name[i],
                                                    power_blank_awake[i]));
  end
  tnr_end();
endtask

task automatic run_tnr_test(string name);
  case (name)
    "tnr_multi": fork test_tnr_multi(); join
    "tnr_invalid_commit": fork test_tnr_invalid_commit(); join
    "tnr_bad": fork test_tnr_bad(); join
    // one call for the three kinds, so that the error test is compiled once
    "tnr_read_error_last", "tnr_read_error_mid", "tnr_write_error": begin
      string kind = name == "tnr_read_error_last" ? "read_last" : name == "tnr_read_error_mid" ? "read_mid" : "write";
      fork test_tnr_axi_error(kind); join
    end
    "tnr_late_writes": fork test_tnr_late_writes(); join
    "tnr_bypass_writes": fork test_tnr_bypass_writes(); join
    "tnr_limits": fork test_tnr_limits(); join
    "tnr_reset_core": fork test_tnr_reset_core(); join
    "tnr_reset_apb": fork test_tnr_reset_apb(); join
    "tnr_q": fork test_tnr_q(); join
    "tnr_throughput": fork test_tnr_throughput(); join
    "tnr_rate": fork test_tnr_rate(); join
    "tnr_denoise": fork test_tnr_denoise(); join
    "tnr_power": fork test_tnr_power(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
