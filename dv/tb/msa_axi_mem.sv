module msa_axi_mem (
    input  logic                  clk,
    input  logic                  rst_n,
    input  msa_pkg::msa_axi_req_t req,
    output msa_pkg::msa_axi_rsp_t rsp
);
  import msa_pkg::*;
  import msa_model_pkg::*;
  import msa_tb_pkg::*;

  int unsigned read_latency_min = 50;
  int unsigned read_latency_max = 1000;
  int unsigned write_latency_min = 50;
  int unsigned write_latency_max = 1000;
  int unsigned ready_permille = 900;
  int unsigned beat_permille = 950;
  // in compressed frames, flag a write of a row before every read of the row has returned
  bit comp_order_check = 1;
  // AWREADY and WREADY low while set
  bit hold_writes;

  typedef struct {
    logic [MSA_AXI_ID_W-1:0] id;
    logic [31:0]             addr;
    int                      len;
    longint unsigned         due;
    bit                      error;
    int                      frame;
    int                      row;
    int                      burst;
    logic [127:0]            data[$];
  } burst_t;

  typedef struct {
    logic [MSA_AXI_DATA_W-1:0] data;
    logic [MSA_AXI_STRB_W-1:0] strb;
    logic                      last;
    longint unsigned           cycle;
  } wbeat_t;

  logic [127:0] words[longint unsigned];
  msa_ref_frame frames[$];
  int current = -1;
  bit current_closed;

  burst_t read_q[16][$];
  burst_t aw_q[$];
  wbeat_t w_q[$];
  burst_t b_q[16][$];
  int id_owner[16];
  int read_bursts;
  int write_bursts;
  int r_id;
  int r_beat;
  bit r_busy;
  bit b_busy;
  int b_id;
  int w_beat;
  longint unsigned ar_since;
  bit ar_waiting;
  longint unsigned aw_since;
  bit aw_waiting;
  int violations;

  // settings

  function automatic void set_latency(int unsigned read_min, int unsigned read_max, int unsigned write_min,
                                      int unsigned write_max);
    read_latency_min = read_min;
    read_latency_max = read_max;
    write_latency_min = write_min;
    write_latency_max = write_max;
  endfunction

  function automatic void expect_frame(msa_ref_frame frame);
    axi_frames.push_back(frame);
  endfunction

  // memory contents

  // unwritten memory holds an address pattern, so reading it never looks like a written reference
  function automatic logic [127:0] blank_word(longint unsigned index);
    logic [31:0] seed = 32'(index) * 32'h9E37_79B9;
    return {seed, ~seed, seed ^ 32'h5A5A_A5A5, seed + 32'h1234_5678};
  endfunction

  function automatic logic [127:0] peek_word(longint unsigned addr);
    longint unsigned index = addr >> 4;
    return words.exists(index) ? words[index] : blank_word(index);
  endfunction

  function automatic logic [15:0] peek_code(longint unsigned addr);
    logic [127:0] word = peek_word(addr);
    return word[16*int'(addr[3:1])+:16];
  endfunction

  function automatic void poke_code(longint unsigned addr, logic [15:0] code);
    logic [127:0] word = peek_word(addr);
    word[16*int'(addr[3:1])+:16] = code;
    words[addr>>4] = word;
  endfunction

  function automatic void snapshot(msa_ref_frame frame, output logic [15:0] codes[]);
    codes = new[frame.width * frame.height];
    for (int row = 0; row < frame.height; row++)
      for (int col = 0; col < frame.width; col++)
        codes[row*frame.width+col] = peek_code(frame.read_base + longint'(row) * frame.stride + 2 * longint'(col));
  endfunction

  // compressed frames

  function automatic void take_rows(msa_ref_frame frame, longint unsigned base, output logic [127:0] rows[]);
    int beats = frame.row_beats();
    rows = new[frame.height * beats];
    for (int row = 0; row < frame.height; row++)
      for (int j = 0; j < beats; j++) rows[row*beats+j] = peek_word(base + longint'(row) * frame.stride + 16 * j);
  endfunction

  // the rows a compressed frame left, once its traffic has ended
  function automatic void comp_take_image(msa_ref_frame frame);
    take_rows(frame, frame.base, frame.image);
    frame.image_taken = 1;
  endfunction

  function automatic void order_violation(msa_ref_frame f, string text);
    f.order_violations++;
    violation($sformatf("AXI order: %s %s", f.name, text));
  endfunction

  // rows in order, the bursts of a row from 0 in order, each but the last of 16 beats
  function automatic void comp_read(msa_ref_frame f, int row, int burst, int beats);
    int last_row = f.comp_next_row - 1;
    check_sequence(f, "read", row, burst, last_row, f.comp_next_burst,
                        burst == 0 || f.row_read_beats[row] == 16 * burst);
    if (!f.mc && f.row_writes[row] != 0) order_violation(f, $sformatf("reads row %0d after a write to it", row));
    f.comp_next_row = row + 1;
    f.comp_next_burst = burst + 1;
    f.row_reads[row]++;
    f.row_read_beats[row] += beats;
  endfunction

  function automatic void check_sequence(msa_ref_frame f, string kind, int row, int burst, int last_row,
                                              int next_burst, bit previous_full);
    bit in_order = (row == last_row && burst == next_burst && previous_full) || (row == last_row + 1 && burst == 0);
    if (!in_order)
      violation($sformatf("AXI %s of %s row %0d burst %0d out of order after row %0d burst %0d", kind, f.name, row,
                          burst, last_row, next_burst - 1));
  endfunction

  function automatic void comp_write(msa_ref_frame f, int row, int burst, int beats);
    bit filtering = f.seen_read0 && f.read_error_cycle < 0 && f.write_error_cycle < 0;
    int last_row = f.comp_next_write_row - 1;
    check_sequence(f, "write", row, burst, last_row, f.comp_next_write_burst,
                        burst == 0 || (f.row_write_open[row] && f.row_write_beats[row] == 16 * burst));
    // a frame that has stopped filtering may write a row whose reads are still outstanding
    if (comp_order_check && filtering && !f.order_relaxed && f.row_returned[row] < f.row_reads[row])
      order_violation(f, $sformatf("writes row %0d while %0d of its reads are outstanding", row,
                                   f.row_reads[row] - f.row_returned[row]));
    if (f.row_writes[row] == 0) begin
      f.row_first_write[row] = longint'(aw_since);
      f.row_returned_at_write[row] = f.row_returned[row];
      if (comp_order_check && filtering && !f.order_relaxed) begin
        if (f.row_reads[row] == 0) order_violation(f, $sformatf("writes row %0d before reading it", row));
        else if (f.row_last_return[row] >= longint'(aw_since))
          order_violation(f, $sformatf("requests a write of row %0d at cycle %0d, not after its last read returned at cycle %0d",
                                       row, aw_since, f.row_last_return[row]));
      end
    end
    f.comp_next_write_row = row + 1;
    f.comp_next_write_burst = burst + 1;
    f.row_write_open[row] = (beats == 16);
    f.row_writes[row]++;
    f.row_write_beats[row] += beats;
  endfunction

  // the model's lengths and raw starts of the rows a compressed frame writes
  function automatic void comp_set_table(msa_ref_frame f, logic [15:0] codes[]);
    logic [15:0] row_codes[];
    logic [127:0] beats[];
    f.lengths = new[f.height];
    f.raw_starts = new[f.height];
    row_codes = new[f.width];
    for (int row = 0; row < f.height; row++) begin
      for (int col = 0; col < f.width; col++) row_codes[col] = codes[row*f.width+col];
      msa_model_ref_encode_row(row_codes, beats, f.lengths[row], f.raw_starts[row]);
    end
    f.table_set = 1;
  endfunction

  // the frame whose rows a compressed frame reads: the one before it, complete and compressed
  function automatic msa_ref_frame comp_stored(msa_ref_frame f);
    int index = -1;
    foreach (frames[i]) if (frames[i] == f) index = i;
    if (index <= 0) begin
      tb_error($sformatf("%s reads a compressed reference, but no frame before it wrote one", f.name));
      return null;
    end
    if (!frames[index-1].comp || frames[index-1].abandoned || !frames[index-1].table_set) begin
      tb_error($sformatf("%s reads a compressed reference, but %s before it is %s", f.name, frames[index-1].name,
                         !frames[index-1].comp ? "uncompressed" : frames[index-1].abandoned ? "cut by a reset" :
                         "not yet known to the model"));
      return null;
    end
    if (frames[index-1].base != f.read_base)
      tb_error($sformatf("%s reads the buffer at %08h, but %s before it wrote the one at %08h", f.name, f.read_base,
                         frames[index-1].name, frames[index-1].base));
    return frames[index-1];
  endfunction

  // the codes a compressed frame reads, decoded from the rows it found with the table of the stored frame
  function automatic void comp_prev_ref(msa_ref_frame f, output logic [15:0] codes[]);
    msa_ref_frame stored = comp_stored(f);
    int beats = f.row_beats();
    logic [127:0] row_beats[];
    logic [15:0] row_codes[];
    msa_model_fmt_t result;
    codes = new[f.width * f.height];
    if (stored == null) return;
    row_beats = new[beats];
    for (int row = 0; row < f.height; row++) begin
      for (int j = 0; j < beats; j++) row_beats[j] = f.prev_rows[row*beats+j];
      result = msa_model_ref_decode_row(row_beats, f.width, stored.lengths[row], stored.raw_starts[row], row_codes);
      if (result.kind != MSA_MODEL_FMT_NONE)
        tb_error($sformatf("%s: stored row %0d of %s does not decode (format error %0d at pixel %0d)", f.name, row,
                           stored.name, result.kind, result.pixel));
      for (int col = 0; col < f.width; col++) codes[row*f.width+col] = row_codes[col];
    end
  endfunction

  // A finished compressed frame against the model's encoding of the codes it wrote: its stored rows
  // bit for bit, the beats of every row and the byte counts, and the reads of a frame that filters
  // against the table of the stored frame. A bad frame writes only the rows it sent.
  function automatic void comp_check_frame(msa_ref_frame f, logic [15:0] codes[], msa_filter_e filter,
                                           int rows_sent);
    msa_ref_frame stored;
    int beats = f.row_beats();
    int wrong_rows = 0;
    int wrong_lengths = 0;
    int wrong_reads = 0;
    int early_writes = 0;
    longint written_expected = 0;
    longint read_expected = 0;
    logic [15:0] row_codes[];
    logic [127:0] row_beats[];
    int length;
    int raw_start;
    checks++;
    if (!f.comp) begin
      tb_error($sformatf("%s: compressed check of an uncompressed frame", f.name));
      return;
    end
    if (f.abandoned) begin
      int rows_written = 0;
      foreach (f.row_writes[row]) rows_written += (f.row_writes[row] != 0);
      $display("%s: cut by a core reset after writes to %0d rows, %0d bytes; its rows are not compared", f.name,
               rows_written, f.write_bytes);
      return;
    end
    if (!f.started) begin
      tb_error($sformatf("%s: a compressed frame that never accessed the reference", f.name));
      return;
    end
    if (codes.size() != f.width * f.height) begin
      tb_error($sformatf("%s: %0d expected codes for %0dx%0d", f.name, codes.size(), f.width, f.height));
      return;
    end
    comp_set_table(f, codes);
    if (!f.image_taken) begin
      if (current >= 0 && frames[current] == f && axi_outstanding == 0) comp_take_image(f);
      else begin
        tb_error($sformatf("%s: its stored rows were not taken before a later frame", f.name));
        return;
      end
    end

    // stored rows and written beats
    row_codes = new[f.width];
    for (int row = 0; row < f.height; row++) begin
      if (row >= rows_sent) begin
        if (f.row_writes[row] != 0) begin
          wrong_lengths++;
          if (wrong_lengths <= 6) tb_error($sformatf("%s: row %0d written, but only %0d rows sent", f.name, row,
                                                     rows_sent));
        end
        continue;
      end
      for (int col = 0; col < f.width; col++) row_codes[col] = codes[row*f.width+col];
      msa_model_ref_encode_row(row_codes, row_beats, length, raw_start);
      written_expected += 16 * length;
      foreach (row_beats[j]) begin
        if (f.image[row*beats+j] !== row_beats[j]) begin
          wrong_rows++;
          if (wrong_rows <= 6)
            tb_error($sformatf("%s: row %0d beat %0d of %0d (raw start %0d) stored %032h, expected %032h", f.name,
                               row, j, length, raw_start, f.image[row*beats+j], row_beats[j]));
          break;
        end
      end
      if (f.row_write_beats[row] != length || f.row_writes[row] != msa_model_ref_bursts(length)) begin
        wrong_lengths++;
        if (wrong_lengths <= 6)
          tb_error($sformatf("%s: row %0d written in %0d bursts of %0d beats in all, expected %0d beats", f.name, row,
                             f.row_writes[row], f.row_write_beats[row], length));
      end
    end
    tb_check(f.write_bytes == written_expected, $sformatf("%s: %0d bytes written, expected 16 x sum of L = %0d",
                                                          f.name, f.write_bytes, written_expected));

    // reads against the stored table
    if (filter == FILTER_NONE) begin
      tb_check(f.read_bytes == 0, $sformatf("%s: %0d bytes read by a frame that does not filter", f.name,
                                            f.read_bytes));
    end else begin
      stored = comp_stored(f);
      if (stored != null) begin
        for (int row = 0; row < f.height; row++) begin
          int old_length = f.reads_burst(row, 0) ? stored.lengths[row] : 0;
          read_expected += 16 * old_length;
          bit ok = (filter == FILTER_ALL) ?
              (f.row_read_beats[row] == old_length && f.row_reads[row] == msa_model_ref_bursts(old_length)) :
              (f.row_read_beats[row] <= old_length);
          if (!ok) begin
            wrong_reads++;
            if (wrong_reads <= 6)
              tb_error($sformatf("%s: row %0d read in %0d bursts of %0d beats in all, stored with %0d beats", f.name,
                                 row, f.row_reads[row], f.row_read_beats[row], old_length));
          end
          if (filter == FILTER_ALL && comp_order_check && !f.order_relaxed &&
              f.row_returned_at_write[row] != msa_model_ref_bursts(old_length)) begin
            early_writes++;
            if (early_writes <= 6)
              order_violation(f, $sformatf("wrote row %0d when %0d of its %0d reads had returned", row,
                                           f.row_returned_at_write[row], msa_model_ref_bursts(old_length)));
          end
        end
        if (filter == FILTER_ALL)
          tb_check(f.read_bytes == read_expected, $sformatf("%s: %0d bytes read, expected 16 x sum of L = %0d",
                                                            f.name, f.read_bytes, read_expected));
        else
          tb_check(f.read_bytes <= read_expected, $sformatf("%s: %0d bytes read, more than the %0d stored", f.name,
                                                            f.read_bytes, read_expected));
      end
    end
    if (wrong_rows > 6) tb_error($sformatf("%s: %0d stored rows differ from the model", f.name, wrong_rows));
    if (wrong_lengths > 6) tb_error($sformatf("%s: %0d rows written with the wrong length", f.name, wrong_lengths));
    if (wrong_reads > 6) tb_error($sformatf("%s: %0d rows read with the wrong length", f.name, wrong_reads));
    $display("%s: compressed, %0d bytes written (model %0d), %0d read (model %0d), %0d rows differ, %0d order violations",
             f.name, f.write_bytes, written_expected, f.read_bytes, read_expected, wrong_rows, f.order_violations);
  endfunction

  // port rules

  function automatic void violation(string text);
    violations++;
    tb_error(text);
  endfunction

  function automatic void check_ax(msa_axi_ax_t ax, string channel);
    int bytes = (int'(ax.len) + 1) * 16;
    tb_check(ax.burst == MSA_AXI_BURST_INCR, $sformatf("AXI %s burst type %0d", channel, ax.burst));
    tb_check(ax.size == 3'd4, $sformatf("AXI %s size %0d", channel, ax.size));
    tb_check(ax.len <= 8'd15, $sformatf("AXI %s length %0d beats", channel, ax.len + 1));
    tb_check(ax.addr[3:0] == 4'h0, $sformatf("AXI %s address %08h not aligned", channel, ax.addr));
    tb_check(int'(ax.addr[11:0]) + bytes <= 4096,
             $sformatf("AXI %s burst at %08h of %0d bytes crosses 4 KB", channel, ax.addr, bytes));
    tb_check(ax.lock == 0 && ax.cache == 0 && ax.prot == 0 && ax.qos == 0,
             $sformatf("AXI %s lock, cache, prot or qos not zero", channel));
  endfunction

  // The frame of a request. Every frame starts at row 0, burst 0 of its reference, and a frame
  // reads that burst before it writes it, so a request there opens the next frame unless the
  // current one has not yet used it in that direction.
  function automatic int frame_of(bit write, logic [31:0] addr);
    bit open_next;
    msa_ref_frame frame;
    if (axi_frames.size() != 0 && longint'(addr) == first_address(axi_frames[0], write))
      open_next = current < 0 || current_closed || !owns(frames[current], write, addr);
    if (!open_next) begin
      if (current < 0 || current_closed) begin
        violation($sformatf("AXI %s at %08h with no frame expected to access the reference", write ? "write" : "read",
                            addr));
        return -1;
      end
      return current;
    end
    tb_check(axi_outstanding == 0,
             $sformatf("AXI: %s opens frame %s while %0d bursts of the previous frame are outstanding",
                       write ? "write" : "read", axi_frames[0].name, axi_outstanding));
    if (current >= 0 && !current_closed && frames[current].abandoned == 0) begin
      $display("reference frame %s ended: read %0d bytes, wrote %0d bytes", frames[current].name,
               frames[current].read_bytes, frames[current].write_bytes);
      if (frames[current].comp) comp_take_image(frames[current]);
    end
    frame = axi_frames.pop_front();
    snapshot(frame, frame.prev_ref);
    if (frame.comp) take_rows(frame, frame.read_base, frame.prev_rows);
    frame.started = 1;
    frame.start_cycle = cycle;
    frames.push_back(frame);
    current = frames.size() - 1;
    current_closed = 0;
    $display("reference frame %s starts at cycle %0d with a %s", frame.name, cycle, write ? "write" : "read");
    return current;
  endfunction

  // the first burst a frame writes, or reads when it filters
  function automatic longint unsigned first_address(msa_ref_frame frame, bit write);
    if (write) return frame.base;
    return frame.read_base + longint'(frame.r0) * frame.stride + (frame.comp ? 0 : 256 * longint'(frame.b0));
  endfunction

  // a burst that the frame has still to request in that direction; an in-place frame never reads a
  // burst after writing it
  function automatic bit owns(msa_ref_frame frame, bit write, logic [31:0] addr);
    longint unsigned base = write ? frame.base : frame.read_base;
    longint offset = longint'(addr) - longint'(base);
    int row;
    int burst;
    int index;
    if (offset < 0 || frame.stride == 0 || offset % 256 != 0) return 0;
    row = int'(offset / longint'(frame.stride));
    burst = int'((offset % longint'(frame.stride)) / 256);
    if (row >= frame.height || burst >= frame.bursts) return 0;
    index = row * frame.bursts + burst;
    if (write) return !frame.write_issued[index];
    if (!frame.reads_burst(row, burst) || frame.read_issued[index]) return 0;
    return frame.mc || !frame.write_issued[index];
  endfunction

  // position of a burst in its frame: raster index, or -1
  function automatic int locate(msa_ref_frame frame, msa_axi_ax_t ax, string channel, output int row,
                                output int burst);
    longint unsigned base = (channel == "read") ? frame.read_base : frame.base;
    longint offset = longint'(ax.addr) - longint'(base);
    longint in_row;
    row = -1;
    burst = -1;
    if (offset < 0 || frame.stride == 0) begin
      violation($sformatf("AXI %s at %08h below the buffer at %08h of %s", channel, ax.addr, base, frame.name));
      return -1;
    end
    row = int'(offset / longint'(frame.stride));
    in_row = offset % longint'(frame.stride);
    burst = int'(in_row / 256);
    if (row >= frame.height || in_row % 256 != 0 || burst >= frame.bursts) begin
      violation($sformatf("AXI %s at %08h is not a burst start of %s (row %0d, offset %0d in the row)", channel,
                          ax.addr, frame.name, row, in_row));
      return -1;
    end
    if (channel == "read" && !frame.reads_burst(row, burst)) begin
      violation($sformatf("AXI read of %s row %0d burst %0d outside its needed rows %0d to %0d and bursts %0d to %0d",
                          frame.name, row, burst, frame.r0, frame.r1, frame.b0, frame.b1));
      return -1;
    end
    if (!frame.comp)
      tb_check(int'(ax.len) + 1 == frame.burst_beats(burst),
               $sformatf("AXI %s of %s row %0d burst %0d has %0d beats, expected %0d", channel, frame.name, row, burst,
                         ax.len + 1, frame.burst_beats(burst)));
    return row * frame.bursts + burst;
  endfunction

  function automatic void take_id(logic [MSA_AXI_ID_W-1:0] id, bit write, int frame);
    if (id_owner[id] != 0)
      violation($sformatf("AXI %s reuses ID %0d while a %s with that ID is outstanding", write ? "write" : "read", id,
                          id_owner[id] == 1 ? "read" : "write"));
    id_owner[id] = write ? 2 : 1;
    axi_outstanding++;
    if (!write) axi_reads_outstanding++;
    else axi_writes_outstanding++;
    tb_check(axi_outstanding <= 16, $sformatf("AXI: %0d bursts outstanding", axi_outstanding));
    if (frame >= 0) begin
      msa_ref_frame f = frames[frame];
      if (axi_reads_outstanding > f.max_reads_outstanding) f.max_reads_outstanding = axi_reads_outstanding;
      if (axi_writes_outstanding > f.max_writes_outstanding) f.max_writes_outstanding = axi_writes_outstanding;
      if (axi_outstanding > f.max_outstanding) f.max_outstanding = axi_outstanding;
      if (write) begin
        tb_check(axi_writes_outstanding <= f.wr_limit,
                 $sformatf("AXI: %0d writes outstanding with WR_MAX %0d", axi_writes_outstanding, f.wr_limit));
        tb_check(axi_outstanding <= 15, "AXI: a write took the last free tracker entry");
      end else begin
        tb_check(axi_reads_outstanding <= f.la_limit + 1,
                 $sformatf("AXI: %0d reads outstanding with LA_MAX %0d and one demand read", axi_reads_outstanding,
                           f.la_limit));
        if (axi_outstanding == 16) f.full_tracker_reads++;
      end
    end
  endfunction

  function automatic void free_id(logic [MSA_AXI_ID_W-1:0] id, bit write);
    if (id_owner[id] != (write ? 2 : 1))
      violation($sformatf("AXI %s response with ID %0d, which has no outstanding %s", write ? "write" : "read", id,
                          write ? "write" : "read"));
    id_owner[id] = 0;
    if (axi_outstanding != 0) axi_outstanding--;
    if (!write && axi_reads_outstanding != 0) axi_reads_outstanding--;
    if (write && axi_writes_outstanding != 0) axi_writes_outstanding--;
  endfunction

  // latencies, ready and response order from a stream of the memory's own
  msa_draw responses;

  function automatic int unsigned response_range(int unsigned low, int unsigned high);
    if (responses == null) responses = stream("memory");
    return responses.urange(low, high);
  endfunction

  function automatic void accept_read(msa_axi_ax_t ax);
    burst_t burst;
    int index;
    check_ax(ax, "read");
    burst.id = ax.id;
    burst.addr = ax.addr;
    burst.len = int'(ax.len);
    burst.due = cycle + longint'(response_range(read_latency_min, read_latency_max));
    burst.frame = frame_of(0, ax.addr);
    burst.row = -1;
    burst.burst = -1;
    burst.error = 0;
    if (burst.frame >= 0) begin
      automatic msa_ref_frame f = frames[burst.frame];
      index = locate(f, ax, "read", burst.row, burst.burst);
      if (index >= 0 && index == f.first_read_index()) f.seen_read0 = 1;
      if (index >= 0 && f.comp) comp_read(f, burst.row, burst.burst, burst.len + 1);
      if (index >= 0) begin
        if (!f.comp)
          tb_check(index == f.next_read, $sformatf("AXI read of %s row %0d burst %0d out of raster order (expected #%0d)",
                                                   f.name, burst.row, burst.burst, f.next_read));
        tb_check(!f.read_issued[index], $sformatf("AXI: %s row %0d burst %0d read twice", f.name, burst.row,
                                                  burst.burst));
        if (!f.mc)
          tb_check(!f.write_issued[index], $sformatf("AXI: %s row %0d burst %0d read after its write", f.name,
                                                     burst.row, burst.burst));
        f.read_issued[index] = 1;
        f.next_read = f.read_after(burst.row, burst.burst);
        burst.error = (burst.row == f.read_error_row && burst.burst == f.read_error_burst);
      end
      f.reads++;
      // a request that was already waiting when the error response was taken must be held
      if ((f.read_error_cycle >= 0 && longint'(ar_since) > f.read_error_cycle) ||
          (f.write_error_cycle >= 0 && longint'(ar_since) > f.write_error_cycle)) begin
        f.late_reads++;
        violation($sformatf("AXI: %s requests row %0d burst %0d (valid since cycle %0d) after an error response",
                            f.name, burst.row, burst.burst, ar_since));
      end
    end
    take_id(ax.id, 0, burst.frame);
    read_bursts++;
    read_q[burst.id].push_back(burst);
  endfunction

  function automatic void accept_write(msa_axi_ax_t ax);
    burst_t burst;
    int index;
    check_ax(ax, "write");
    burst.id = ax.id;
    burst.addr = ax.addr;
    burst.len = int'(ax.len);
    burst.frame = frame_of(1, ax.addr);
    burst.row = -1;
    burst.burst = -1;
    burst.error = 0;
    if (burst.frame >= 0) begin
      automatic msa_ref_frame f = frames[burst.frame];
      index = locate(f, ax, "write", burst.row, burst.burst);
      if (index == 0) f.seen_write0 = 1;
      if (index >= 0 && f.comp) comp_write(f, burst.row, burst.burst, burst.len + 1);
      if (index >= 0) begin
        if (!f.comp)
          tb_check(index == f.next_write, $sformatf("AXI write of %s row %0d burst %0d out of raster order (expected #%0d)",
                                                    f.name, burst.row, burst.burst, f.next_write));
        tb_check(!f.write_issued[index], $sformatf("AXI: %s row %0d burst %0d written twice", f.name, burst.row,
                                                   burst.burst));
        f.write_issued[index] = 1;
        f.next_write = index + 1;
        burst.error = (burst.row == f.write_error_row && burst.burst == f.write_error_burst);
      end
      f.writes++;
    end
    take_id(ax.id, 1, burst.frame);
    write_bursts++;
    aw_q.push_back(burst);
  endfunction

  // one W beat against the oldest write address
  function automatic void take_wbeat(wbeat_t beat);
    burst_t burst = aw_q[0];
    tb_check(beat.strb == '1, $sformatf("AXI WSTRB %04h on beat %0d of the burst at %08h", beat.strb, w_beat,
                                        burst.addr));
    tb_check(beat.last == (w_beat == burst.len),
             $sformatf("AXI WLAST %0d on beat %0d of a %0d-beat burst", beat.last, w_beat, burst.len + 1));
    axi_write_bytes += 16;
    axi_w_pixels += 8;
    if (burst.frame >= 0 && burst.row >= 0) begin
      automatic msa_ref_frame f = frames[burst.frame];
      int first = burst.row * f.width + 128 * burst.burst + 8 * w_beat;
      f.write_bytes += 16;
      f.w_cycles.push_back(longint'(beat.cycle));
      for (int k = 0; k < 8; k++) begin
        if (!f.comp && 128 * burst.burst + 8 * w_beat + k < f.width) begin
          tb_check(!f.written_mask[first+k], $sformatf("AXI: %s pixel %0d written twice", f.name, first + k));
          f.written[first+k] = beat.data[16*k+:16];
          f.written_mask[first+k] = 1;
        end
      end
    end
    aw_q[0].data.push_back(beat.data);
    if (w_beat == burst.len) begin
      burst = aw_q.pop_front();
      burst.due = cycle + longint'(response_range(write_latency_min, write_latency_max));
      b_q[burst.id].push_back(burst);
      w_beat = 0;
    end else w_beat++;
  endfunction

  function automatic void reset_state();
    foreach (read_q[i]) read_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    foreach (id_owner[i]) id_owner[i] = 0;
    aw_q.delete();
    w_q.delete();
    r_busy = 0;
    b_busy = 0;
    w_beat = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    axi_writes_outstanding = 0;
    axi_reads_outstanding = 0;
    axi_outstanding = 0;
    // bursts of an abandoned frame never complete, so the next request opens a new frame
    if (current >= 0 && !current_closed) begin
      frames[current].abandoned = 1;
      current_closed = 1;
      $display("reference frame %s abandoned by the core reset at cycle %0d", frames[current].name, cycle);
    end
  endfunction

  initial rsp = '0;

  always @(posedge clk) begin
    msa_axi_rsp_t next;
    next = rsp;
    if (!rst_n) begin
      reset_state();
      next = '0;
    end else begin
      if (req.ar_valid || req.aw_valid || req.w_valid) axi_requests++;
      if (axi_quiet && (req.ar_valid || req.aw_valid))
        violation($sformatf("AXI %s request between the end of a frame and the next start of frame",
                            req.ar_valid ? "read" : "write"));
      if (axi_forbidden && (req.ar_valid || req.aw_valid || req.w_valid))
        violation("AXI request around a frame with TNR_EN clear");

      // read address
      if (req.ar_valid && !ar_waiting) ar_since = cycle;
      if (req.ar_valid && rsp.ar_ready) begin
        accept_read(req.ar);
        ar_waiting = 0;
      end else ar_waiting = req.ar_valid;
      next.ar_ready = response_range(0, 999) < ready_permille;

      // read data, whole bursts, in any order between ids
      if (r_busy && rsp.r_valid && req.r_ready) begin
        automatic burst_t burst = read_q[r_id][0];
        axi_read_bytes += 16;
        if (burst.frame >= 0) begin
          automatic msa_ref_frame f = frames[burst.frame];
          f.read_bytes += 16;
          if (burst.error && r_beat == 0) begin
            f.read_errors++;
            if (f.read_error_cycle < 0) begin
              // The count of the output frame in progress belongs to the frame before when the
              // response comes ahead of this frame's first beat. tnr_expect takes the frame's own
              // count from the running total.
              f.read_error_cycle = cycle;
              f.out_at_read_error = out_frame_beats;
              f.out_total_at_read_error = out_beats.size();
            end
          end
        end
        if (r_beat == burst.len) begin
          if (burst.frame >= 0 && burst.row >= 0 && frames[burst.frame].comp) begin
            frames[burst.frame].row_returned[burst.row]++;
            frames[burst.frame].row_last_return[burst.row] = cycle;
          end
          void'(read_q[r_id].pop_front());
          free_id(4'(r_id), 0);
          r_busy = 0;
        end else r_beat++;
      end
      if (!r_busy) begin
        automatic int ready_ids[$];
        for (int id = 0; id < 16; id++)
          if (read_q[id].size() != 0 && read_q[id][0].due <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() != 0) begin
          r_id = ready_ids[response_range(0, ready_ids.size() - 1)];
          r_beat = 0;
          r_busy = 1;
        end
      end
      // a beat on offer stays until it is taken
      if (r_busy && (!rsp.r_valid || req.r_ready)) begin
        automatic burst_t burst = read_q[r_id][0];
        next.r_valid = response_range(0, 999) < beat_permille;
        next.r.id = burst.id;
        next.r.data = burst.error ? {4{32'hDEAD_BEEF}} : peek_word(longint'(burst.addr) + 16 * r_beat);
        next.r.resp = burst.error ? ((burst.frame >= 0) ? frames[burst.frame].error_resp : 2'b10) : 2'b00;
        next.r.last = (r_beat == burst.len);
      end
      if (!r_busy) next.r_valid = 1'b0;

      // write address and data, data in address order
      if (req.aw_valid && !aw_waiting) aw_since = cycle;
      if (req.aw_valid && rsp.aw_ready) begin
        accept_write(req.aw);
        aw_waiting = 0;
      end else aw_waiting = req.aw_valid;
      next.aw_ready = (response_range(0, 999) < ready_permille) && !hold_writes;
      if (req.w_valid && rsp.w_ready) begin
        automatic wbeat_t beat;
        beat.data = req.w.data;
        beat.strb = req.w.strb;
        beat.last = req.w.last;
        beat.cycle = cycle;
        w_q.push_back(beat);
      end
      next.w_ready = (response_range(0, 999) < ready_permille) && !hold_writes;
      while (aw_q.size() != 0 && w_q.size() != 0) take_wbeat(w_q.pop_front());
      if (w_q.size() > 64) begin
        violation($sformatf("AXI: %0d W beats without a write address", w_q.size()));
        w_q.delete();
      end

      // write response
      if (b_busy && rsp.b_valid && req.b_ready) begin
        automatic burst_t burst = b_q[b_id].pop_front();
        // data lands with its response, so a read that overtakes the response sees the old
        // reference; a burst with an error response leaves memory as it was
        if (!burst.error) foreach (burst.data[j]) words[(longint'(burst.addr)>>4)+j] = burst.data[j];
        if (burst.frame >= 0 && burst.error) begin
          automatic msa_ref_frame f = frames[burst.frame];
          f.write_errors++;
          if (f.write_error_cycle < 0) begin
            f.write_error_cycle = cycle;
            f.out_at_write_error = out_frame_beats;
            f.out_total_at_write_error = out_beats.size();
          end
        end
        free_id(4'(b_id), 1);
        b_busy = 0;
      end
      if (!b_busy) begin
        automatic int ready_ids[$];
        for (int id = 0; id < 16; id++)
          if (b_q[id].size() != 0 && b_q[id][0].due <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() != 0) begin
          b_id = ready_ids[response_range(0, ready_ids.size() - 1)];
          b_busy = 1;
        end
      end
      next.b_valid = b_busy;
      if (b_busy) begin
        next.b.id = 4'(b_id);
        next.b.resp = b_q[b_id][0].error ? ((b_q[b_id][0].frame >= 0) ? frames[b_q[b_id][0].frame].error_resp :
                                            2'b10) : 2'b00;
      end

      // the head issues a pixel only when the write buffer of four bursts has room for it
      // the write buffer of a compressed frame counts beats, which this bound does not model
      if (axi_check_write_room && !(current >= 0 && frames[current].comp) && out_frame_beats > axi_w_pixels - axi_w_pixels_at_sof) begin
        automatic longint unsigned ahead = out_frame_beats - (axi_w_pixels - axi_w_pixels_at_sof);
        if (ahead > axi_write_room_worst) axi_write_room_worst = ahead;
        if (ahead > 4 * 128)
          violation($sformatf("%0d pixels of the frame sent, %0d more than were written, beyond the write buffer",
                              out_frame_beats, ahead));
      end
    end
    rsp <= next;
  end

  // requests hold until accepted
  a_ar_hold : assert property (@(posedge clk) disable iff (!rst_n) req.ar_valid && !rsp.ar_ready |=>
                               req.ar_valid && $stable(req.ar))
    else tb_error("AXI AR changed before it was accepted");
  a_aw_hold : assert property (@(posedge clk) disable iff (!rst_n) req.aw_valid && !rsp.aw_ready |=>
                               req.aw_valid && $stable(req.aw))
    else tb_error("AXI AW changed before it was accepted");
  a_w_hold : assert property (@(posedge clk) disable iff (!rst_n) req.w_valid && !rsp.w_ready |=>
                              req.w_valid && $stable(req.w))
    else tb_error("AXI W changed before it was accepted");
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
                             !$isunknown({req.ar_valid, req.aw_valid, req.w_valid, req.r_ready, req.b_ready}))
    else tb_error("AXI master handshake unknown");
endmodule
