// reference compression: errors, mode changes, resets, Q-channel and power

localparam logic [31:0] REFCOMP_FMT_EVENT = 32'h1 << int'(MSA_EV_REF_FMT);
localparam logic [31:0] REFCOMP_ALL_EVENTS = 32'h1_FFFF;

// An encoder and decoder of the row format of its own give the bit position of every field, which
// the format faults need, and check the model's decoder on the rows the design stored.

typedef enum int {
  REFCOMP_ROW_OK,
  REFCOMP_ROW_TABLE,
  REFCOMP_ROW_WIDTH,
  REFCOMP_ROW_LONG,
  REFCOMP_ROW_SHORT
} refcomp_fault_e;

class refcomp_row;
  int width;
  int blocks;
  int length;
  int raw_start;
  int bits;
  int block_start[];
  int block_width[];
  logic [127:0] beats[];

  function new(int width);
    this.width = width;
    blocks = width / 8;
    raw_start = blocks;
    block_start = new[blocks];
    block_width = new[blocks];
    beats = new[blocks];
    foreach (beats[i]) beats[i] = '0;
  endfunction

  function void put(int value, int size);
    for (int j = 0; j < size; j++) beats[(bits+j)/128][(bits+j)%128] = value[j];
    bits += size;
  endfunction
endclass

function automatic int refcomp_residual(logic [15:0] code, logic [15:0] left);
  logic signed [15:0] difference = signed'(code - left);
  int error = difference;
  return (error >= 0) ? 2 * error : -2 * error - 1;
endfunction

function automatic int refcomp_bitlen(int value);
  int length = 0;
  while (value != 0) begin
    length++;
    value = value >> 1;
  end
  return length;
endfunction

