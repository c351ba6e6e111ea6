// motion compensation, front variant

msa_model_dram_t mc_dram;
// BUF as the frames prepared so far leave it
bit mc_prepared_buf;

localparam logic [31:0] MC_BUFFER_B_OFFSET = 32'h0080_0000;

function automatic bit is_mc_test(string name);
  case (name)
    "mc_equal", "mc_alternate", "mc_vectors", "mc_no_overlap", "mc_base_b", "mc_first", "mc_clamp",
        "mc_demand_reserved": return 1;
    default: return 0;
  endcase
endfunction

// the filter tests' configuration with buffer 1 above buffer 0 and the vector given
function automatic msa_cfg_t mc_cfg(int width, int height, int dx, int dy, bit comp);
  msa_cfg_t cfg = tnr_cfg(width, height, 4);
  cfg.mc = 1;
  cfg.mc_dx = MSA_MC_DX_W'(dx);
  cfg.mc_dy = MSA_MC_DY_W'(dy);
  cfg.ref_base_b = cfg.ref_base + MC_BUFFER_B_OFFSET;
  if (comp) begin
    cfg.ref_comp = 1;
    cfg.k_max = 9'd160;
  end
  return cfg;
endfunction

function automatic int mc_slot(int width);
  return (3 * width) / 2 + 400;
endfunction

