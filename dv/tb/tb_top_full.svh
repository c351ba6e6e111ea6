// whole frames at 3840 wide, checked row by row as they leave the pipeline

localparam int FULL_WIDTH = 3840;
localparam int FULL_STAGGER = 32;
localparam int FULL_STAGGER_TRIPLE = 24;
localparam int FULL_STAGGER_VS = 8;
// line time of a 2250-row frame at 60 frames per second and 575 MHz
localparam int FULL_SLOT = 4259;
localparam int FULL_ROW_KEYS = 8192;
// low-gain full well in low-gain LSB, above CLIP2_HI
localparam real FULL_SPLIT_WELL = 30000.0;
// buffer 1 above buffer 0, which spans 2160 rows of REF_STRIDE
localparam logic [31:0] FULL_BUFFER_B_OFFSET = 32'h0200_0000;

class msa_full_row;
  msa_code_t code[];
  msa_lin_t lin[];
endclass

class msa_full_frame;
  string name;
  int index;
  msa_cfg_t pending;
  msa_cfg_t cfg;
  int width;
  int height;
  bit triple;
  bit split;
  bit tnr;
  bit filter;
  msa_ref_frame ref_frame;

  // motion compensation: the scene point at column 0 and row 0 of the frame, and the traffic that
  // the specification gives for the frame
  bit mc;
  bit moving;
  int scene_col;
  int scene_row;
  longint expected_read_bytes = -1;
  longint expected_write_bytes = -1;
  longint unsigned history;
  longint unsigned smoothed;

  // expected beats of the current output row, and reference codes not yet compared with the writes
  int expect_row = -1;
  logic [31:0] expected[];
  logic [15:0] ref_rows[int][];

  longint unsigned beats;
  longint unsigned mismatches;
  longint unsigned ref_checked;
  longint unsigned ref_mismatches;
  longint unsigned filter_changed;
  longint unsigned stage2_changed;
  longint unsigned flicker_pixels;
  longint unsigned short_floors;
  longint unsigned vshort_floors;
  longint unsigned motion_if_running;
  longint unsigned flicker_if_running;

  // compressed reference: every code of the frame, the model's length and raw start of each row, and
  // the stored bytes compared
  bit comp;
  bit random;
  logic [15:0] ref_codes[];
  int lengths[];
  int raw_starts[];
  longint unsigned dram_checked;
  longint unsigned dram_mismatches;
  longint unsigned row_traffic_errors;

  function new(string name, int index, msa_cfg_t pending);
    bit err;
    this.name = name;
    this.index = index;
    this.pending = pending;
    cfg = msa_model_commit(pending, err);
    if (err) tb_error($sformatf("%s: configuration refused by the model", name));
    width = int'(cfg.width);
    height = int'(cfg.height);
    triple = cfg.triple && !cfg.linear_force;
    split = msa_model_is_split(cfg);
    expected = new[width];
  endfunction
endclass

// code rows sent and not yet used by the checker, by frame, exposure and row
msa_full_row full_code_rows[longint];
msa_full_frame full_frames[$];
int full_out_frame = -1;
longint unsigned full_out_pixel;
bit full_checking;
longint unsigned full_extra_beats;
longint unsigned full_peak_rows;

// output rows, pixels per ready clock of each
bit full_row_open;
longint unsigned full_row_ready;
longint unsigned full_row_beats;
longint unsigned full_rows;
longint unsigned full_rows_short;
real full_row_rate_min = 1.0e9;
longint unsigned full_ready_total;
longint unsigned full_beats_total;