// one row of codes, codes[first +: width], in the stored format
function automatic refcomp_row refcomp_encode(logic [15:0] codes[], int first, int width);
  refcomp_row row = new(width);
  for (int k = 0; k < row.blocks; k++) begin
    int residuals[8];
    int low = (k == 0) ? 2 : 0;
    int n = 0;
    int size;
    for (int i = low; i < 8; i++) begin
      residuals[i] = refcomp_residual(codes[first+8*k+i], codes[first+8*k+i-2]);
      if (refcomp_bitlen(residuals[i]) > n) n = refcomp_bitlen(residuals[i]);
    end
    size = (k == 0) ? 5 + 32 + 6 * n : 5 + 8 * n;
    row.block_start[k] = row.bits;
    if (row.raw_start == row.blocks && row.bits + size <= 128 * (k + 1)) begin
      row.block_width[k] = n;
      row.put(n, 5);
      if (k == 0) begin
        row.put(int'(codes[first]), 16);
        row.put(int'(codes[first+1]), 16);
      end
      for (int i = low; i < 8; i++) row.put(residuals[i], n);
    end else begin
      if (row.raw_start == row.blocks) row.raw_start = k;
      row.block_width[k] = -1;
      for (int i = 0; i < 8; i++) row.put(int'(codes[first+8*k+i]), 16);
    end
  end
  row.length = (row.bits + 127) / 128;
  return row;
endfunction

function automatic int refcomp_bits(logic [127:0] words[], int position, int size);
  int value = 0;
  for (int j = 0; j < size; j++) value[j] = words[(position+j)/128][(position+j)%128];
  return value;
endfunction

// Rebuild a stored row as the decoder must, with its table entry. The column returned is the first
// one whose code the decoder cannot rebuild.
function automatic refcomp_fault_e refcomp_decode(logic [127:0] words[], int width, int length, int raw_start,
                                                  output logic [15:0] codes[], output int column);
  int blocks = width / 8;
  int position = 0;
  codes = new[width];
  foreach (codes[i]) codes[i] = '0;
  column = 0;
  if (length < 1 || length > blocks || raw_start > blocks || words.size() < length) return REFCOMP_ROW_TABLE;
  for (int k = 0; k < blocks; k++) begin
    column = 8 * k;
    if (k < raw_start) begin
      int n;
      int size;
      if (position + 5 > 128 * length) return REFCOMP_ROW_LONG;
      n = refcomp_bits(words, position, 5);
      position += 5;
      if (n > 16) return REFCOMP_ROW_WIDTH;
      size = (k == 0) ? 32 + 6 * n : 8 * n;
      if (position + size > 128 * length) return REFCOMP_ROW_LONG;
      for (int i = 0; i < 8; i++) begin
        int col = 8 * k + i;
        if (k == 0 && i < 2) begin
          codes[col] = 16'(refcomp_bits(words, position, 16));
          position += 16;
        end else begin
          int u = refcomp_bits(words, position, n);
          int error = (u % 2 == 0) ? u / 2 : -(u + 1) / 2;
          position += n;
          codes[col] = codes[col-2] + 16'(error);
        end
      end
    end else begin
      if (position + 128 > 128 * length) return REFCOMP_ROW_LONG;
      for (int i = 0; i < 8; i++) begin
        codes[8*k+i] = 16'(refcomp_bits(words, position, 16));
        position += 16;
      end
    end
  end
  column = width - 1;
  if ((position + 127) / 128 < length) return REFCOMP_ROW_SHORT;
  return REFCOMP_ROW_OK;
endfunction

// the model's encoding of a row against the encoder above, bit for bit up to its length
function automatic bit refcomp_model_agrees(refcomp_row encoded, logic [15:0] codes[], int first, string where);
  logic [15:0] row_codes[] = new[encoded.width];
  logic [127:0] beats[];
  int length;
  int raw_start;
  foreach (row_codes[i]) row_codes[i] = codes[first+i];
  msa_model_ref_encode_row(row_codes, beats, length, raw_start);
  checks++;
  if (length != encoded.length || raw_start != encoded.raw_start) begin
    tb_error($sformatf("%s encodes to %0d beats, raw start %0d, and in the model to %0d, %0d", where, encoded.length,
                       encoded.raw_start, length, raw_start));
    return 0;
  end
  for (int j = 0; j < length; j++) begin
    if (beats[j] !== encoded.beats[j]) begin
      tb_error($sformatf("%s beat %0d: %032h in the model, %032h from the row format", where, j, beats[j],
                         encoded.beats[j]));
      return 0;
    end
  end
  return 1;
endfunction

function automatic void refcomp_read_row(longint unsigned addr, int length, output logic [127:0] words[]);
  words = new[length < 0 ? 0 : length];
  foreach (words[j]) words[j] = u_mem.peek_word(addr + 16 * j);
endfunction

// a field of a stored row written straight into the memory model
function automatic void refcomp_poke(longint unsigned row_addr, int position, int size, logic [127:0] value);
  for (int j = 0; j < size; j++) begin
    int bit_index = position + j;
    longint unsigned addr = row_addr + 2 * (bit_index / 16);
    logic [15:0] code = u_mem.peek_code(addr);
    code[bit_index%16] = value[j];
    u_mem.poke_code(addr, code);
  end
endfunction

// Reads requested after a format error. irq follows REF_FMT, the only enabled event while
// refcomp_irq_armed is set, so a read whose ARVALID rose in or after the first clock of irq came
// after the error was found. The frame then writes rows that it no longer reads, which the memory
// model's order check would flag as it knows of AXI errors only, so that check is relaxed for the
// frame from the rise of irq.
msa_ref_frame refcomp_irq_frame;
bit refcomp_irq_armed;
bit refcomp_irq_high;
longint refcomp_irq_rise = -1;
longint unsigned refcomp_ar_since;
bit refcomp_ar_waiting;
int refcomp_late_reads;

always @(posedge aclk) begin
  if (refcomp_irq_armed && irq === 1'b1 && !refcomp_irq_high && refcomp_irq_rise < 0) begin
    refcomp_irq_rise = cycle;
    if (refcomp_irq_frame != null) refcomp_irq_frame.order_relaxed = 1;
  end
  refcomp_irq_high = (irq === 1'b1);
  if (FRONT) begin
    if (axi_req.ar_valid && !refcomp_ar_waiting) refcomp_ar_since = cycle;
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      if (refcomp_irq_rise >= 0 && longint'(refcomp_ar_since) >= refcomp_irq_rise) refcomp_late_reads++;
      refcomp_ar_waiting = 0;
    end else refcomp_ar_waiting = axi_req.ar_valid;
  end
end

// frames

class refcomp_frame extends msa_tnr_frame;
  logic [15:0] stored[];
  int fault_pixel = -1;
  int fault_low = -1;
  msa_model_fmt_e fault = MSA_MODEL_FMT_NONE;

  function new(string name, msa_cfg_t pending);
    super.new(name, pending);
  endfunction
endclass

// the reference frame of the last complete compressed frame, whose rows the next frame reads
msa_ref_frame refcomp_stored;

function automatic refcomp_frame refcomp_new(string name, msa_cfg_t cfg, int index, msa_filter_e filter,
                                             int valid_after);
  refcomp_frame f = new(name, cfg);
  tnr_fill(f, "natural", index);
  build_lines(f, tnr_slot(f.width), 4, 0);
  f.vblank = tnr_slot(f.width);
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

function automatic logic [31:0] refcomp_ctrl(msa_cfg_t cfg);
  return {23'd0, cfg.ref_comp, cfg.split, cfg.lfm, cfg.triple, cfg.motion_en, cfg.stats_en, cfg.tnr_en,
          cfg.linear_force, cfg.enable};
endfunction

task automatic refcomp_begin(int unsigned sink_permille = 950);
  tnr_begin(sink_permille);
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  refcomp_stored = null;
  refcomp_irq_armed = 0;
  refcomp_irq_rise = -1;
  refcomp_late_reads = 0;
endtask

task automatic refcomp_end(int format_errors, bit allow_loss = 0);
  logic [31:0] events;
  expect_counter(MSA_CNT_REF_FMT, format_errors, format_errors);
  if (format_errors == 0) begin
    read_reg(MSA_REG_EVENT, events);
    tb_check(!events[MSA_EV_REF_FMT], "REF_FMT raised in a test without a format error");
  end
  tnr_end(allow_loss);
endtask

// The stored rows that a compressed frame filters against, decoded from memory before the frame
// with the table of the frame that wrote them, by the model and by the decoder above, which must
// agree. The first format error bounds the first BYPASS pixel.
function automatic void refcomp_snapshot(refcomp_frame f);
  if (!f.cfg.ref_comp || f.filter == FILTER_NONE || f.ref_frame == null) return;
  if (refcomp_stored == null || !refcomp_stored.table_set) begin
    tb_error($sformatf("%s: no complete compressed frame before it", f.name));
    return;
  end
  f.stored = new[f.width * f.height];
  for (int row = 0; row < f.height; row++) begin
    int length = refcomp_stored.lengths[row];
    int raw_start = refcomp_stored.raw_starts[row];
    logic [127:0] words[];
    logic [15:0] codes[];
    logic [15:0] own_codes[];
    msa_model_fmt_t result;
    refcomp_fault_e own;
    int column;
    refcomp_read_row(f.ref_frame.pixel_addr(row, 0), length, words);
    result = msa_model_ref_decode_row(words, f.width, length, raw_start, codes);
    own = refcomp_decode(words, f.width, length, raw_start, own_codes, column);
    foreach (codes[i]) f.stored[row*f.width+i] = codes[i];
    if (int'(own) != int'(result.kind) || (own != REFCOMP_ROW_OK && column != result.pixel))
      tb_error($sformatf("%s: stored row %0d decodes with %s at column %0d, and with the model's error %0d at %0d",
                         f.name, row, own.name(), column, result.kind, result.pixel));
    if (own == REFCOMP_ROW_OK && result.kind == MSA_MODEL_FMT_NONE) begin
      int differ = 0;
      foreach (codes[i]) differ += (own_codes[i] !== codes[i]);
      checks++;
      if (differ != 0)
        tb_error($sformatf("%s: stored row %0d decodes to %0d codes that differ between the model and the decoder above",
                           f.name, row, differ));
    end
    if (result.kind != MSA_MODEL_FMT_NONE && f.fault_pixel < 0) begin
      f.fault = result.kind;
      f.fault_pixel = row * f.width + result.pixel;
      // reads of a row start at most two rows ahead of the head
      f.fault_low = (row < 2) ? 0 : (row - 2) * f.width;
      $display("%s: stored row %0d has a format error (%s) at column %0d", f.name, row, result.kind.name(),
               result.pixel);
    end
  end
endfunction

// expected output, with the bounds of the first BYPASS pixel
function automatic void refcomp_expect(refcomp_frame f, int start, int count);
  msa_ref_frame r = f.ref_frame;
  if (r != null && r.comp && f.fault_pixel >= 0) begin
    // The memory model reports a stored row that does not decode as a testbench error, which this
    // frame makes on purpose, so its codes come from the snapshot instead.
    r.prev_ref = f.stored;
    r.comp = 0;
    tnr_expect(f, start, count);
    r.comp = 1;
  end else begin
    tnr_expect(f, start, count);
  end
  if (r == null || !r.comp || f.filter == FILTER_NONE) return;
  // every read burst of a row returns before its first pixel enters
  if (r.read_error_cycle >= 0)
    tb_check(f.first_bypass >= 0 && f.first_bypass <= r.read_error_row * f.width,
             $sformatf("%s: first BYPASS pixel %0d, expected at or before pixel %0d, the first of row %0d", f.name,
                       f.first_bypass, r.read_error_row * f.width, r.read_error_row));
  if (f.fault_pixel >= 0) begin
    $display("%s: the format error bounds the first BYPASS pixel to %0d .. %0d, seen %0d", f.name, f.fault_low,
             f.fault_pixel, f.first_bypass);
    tb_check(f.first_bypass >= f.fault_low && f.first_bypass <= f.fault_pixel,
             $sformatf("%s: first BYPASS pixel %0d, expected from %0d (row two before the faulty row) to %0d", f.name,
                       f.first_bypass, f.fault_low, f.fault_pixel));
  end
endfunction

// codes a frame wrote, fill codes included
function automatic void refcomp_written_codes(msa_tnr_frame f, output logic [15:0] codes[]);
  logic [15:0] fill_code = msa_model_encode_ref(f.cfg, 28'd0);
  codes = new[f.width * f.height];
  foreach (codes[i]) codes[i] = (f.fill_from >= 0 && i >= f.fill_from) ? fill_code : f.ref_expected[i];
endfunction

// Stored rows of a frame that took a write error response, which leaves its burst as it was in
// memory, so that burst is left out of the comparison
function automatic void refcomp_check_write_error(refcomp_frame f);
  msa_ref_frame r = f.ref_frame;
  logic [15:0] codes[];
  int sent = (f.out_start >= 0) ? f.out_count : 0;
  longint written = 0;
  int wrong = 0;
  refcomp_written_codes(f, codes);
  u_mem.comp_set_table(r, codes);
  for (int row = 0; row < sent / f.width; row++) begin
    logic [127:0] words[];
    logic [15:0] row_codes[];
    logic [127:0] expected[];
    int length;
    int raw_start;
    row_codes = new[f.width];
    foreach (row_codes[i]) row_codes[i] = codes[row*f.width+i];
    msa_model_ref_encode_row(row_codes, expected, length, raw_start);
    refcomp_read_row(r.pixel_addr(row, 0), length, words);
    written += 16 * length;
    tb_check(r.row_write_beats[row] == length,
             $sformatf("%s: row %0d written in %0d beats, expected %0d", f.name, row, r.row_write_beats[row], length));
    for (int beat = 0; beat < length; beat++) begin
      if (row == r.write_error_row && beat / 16 == r.write_error_burst) continue;
      checks++;
      if (words[beat] !== expected[beat]) begin
        wrong++;
        if (wrong <= 6)
          tb_error($sformatf("%s: row %0d beat %0d stored %032h, expected %032h", f.name, row, beat, words[beat],
                             expected[beat]));
      end
    end
  end
  tb_check(wrong == 0, $sformatf("%s: %0d stored beats differ from the model", f.name, wrong));
  tb_check(r.write_bytes == written, $sformatf("%s: %0d bytes written, expected 16 x sum of L = %0d", f.name,
                                               r.write_bytes, written));
  tb_check(r.read_bytes <= msa_model_ref_bytes(refcomp_stored.lengths),
           $sformatf("%s: %0d bytes read, more than the %0d stored", f.name, r.read_bytes,
                     msa_model_ref_bytes(refcomp_stored.lengths)));
endfunction

// check one frame whose output starts at out_consumed
task automatic refcomp_finish(refcomp_frame f, bit read_status = 1);
  msa_frame one[$];
  msa_tnr_frame rows[$];
  msa_ref_frame r = f.ref_frame;
  int count = out_beats.size() - out_consumed;
  bit bad = (f.expect_kind == EXPECT_BAD);
  if (f.expect_kind != EXPECT_NONE && FRONT) refcomp_expect(f, out_consumed, count);
  one.push_back(f);
  void'(check_output(one, FRONT));
  rows.push_back(f);
  comp_check_row_starts(rows);
  if (f.expect_kind == EXPECT_NONE) tb_check(count == 0, $sformatf("%s: %0d beats sent by a dropped frame", f.name,
                                                                   count));
  if (r != null && r.comp && r.write_errors != 0) refcomp_check_write_error(f);
  else tnr_check_written(f);
  if (r != null) refcomp_stored = (r.comp && !f.cut) ? r : null;
  tnr_leave(f, bad, r != null && r.write_errors != 0);
  tnr_bad_frames += bad;
  tnr_frames_checked++;
  if (read_status) tnr_check_status(f);
endtask

task automatic refcomp_prepare(refcomp_frame f, bit write = 1);
  tnr_prepare(f);
  tnr_enter(f);
  if (write) write_cfg(f.pending);
  refcomp_snapshot(f);
  axi_forbidden = FRONT && !(f.cfg.enable && f.cfg.tnr_en);
endtask

// one frame on its own: configured in blanking, sent, drained and checked before the next
task automatic refcomp_run(refcomp_frame f, bit write = 1);
  refcomp_prepare(f, write);
  u_sensor.send_frame_then_blank(f);
  tnr_wait(f);
  refcomp_finish(f);
endtask

// AXI errors: a read error on the first or the last, short burst of a row, a write error, a read
// error on the frame's first burst, and a read error followed by a write error in one frame
task automatic test_refcomp_axi_error(string kind);
  bit write = (kind == "write" || kind == "read_write");
  bit read = (kind != "write");
  msa_cfg_t cfg = comp_cfg(640, 14, 3);
  refcomp_frame faulty;
  int error_row = -1;
  int error_burst = -1;
  longint stored_bytes;
  int lengths[];
  refcomp_begin();
  if (read) u_mem.set_latency(50, 1000, 1000, 1000);
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_AXI_ERR));
  refcomp_run(refcomp_new("stored", cfg, 0, FILTER_NONE, 1));
  lengths = refcomp_stored.lengths;
  stored_bytes = msa_model_ref_bytes(lengths);
  case (kind)
    "read_first": begin
      error_row = 5;
      error_burst = 0;
    end
    "read_row0", "read_write": begin
      error_row = (kind == "read_row0") ? 0 : 3;
      error_burst = 0;
    end
    "read_last": begin
      // a row of more than one burst whose last burst is short
      for (int row = 4; row < cfg.height - 2 && error_row < 0; row++)
        if (lengths[row] > 16 && lengths[row] % 16 != 0) begin
          error_row = row;
          error_burst = lengths[row] / 16;
        end
      tb_check(error_row >= 0, "no stored row ends in a short burst after a full one, so the case was not exercised");
    end
    default: begin
      error_row = 4;
      error_burst = 0;
    end
  endcase
  $display("%s error on row %0d burst %0d (row stored in %0d beats)", kind, error_row, error_burst,
           lengths[error_row < 0 ? 0 : error_row]);
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  clear_counters();
  tb_check(irq === 1'b0, "irq high before the error");
  faulty = refcomp_new({kind, "_error"}, cfg, 1, FILTER_UNTIL_BYPASS, write ? 0 : 1);
  if (kind == "write") begin
    faulty.ref_frame.write_error_row = error_row;
    faulty.ref_frame.write_error_burst = error_burst;
  end else begin
    faulty.ref_frame.read_error_row = error_row;
    faulty.ref_frame.read_error_burst = error_burst;
    if (kind == "read_first") faulty.ref_frame.error_resp = 2'b11;
  end
  // the write error lands well after the read error, which stops the filter in row 1 to 3
  if (kind == "read_write") begin
    faulty.ref_frame.write_error_row = 8;
    faulty.ref_frame.write_error_burst = 0;
  end
  refcomp_run(faulty);
  expect_events(event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_FRAME_BAD) | REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_AXI_RD, read ? 1 : 0, read ? 1 : 0);
  expect_counter(MSA_CNT_AXI_WR, write ? 1 : 0, write ? 1 : 0);
  tb_check(irq === 1'b1, "irq low after an AXI error with its enable set");
  tb_check(faulty.ref_frame.late_reads == 0, "reads requested after the error response");
  if (kind == "read_row0") begin
    longint first_beat = (faulty.out_start >= 0) ? longint'(out_beats[faulty.out_start].cycle) : -1;
    $display("read error at cycle %0d, first output beat of the frame at cycle %0d", faulty.ref_frame.read_error_cycle,
             first_beat);
    tb_check(faulty.ref_frame.read_error_cycle >= 0 && faulty.ref_frame.read_error_cycle < first_beat,
             "the read error did not arrive before the frame's first output beat, so the case was not exercised");
    tb_check(faulty.first_bypass == 0, $sformatf("first BYPASS pixel %0d, expected 0", faulty.first_bypass));
  end
  if (kind == "read_write") begin
    $display("read error at cycle %0d, write error at cycle %0d", faulty.ref_frame.read_error_cycle,
             faulty.ref_frame.write_error_cycle);
    tb_check(faulty.ref_frame.read_error_cycle >= 0 &&
             faulty.ref_frame.read_error_cycle < faulty.ref_frame.write_error_cycle,
             "the read error did not arrive before the write error, so the case was not exercised");
  end
  if (read)
    tb_check(faulty.ref_frame.read_bytes < stored_bytes,
             $sformatf("%0d bytes read of %0d stored, so reads did not stop at the error", faulty.ref_frame.read_bytes,
                       stored_bytes));
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  repeat (3) @(posedge aclk);
  tb_check(irq === 1'b0, "irq still high after EVENT was cleared");
  // a read error leaves the reference valid, a write error invalidates it
  refcomp_run(refcomp_new("next0", cfg, 2, write ? FILTER_NONE : FILTER_ALL, 1));
  if (write) refcomp_run(refcomp_new("next1", cfg, 3, FILTER_ALL, 1));
  refcomp_end(0);
endtask

// format errors made in memory between frames: a width field above 16, a row that needs more
// beats than its length, and a row that leaves its last beat unused
task automatic test_refcomp_format(string kind);
  msa_cfg_t cfg = comp_cfg(512, 16, 3);
  int blocks = cfg.width / 8;
  refcomp_frame stored;
  refcomp_frame faulty;
  logic [15:0] codes[];
  refcomp_row rows[$];
  int fault_row = -1;
  int fault_block = -1;
  int fault_value = 0;
  refcomp_begin();
  u_apb.write(MSA_REG_IRQ_ENABLE, REFCOMP_FMT_EVENT);
  stored = refcomp_new("stored", cfg, 0, FILTER_NONE, 1);
  refcomp_run(stored);
  refcomp_written_codes(stored, codes);
  for (int row = 0; row < stored.height; row++) begin
    rows.push_back(refcomp_encode(codes, row * stored.width, stored.width));
    void'(refcomp_model_agrees(rows[row], codes, row * stored.width, $sformatf("stored row %0d", row)));
    tb_check(rows[row].length == refcomp_stored.lengths[row] && rows[row].raw_start == refcomp_stored.raw_starts[row],
             $sformatf("row %0d encodes to %0d beats, raw start %0d, and in the model to %0d, %0d", row,
                       rows[row].length, rows[row].raw_start, refcomp_stored.lengths[row],
                       refcomp_stored.raw_starts[row]));
  end

  // the faulty row, at least three rows down so that a row before it shows that padding is not checked
  for (int row = 5; row < stored.height - 1 && fault_row < 0; row++) begin
    refcomp_row encoded = rows[row];
    int last = blocks - 1;
    int n = encoded.block_width[last];
    case (kind)
      "width": begin
        if (encoded.block_width[blocks/2] >= 0) begin
          fault_row = row;
          fault_block = blocks / 2;
          fault_value = stim_range(17, 31);
        end
      end
      "long": begin
        if (encoded.raw_start == blocks && n >= 0 && n < 16 && encoded.bits + 8 * (16 - n) > 128 * encoded.length)
        begin
          fault_row = row;
          fault_block = last;
          fault_value = 16;
        end
      end
      default: begin
        if (encoded.raw_start == blocks && n > 0 && encoded.bits - 8 * n <= 128 * (encoded.length - 1)) begin
          fault_row = row;
          fault_block = last;
          fault_value = 0;
        end
      end
    endcase
  end
  tb_check(fault_row >= 0, $sformatf("no stored row suits a %s fault, so the case was not exercised", kind));
  if (fault_row < 0) begin
    refcomp_end(0);
    return;
  end
  $display("%s fault: row %0d block %0d width %0d -> %0d (row of %0d bits in %0d beats, raw start %0d)", kind,
           fault_row, fault_block, rows[fault_row].block_width[fault_block], fault_value, rows[fault_row].bits,
           rows[fault_row].length, rows[fault_row].raw_start);
  refcomp_poke(stored.ref_frame.pixel_addr(fault_row, 0), rows[fault_row].block_start[fault_block], 5,
               128'(fault_value));
  // a second fault later in the frame counts no second error
  if (kind == "width" && fault_row + 2 < stored.height && rows[fault_row+2].block_width[1] >= 0)
    refcomp_poke(stored.ref_frame.pixel_addr(fault_row + 2, 0), rows[fault_row+2].block_start[1], 5, 128'd31);
  // set padding bits of a row well before the fault
  for (int row = fault_row - 3; row >= 0; row--) begin
    if (rows[row].bits % 128 != 0) begin
      refcomp_poke(stored.ref_frame.pixel_addr(row, 0), rows[row].bits, 128 * rows[row].length - rows[row].bits,
                   '1);
      $display("padding of row %0d set to ones (%0d bits)", row, 128 * rows[row].length - rows[row].bits);
      break;
    end
  end

  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  clear_counters();
  tb_check(irq === 1'b0, "irq high before the format error");
  faulty = refcomp_new({kind, "_fault"}, cfg, 1, FILTER_UNTIL_BYPASS, 1);
  refcomp_irq_frame = faulty.ref_frame;
  refcomp_irq_armed = 1;
  refcomp_irq_rise = -1;
  refcomp_late_reads = 0;
  refcomp_run(faulty);
  refcomp_irq_armed = 0;
  refcomp_irq_frame = null;
  tb_check(faulty.fault == (kind == "width" ? MSA_MODEL_FMT_WIDTH : kind == "long" ? MSA_MODEL_FMT_LONG :
                            MSA_MODEL_FMT_SHORT),
           $sformatf("the decoding of memory found %s, not a %s fault", faulty.fault.name(), kind));
  tb_check(faulty.fault_pixel / faulty.width == fault_row,
           $sformatf("the first format error decoded is in row %0d, not in the faulty row %0d",
                     faulty.fault_pixel / faulty.width, fault_row));
  expect_events(REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_REF_FMT, 1, 1);
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  expect_counter(MSA_CNT_AXI_WR, 0, 0);
  tb_check(irq === 1'b1, "irq low after a format error with its enable set");
  tb_check(refcomp_irq_rise >= 0, "irq never rose in the faulty frame");
  tb_check(refcomp_late_reads == 0, $sformatf("%0d reads requested after irq rose for the format error",
                                              refcomp_late_reads));
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  repeat (3) @(posedge aclk);
  tb_check(irq === 1'b0, "irq still high after EVENT was cleared");
  // the faulty frame wrote a whole reference, which the next frame filters against
  refcomp_run(refcomp_new("after", cfg, 2, FILTER_ALL, 1));
  refcomp_end(1);
endtask

// REF_COMP changed between frames, both directions
task automatic test_refcomp_mode_change();
  bit comp[6] = '{0, 0, 1, 1, 0, 0};
  msa_filter_e filter[6] = '{FILTER_NONE, FILTER_ALL, FILTER_NONE, FILTER_ALL, FILTER_NONE, FILTER_ALL};
  refcomp_begin();
  for (int i = 0; i < 6; i++) begin
    msa_cfg_t cfg = comp_cfg(384, 12, 3);
    cfg.ref_comp = comp[i];
    refcomp_run(refcomp_new($sformatf("%s%0d", comp[i] ? "comp" : "plain", i), cfg, i, filter[i], 1));
  end
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | REFCOMP_FMT_EVENT);
  refcomp_end(0);
endtask

// a filtering frame turns bad in mid-row: the output is held in mid-row and a line is dropped
task automatic test_refcomp_bad_mid_row();
  msa_cfg_t cfg = comp_cfg(512, 16, 4);
  refcomp_frame bad;
  int base;
  refcomp_begin();
  refcomp_run(refcomp_new("before0", cfg, 0, FILTER_NONE, 1));
  refcomp_run(refcomp_new("before1", cfg, 1, FILTER_ALL, 1));
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_FRAME_BAD));
  bad = refcomp_new("bad", cfg, 2, FILTER_UNTIL_BYPASS, 0);
  bad.expect_kind = EXPECT_BAD;
  refcomp_prepare(bad);
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(bad);
    begin
      int next;
      int waited = 0;
      while (out_beats.size() - out_consumed < 5 * bad.width + bad.width / 8) @(posedge aclk);
      sink_stall = 1;
      repeat (300) @(posedge aclk);
      // the line after the next one to start has not been handed to the sensor yet
      next = int'(u_sensor.lines_sent) - base + 1;
      tb_check(next + 1 < bad.lines.size(), $sformatf("line %0d is too late in the frame to drop", next));
      if (next + 1 < bad.lines.size()) begin
        bad.lines[next].beats = 0;
        $display("output held at pixel %0d of the frame, line %0d (%s%0d) dropped", out_beats.size() - out_consumed,
                 next, exposure_prefix(line_exposure(bad.lines[next])), bad.lines[next].row);
      end
      while (irq !== 1'b1 && waited < 40000) begin
        @(posedge aclk);
        waited++;
      end
      tb_check(irq === 1'b1, "the frame did not turn bad after the dropped line");
      repeat (8) @(posedge aclk);
      sink_stall = 0;
    end
  join
  tnr_wait(bad);
  refcomp_finish(bad);
  expect_events(event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_ORDER_ERR),
                event_bit(MSA_EV_AXI_ERR) | REFCOMP_FMT_EVENT);
  $display("bad frame: %0d pixels sent, fill from pixel %0d (column %0d)", bad.out_count, bad.fill_from,
           bad.fill_from < 0 ? -1 : bad.fill_from % bad.width);
  tb_check(bad.fill_from >= 0 && bad.fill_from % bad.width != 0,
           $sformatf("fill from pixel %0d, not in mid-row, so the case was not exercised", bad.fill_from));
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  refcomp_run(refcomp_new("after0", cfg, 3, FILTER_NONE, 1));
  refcomp_run(refcomp_new("after1", cfg, 4, FILTER_ALL, 1));
  refcomp_end(0);
endtask

// core reset in mid-traffic; a STATUS access and the next frame's first beat in the first clock
// after the release
task automatic test_refcomp_reset_core();
  msa_cfg_t cfg = comp_cfg(512, 16, 4);
  refcomp_frame cut;
  refcomp_frame restart;
  int base;
  bit stopped;
  refcomp_begin();
  u_mem.set_latency(200, 1000, 200, 1000);
  refcomp_run(refcomp_new("before0", cfg, 0, FILTER_NONE, 1));
  refcomp_run(refcomp_new("before1", cfg, 1, FILTER_ALL, 1));
  cut = refcomp_new("cut", cfg, 2, FILTER_ALL, 0);
  cut.expect_kind = EXPECT_CUT;
  cut.cut = 1;
  restart = refcomp_new("restart", cfg, 3, FILTER_NONE, 1);
  refcomp_prepare(cut);
  tnr_prepare(restart);
  base = u_sensor.lines_sent;
  fork
    begin
      u_sensor.send_frame_then_blank(cut);
      stopped = 1;
    end
    begin
      int waited = 0;
      int started;
      // the sensor stops after the line on the wire, so that no beat is offered during the reset
      while (!(out_beats.size() - out_consumed > 3 * cut.width && s_tvalid)) @(posedge aclk);
      started = int'(u_sensor.lines_sent) - base;
      for (int i = started; i < cut.lines.size(); i++) begin
        cut.lines[i].beats = 0;
        cut.lines[i].gap = 0;
      end
      cut.vblank = 0;
      $display("sensor stops after line %0d of %0d", started, cut.lines.size());
      while (!(stopped && ((u_mem.r_busy && u_mem.r_beat > 0) || u_mem.w_beat > 0) && axi_outstanding >= 2) &&
             waited < 200000) begin
        @(posedge aclk);
        waited++;
      end
      tb_check(waited < 200000, "no burst in progress to cut");
    end
  join
  $display("core reset at cycle %0d: %0d bursts outstanding, read beat %0d, write beat %0d", cycle, axi_outstanding,
           u_mem.r_beat, u_mem.w_beat);
  aresetn <= 1'b0;
  repeat (5) @(posedge aclk);
  aresetn <= 1'b1;
  @(posedge aclk);
  // the cut frame's output ended with the reset
  refcomp_finish(cut, 0);
  tnr_enter(restart);
  fork
    begin
      logic [31:0] data;
      bit slverr;
      u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr, 1);
      tb_check(!slverr && data[4] == 1'b0,
               $sformatf("STATUS read in the first clock after the core reset: %08h, PSLVERR %0d", data, slverr));
    end
    u_sensor.send_frame_then_blank(restart);
    begin
      repeat (2) @(posedge aclk);
      tb_check(s_tvalid && s_tuser[0] && s_tready === 1'b1,
               $sformatf("start of frame in the first clock after the core reset: TVALID %0d TUSER %0d TREADY %0d",
                         s_tvalid, s_tuser, s_tready));
    end
  join
  tnr_wait(restart);
  refcomp_finish(restart);
  refcomp_run(refcomp_new("after", cfg, 4, FILTER_ALL, 1));
  expect_events(0, event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_AXI_ERR) | REFCOMP_FMT_EVENT);
  refcomp_end(0);
endtask

// APB reset alone while a compressed frame filters; a CTRL access in the first clock after the
// release, and a frame that keeps REF_COMP at its reset value
task automatic test_refcomp_reset_apb();
  msa_cfg_t cfg = comp_cfg(256, 16, 4);
  msa_cfg_t plain = cfg;
  refcomp_frame running;
  refcomp_frame after;
  int unsigned addr[$];
  int unsigned data[$];
  logic [31:0] ctrl;
  refcomp_begin();
  refcomp_run(refcomp_new("before", cfg, 0, FILTER_NONE, 1));
  running = refcomp_new("running", cfg, 1, FILTER_ALL, 1);
  refcomp_prepare(running);
  fork
    u_sensor.send_frame_then_blank(running);
    begin
      logic [31:0] value;
      bit slverr;
      while (out_beats.size() - out_consumed < 4 * running.width) @(posedge aclk);
      presetn <= 1'b0;
      repeat (6) @(posedge aclk);
      presetn <= 1'b1;
      @(posedge aclk);
      u_apb.transfer(0, MSA_REG_CTRL, 0, 0, value, slverr, 1);
      tb_check(!slverr && value === 32'h0,
               $sformatf("CTRL read in the first clock after presetn rose: %08h, PSLVERR %0d", value, slverr));
    end
  join
  tnr_wait(running);
  refcomp_finish(running);
  // the counters were reset with the registers
  tnr_bad_frames = 0;

  // every register but the byte of CTRL that holds REF_COMP
  plain.ref_comp = 0;
  after = refcomp_new("reset_value", plain, 2, FILTER_NONE, 1);
  cfg_regs(cfg, addr, data);
  foreach (addr[i]) if (13'(addr[i]) != MSA_REG_CTRL) u_apb.write(13'(addr[i]), data[i]);
  u_apb.write(MSA_REG_CTRL, refcomp_ctrl(cfg), 4'b0001);
  read_reg(MSA_REG_CTRL, ctrl);
  tb_check(ctrl === (refcomp_ctrl(cfg) & 32'hFF), $sformatf("CTRL reads %08h after a write of byte 0 only", ctrl));
  refcomp_run(after, 0);
  refcomp_run(refcomp_new("plain", plain, 3, FILTER_ALL, 1));
  refcomp_end(0);
endtask

// a Q-channel request between compressed frames
task automatic test_refcomp_q();
  msa_cfg_t cfg = comp_cfg(256, 12, 3);
  bit accepted;
  refcomp_begin();
  refcomp_run(refcomp_new("q_first", cfg, 0, FILTER_NONE, 1));
  q_request(accepted);
  tb_check(accepted, "quiescence request between compressed frames was denied");
  tnr_stopped_window();
  q_exit();
  axi_quiet = 1;
  refcomp_run(refcomp_new("q_filter", cfg, 1, FILTER_ALL, 1));
  q_request(accepted);
  tb_check(accepted, "quiescence request after a filtering compressed frame was denied");
  tnr_stopped_window();
  q_exit();
  axi_quiet = 1;
  refcomp_run(refcomp_new("q_again", cfg, 2, FILTER_ALL, 1));
  expect_events(0, event_bit(MSA_EV_Q_DENY) | ERROR_EVENTS | REFCOMP_FMT_EVENT);
  refcomp_end(0);
endtask

// the first frame after reset and after a frame with ENABLE 0
task automatic test_refcomp_first_frame();
  msa_cfg_t cfg = comp_cfg(384, 12, 3);
  msa_cfg_t off = cfg;
  refcomp_frame dropped;
  logic [31:0] status;
  refcomp_begin();
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[4] == 1'b0, "STATUS.REF_VALID set before the first frame");
  refcomp_run(refcomp_new("first", cfg, 0, FILTER_NONE, 1));
  refcomp_run(refcomp_new("second", cfg, 1, FILTER_ALL, 1));
  off.enable = 0;
  dropped = refcomp_new("disabled", off, 2, FILTER_NONE, 0);
  dropped.expect_kind = EXPECT_NONE;
  refcomp_run(dropped);
  refcomp_run(refcomp_new("enabled", cfg, 3, FILTER_NONE, 1));
  refcomp_run(refcomp_new("enabled_next", cfg, 4, FILTER_ALL, 1));
  refcomp_end(0);
endtask

// DMA_LIMIT at 1 and 15 in compressed frames
task automatic test_refcomp_limits();
  int la;
  int wr;
  msa_cfg_t cfg = comp_cfg(1024, 12, 3);
  refcomp_frame frames[$];
  if (!$value$plusargs("la=%d", la)) la = 1;
  if (!$value$plusargs("wr=%d", wr)) wr = 1;
  cfg.la_max = 4'(la);
  cfg.wr_max = 4'(wr);
  refcomp_begin();
  for (int i = 0; i < 3; i++) begin
    refcomp_frame f = refcomp_new($sformatf("limits%0d", i), cfg, i, i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    refcomp_run(f);
    frames.push_back(f);
  end
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    $display("%s: LA_MAX %0d WR_MAX %0d, at most %0d reads, %0d writes and %0d bursts outstanding", frames[i].name,
             la, wr, r.max_reads_outstanding, r.max_writes_outstanding, r.max_outstanding);
  end
  refcomp_end(0);
endtask

// power of the encoder, the decoder and the length table
function automatic int refcomp_power_index(string path);
  int found = -1;
  foreach (power_name[i]) begin
    if (contains(power_name[i], path)) begin
      tb_check(found < 0, $sformatf("more than one power monitor under %s", path));
      found = i;
    end
  end
  tb_check(found >= 0, $sformatf("no power monitor under %s", path));
  return found;
endfunction

task automatic test_refcomp_power();
  msa_cfg_t cfg = comp_cfg(256, 12, 3);
  bit comp[7] = '{0, 0, 1, 1, 1, 1, 1};
  bit tnr_on[7] = '{1, 1, 1, 1, 0, 1, 1};
  msa_filter_e filter[7] = '{FILTER_NONE, FILTER_ALL, FILTER_NONE, FILTER_ALL, FILTER_NONE, FILTER_NONE, FILTER_ALL};
  int encoder = refcomp_power_index("u_refdma.u_wr.u_enc_gate.");
  int decoder = refcomp_power_index("u_refdma.u_rd.u_dec_gate.");
  int table_ram = refcomp_power_index("u_refdma.u_length_table.");
  refcomp_begin();
  cfg.stats_en = 1;
  if (encoder < 0 || decoder < 0 || table_ram < 0) begin
    refcomp_end(0);
    return;
  end
  for (int i = 0; i < 7; i++) begin
    msa_cfg_t c = cfg;
    refcomp_frame f;
    c.ref_comp = comp[i];
    c.tnr_en = tnr_on[i];
    f = refcomp_new($sformatf("power%0d", i), c, i, filter[i], tnr_on[i]);
    f.vblank = 3000;
    power_sizes.push_back(f.width * f.height);
    fork
      refcomp_run(f);
      begin
        longint unsigned sofs = in_sof_count;
        while (in_sof_count == sofs) @(posedge aclk);
        power_clear_window();
        power_in_window = 1;
        @(power_frame_end);
        power_in_window = 0;
      end
    join
    $display("%s: REF_COMP %0d TNR_EN %0d, %s: encoder gate %0d, decoder gate %0d, length table %0d", f.name,
             comp[i], tnr_on[i], filter_name(filter[i]), power_window[encoder], power_window[decoder],
             power_window[table_ram]);
    if (!comp[i] || !tnr_on[i]) begin
      tb_check(power_window[encoder] == 0 && power_window[decoder] == 0 && power_window[table_ram] == 0,
               $sformatf("%s: encoder %0d, decoder %0d, table %0d in a frame that stops them", f.name,
                         power_window[encoder], power_window[decoder], power_window[table_ram]));
    end else begin
      tb_check(power_window[encoder] != 0 && power_window[table_ram] != 0,
               $sformatf("%s: the encoder (%0d) or the table (%0d) idle in a compressed frame", f.name,
                         power_window[encoder], power_window[table_ram]));
      if (filter[i] == FILTER_NONE)
        tb_check(power_window[decoder] == 0, $sformatf("%s: decoder gate enabled for %0d clocks without filtering",
                                                       f.name, power_window[decoder]));
      else
        tb_check(power_window[decoder] != 0, $sformatf("%s: the decoder gate never opened", f.name));
    end
  end
  power_report("reference compression power");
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
  refcomp_end(0);
endtask

function automatic bit is_refcomp_err_test(string name);
  return name inside {"refcomp_read_error_first", "refcomp_read_error_last", "refcomp_write_error",
                      "refcomp_read_error_row0", "refcomp_read_write_error",
                      "refcomp_format_width", "refcomp_format_long", "refcomp_format_short", "refcomp_mode_change",
                      "refcomp_bad_mid_row", "refcomp_reset_core", "refcomp_reset_apb", "refcomp_q",
                      "refcomp_first_frame", "refcomp_limits", "refcomp_power"};
endfunction

task automatic run_refcomp_err_test(string name);
  if (!FRONT) begin
    tb_error($sformatf("%s runs on the front variant only", name));
    return;
  end
  case (name)
    // one call for every kind, so that the error test is compiled once
    "refcomp_read_error_first", "refcomp_read_error_last", "refcomp_write_error", "refcomp_read_error_row0",
    "refcomp_read_write_error": begin
      string kind = name == "refcomp_read_error_first" ? "read_first" : name == "refcomp_read_error_last" ?
          "read_last" : name == "refcomp_read_error_row0" ? "read_row0" : name == "refcomp_read_write_error" ?
          "read_write" : "write";
      fork test_refcomp_axi_error(kind); join
    end
    "refcomp_format_width", "refcomp_format_long", "refcomp_format_short": begin
      string kind = name.substr(15, name.len() - 1);
      fork test_refcomp_format(kind); join
    end
    "refcomp_mode_change": fork test_refcomp_mode_change(); join
    "refcomp_bad_mid_row": fork test_refcomp_bad_mid_row(); join
    "refcomp_reset_core": fork test_refcomp_reset_core(); join
    "refcomp_reset_apb": fork test_refcomp_reset_apb(); join
    "refcomp_q": fork test_refcomp_q(); join
    "refcomp_first_frame": fork test_refcomp_first_frame(); join
    "refcomp_limits": fork test_refcomp_limits(); join
    "refcomp_power": fork test_refcomp_power(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