// A textured scene seen through a window at (shift_x, shift_y), with fresh noise in every frame.
// Moving the window by the frame's vector makes the reference position of each pixel hold the
// same scene point, so the filter has something to smooth.
function automatic void mc_fill(msa_frame f, int shift_x, int shift_y);
  msa_scene scene = new(f.cfg);
  real ratio = ratio_real(f.cfg);
  for (int row = 0; row < f.height; row++) begin
    for (int col = 0; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      int u = col + shift_x;
      int v = row + shift_y;
      real rad = 7000.0 + 3000.0 * $sin(0.21 * u + 0.13 * v) + 2000.0 * $cos(0.05 * u - 0.07 * v) +
          40.0 * real'(((7 * u + 3 * v) % 97 + 97) % 97);
      real long_rad = rad + gauss() * $sqrt(4.0 + rad / 16.0);
      real short_rad = rad / ratio + gauss() * $sqrt(4.0 + rad / ratio / 16.0);
      if (long_rad < 0) long_rad = 0;
      if (short_rad < 0) short_rad = 0;
      f.long_px[row*f.width+col] = scene.code_for(ch, long_rad);
      f.short_px[row*f.width+col] = scene.code_for(ch, short_rad);
    end
  end
endfunction

function automatic msa_tnr_frame mc_frame(string name, msa_cfg_t pending, int shift_x, int shift_y,
                                          msa_filter_e filter, int valid_after);
  msa_tnr_frame f = new(name, pending);
  mc_fill(f, shift_x, shift_y);
  build_lines(f, mc_slot(f.width), 4, 0);
  f.vblank = mc_slot(f.width);
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

// the same frame under another name and configuration
function automatic msa_tnr_frame mc_copy(msa_tnr_frame from, string name, msa_cfg_t pending);
  msa_tnr_frame f = new(name, pending);
  f.long_px = from.long_px;
  f.short_px = from.short_px;
  f.vshort_px = from.vshort_px;
  f.lines = from.lines;
  f.vblank = from.vblank;
  f.filter = from.filter;
  f.ref_valid_after = from.ref_valid_after;
  return f;
endfunction

function automatic string mc_vector_text(msa_cfg_t cfg);
  return $sformatf("MC %0d DX %0d DY %0d", cfg.mc, int'($signed(cfg.mc_dx)), int'($signed(cfg.mc_dy)));
endfunction

// frame flow

task automatic mc_begin(int unsigned sink_permille = 950);
  tnr_begin(sink_permille);
  msa_model_dram_reset(mc_dram);
  mc_prepared_buf = 0;
endtask

// Buffers of a frame in the order the frames enter the pipeline, fixed before the frame is sent so
// that the memory model knows where its traffic goes
function automatic void mc_prepare(msa_tnr_frame f);
  bit read_buffer;
  f.predict(FRONT);
  f.merged = f.beats;
  if (!FRONT || f.ref_frame == null) return;
  read_buffer = mc_prepared_buf;
  if (f.cfg.mc) mc_prepared_buf = !mc_prepared_buf;
  f.ref_frame.set_buffers(f.cfg, read_buffer, mc_prepared_buf);
  u_mem.expect_frame(f.ref_frame);
endfunction

// a core reset clears BUF
function automatic void mc_core_reset();
  msa_model_ref_reset(tnr_state);
  mc_prepared_buf = 0;
endfunction

function automatic void mc_enter(msa_tnr_frame f);
  tnr_enter(f);
  if (!FRONT || f.ref_frame == null) return;
  tb_check(tnr_state.read_buffer == f.ref_frame.read_buffer && tnr_state.write_buffer == f.ref_frame.write_buffer,
           $sformatf("model: %s reads buffer %0d and writes buffer %0d, the test prepared %0d and %0d", f.name,
                     tnr_state.read_buffer, tnr_state.write_buffer, f.ref_frame.read_buffer,
                     f.ref_frame.write_buffer));
endfunction

// Expected stream of one frame from its output segment and the model's read buffer. The first
// BYPASS pixel that has a reference position sets how many pixels the model filters. The codes
// the frame writes go into the model's write buffer at once, because the next frame of a sequence
// reads them before this frame is checked.
function automatic void mc_expect(msa_tnr_frame f, int start, int count);
  logic [31:0] beats[];
  logic [15:0] ref_out[];
  logic [15:0] prev[];
  int lengths[];
  int first = -1;
  int cleared = 0;
  int r0;
  int r1;
  int c0;
  int c1;
  bit empty;
  msa_ref_frame r = f.ref_frame;
  bit filters = (f.filter != FILTER_NONE);

  msa_model_mc_window(f.cfg, r0, r1, c0, c1, empty);
  for (int i = 0; i < count; i++) begin
    bit bypass = out_beats[start+i].data[24+MSA_SIDE_BYPASS];
    if (!msa_model_mc_has_ref(f.cfg, i % f.width, i / f.width)) continue;
    if (bypass && first < 0) first = i;
    if (!bypass && first >= 0) cleared++;
  end
  f.first_bypass = first;
  tb_check(cleared == 0, $sformatf("%s: BYPASS set from pixel %0d, then clear on %0d later pixels with a reference position",
                                   f.name, first, cleared));
  case (f.filter)
    FILTER_ALL: begin
      f.filtered = f.width * f.height;
      tb_check(first < 0, $sformatf("%s: BYPASS on pixel %0d (row %0d, column %0d), which has a reference position",
                                    f.name, first, first / f.width, first % f.width));
    end
    FILTER_UNTIL_BYPASS: begin
      f.filtered = (first < 0) ? count : first;
      tb_check(first >= 0 || (f.expect_kind == EXPECT_BAD && count % f.width == 0),
               $sformatf("%s: no BYPASS pixel after the fault", f.name));
    end
    default: f.filtered = 0;
  endcase

  // read buffer and its bank
  if (r != null) begin
    msa_model_ref_buffer_t held = mc_dram.buffer[r.read_buffer];
    prev = new[f.width * f.height];
    if (filters && !empty) begin
      bit usable = held.state != MSA_MODEL_BUF_BLANK && held.width == f.width && held.height == f.height &&
          held.comp == f.cfg.ref_comp;
      tb_check(usable, $sformatf("%s: filters against buffer %0d, which the model holds no %0dx%0d frame in", f.name,
                                 r.read_buffer, f.width, f.height));
      if (usable) prev = held.codes;
    end
    if (f.cfg.ref_comp) msa_model_dram_lengths(mc_dram, r.read_buffer, lengths);
    if (f.cfg.ref_comp && lengths.size() != f.height) lengths = new[f.height];
    r.model_read_bytes = filters ? msa_model_mc_read_bytes(f.cfg, lengths) : 0;
    r.model_row_bursts = new[f.height];
    foreach (r.model_row_bursts[row])
      r.model_row_bursts[row] = filters ? msa_model_mc_row_bursts(f.cfg, row, lengths) : 0;
  end

  msa_model_mc_tnr_frame(f.cfg, f.merged, prev, filters, f.filtered, beats, ref_out);
  if (f.filter == FILTER_ALL && !empty) begin
    int changed = 0;
    foreach (beats[i]) changed += (beats[i][23:0] != f.merged[i][23:0]);
    $display("%s: the filter changes %0d of %0d pixels in the model", f.name, changed, beats.size());
    tb_check(changed != 0 || !tnr_expect_change,
             $sformatf("%s: the model's filter changes no pixel, so the frame tests nothing", f.name));
  end
  f.beats = beats;
  f.ref_expected = ref_out;
  if (r != null && r.comp && !f.cut) u_mem.comp_set_table(r, ref_out);
  if (r != null) begin
    if (f.cut || f.expect_kind != EXPECT_GOOD) msa_model_dram_lose(mc_dram, r.write_buffer);
    else msa_model_dram_store(mc_dram, r.write_buffer, f.cfg, ref_out, f.width * f.height);
  end
  $display("%s: %s, %s, window rows %0d to %0d columns %0d to %0d%s, buffer %0d to %0d, %0d pixels sent, model filters %0d",
           f.name, mc_vector_text(f.cfg), filter_name(f.filter), r0, r1, c0, c1, empty ? " (empty)" : "",
           r != null ? r.read_buffer : 0, r != null ? r.write_buffer : 0, count, f.filtered);
endfunction

// the codes the frame wrote, and its traffic against the model's
function automatic void mc_check_written(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  int sent;
  int wrong = 0;
  int missing = 0;
  int wrong_rows = 0;
  logic [15:0] fill_code;
  if (r == null) return;
  sent = (f.out_start >= 0) ? f.out_count : 0;
  fill_code = msa_model_encode_ref(f.cfg, 28'd0);
  if (r.comp) begin
    logic [15:0] codes[] = new[f.width * f.height];
    foreach (codes[i]) codes[i] = (f.fill_from >= 0 && i >= f.fill_from) ? fill_code : f.ref_expected[i];
    u_mem.comp_check_frame(r, codes, f.filter, sent / f.width);
  end else begin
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
    if (!f.cut)
      tb_check(r.write_bytes == 2 * longint'(sent), $sformatf("%s: %0d bytes written for %0d pixels sent", f.name,
                                                              r.write_bytes, sent));
  end
  $display("%s: read %0d bytes (model %0d), wrote %0d bytes, at most %0d reads, %0d writes, %0d bursts outstanding",
           f.name, r.read_bytes, r.model_read_bytes, r.write_bytes, r.max_reads_outstanding, r.max_writes_outstanding,
           r.max_outstanding);
  if (f.cut) return;

  // bursts of each reference row, and bytes
  if (f.filter != FILTER_UNTIL_BYPASS) begin
    for (int row = 0; row < f.height; row++) begin
      int seen = 0;
      if (r.comp) seen = r.row_reads[row];
      else for (int b = 0; b < r.bursts; b++) seen += r.read_issued[row*r.bursts+b];
      if (seen != r.model_row_bursts[row]) begin
        wrong_rows++;
        if (wrong_rows <= 4)
          tb_error($sformatf("%s: reference row %0d read in %0d bursts, the model reads %0d", f.name, row, seen,
                             r.model_row_bursts[row]));
      end
    end
    tb_check(r.read_bytes == r.model_read_bytes, $sformatf("%s: %0d bytes read, the model reads %0d", f.name,
                                                           r.read_bytes, r.model_read_bytes));
  end else begin
    tb_check(r.read_bytes <= r.model_read_bytes, $sformatf("%s: %0d bytes read, more than the model's %0d", f.name,
                                                           r.read_bytes, r.model_read_bytes));
  end
  if (wrong_rows > 4) tb_error($sformatf("%s: %0d reference rows read with the wrong bursts", f.name, wrong_rows));
endfunction

// memory words as they stood in one clock
class mc_dram_image;
  logic [127:0] words[longint unsigned];
endclass

function automatic mc_dram_image mc_take_image();
  mc_dram_image image = new();
  image.words = u_mem.words;
  return image;
endfunction

function automatic logic [127:0] mc_image_word(mc_dram_image image, longint unsigned addr);
  longint unsigned index = addr >> 4;
  return image.words.exists(index) ? image.words[index] : u_mem.blank_word(index);
endfunction

// Both buffers of an image of memory against the model. A buffer that no frame of the test wrote
// holds no word at all.
function automatic void mc_compare_dram(msa_cfg_t cfg, mc_dram_image image, string when);
  for (int b = 0; b < 2; b++) begin
    msa_model_ref_buffer_t held = mc_dram.buffer[b];
    int wrong = 0;
    int compared = 0;
    checks++;
    if (held.state == MSA_MODEL_BUF_BLANK) begin
      longint unsigned base = longint'(msa_model_buffer_base(cfg, b[0]));
      longint unsigned span = longint'(cfg.height) * longint'(cfg.ref_stride);
      for (longint unsigned index = base >> 4; index < (base + span) >> 4; index++) begin
        if (image.words.exists(index)) begin
          wrong++;
          if (wrong <= 4) tb_error($sformatf("%s: buffer %0d at %08h written, although the model has no frame write it",
                                             when, b, index << 4));
        end
      end
      $display("%s: buffer %0d at %08h never written, %0d words found", when, b, base, wrong);
      continue;
    end
    for (int row = 0; row < held.height; row++) begin
      longint unsigned row_addr = held.base + longint'(row) * held.stride;
      if (held.comp) begin
        int blocks = held.width / 8;
        if (!held.known[row]) continue;
        for (int j = 0; j < held.lengths[row]; j++) begin
          logic [127:0] seen = mc_image_word(image, row_addr + 16 * j);
          compared++;
          if (seen !== held.rows[row*blocks+j]) begin
            wrong++;
            if (wrong <= 4)
              tb_error($sformatf("%s: buffer %0d row %0d beat %0d of %0d: %032h in memory, the model holds %032h", when,
                                 b, row, j, held.lengths[row], seen, held.rows[row*blocks+j]));
            break;
          end
        end
      end else begin
        for (int col = 0; col < held.width; col++) begin
          longint unsigned addr = row_addr + 2 * longint'(col);
          logic [127:0] word;
          logic [15:0] seen;
          if (!held.known[row*held.width+col]) continue;
          word = mc_image_word(image, addr);
          seen = word[16*int'(addr[3:1])+:16];
          compared++;
          if (seen !== held.codes[row*held.width+col]) begin
            wrong++;
            if (wrong <= 4)
              tb_error($sformatf("%s: buffer %0d pixel (%0d, %0d): %04h in memory, the model holds %04h", when, b, row,
                                 col, seen, held.codes[row*held.width+col]));
          end
        end
      end
    end
    if (wrong > 4) tb_error($sformatf("%s: buffer %0d: %0d places differ from the model", when, b, wrong));
    $display("%s: buffer %0d at %08h: %s %0dx%0d, %0d %s compared, %0d differ", when, b, held.base,
             held.comp ? "compressed" : "uncompressed", held.width, held.height, compared,
             held.comp ? "beats" : "codes", wrong);
  end
endfunction

function automatic void mc_check_dram(msa_cfg_t cfg);
  mc_compare_dram(cfg, mc_take_image(), "now");
endfunction

// Memory as each reference frame of a sequence left it, taken in the clock in which the next
// frame's first request opens that frame in the memory model. Write data lands with its response,
// so no write of the new frame is in memory yet.
msa_ref_frame mc_ended_frames[$];
mc_dram_image mc_ended_images[$];
bit mc_watching;

task automatic mc_watch_frame_ends();
  int seen = u_mem.frames.size();
  while (mc_watching) begin
    @(negedge aclk);
    if (u_mem.frames.size() > seen) begin
      if (seen > 0) begin
        mc_ended_frames.push_back(u_mem.frames[seen-1]);
        mc_ended_images.push_back(mc_take_image());
      end
      seen = u_mem.frames.size();
    end
  end
endtask

// both buffers as the frame left them, against the model once it has taken the frame's writes
function automatic void mc_check_frame_end(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  if (r == null || !r.started || r.abandoned) return;
  foreach (mc_ended_frames[n]) begin
    if (mc_ended_frames[n] == r) begin
      mc_compare_dram(f.cfg, mc_ended_images[n], $sformatf("after %s", f.name));
      return;
    end
  end
  tb_error($sformatf("%s: no image of memory taken at the end of the frame", f.name));
endfunction

task automatic mc_check_buf(string after);
  logic [31:0] status;
  bit expected = msa_model_ref_buffer(tnr_state);
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[8] == expected, $sformatf("%s: STATUS.BUF %0d, the model has %0d", after, status[8], expected));
endtask

// check one frame whose output starts at out_consumed
task automatic mc_finish(msa_tnr_frame f);
  msa_frame one[$];
  int count = out_beats.size() - out_consumed;
  bit bad = (f.expect_kind == EXPECT_BAD);
  if (f.expect_kind != EXPECT_NONE && FRONT) mc_expect(f, out_consumed, count);
  one.push_back(f);
  void'(check_output(one, FRONT));
  if (f.expect_kind == EXPECT_NONE) tb_check(count == 0, $sformatf("%s: %0d beats sent by a dropped frame", f.name,
                                                                   count));
  mc_check_written(f);
  tnr_leave(f, bad, f.ref_frame != null && f.ref_frame.write_errors != 0);
  tnr_bad_frames += bad;
  tnr_frames_checked++;
  tnr_check_status(f);
  mc_check_buf(f.name);
  mc_check_dram(f.cfg);
endtask

// one frame on its own, configured in blanking
task automatic mc_run(msa_tnr_frame f);
  mc_prepare(f);
  mc_enter(f);
  write_cfg(f.pending);
  axi_forbidden = FRONT && !(f.cfg.enable && f.cfg.tnr_en);
  u_sensor.send_frame_then_blank(f);
  tnr_wait(f);
  mc_finish(f);
endtask

// Frames back to back, each pending set written in the frame before. Output and traffic are
// checked after the last, and both buffers against the images taken at the end of each frame.
task automatic mc_run_sequence(msa_tnr_frame frames[$]);
  msa_frame list[$];
  int starts[$];
  int counts[$];
  int next = 0;
  foreach (frames[i]) begin
    mc_prepare(frames[i]);
    list.push_back(frames[i]);
  end
  mc_ended_frames.delete();
  mc_ended_images.delete();
  mc_watching = 1;
  fork
    mc_watch_frame_ends();
  join_none
  send_frames(list);
  drain(tnr_good_beats(frames), 64);
  tnr_settle();
  mc_watching = 0;
  if (u_mem.frames.size() != 0) begin
    mc_ended_frames.push_back(u_mem.frames[u_mem.frames.size()-1]);
    mc_ended_images.push_back(mc_take_image());
  end
  tnr_output_frames(out_consumed, out_beats.size(), starts, counts);
  foreach (frames[i]) begin
    mc_enter(frames[i]);
    if (frames[i].expect_kind != EXPECT_NONE && FRONT) begin
      if (next < starts.size()) mc_expect(frames[i], starts[next], counts[next]);
      else tb_error($sformatf("%s: no output frame", frames[i].name));
      next++;
    end
    tnr_leave(frames[i], frames[i].expect_kind == EXPECT_BAD,
              frames[i].ref_frame != null && frames[i].ref_frame.write_errors != 0);
    mc_check_frame_end(frames[i]);
  end
  void'(check_output(list, FRONT));
  foreach (frames[i]) begin
    mc_check_written(frames[i]);
    tnr_frames_checked++;
  end
  tnr_check_status(frames[frames.size()-1]);
  mc_check_buf(frames[frames.size()-1].name);
  mc_check_dram(frames[frames.size()-1].cfg);
endtask

task automatic mc_end();
  comp_check_errors();
  tnr_end();
endtask

// tests

// The same frames with MC clear and with MC set and a zero vector give the same output and
// traffic, frame by frame. The two runs use different buffers, so the first frame of each does
// not filter.
task automatic test_mc_equal();
  int width;
  bit comp = $test$plusargs("comp");
  bit tnr_on[6] = '{1, 1, 1, 0, 1, 1};
  msa_filter_e filter[6] = '{FILTER_NONE, FILTER_ALL, FILTER_ALL, FILTER_NONE, FILTER_NONE, FILTER_ALL};
  msa_tnr_frame plain[$];
  msa_tnr_frame moved[$];
  int differ_frames = 0;
  if (!$value$plusargs("width=%d", width)) width = 384;
  mc_begin();
  $display("MC equality: %0d x 16, %s, six frames with MC clear, then the same six with MC set and a zero vector",
           width, comp ? "compressed" : "uncompressed");
  for (int i = 0; i < 6; i++) begin
    msa_cfg_t cfg = mc_cfg(width, 16, 0, 0, comp);
    msa_cfg_t zero;
    msa_tnr_frame f;
    cfg.tnr_en = tnr_on[i];
    cfg.mc = 0;
    f = mc_frame($sformatf("plain%0d", i), cfg, 0, 0, filter[i], tnr_on[i]);
    plain.push_back(f);
    zero = cfg;
    zero.mc = 1;
    zero.ref_base = cfg.ref_base + 32'h0040_0000;
    zero.ref_base_b = cfg.ref_base_b + 32'h0040_0000;
    moved.push_back(mc_copy(f, $sformatf("zero%0d", i), zero));
  end
  foreach (plain[i]) mc_run(plain[i]);
  foreach (moved[i]) mc_run(moved[i]);

  foreach (plain[i]) begin
    int differ = 0;
    msa_ref_frame a = plain[i].ref_frame;
    msa_ref_frame b = moved[i].ref_frame;
    tb_check(plain[i].out_count == width * 16 && moved[i].out_count == width * 16,
             $sformatf("%s and %s: %0d and %0d output beats", plain[i].name, moved[i].name, plain[i].out_count,
                       moved[i].out_count));
    for (int k = 0; k < plain[i].out_count && k < moved[i].out_count; k++) begin
      logic [31:0] x = out_beats[plain[i].out_start+k].data;
      logic [31:0] y = out_beats[moved[i].out_start+k].data;
      if (x !== y) begin
        differ++;
        if (differ <= 4) tb_error($sformatf("%s pixel %0d: %08h with MC clear, %08h with MC set", moved[i].name, k, x, y));
      end
    end
    if (a != null && b != null)
      tb_check(a.read_bytes == b.read_bytes && a.write_bytes == b.write_bytes && a.reads == b.reads &&
               a.writes == b.writes,
               $sformatf("%s: read %0d bytes in %0d bursts and wrote %0d in %0d, %s read %0d in %0d and wrote %0d in %0d",
                         plain[i].name, a.read_bytes, a.reads, a.write_bytes, a.writes, moved[i].name, b.read_bytes,
                         b.reads, b.write_bytes, b.writes));
    differ_frames += (differ != 0);
    $display("%s against %s: %0d pixels differ", moved[i].name, plain[i].name, differ);
  end
  tb_check(differ_frames == 0, $sformatf("%0d frames differ between MC clear and a zero vector", differ_frames));
  mc_end();
endtask

// MC switched on and off from frame to frame costs no frame; the vector of a frame with MC clear
// is ignored
task automatic test_mc_alternate();
  int width;
  bit comp = $test$plusargs("comp");
  bit mc_on[8] = '{1, 0, 1, 1, 0, 0, 1, 0};
  int dx[8] = '{2, 5, -3, 4, -7, 1, -1, 6};
  int dy[8] = '{1, -2, -1, 2, 3, -1, 1, 2};
  int shift_x = 0;
  int shift_y = 0;
  if (!$value$plusargs("width=%d", width)) width = 384;
  mc_begin();
  $display("MC alternating: %0d x 16, %s", width, comp ? "compressed" : "uncompressed");
  for (int i = 0; i < 8; i++) begin
    msa_cfg_t cfg = mc_cfg(width, 16, dx[i], dy[i], comp);
    cfg.mc = mc_on[i];
    if (mc_on[i]) begin
      shift_x += 2 * dx[i];
      shift_y += 2 * dy[i];
    end
    mc_run(mc_frame($sformatf("alt%0d_mc%0d", i, mc_on[i]), cfg, shift_x, shift_y, i == 0 ? FILTER_NONE : FILTER_ALL,
                    1));
  end
  mc_end();
endtask

// Each sign of DX and DY, zero, the limits, and a vector that leaves no overlap where the frame
// size allows one, a new vector in every frame. +sequence sends the frames back to back, so each
// vector travels with its frame through the configuration sets.
task automatic test_mc_vectors();
  int width;
  int height;
  bit comp = $test$plusargs("comp");
  bit back_to_back = $test$plusargs("sequence");
  int dx[$] = '{0, 1, -1, 3, -3, 0, 128, -128, 128, -128, 0, 2};
  int dy[$] = '{0, 1, -1, -2, 2, 0, 32, -32, -32, 32, 1, 0};
  int shift_x = 0;
  int shift_y = 0;
  msa_tnr_frame frames[$];
  if (!$value$plusargs("width=%d", width)) width = 384;
  if (!$value$plusargs("height=%d", height)) height = 72;
  // no overlap: a vector of half the width or half the height, where the range reaches it
  if (width / 2 <= MSA_MC_DX_MAX) begin
    dx.insert(10, width / 2);
    dy.insert(10, 0);
  end else if ((height + 1) / 2 <= MSA_MC_DY_MAX) begin
    dx.insert(10, 0);
    dy.insert(10, -((height + 1) / 2));
  end else begin
    $display("no vector in range leaves a %0dx%0d frame without overlap", width, height);
  end
  mc_begin();
  $display("MC vectors: %0d x %0d, %s, %0d frames%s", width, height, comp ? "compressed" : "uncompressed", dx.size(),
           back_to_back ? " back to back" : "");
  foreach (dx[i]) begin
    msa_cfg_t cfg = mc_cfg(width, height, dx[i], dy[i], comp);
    shift_x += 2 * dx[i];
    shift_y += 2 * dy[i];
    frames.push_back(mc_frame($sformatf("v%0d_%0d_%0d", i, dx[i], dy[i]), cfg, shift_x, shift_y,
                              i == 0 ? FILTER_NONE : FILTER_ALL, 1));
  end
  if (back_to_back) mc_run_sequence(frames);
  else foreach (frames[i]) mc_run(frames[i]);
  mc_end();
endtask

// Windows empty in columns and in rows, at each sign: no read, every pixel its own value with
// BYPASS, the reference written all the same, and the next frame filtering against it
task automatic test_mc_no_overlap();
  bit comp = $test$plusargs("comp");
  int width = 256;
  int height = 16;
  int dx[7] = '{0, 128, 1, 0, 0, -128, -1};
  int dy[7] = '{0, 0, 1, 8, -8, 0, -1};
  int shift_x = 0;
  int shift_y = 0;
  mc_begin();
  $display("MC without overlap: %0d x %0d, %s", width, height, comp ? "compressed" : "uncompressed");
  for (int i = 0; i < 7; i++) begin
    msa_cfg_t cfg = mc_cfg(width, height, dx[i], dy[i], comp);
    shift_x += 2 * dx[i];
    shift_y += 2 * dy[i];
    mc_run(mc_frame($sformatf("n%0d_%0d_%0d", i, dx[i], dy[i]), cfg, shift_x, shift_y,
                    i == 0 ? FILTER_NONE : FILTER_ALL, 1));
  end
  mc_end();
endtask

// REF_BASE_B in the reference key, with BUF 0 and 1, and frames with MC clear in place on buffer 1
task automatic test_mc_base_b();
  int width;
  bit comp = $test$plusargs("comp");
  string names[9] = '{"first", "filters", "base_b", "base_b_same", "in_place0", "to_buffer1", "in_place1",
                      "base_b_in_place", "base_b_in_place_same"};
  bit mc_on[9] = '{1, 1, 1, 1, 0, 1, 0, 0, 0};
  int moves = 0;
  msa_filter_e filter[9] = '{FILTER_NONE, FILTER_ALL, FILTER_NONE, FILTER_ALL, FILTER_ALL, FILTER_ALL, FILTER_ALL,
                             FILTER_NONE, FILTER_ALL};
  logic [31:0] base_b = 32'h0280_0000;
  if (!$value$plusargs("width=%d", width)) width = 384;
  mc_begin();
  $display("REF_BASE_B changes: %0d x 16, %s", width, comp ? "compressed" : "uncompressed");
  for (int i = 0; i < 9; i++) begin
    msa_cfg_t cfg = mc_cfg(width, 16, 1, -1, comp);
    if (names[i] == "base_b" || names[i] == "base_b_in_place") base_b += 32'h0010_0000;
    cfg.ref_base_b = base_b;
    cfg.mc = mc_on[i];
    moves += mc_on[i];
    mc_run(mc_frame(names[i], cfg, 2 * moves, -2 * moves, filter[i], 1));
  end
  mc_end();
endtask

// The first frame after a core reset does not filter, writes buffer 1 with MC set, and sets BUF. A
// frame with TNR_EN clear leaves BUF.
task automatic test_mc_first();
  int width;
  bit comp = $test$plusargs("comp");
  msa_cfg_t cfg;
  msa_cfg_t off;
  msa_cfg_t plain;
  logic [31:0] status;
  if (!$value$plusargs("width=%d", width)) width = 384;
  cfg = mc_cfg(width, 16, -2, 1, comp);
  plain = cfg;
  plain.mc = 0;
  off = cfg;
  off.tnr_en = 0;
  mc_begin();
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[8] == 1'b0, $sformatf("STATUS %08h before the first frame, BUF expected 0", status));
  mc_run(mc_frame("first", cfg, -4, 2, FILTER_NONE, 1));
  mc_run(mc_frame("second", cfg, -8, 4, FILTER_ALL, 1));
  mc_run(mc_frame("third", cfg, -12, 6, FILTER_ALL, 1));

  // core reset in blanking
  aresetn <= 1'b0;
  repeat (5) @(posedge aclk);
  aresetn <= 1'b1;
  repeat (4) @(posedge aclk);
  mc_core_reset();
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[8] == 1'b0 && status[4] == 1'b0,
           $sformatf("STATUS %08h after a core reset with BUF 1, BUF and REF_VALID expected 0", status));

  mc_run(mc_frame("after_reset", cfg, -16, 8, FILTER_NONE, 1));
  mc_run(mc_frame("in_place1", plain, -16, 8, FILTER_ALL, 1));
  mc_run(mc_frame("tnr_off", off, -20, 10, FILTER_NONE, 0));
  mc_run(mc_frame("after_off", cfg, -24, 12, FILTER_NONE, 1));
  mc_run(mc_frame("filters_again", cfg, -28, 14, FILTER_ALL, 1));
  mc_end();