function automatic longint full_key(int frame, int exposure, int row);
  return (longint'(frame) * 3 + exposure) * FULL_ROW_KEYS + row;
endfunction

function automatic bit is_full_test(string name);
  return name.len() > 5 && name.substr(0, 4) == "full_";
endfunction

// scene

// disc at (x, y) of every 960 x 270 tile
function automatic bit full_in_disc(int row, int col, int x, int y, int radius);
  int dx = col % 960 - x;
  int dy = row % 270 - y;
  return dx * dx + dy * dy <= radius * radius;
endfunction

// random codes as fill_random draws them, one long code in ten near the top of the range
function automatic msa_full_row full_random_row(msa_full_frame f, int exposure);
  msa_full_row line = new;
  line.code = new[f.width];
  foreach (line.code[col]) begin
    if (exposure == 0 && stim_range(0, 999) < 100) line.code[col] = msa_code_t'(stim_range(3900, 4095));
    else line.code[col] = msa_code_t'(stim_range(0, 4095));
  end
  return line;
endfunction

// Gradient, texture, a saturated disc and a bar that moves between the exposures, with fresh
// noise in every frame; the noise is uniform with the variance of the sensor model. The scene is
// drawn at point (col + scene_col, row + scene_row), and in a moving scene the bar stays at its
// scene point, so that the whole picture moves with the frame's vector.
function automatic msa_full_row full_scene_row(msa_scene scene, msa_full_frame f, int exposure, int row);
  msa_full_row line = new;
  real ratio = ratio_real(f.cfg);
  real ratio_vs = ratio_vs_real(f.cfg);
  int bar = f.moving ? 700 : 700 + 37 * f.index;
  int shift = 5 * exposure;
  int v = row + f.scene_row;
  if (f.random) return full_random_row(f, exposure);
  line.code = new[f.width];
  for (int col = 0; col < f.width; col++) begin
    int ch = int'(msa_model_channel(f.cfg, row, col));
    int u = col + f.scene_col;
    real rad = 4000.0 + 20000.0 * real'(u) / real'(f.width) + 3000.0 * $sin(0.7 * u + 0.3 * v) +
               1500.0 * $cos(0.011 * v);
    real dx = real'((u % 960 + 960) % 960) - 480.0;
    real dy = real'((v % 270 + 270) % 270) - 135.0;
    real noise = (real'(stim_range(0, 65535)) / 32768.0 - 1.0) * 1.7320508;
    if (dx * dx + dy * dy <= 400.0) rad = 150000.0;
    if (u >= bar + shift && u < bar + shift + 6) rad += 30000.0;

    // Triple frames add a lamp that clips the short exposure and two LEDs, one dark in the short
    // and one dark in the very short, so that stage 2 and both flicker floors take part.
    if (f.triple) begin
      if (full_in_disc(row, col, 200, 20, 12)) rad = 2.0e6;
      if (full_in_disc(row, col, 600, 20, 8) && exposure != 1) rad = 1.5e6;
      if (full_in_disc(row, col, 860, 20, 8) && exposure != 2) rad = 1.5e6;
    end
    if (exposure == 1) rad = rad / ratio;
    if (exposure == 2) rad = rad / ratio_vs;
    rad += noise * $sqrt(4.0 + rad / 16.0);
    if (rad < 0.0) rad = 0.0;
    line.code[col] = scene.code_for(ch, rad);
  end
  return line;
endfunction

// Split captures of one radiance: the rows of full_scene_row with the bar still, the high gain
// clipping at its largest code and the low gain at its full well. The lamp clips both captures of
// the large photodiode, and a disc lies in the CLIP2 ramp. The two LEDs stay, dark in the low gain
// and in the small photodiode, so that a detector left running would see motion and flicker.
function automatic msa_full_row full_split_row(msa_scene scenes[3], msa_full_frame f, int exposure, int row);
  msa_full_row line = new;
  real ratio = ratio_real(f.cfg);
  real ratio_vs = ratio_vs_real(f.cfg);
  int bar = 700 + 37 * f.index;
  line.code = new[f.width];
  for (int col = 0; col < f.width; col++) begin
    int ch = int'(msa_model_channel(f.cfg, row, col));
    real rad = 4000.0 + 20000.0 * real'(col) / real'(f.width) + 3000.0 * $sin(0.7 * col + 0.3 * row) +
               1500.0 * $cos(0.011 * row);
    real dx = real'(col % 960) - 480.0;
    real dy = real'(row % 270) - 135.0;
    real noise = (real'(stim_range(0, 65535)) / 32768.0 - 1.0) * 1.7320508;
    if (dx * dx + dy * dy <= 400.0) rad = 150000.0;
    if (col >= bar && col < bar + 6) rad += 30000.0;
    if (full_in_disc(row, col, 200, 20, 12)) rad = 2.0e6;
    if (full_in_disc(row, col, 400, 20, 10)) rad = 420000.0;
    if (full_in_disc(row, col, 600, 20, 8) && exposure != 1) rad = 1.5e6;
    if (full_in_disc(row, col, 860, 20, 8) && exposure != 2) rad = 1.5e6;
    if (exposure == 1) rad = rad / ratio;
    if (exposure == 2) rad = rad / ratio_vs;
    rad += noise * $sqrt(4.0 + rad / 16.0);
    if (rad < 0.0) rad = 0.0;
    if (exposure == 1 && rad > FULL_SPLIT_WELL) rad = FULL_SPLIT_WELL;
    line.code[col] = scenes[exposure].code_for(ch, rad);
  end
  return line;
endfunction

// sensor

task automatic full_beat(logic [47:0] data, int exposure, bit sof, bit last);
  @(posedge aclk);
  u_sensor.tvalid <= 1'b1;
  u_sensor.tdata <= data;
  u_sensor.tuser <= {2'(exposure), sof};
  u_sensor.tlast <= last;
endtask

// The line order of build_lines, with the lines of a slot spread evenly over it. A staggered slot
// sends very short, short and long, a split slot the captures of one row in exposure order.
task automatic full_send(msa_full_frame f, int vblank);
  msa_scene scene = new(f.cfg);
  msa_scene captures[3];
  int stagger = int'(f.cfg.stagger);
  int delay = f.split ? 0 : stagger + (f.triple ? int'(f.cfg.stagger_vs) : 0);
  longint unsigned start = cycle;
  bit first = 1;
  if (f.split) for (int exposure = 0; exposure < 3; exposure++) captures[exposure] = new(f.cfg, exposure);
  for (int slot = 0; slot < f.height + delay; slot++) begin
    int exposures[$];
    int rows[$];
    if (f.split) begin
      for (int exposure = 0; exposure < (f.triple ? 3 : 2); exposure++) begin
        exposures.push_back(exposure);
        rows.push_back(slot);
      end
    end else begin
      for (int exposure = 2; exposure >= 0; exposure--) begin
        int row = slot - (exposure == 2 ? delay : exposure == 1 ? stagger : 0);
        if (exposure == 2 && !f.triple) continue;
        if (row < 0 || row >= f.height) continue;
        exposures.push_back(exposure);
        rows.push_back(row);
      end
    end
    foreach (exposures[k]) begin
      longint offset = longint'(slot) * FULL_SLOT + (longint'(k) * FULL_SLOT) / exposures.size();
      msa_full_row line = f.split ? full_split_row(captures, f, exposures[k], rows[k]) :
                                    full_scene_row(scene, f, exposures[k], rows[k]);
      full_code_rows[full_key(f.index, exposures[k], rows[k])] = line;
      if (full_code_rows.num() > full_peak_rows) full_peak_rows = full_code_rows.num();
      while (longint'(cycle - start) < offset) u_sensor.idle(1);
      for (int beat = 0; beat < f.width / 4; beat++) begin
        logic [47:0] data;
        for (int i = 0; i < 4; i++) data[12*i+:12] = line.code[4*beat+i];
        if (first) begin
          in_sof_count++;
          in_sof_cycles.push_back(cycle + 1);
        end
        full_beat(data, exposures[k], first, beat == f.width / 4 - 1);
        first = 0;
      end
      u_sensor.idle(4);
    end
  end
  u_sensor.idle(vblank);
endtask

// model

function automatic msa_full_row full_decoded(msa_full_frame f, int exposure, int row);
  msa_full_row line;
  longint key = full_key(f.index, exposure, row);
  if (!full_code_rows.exists(key)) return null;
  line = full_code_rows[key];
  if (line.lin.size() == 0) begin
    line.lin = new[f.width];
    for (int col = 0; col < f.width; col++)
      line.lin[col] = msa_model_decode(f.cfg, line.code[col], msa_model_channel(f.cfg, row, col), exposure);
  end
  return line;
endfunction

// A split frame forces m, m2, f1 and f2 to 0. Count the pixels where either detector, left running
// with the frame's registers, would have given motion or flicker.
function automatic void full_count_forced(msa_full_frame f, msa_model_pixel_t pixel);
  logic signed [15:0] log_ratio;
  msa_conf_t confidence;
  msa_conf_t confidence2 = '0;
  bit flicker;
  bit flicker2 = 0;
  confidence = msa_model_confidence(f.cfg, longint'(pixel.motion_diff), longint'(pixel.noise_var), log_ratio);
  flicker = msa_model_flicker(f.cfg, longint'(pixel.mean_short_norm), longint'(pixel.mean_long), confidence);
  if (f.triple) begin
    confidence2 = msa_model_confidence(f.cfg, longint'(pixel.motion_diff2), longint'(pixel.noise_var2), log_ratio);
    flicker2 = msa_model_flicker(f.cfg, longint'(pixel.mean_vshort_norm), longint'(pixel.mean_short_norm),
                                 confidence2);
  end
  f.motion_if_running += (confidence != 0 || confidence2 != 0);
  f.flicker_if_running += (flicker || flicker2);
endfunction

// expected beats and reference codes of one output row, from rows row - 2 to row + 2
function automatic void full_expect(msa_full_frame f, int row);
  msa_full_row long_rows[3];
  msa_full_row short_rows[3];
  msa_full_row vshort_rows[3];
  logic [15:0] codes[];
  int ref_dx = msa_model_mc_dx(f.cfg);
  int ref_dy = msa_model_mc_dy(f.cfg);
  for (int i = 0; i < 3; i++) begin
    int tap_row = msa_model_mirror(row + 2 * i - 2, f.height);
    long_rows[i] = full_decoded(f, 0, tap_row);
    short_rows[i] = full_decoded(f, 1, tap_row);
    if (f.triple) vshort_rows[i] = full_decoded(f, 2, tap_row);
    if (long_rows[i] == null || short_rows[i] == null || (f.triple && vshort_rows[i] == null)) begin
      tb_error($sformatf("%s: output row %0d left before input row %0d arrived", f.name, row, tap_row));
      foreach (f.expected[col]) f.expected[col] = 'x;
      f.expect_row = row;
      return;
    end
  end
  if (f.tnr) codes = new[f.width];
  if (f.filter && !f.mc && (f.ref_frame == null || !f.ref_frame.started))
    tb_error($sformatf("%s: row %0d leaves a filtering frame before any reference access", f.name, row));
  for (int col = 0; col < f.width; col++) begin
    msa_tap3_t taps_long;
    msa_tap3_t taps_short;
    msa_tap3_t taps_vshort = '0;
    msa_model_pixel_t pixel;
    for (int j = 0; j < 3; j++) begin
      int tap_col = msa_model_mirror(col + 2 * j - 2, f.width);
      for (int i = 0; i < 3; i++) begin
        taps_long[i][j] = long_rows[i].lin[tap_col];
        taps_short[i][j] = short_rows[i].lin[tap_col];
        if (f.triple) taps_vshort[i][j] = vshort_rows[i].lin[tap_col];
      end
    end
    pixel = msa_model_pixel3(f.cfg, f.cfg.linear_force, f.triple, msa_model_channel(f.cfg, row, col), taps_long,
                             taps_short, taps_vshort);
    if (f.split) full_count_forced(f, pixel);
    if (f.triple) begin
      f.stage2_changed += (pixel.value != pixel.value1);
      f.flicker_pixels += (pixel.flicker || pixel.flicker2);
      f.short_floors += (pixel.short_floor != pixel.short_norm);
      f.vshort_floors += (pixel.vshort_floor != pixel.vshort_norm);
    end
    if (!FRONT) begin
      f.expected[col] = {16'h0000, pixel.side[7:4], msa_model_encode12(f.cfg, pixel.value)};
    end else if (!f.tnr) begin
      f.expected[col] = {pixel.side | 8'(1 << MSA_SIDE_BYPASS), pixel.value};
    end else begin
      msa_model_tnr_t result;
      logic [7:0] side = pixel.side;
      logic [15:0] prev = 16'h0000;
      bit filter = f.filter && (!f.mc || msa_model_mc_has_ref(f.cfg, col, row));
      // Compressed frames and frames with MC filter against the model's codes of the frame before,
      // never against what the design wrote, so a stored row that decodes wrongly or a read from
      // the wrong buffer shows in the output too.
      if (filter && (f.comp || f.mc))
        prev = full_frames[f.index-1].ref_codes[(row+ref_dy)*f.width+col+ref_dx];
      else if (filter && f.ref_frame != null && f.ref_frame.started) prev = f.ref_frame.prev_ref[row*f.width+col];
      result = msa_model_tnr_pixel(f.cfg, pixel.value, prev, filter);
      if (filter) begin
        f.history++;
        f.smoothed += (result.gain < 9'd256);
      end
      side[MSA_SIDE_BYPASS] = result.bypass;
      f.expected[col] = {side, result.value};
      codes[col] = result.ref_code;
      f.filter_changed += (result.value != pixel.value);
    end
  end
  if (f.tnr && (f.comp || f.mc)) foreach (codes[col]) f.ref_codes[row*f.width+col] = codes[col];
  if (f.tnr && !f.comp) f.ref_rows[row] = codes;
  f.expect_row = row;
endfunction

// the reference codes the frame wrote for one row
function automatic void full_check_ref_row(msa_full_frame f, int row);
  msa_ref_frame r = f.ref_frame;
  int wrong = 0;
  if (!f.ref_rows.exists(row)) return;
  if (r == null || !r.started) begin
    tb_error($sformatf("%s: row %0d sent but the frame never wrote its reference", f.name, row));
    f.ref_rows.delete(row);
    return;
  end
  for (int col = 0; col < f.width; col++) begin
    int i = row * f.width + col;
    f.ref_checked++;
    checks++;
    if (!r.written_mask[i] || r.written[i] !== f.ref_rows[row][col]) begin
      wrong++;
      f.ref_mismatches++;
      if (f.ref_mismatches <= 8)
        tb_error($sformatf("%s: reference pixel (%0d, %0d) %s, expected %04h", f.name, row, col,
                           r.written_mask[i] ? $sformatf("written %04h", r.written[i]) : "not written",
                           f.ref_rows[row][col]));
    end
  end
  f.ref_rows.delete(row);
endfunction

// The stored rows of a compressed frame against the model's encoding of the codes it wrote: every
// byte of each row's L beats at the row's own address, padding included, and the codes that those
// beats decode to. Then the beats and bursts of every row written, and read from the frame before.
function automatic void full_check_comp_frame(msa_full_frame f);
  msa_ref_frame r = f.ref_frame;
  msa_full_frame stored = null;
  int blocks = f.width / MSA_MODEL_BLOCK;
  longint written_expected = 0;
  longint read_expected = 0;
  int raw_rows = 0;
  int raw_from_start = 0;
  int coded_rows = 0;
  logic [15:0] row_codes[];
  logic [15:0] decoded[];
  logic [127:0] beats[];
  logic [127:0] found[];
  if (r == null || !r.started || !r.comp || !r.image_taken) begin
    tb_error($sformatf("%s: no stored compressed rows to check", f.name));
    return;
  end
  if (f.filter) begin
    stored = full_frames[f.index-1];
    if (stored.lengths.size() != f.height) begin
      tb_error($sformatf("%s: the rows of %s that it reads are not known to the model", f.name, stored.name));
      return;
    end
  end
  f.lengths = new[f.height];
  f.raw_starts = new[f.height];
  row_codes = new[f.width];
  for (int row = 0; row < f.height; row++) begin
    msa_model_fmt_t result;
    int length;
    for (int col = 0; col < f.width; col++) row_codes[col] = f.ref_codes[row*f.width+col];
    msa_model_ref_encode_row(row_codes, beats, f.lengths[row], f.raw_starts[row]);
    length = f.lengths[row];
    written_expected += 16 * length;
    raw_rows += (length == blocks);
    raw_from_start += (f.raw_starts[row] == 0);
    coded_rows += (f.raw_starts[row] == blocks);

    // stored bytes
    found = new[length];
    for (int j = 0; j < length; j++) begin
      found[j] = r.image[row*blocks+j];
      for (int b = 0; b < 16; b++) begin
        f.dram_checked++;
        checks++;
        if (found[j][8*b+:8] !== beats[j][8*b+:8]) begin
          f.dram_mismatches++;
          if (f.dram_mismatches <= 8)
            tb_error($sformatf("%s: row %0d beat %0d of %0d byte %0d stored %02h, expected %02h", f.name, row, j,
                               length, b, found[j][8*b+:8], beats[j][8*b+:8]));
        end
      end
    end

    // decoded codes
    result = msa_model_ref_decode_row(found, f.width, length, f.raw_starts[row], decoded);
    for (int col = 0; col < f.width; col++) begin
      bit bad = (result.kind != MSA_MODEL_FMT_NONE && col >= result.pixel) || decoded[col] !== row_codes[col];
      f.ref_checked++;
      checks++;
      if (bad) begin
        f.ref_mismatches++;
        if (f.ref_mismatches <= 8)
          tb_error($sformatf("%s: reference pixel (%0d, %0d) decodes from the stored row to %04h, expected %04h",
                             f.name, row, col, decoded[col], row_codes[col]));
      end
    end

    // beats and bursts of the row
    if (r.row_write_beats[row] != length || r.row_writes[row] != msa_model_ref_bursts(length)) begin
      f.row_traffic_errors++;
      if (f.row_traffic_errors <= 8)
        tb_error($sformatf("%s: row %0d written in %0d bursts of %0d beats in all, expected %0d beats", f.name, row,
                           r.row_writes[row], r.row_write_beats[row], length));
    end
    // a frame with MC reads only its needed rows, and its writes go to the other buffer
    if (stored != null) begin
      int old_length = r.reads_burst(row, 0) ? stored.lengths[row] : 0;
      read_expected += 16 * old_length;
      if (r.row_read_beats[row] != old_length || r.row_reads[row] != msa_model_ref_bursts(old_length) ||
          (!r.mc && r.row_returned_at_write[row] != msa_model_ref_bursts(old_length))) begin
        f.row_traffic_errors++;
        if (f.row_traffic_errors <= 8)
          tb_error($sformatf("%s: row %0d read in %0d bursts of %0d beats, %0d back before its write, stored in %0d",
                             f.name, row, r.row_reads[row], r.row_read_beats[row], r.row_returned_at_write[row],
                             old_length));
      end
    end else if (r.row_reads[row] != 0) begin
      f.row_traffic_errors++;
      if (f.row_traffic_errors <= 8)
        tb_error($sformatf("%s: row %0d read by a frame that does not filter", f.name, row));
    end
  end

  $display("%s: %0d stored bytes checked, %0d differ, %0d rows written or read with the wrong beats", f.name,
           f.dram_checked, f.dram_mismatches, f.row_traffic_errors);
  $display("%s: %0d of %0d rows stored at W/8 beats, %0d with raw start 0, %0d coded to the end", f.name, raw_rows,
           f.height, raw_from_start, coded_rows);
  $display("FIGURE full_%s_stored_bytes_per_pixel %0.4f", f.name,
           real'(written_expected) / (real'(f.width) * real'(f.height)));
  f.expected_read_bytes = read_expected;
  f.expected_write_bytes = written_expected;
  tb_check(f.dram_mismatches == 0, $sformatf("%s: %0d stored bytes differ from the model", f.name,
                                             f.dram_mismatches));
  tb_check(f.row_traffic_errors == 0, $sformatf("%s: %0d rows moved with the wrong beats", f.name,
                                                f.row_traffic_errors));
  tb_check(r.write_bytes == written_expected, $sformatf("%s: %0d bytes written, 16 x sum of L is %0d", f.name,
                                                        r.write_bytes, written_expected));
  tb_check(r.read_bytes == read_expected, $sformatf("%s: %0d bytes read, 16 x sum of L of the stored rows is %0d",
                                                    f.name, r.read_bytes, read_expected));
  // every random row must be stored at W/8 beats, or the run does not load the memory at its worst
  if (f.random)
    tb_check(raw_rows == f.height, $sformatf("%s: %0d of the random rows are shorter than W/8 beats", f.name,
                                             f.height - raw_rows));
endfunction

// free the rows that no later output row of the frame reads
function automatic void full_release(msa_full_frame f, int below);
  for (int row = below - 1; row >= 0; row--) begin
    bit any = 0;
    for (int exposure = 0; exposure < 3; exposure++) begin
      longint key = full_key(f.index, exposure, row);
      if (full_code_rows.exists(key)) begin
        full_code_rows.delete(key);
        any = 1;
      end
    end
    if (!any) break;
  end
endfunction

// scoreboard

function automatic void full_take(msa_beat_t beat);
  msa_full_frame f;
  int row;
  int col;
  if (beat.sof) begin
    if (full_out_frame >= 0) begin
      f = full_frames[full_out_frame];
      tb_check(f.beats == longint'(f.width) * f.height,
               $sformatf("%s: %0d beats before the next start of frame", f.name, f.beats));
      full_release(f, f.height);
    end
    full_out_frame++;
    full_out_pixel = 0;
  end
  if (full_out_frame < 0 || full_out_frame >= full_frames.size()) begin
    full_extra_beats++;
    if (full_extra_beats == 1) tb_error("output beat outside the expected frames");
    return;
  end
  f = full_frames[full_out_frame];
  if (full_out_pixel >= longint'(f.width) * f.height) begin
    full_extra_beats++;
    if (full_extra_beats == 1) tb_error($sformatf("%s: more than %0dx%0d beats", f.name, f.width, f.height));
    return;
  end
  row = int'(full_out_pixel / f.width);
  col = int'(full_out_pixel % f.width);
  if (row != f.expect_row) begin
    full_expect(f, row);
    if (f.tnr) full_check_ref_row(f, row - 2);
    full_release(f, row - 2);
  end
  checks++;
  if (beat.sof != (full_out_pixel == 0) || beat.last != (col == f.width - 1) || beat.data !== f.expected[col]) begin
    f.mismatches++;
    if (f.mismatches <= 8)
      tb_error($sformatf("%s pixel (%0d, %0d): expected %s, seen %s, sof %0d last %0d", f.name, row, col,
                         beat_text(f.expected[col], FRONT), beat_text(beat.data, FRONT), beat.sof, beat.last));
  end
  f.beats++;
  full_out_pixel++;
endfunction

always @(posedge aclk) begin
  if (full_checking) while (out_beats.size() != 0) full_take(out_beats.pop_front());
end

// pixels per ready clock of every output row: a row runs from its first beat to its last
always @(posedge aclk) begin
  real rate;
  if (full_checking && aresetn) begin
    if ((full_row_open || m_tvalid) && m_tready) full_row_ready++;
    if (m_tvalid && m_tready) begin
      full_row_beats++;
      full_row_open = !m_tlast;
      if (m_tlast) begin
        rate = real'(full_row_beats) / real'(full_row_ready);
        full_rows++;
        full_ready_total += full_row_ready;
        full_beats_total += full_row_beats;
        if (full_row_beats != full_row_ready) full_rows_short++;
        if (rate < full_row_rate_min) full_row_rate_min = rate;
        full_row_beats = 0;
        full_row_ready = 0;
      end
    end
  end
end

// run

// a lost beat leaves the count short, so give up once the output has been idle for 16 line slots
task automatic full_wait_output(longint unsigned total);
  longint unsigned checked;
  int quiet = 0;
  do begin
    @(posedge aclk);
    checked = 0;
    foreach (full_frames[i]) checked += full_frames[i].beats;
    if (m_tvalid && m_tready) quiet = 0;
    else quiet++;
  end while (checked < total && quiet < 16 * FULL_SLOT);
  if (checked < total) tb_error($sformatf("output idle with %0d of %0d beats seen", checked, total));
  quiet = 0;
  while (quiet < 64) begin
    @(posedge aclk);
    if (m_tvalid && m_tready) quiet = 0;
    else quiet++;
  end
endtask

function automatic void full_power_figures();
  longint unsigned gates = 0;
  longint unsigned gates_exempt = 0;
  longint unsigned rams = 0;
  longint unsigned awake = 0;
  foreach (power_name[i]) begin
    if (power_kind[i] == POWER_CLK_GATE) begin
      if (contains(power_name[i], "rx") || contains(power_name[i], "ctrl")) gates_exempt += power_blank[i];
      else begin
        gates += power_blank[i];
        tb_check(power_blank[i] == 0, $sformatf("%s enabled for %0d clocks in blanking", power_name[i],
                                                power_blank[i]));
      end
    end else begin
      rams += power_blank[i];
      awake += power_blank_awake[i];
      tb_check(power_blank[i] == 0, $sformatf("%s accessed %0d times in blanking", power_name[i], power_blank[i]));
      tb_check(power_blank_awake[i] == 0, $sformatf("%s awake for %0d clocks in blanking", power_name[i],
                                                    power_blank_awake[i]));
    end
  end
  tb_check(power_name.size() != 0, "no power monitor is bound");
  $display("FIGURE full_blank_gate_enables %0d", gates);
  $display("FIGURE full_blank_sram_accesses %0d", rams);
  $display("FIGURE full_blank_sram_awake_clocks %0d", awake);
  $display("clock gates of the receiver and the registers, which stay on in blanking: %0d enabled clocks",
           gates_exempt);
endfunction

// triple registers of triple_base_cfg, with LFM on
function automatic msa_cfg_t full_triple_cfg(msa_cfg_t cfg);
  msa_cfg_t triple = triple_base_cfg(int'(cfg.width), int'(cfg.height), int'(cfg.stagger), FULL_STAGGER_VS);
  cfg.triple = 1;
  cfg.lfm = 1;
  cfg.stagger_vs = triple.stagger_vs;
  cfg.ratio_vs = triple.ratio_vs;
  cfg.mot2_a = triple.mot2_a;
  cfg.mot2_b = triple.mot2_b;
  return cfg;
endfunction

// Split over the triple registers, with CTRL.MOTION and CTRL.LFM still set and LFM_MIN at 1.
// STAGGER and STAGGER_VS keep their values, which a split frame ignores.
function automatic msa_cfg_t full_split_cfg(msa_cfg_t cfg);
  cfg.split = 1;
  cfg.lfm_min = 6'd1;
  cfg.clip2_lo = 16'd24000;
  cfg.clip2_hi = 16'd28096;
  cfg.clip2_gain = 16'd2;
  cfg.clip2_shift = 5'd5;
  for (int ch = 0; ch < 4; ch++) begin
    cfg.black_level[ch] = 16'(64 + 4 * ch);
    cfg.black_s[ch] = 16'(40 + 8 * ch);
    cfg.black_vs[ch] = 16'(90 - 6 * ch);
  end
  return cfg;
endfunction

// Both motion detectors stay stopped through a run of split frames. Either gate missing fails.
function automatic void full_motion_gates();
  int stage1 = 0;
  int stage2 = 0;
  int stage2_merge = 0;
  foreach (power_name[i]) begin
    if (stage1_motion_gate(i) || stage2_motion_gate(i)) begin
      if (stage1_motion_gate(i)) stage1++;
      else stage2++;
      $display("FIGURE full_motion_gate_enables %s %0d", power_name[i], power_window[i]);
      tb_check(power_window[i] == 0, $sformatf("%s enabled for %0d clocks in split frames", power_name[i],
                                               power_window[i]));
    end
    if (power_kind[i] == POWER_CLK_GATE && contains(power_name[i], "u_stage2_gate") && power_window[i] != 0)
      stage2_merge++;
  end
  tb_check(stage1 != 0, "no stage-1 motion detector gate (u_motion_gate) found");
  tb_check(stage2 != 0, "no stage-2 motion detector gate (u_stage2_motion_gate) found");
  tb_check(stage2_merge != 0, "the stage-2 merge never ran in the split triple frames");
endfunction

// The read window of a frame with MC from its vector, by the traffic table of the specification,
// and the bursts read of every reference row against it. A compressed frame reads whole needed
// rows, which full_check_comp_frame holds to the lengths of the stored frame.
function automatic void full_mc_reads(msa_full_frame f);
  msa_ref_frame r = f.ref_frame;
  int dx = 2 * int'($signed(f.cfg.mc_dx));
  int dy = 2 * int'($signed(f.cfg.mc_dy));
  int r0 = dy > 0 ? dy : 0;
  int r1 = dy < 0 ? f.height - 1 + dy : f.height - 1;
  int c0 = dx > 0 ? dx : 0;
  int c1 = dx < 0 ? f.width - 1 + dx : f.width - 1;
  bit empty = r1 < r0 || c1 < c0;
  int b0 = c0 / 128;
  int b1 = c1 / 128;
  int bursts = (f.width + 127) / 128;
  int end_col = (128 * (b1 + 1) > f.width) ? f.width : 128 * (b1 + 1);
  int needed = empty ? 0 : r1 - r0 + 1;
  int wrong_rows = 0;
  longint read_bursts = 0;
  if (r == null) return;
  $display("%s: %s, buffer %0d to %0d, needed rows %0d to %0d and columns %0d to %0d%s, %0d of %0d rows skipped",
           f.name, mc_vector_text(f.cfg), r.read_buffer, r.write_buffer, r0, r1, c0, c1,
           empty ? " (empty window)" : "", f.height - needed, f.height);
  if (f.comp) return;
  $display("%s: bursts %0d to %0d of every needed row, %0d of %0d skipped", f.name, b0, b1, bursts - (b1 - b0 + 1),
           bursts);
  f.expected_read_bytes = (f.filter && !empty) ? longint'(needed) * 2 * (end_col - 128 * b0) : 0;
  f.expected_write_bytes = 2 * longint'(f.width) * f.height;
  for (int row = 0; row < f.height; row++) begin
    int seen = 0;
    int due = (f.filter && !empty && row >= r0 && row <= r1) ? b1 - b0 + 1 : 0;
    for (int b = 0; b < bursts; b++) seen += r.read_issued[row*bursts+b];
    read_bursts += seen;
    if (seen != due) begin
      wrong_rows++;
      if (wrong_rows <= 4)
        tb_error($sformatf("%s: reference row %0d read in %0d bursts, the window gives %0d", f.name, row, seen, due));
    end
  end
  tb_check(wrong_rows == 0, $sformatf("%s: %0d reference rows read with the wrong bursts", f.name, wrong_rows));
  $display("%s: %0d bursts read in all", f.name, read_bursts);
endfunction

// Front: two frames with TNR_EN, the second filtering against the reference the first wrote.
// Companion: one frame. Read and write latency 50 to 1,000 clocks, sink ready 95%. Triple frames
// run at STAGGER 24 and STAGGER_VS 8, the largest delay, and split frames are split triple.
// Compressed frames take the registers of comp_cfg. With random codes k is held at 0, so the
// second frame keeps the first one's rows, and the reference curve is one linear segment with
// SHIFT 8 (code = value / 16), which spreads random 20-bit values over every code. Under the
// default curve their codes mostly differ by less than 2^14, so blocks code at 15 bits, and at
// 3840 x 40 one row in forty stayed coded to its end, a beat short of W/8.
// With MC, buffer 1 lies above buffer 0 and +frames= frames (three by default) run on a scene
// that moves by the vector from frame to frame, so that the third frame reads buffer 0 again.
task automatic test_full(bit triple, bit split, bit ref_comp = 0, bit random = 0, bit mc = 0, int dx = 0,
                         int dy = 0);
  int height;
  int frames = FRONT ? 2 : 1;
  int stagger = triple ? FULL_STAGGER_TRIPLE : FULL_STAGGER;
  int origin_col = 0;
  int origin_row = 0;
  msa_cfg_t cfg;
  longint unsigned total = 0;
  longint unsigned start_cycle;
  if (!$value$plusargs("height=%d", height)) height = 2160;
  if (mc) begin
    tb_check(FRONT, "motion compensation is a test of the front variant");
    if (!$value$plusargs("frames=%d", frames)) frames = 3;
    tb_check(frames >= 2, $sformatf("%0d frames give no frame that filters", frames));
    // the scene points of every frame lie at or right of column 0 and below row 0
    if (dx < 0) origin_col = -2 * dx * (frames - 1);
    if (dy < 0) origin_row = -2 * dy * (frames - 1);
  end
  cfg = FRONT ? tnr_cfg(FULL_WIDTH, height, stagger) : base_cfg(FULL_WIDTH, height, stagger);
  if (ref_comp) begin
    tb_check(FRONT, "reference compression is a test of the front variant");
    cfg = comp_cfg(FULL_WIDTH, height, stagger);
    if (random) begin
      comp_fixed_k(cfg, 0);
      cfg.ref_nseg = 5'd1;
      cfg.refc[0].start_code = 16'd0;
      cfg.refc[0].start_value = 28'd0;
      cfg.refc[0].shift = 5'd8;
    end
  end
  if (mc) begin
    cfg.mc = 1;
    cfg.mc_dx = MSA_MC_DX_W'(dx);
    cfg.mc_dy = MSA_MC_DY_W'(dy);
    cfg.ref_base_b = cfg.ref_base + FULL_BUFFER_B_OFFSET;
  end
  cfg.stats_en = 1;
  if (split) begin
    cfg = full_split_cfg(full_triple_cfg(cfg));
    $display("full frames: %0dx%0d, split triple, RATIO %04h, RATIO_VS %04h, MOTION and LFM on, LFM_MIN %0d, %0d frame(s)",
             FULL_WIDTH, height, cfg.ratio, cfg.ratio_vs, cfg.lfm_min, frames);
    $display("CLIP2_LO %0d, CLIP2_HI %0d, CLIP2_GAIN %0d, CLIP2 shift %0d, low-gain full well %0.0f", cfg.clip2_lo,
             cfg.clip2_hi, cfg.clip2_gain, cfg.clip2_shift, FULL_SPLIT_WELL);
    $display("read and write latency 50 to 1,000, sink ready 95%%");
  end else if (triple) begin
    cfg = full_triple_cfg(cfg);
    $display("full frames: %0dx%0d, triple, STAGGER %0d, STAGGER_VS %0d, RATIO_VS %04h, LFM on, %0d frame(s)",
             FULL_WIDTH, height, cfg.stagger, cfg.stagger_vs, cfg.ratio_vs, frames);
    $display("read and write latency 50 to 1,000, sink ready 95%%");
  end else
    $display("full frames: %0dx%0d, STAGGER %0d, %0d frame(s), read and write latency 50 to 1,000, sink ready 95%%",
             FULL_WIDTH, height, FULL_STAGGER, frames);
  if (ref_comp)
    $display("REF_COMP set, %s, K_MIN %0d, K_MAX %0d", random ? "random codes" : "scene of full_frames", cfg.k_min,
             cfg.k_max);
  if (mc)
    $display("%s, REF_BASE %08h, REF_BASE_B %08h, REF_STRIDE %0d, the scene moving by %0d columns and %0d rows a frame",
             mc_vector_text(cfg), cfg.ref_base, cfg.ref_base_b, cfg.ref_stride, -2 * dx, -2 * dy);
  if (mc) mc_begin(950);
  else tnr_begin(950);
  axi_traffic_expected = FRONT;
  u_mem.set_latency(50, 1000, 50, 1000);

  // reference validity of the sequence, assuming every frame ends good
  for (int n = 0; n < frames; n++) begin
    msa_full_frame f = new($sformatf("full%0d", n), n, cfg);
    f.tnr = FRONT && f.cfg.enable && f.cfg.tnr_en;
    f.comp = f.tnr && f.cfg.ref_comp;
    f.mc = f.tnr && f.cfg.mc;
    f.random = random;
    // output pixel (x, y) filters against the scene point of (x + 2 DX, y + 2 DY) in the frame before
    f.moving = mc;
    f.scene_col = origin_col + 2 * dx * n;
    f.scene_row = origin_row + 2 * dy * n;
    if (f.comp || f.mc) f.ref_codes = new[f.width * f.height];
    if (f.tnr) begin
      f.filter = msa_model_ref_start(tnr_state, f.cfg, 1'b0);
      f.ref_frame = new(f.name, f.cfg);
      if (f.mc) f.ref_frame.set_buffers(f.cfg, tnr_state.read_buffer, tnr_state.write_buffer);
      msa_model_ref_event(tnr_state, 1'b0, 1'b0, 1'b0);
      msa_model_ref_end(tnr_state, 1'b1);
      u_mem.expect_frame(f.ref_frame);
    end
    tb_check(f.filter == (FRONT && n >= 1),
             $sformatf("model: %s %s", f.name, f.filter ? "filters" : "does not filter"));
    tb_check(f.split == split, $sformatf("model: %s %s", f.name, f.split ? "commits split" : "does not commit split"));
    tb_check(f.triple == triple && int'(f.cfg.stagger) == stagger &&
             (!triple || int'(f.cfg.stagger_vs) == FULL_STAGGER_VS),
             $sformatf("model: %s commits %s at STAGGER %0d, STAGGER_VS %0d", f.name, f.triple ? "triple" : "dual",
                       f.cfg.stagger, f.cfg.stagger_vs));
    full_frames.push_back(f);
    power_sizes.push_back(f.width * f.height);
    total += longint'(f.width) * f.height;
  end

  full_checking = 1;
  throughput_enable = 1;
  start_cycle = cycle;
  power_clear_window();
  power_in_window = 1;
  write_cfg(full_frames[0].pending);
  foreach (full_frames[n]) begin
    longint unsigned sofs = in_sof_count;
    bit sending = 1;
    fork
      begin
        // blanking of 8 line times instead of the sensor's 58, so the next frame comes early
        full_send(full_frames[n], 8 * FULL_SLOT);
        sending = 0;
      end
      if (n + 1 < full_frames.size()) begin
        while (in_sof_count == sofs && sending) @(posedge aclk);
        write_cfg(full_frames[n+1].pending);
      end
    join
    $display("%s sent at cycle %0d", full_frames[n].name, cycle);
  end
  full_wait_output(total);
  throughput_enable = 0;
  if (FRONT) tnr_settle();
  // the last frame's rows, once its last write has landed
  if (full_frames[$].comp && full_frames[$].ref_frame.started && !full_frames[$].ref_frame.image_taken) begin
    tb_check(axi_outstanding == 0, $sformatf("%0d bursts outstanding after the last frame", axi_outstanding));
    u_mem.comp_take_image(full_frames[$].ref_frame);
  end
  power_in_window = 0;
  full_checking = 0;
  $display("output checked at cycle %0d, %0d clocks after the first register write", cycle, cycle - start_cycle);

  // every beat against the model, and what is left of the reference rows
  foreach (full_frames[n]) begin
    msa_full_frame f = full_frames[n];
    int rows[$];
    foreach (f.ref_rows[row]) rows.push_back(row);
    foreach (rows[i]) full_check_ref_row(f, rows[i]);
    if (f.comp) full_check_comp_frame(f);
    full_release(f, f.height);
    tb_check(f.beats == longint'(f.width) * f.height, $sformatf("%s: %0d of %0dx%0d beats", f.name, f.beats, f.width,
                                                               f.height));
    tb_check(f.mismatches == 0, $sformatf("%s: %0d beats differ from the model", f.name, f.mismatches));
    tb_check(f.ref_mismatches == 0, $sformatf("%s: %0d reference codes wrong or missing", f.name, f.ref_mismatches));
    $display("%s: %0d beats checked, %0d differ, %0d reference codes checked, %0d wrong", f.name, f.beats,
             f.mismatches, f.ref_checked, f.ref_mismatches);
    $display("%s: the filter changes %0d pixels in the model", f.name, f.filter_changed);
    // at cut heights of 64 rows or fewer the vector's DY leaves no pixel a reference position
    if (f.filter && (!f.mc || 2 * ((dy < 0) ? -dy : dy) < f.height))
      tb_check(f.filter_changed != 0, $sformatf("%s: the model's filter changes no pixel", f.name));
    // A scene that moves against the vector leaves the filter at k = 256 on most pixels, so at
    // least half of those with a reference position must be smoothed.
    if (f.mc && f.filter) begin
      $display("%s: %0d pixels have a reference position, %0d of them smoothed (k below 256) in the model", f.name,
               f.history, f.smoothed);
      tb_check(2 * f.smoothed >= f.history, $sformatf("%s: the scene does not follow the vector", f.name));
    end
    if (f.triple) begin
      $display("%s: in the model stage 2 changes %0d pixels and %0d are flagged as flicker", f.name,
               f.stage2_changed, f.flicker_pixels);
      $display("%s: the short floor is taken on %0d pixels and the very-short floor on %0d", f.name, f.short_floors,
               f.vshort_floors);
      tb_check(f.stage2_changed != 0, $sformatf("%s: stage 2 changes no pixel in the model", f.name));
      if (!f.split)
        tb_check(f.short_floors != 0 && f.vshort_floors != 0, $sformatf("%s: a flicker floor is never taken", f.name));
    end
    if (f.split) begin
      $display("%s: running detectors would give motion on %0d pixels and flicker on %0d", f.name,
               f.motion_if_running, f.flicker_if_running);
      tb_check(f.motion_if_running != 0 && f.flicker_if_running != 0,
               $sformatf("%s: the scene cannot show that motion and flicker are forced to 0", f.name));
    end
  end
  // both buffers in memory against the model's codes of the frames that wrote them
  if (mc) begin
    foreach (full_frames[n]) mc_store_frame(full_frames[n].ref_frame.write_buffer, full_frames[n].cfg,
                                            full_frames[n].ref_codes);
    mc_check_dram(cfg);
    mc_check_buf("full frames");
    $display("STATUS.BUF checked against the model's %0d", msa_model_ref_buffer(tnr_state));
  end
  tb_check(full_extra_beats == 0, $sformatf("%0d output beats outside the expected frames", full_extra_beats));
  tb_check(out_beats.size() == 0, $sformatf("%0d output beats left unchecked", out_beats.size()));
  $display("code rows held at most %0d, %0d left", full_peak_rows, full_code_rows.num());

  // throughput
  $display("a row is counted from its first beat to its last; a ready clock without a beat in a row is a bubble");
  $display("FIGURE full_rows %0d", full_rows);
  $display("FIGURE full_rows_below_one_pixel_per_ready_clock %0d", full_rows_short);
  $display("FIGURE full_worst_row_pixels_per_ready_clock %0.6f", full_rows == 0 ? 0.0 : full_row_rate_min);
  $display("FIGURE full_pixels_per_ready_clock %0.6f",
           full_ready_total == 0 ? 0.0 : real'(full_beats_total) / real'(full_ready_total));
  $display("FIGURE full_input_beats %0d", in_beats);
  $display("FIGURE full_input_beats_lost %0d", in_lost);
  tb_check(full_rows == longint'(frames) * height, $sformatf("%0d rows measured", full_rows));
  tb_check(full_rows_short == 0, $sformatf("%0d rows below one pixel per ready clock", full_rows_short));
  tb_check(throughput_bubbles == 0,
           $sformatf("sink: %0d ready clocks without a pixel inside rows", throughput_bubbles));
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));

  // reference traffic from the memory model's byte counts
  foreach (full_frames[n]) begin
    msa_full_frame f = full_frames[n];
    longint pixels = longint'(f.width) * f.height;
    if (f.ref_frame == null) continue;
    if (f.mc) full_mc_reads(f);
    $display("FIGURE full_%s_read_bytes_per_pixel %0.4f", f.name, real'(f.ref_frame.read_bytes) / real'(pixels));
    $display("FIGURE full_%s_write_bytes_per_pixel %0.4f", f.name, real'(f.ref_frame.write_bytes) / real'(pixels));
    if (f.mc) begin
      $display("FIGURE full_%s_read_bytes_per_pixel_expected %0.4f", f.name,
               real'(f.expected_read_bytes) / real'(pixels));
      $display("FIGURE full_%s_write_bytes_per_pixel_expected %0.4f", f.name,
               real'(f.expected_write_bytes) / real'(pixels));
      tb_check(f.expected_read_bytes >= 0 && f.expected_write_bytes >= 0,
               $sformatf("%s: no expected traffic worked out", f.name));
    end
    $display("%s: %s, %0d bytes read and %0d written for %0d pixels", f.name, f.filter ? "filtering" : "not filtering",
             f.ref_frame.read_bytes, f.ref_frame.write_bytes, pixels);
    $display("%s: at most %0d reads, %0d writes and %0d bursts outstanding", f.name,
             f.ref_frame.max_reads_outstanding, f.ref_frame.max_writes_outstanding, f.ref_frame.max_outstanding);
    // compressed frames were held to 16 x sum of L with the rows above
    if (f.comp) continue;
    tb_check(f.ref_frame.write_bytes == 2 * pixels,
             $sformatf("%s: %0d bytes written", f.name, f.ref_frame.write_bytes));
    if (f.mc)
      tb_check(f.ref_frame.read_bytes == f.expected_read_bytes,
               $sformatf("%s: %0d bytes read, the read window gives %0d", f.name, f.ref_frame.read_bytes,
                         f.expected_read_bytes));
    else
      tb_check(f.ref_frame.read_bytes == (f.filter ? 2 * pixels : 0), $sformatf("%s: %0d bytes read", f.name,
                                                                               f.ref_frame.read_bytes));
  end
  if (FRONT) $display("AXI port violations %0d", u_mem.violations);
  if (ref_comp || mc) tb_check(u_mem.violations == 0, $sformatf("%0d AXI violations", u_mem.violations));

  // blanking
  power_report("full frames");
  full_power_figures();
  if (split) full_motion_gates();

  expect_counter(MSA_CNT_FRAME, frames, frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_OVERFLOW, 0, 0);
  if (ref_comp || mc) begin
    expect_counter(MSA_CNT_REF_FMT, 0, 0);
    expect_counter(MSA_CNT_AXI_RD, 0, 0);
    expect_counter(MSA_CNT_AXI_WR, 0, 0);
  end
  expect_events(event_bit(MSA_EV_FRAME_DONE),
                ERROR_EVENTS | (triple ? event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_LINEAR) : 32'h0) |
                (ref_comp ? event_bit(MSA_EV_REF_FMT) : 32'h0));
  if (FRONT) tb_check(axi_frames.size() == 0, $sformatf("%0d frames never accessed the reference", axi_frames.size()));
endtask

task automatic run_full_test(string name);
  case (name)
    "full_frames": fork test_full(1'b0, 1'b0); join
    "full_triple": fork test_full(1'b1, 1'b0); join
    "full_split": fork test_full(1'b1, 1'b1); join
    "full_ref_comp": fork test_full(1'b0, 1'b0, 1'b1); join
    "full_ref_comp_random": fork test_full(1'b0, 1'b0, 1'b1, 1'b1); join
    "full_mc": fork test_full(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 128, -32); join
    "full_mc_comp": fork test_full(1'b0, 1'b0, 1'b1, 1'b0, 1'b1, -128, 32); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