endtask

// MC_VEC beyond its range: each field clamped on its own with CFG_ERR, counted in counter 14, and
// only in frames with MC and TNR_EN
task automatic test_mc_clamp();
  int width = 384;
  int height = 72;
  int pending_dx[5] = '{200, -129, 5, 255, -200};
  int pending_dy[5] = '{-40, 33, 3, 63, 50};
  bit mc_on[5] = '{1, 1, 1, 1, 0};
  bit tnr_on[5] = '{1, 1, 1, 0, 1};
  msa_filter_e filter[5] = '{FILTER_NONE, FILTER_ALL, FILTER_ALL, FILTER_NONE, FILTER_NONE};
  int clamped_total = 0;
  int shift_x = 0;
  int shift_y = 0;
  mc_begin();
  for (int i = 0; i < 5; i++) begin
    msa_cfg_t pending = mc_cfg(width, height, 0, 0, 0);
    msa_tnr_frame f;
    int clamps;
    msa_cfg_t committed;
    pending.mc = mc_on[i];
    pending.tnr_en = tnr_on[i];
    pending.mc_dx = MSA_MC_DX_W'(pending_dx[i]);
    pending.mc_dy = MSA_MC_DY_W'(pending_dy[i]);
    committed = msa_model_commit_count(pending, clamps, FRONT);
    if (!pending.enable) clamps = 0;
    if (committed.mc) begin
      shift_x += msa_model_mc_dx(committed);
      shift_y += msa_model_mc_dy(committed);
    end
    f = mc_frame($sformatf("clamp%0d", i), pending, shift_x, shift_y, filter[i], tnr_on[i]);
    tb_check(f.cfg == committed, $sformatf("%s: the frame's committed set differs from the model's commit", f.name));
    clamped_total += clamps;
    $display("%s: MC_VEC DX %0d DY %0d written, committed %s, %0d clamps", f.name, pending_dx[i], pending_dy[i],
             mc_vector_text(f.cfg), clamps);
    clear_events();
    mc_run(f);
    u_apb.read_expect(MSA_REG_MC_VEC, {9'd0, pending.mc_dy, 7'd0, pending.mc_dx});
    if (clamps != 0) expect_events(event_bit(MSA_EV_CFG_ERR), 0);
    else expect_events(0, event_bit(MSA_EV_CFG_ERR));
    expect_counter(MSA_CNT_CFG, clamped_total, clamped_total);
  end
  tb_check(clamped_total == 4, $sformatf("%0d values clamped in all, expected 4", clamped_total));
  mc_end();
endtask

// A demand read of a frame with MC in the reserved tracker entry: write responses after 60,000
// clocks let WR_MAX = 15 writes hold every other entry, and LA_MAX = 1 leaves the reads to the
// demand read, which must then take the last free entry.
task automatic test_mc_demand_reserved();
  bit comp = $test$plusargs("comp");
  int width = 128;
  msa_tnr_frame frames[$];
  mc_begin();
  u_mem.set_latency(1000, 1000, 60000, 60000);
  $display("MC demand read in the reserved entry: %0dx24, DX 2, DY 1, %s, LA_MAX 1, WR_MAX 15, reads after 1,000 clocks, write responses after 60,000",
           width, comp ? "compressed" : "uncompressed");
  for (int i = 0; i < 2; i++) begin
    msa_cfg_t cfg = mc_cfg(width, 24, 2, 1, comp);
    msa_tnr_frame f;
    cfg.la_max = 4'd1;
    cfg.wr_max = 4'd15;
    f = new($sformatf("reserved%0d", i), cfg);
    mc_fill(f, 4 * i, 2 * i);
    build_lines(f, 2000, 4, 0);
    f.vblank = 2000;
    f.filter = (i == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    mc_run(f);
    frames.push_back(f);
  end
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    if (r == null) begin
      tb_error($sformatf("%s: no reference traffic recorded", frames[i].name));
      continue;
    end
    $display("%s: at most %0d reads, %0d writes and %0d bursts outstanding, %0d reads took the last entry",
             frames[i].name, r.max_reads_outstanding, r.max_writes_outstanding, r.max_outstanding,
             r.full_tracker_reads);
    if (i != 0)
      tb_check(r.max_outstanding == 16 && r.full_tracker_reads != 0,
               $sformatf("%s: no read took the last tracker entry, so the case was not exercised", frames[i].name));
  end
  mc_end();
endtask

task automatic run_mc_test(string name);
  tnr_expect_change = 1;
  case (name)
    "mc_equal": test_mc_equal();
    "mc_alternate": test_mc_alternate();
    "mc_vectors": test_mc_vectors();
    "mc_no_overlap": test_mc_no_overlap();
    "mc_base_b": test_mc_base_b();
    "mc_first": test_mc_first();
    "mc_clamp": test_mc_clamp();
    "mc_demand_reserved": test_mc_demand_reserved();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask

// a whole frame's codes into the model's write buffer, for benches that check frames themselves
function automatic void mc_store_frame(bit buffer, msa_cfg_t cfg, logic [15:0] codes[]);
  msa_model_dram_store(mc_dram, buffer, cfg, codes, codes.size());
endfunction
