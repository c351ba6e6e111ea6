// motion compensation: the review rows of the architecture, on frames checked against the model by
// a reference monitor of their own

// The memory model keeps no frame bookkeeping in these tests. The monitor below gives every request
// to a frame, and the model's two buffers stand for the DRAM.

class mctest_frame extends msa_tnr_frame;
  bit filters;
  bit read_buffer;
  bit write_buffer;
  bit entered;
  bit closed;
  int r0;
  int r1;
  int c0;
  int c1;
  bit window_empty;
  int read_lengths[];
  logic [15:0] prev[];
  bit skip_contents;

  // requests seen at the AXI ports
  longint read_bytes;
  longint write_bytes;
  int stray_requests;
  int order_faults;
  int row_read_bursts[];
  int row_read_beats[];
  int row_write_bursts[];
  int row_write_beats[];
  bit read_done[longint];
  bit write_done[longint];
  logic [127:0] words[longint];
  longint last_read = -1;
  longint last_write = -1;
  int max_reads;
  int max_writes;
  int max_total;
  longint first_request = -1;
  longint last_response = -1;

  // error responses, injected by address and seen at the ports
  longint error_read_addr = -1;
  longint error_write_addr = -1;
  int read_errors;
  int write_errors;
  longint read_error_cycle = -1;
  longint write_error_cycle = -1;
  longint out_total_at_read_error = -1;
  longint out_total_at_write_error = -1;
  int late_reads;

  function new(string name, msa_cfg_t pending);
    super.new(name, pending);
    row_read_bursts = new[height];
    row_read_beats = new[height];
    row_write_bursts = new[height];
    row_write_beats = new[height];
  endfunction
endclass

msa_model_dram_t mctest_dram;
// addresses of the two buffers, from the last frame that wrote the reference
msa_cfg_t mctest_layout;
mctest_frame mctest_frames[$];
int mctest_at = -1;
bit mctest_watch;

// vector in pixels of a frame, zero without MC
function automatic int mctest_dx(mctest_frame f);
  return msa_model_mc_dx(f.cfg);
endfunction

function automatic int mctest_dy(mctest_frame f);
  return msa_model_mc_dy(f.cfg);
endfunction

function automatic msa_cfg_t mctest_cfg(int width, int height, int stagger, bit comp, int dx, int dy);
  msa_cfg_t cfg = comp ? comp_cfg(width, height, stagger) : tnr_cfg(width, height, stagger);
  cfg.mc = 1;
  cfg.mc_dx = MSA_MC_DX_W'(dx);
  cfg.mc_dy = MSA_MC_DY_W'(dy);
  cfg.ref_base_b = cfg.ref_base + 32'h0100_0000;
  return cfg;
endfunction

function automatic msa_cfg_t mctest_vector(msa_cfg_t cfg, int dx, int dy);
  cfg.mc_dx = MSA_MC_DX_W'(dx);
  cfg.mc_dy = MSA_MC_DY_W'(dy);
  return cfg;
endfunction

function automatic mctest_frame mctest_new(string name, msa_cfg_t cfg, string scene, int index,
                                           msa_filter_e filter, int valid_after);
  mctest_frame f = new(name, cfg);
  comp_fill(f, scene, index);
  build_lines(f, tnr_slot(f.width), 4, 0);
  f.vblank = tnr_slot(f.width);
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

// buffer, row, burst and beat of an address in the frame's buffers
function automatic bit mctest_locate(mctest_frame f, longint addr, output bit buffer, output int row,
                                     output int burst, output int beat);
  longint base[2];
  longint stride = longint'(f.cfg.ref_stride);
  base[0] = longint'(f.cfg.ref_base);
  base[1] = longint'(f.cfg.ref_base_b);
  buffer = 0;
  row = -1;
  burst = -1;
  beat = -1;
  if (stride == 0) return 0;
  for (int b = 0; b < 2; b++) begin
    longint offset = addr - base[b];
    if (offset >= 0 && offset < stride * f.height) begin
      buffer = b[0];
      row = int'(offset / stride);
      burst = int'((offset % stride) / 256);
      beat = int'((offset % 256) / 16);
      return 1;
    end
  end
  return 0;
endfunction

// bursts that the frame may read of a reference row
function automatic int mctest_row_bursts(mctest_frame f, int row);
  int lengths[];
  if (!f.filters) return 0;
  if (f.cfg.ref_comp) lengths = f.read_lengths;
  return msa_model_mc_row_bursts(f.cfg, row, lengths);
endfunction

function automatic bit mctest_read_fits(mctest_frame f, longint addr);
  bit buffer;
  int row;
  int burst;
  int beat;
  if (!f.filters || f.read_done.exists(addr) || !mctest_locate(f, addr, buffer, row, burst, beat)) return 0;
  if (buffer != f.read_buffer || beat != 0 || row < f.r0 || row > f.r1 || f.window_empty) return 0;
  if (f.cfg.ref_comp) return burst < mctest_row_bursts(f, row);
  return burst >= f.c0 / 128 && burst <= f.c1 / 128;
endfunction

function automatic bit mctest_write_fits(mctest_frame f, longint addr);
  bit buffer;
  int row;
  int burst;
  int beat;
  if (f.write_done.exists(addr) || !mctest_locate(f, addr, buffer, row, burst, beat)) return 0;
  return buffer == f.write_buffer && beat == 0;
endfunction

// The frame of a request: the current one while it can still make it, else the next. A frame
// makes every request at most once, so a request that the current frame has made already belongs
// to the frame after it.
function automatic mctest_frame mctest_owner(bit write, longint addr);
  int tried = 0;
  for (int index = (mctest_at < 0) ? 0 : mctest_at; index < mctest_frames.size() && tried < 2; index++) begin
    if (mctest_frames[index].closed) continue;
    tried++;
    if (write ? mctest_write_fits(mctest_frames[index], addr) : mctest_read_fits(mctest_frames[index], addr)) begin
      mctest_at = index;
      return mctest_frames[index];
    end
  end
  tb_error($sformatf("AXI %s at %08h fits neither the frame in the pipeline nor the next one", write ? "write" :
                     "read", addr));
  if (mctest_at >= 0 && mctest_at < mctest_frames.size()) mctest_frames[mctest_at].stray_requests++;
  return null;
endfunction

// ports

typedef struct {
  mctest_frame  frame;
  longint       addr;
  int           beats;
  int           beat;
} mctest_burst_t;

mctest_burst_t mctest_reads[16];
bit mctest_read_open[16];
mctest_burst_t mctest_writes[$];
mctest_burst_t mctest_responses[16];
bit mctest_write_open[16];
logic [127:0] mctest_w_data[$];
int mctest_reads_out;
int mctest_writes_out;
longint unsigned mctest_ar_since;
bit mctest_ar_waiting;
int mctest_sof_drain[$];

function automatic void mctest_store_beat(mctest_frame f, longint addr, logic [127:0] data);
  bit buffer;
  int row;
  int burst;
  int beat;
  if (f == null) return;
  f.words[addr] = data;
  f.write_bytes += 16;
  if (mctest_locate(f, addr, buffer, row, burst, beat)) f.row_write_beats[row]++;
endfunction

function automatic void mctest_take_read(msa_axi_ax_t ax);
  mctest_frame f = mctest_owner(0, longint'(ax.addr));
  bit buffer;
  int row;
  int burst;
  int beat;
  mctest_reads_out++;
  if (f != null) begin
    longint index;
    if (f.first_request < 0) f.first_request = cycle;
    void'(mctest_locate(f, longint'(ax.addr), buffer, row, burst, beat));
    index = longint'(row) * 4096 + burst;
    if (index <= f.last_read) begin
      f.order_faults++;
      tb_error($sformatf("%s: read of row %0d burst %0d out of raster order", f.name, row, burst));
    end
    f.last_read = index;
    f.read_done[longint'(ax.addr)] = 1;
    f.row_read_bursts[row]++;
    f.row_read_beats[row] += int'(ax.len) + 1;
    f.read_bytes += 16 * (longint'(ax.len) + 1);
    if (!f.cfg.ref_comp && f.width - 128 * burst < 128)
      tb_check(int'(ax.len) + 1 == (f.width - 128 * burst + 7) / 8,
               $sformatf("%s: short burst of row %0d read in %0d beats", f.name, row, ax.len + 1));
    if ((f.read_error_cycle >= 0 && longint'(mctest_ar_since) > f.read_error_cycle) ||
        (f.write_error_cycle >= 0 && longint'(mctest_ar_since) > f.write_error_cycle)) begin
      f.late_reads++;
      tb_error($sformatf("%s: read of row %0d burst %0d requested after an error response", f.name, row, burst));
    end
    if (mctest_reads_out > f.max_reads) f.max_reads = mctest_reads_out;
    if (mctest_reads_out + mctest_writes_out > f.max_total) f.max_total = mctest_reads_out + mctest_writes_out;
    tb_check(mctest_reads_out <= int'(f.ref_frame.la_limit) + 1,
             $sformatf("%s: %0d reads outstanding with LA_MAX %0d", f.name, mctest_reads_out, f.cfg.la_max));
  end
  mctest_reads[ax.id] = '{f, longint'(ax.addr), int'(ax.len) + 1, 0};
  mctest_read_open[ax.id] = 1;
endfunction

function automatic void mctest_take_write(msa_axi_ax_t ax);
  mctest_frame f = mctest_owner(1, longint'(ax.addr));
  bit buffer;
  int row;
  int burst;
  int beat;
  mctest_writes_out++;
  if (f != null) begin
    longint index;
    if (f.first_request < 0) f.first_request = cycle;
    void'(mctest_locate(f, longint'(ax.addr), buffer, row, burst, beat));
    index = longint'(row) * 4096 + burst;
    if (index <= f.last_write) begin
      f.order_faults++;
      tb_error($sformatf("%s: write of row %0d burst %0d out of raster order", f.name, row, burst));
    end
    f.last_write = index;
    f.write_done[longint'(ax.addr)] = 1;
    f.row_write_bursts[row]++;
    if (mctest_writes_out > f.max_writes) f.max_writes = mctest_writes_out;
    if (mctest_reads_out + mctest_writes_out > f.max_total) f.max_total = mctest_reads_out + mctest_writes_out;
    tb_check(mctest_writes_out <= f.ref_frame.wr_limit,
             $sformatf("%s: %0d writes outstanding with WR_MAX %0d", f.name, mctest_writes_out, f.cfg.wr_max));
    tb_check(mctest_reads_out + mctest_writes_out <= 15,
             $sformatf("%s: a write took the last free tracker entry", f.name));
  end
  mctest_writes.push_back('{f, longint'(ax.addr), int'(ax.len) + 1, 0});
  mctest_responses[ax.id] = '{f, longint'(ax.addr), int'(ax.len) + 1, 0};
  mctest_write_open[ax.id] = 1;
endfunction

function automatic void mctest_reset_ports();
  foreach (mctest_read_open[i]) mctest_read_open[i] = 0;
  foreach (mctest_write_open[i]) mctest_write_open[i] = 0;
  mctest_writes.delete();
  mctest_w_data.delete();
  mctest_reads_out = 0;
  mctest_writes_out = 0;
  mctest_ar_waiting = 0;
endfunction

always @(posedge aclk) begin
  if (FRONT && mctest_watch) begin
    if (!aresetn) mctest_reset_ports();
    else begin
      // read and write responses first, so that a request in the same clock sees them
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        automatic int id = int'(axi_rsp.r.id);
        if (!mctest_read_open[id]) tb_error($sformatf("AXI read data with ID %0d and no read open", id));
        else begin
          automatic mctest_frame f = mctest_reads[id].frame;
          if (axi_rsp.r.resp != 2'b00 && f != null) begin
            if (mctest_reads[id].beat == 0) f.read_errors++;
            if (f.read_error_cycle < 0) begin
              f.read_error_cycle = cycle;
              f.out_total_at_read_error = out_beats.size();
            end
          end
          mctest_reads[id].beat++;
          if (axi_rsp.r.last) begin
            if (f != null) f.last_response = cycle;
            mctest_read_open[id] = 0;
            mctest_reads_out--;
          end
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        automatic int id = int'(axi_rsp.b.id);
        if (!mctest_write_open[id]) tb_error($sformatf("AXI write response with ID %0d and no write open", id));
        else begin
          automatic mctest_frame f = mctest_responses[id].frame;
          if (axi_rsp.b.resp != 2'b00 && f != null) begin
            f.write_errors++;
            if (f.write_error_cycle < 0) begin
              f.write_error_cycle = cycle;
              f.out_total_at_write_error = out_beats.size();
            end
          end
          if (f != null) f.last_response = cycle;
          mctest_write_open[id] = 0;
          mctest_writes_out--;
        end
      end

      if (axi_req.ar_valid && !mctest_ar_waiting) mctest_ar_since = cycle;
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        mctest_take_read(axi_req.ar);
        mctest_ar_waiting = 0;
      end else mctest_ar_waiting = axi_req.ar_valid;
      if (axi_req.aw_valid && axi_rsp.aw_ready) mctest_take_write(axi_req.aw);
      if (axi_req.w_valid && axi_rsp.w_ready) mctest_w_data.push_back(axi_req.w.data);
      while (mctest_writes.size() != 0 && mctest_w_data.size() != 0) begin
        mctest_store_beat(mctest_writes[0].frame, mctest_writes[0].addr + 16 * mctest_writes[0].beat,
                          mctest_w_data.pop_front());
        mctest_writes[0].beat++;
        if (mctest_writes[0].beat == mctest_writes[0].beats) void'(mctest_writes.pop_front());
      end

      // the frame before still drains when a start of frame arrives: its output is short or its
      // writes are outstanding
      if (s_tvalid && s_tready && s_tuser[0])
        mctest_sof_drain.push_back((out_frame_beats > 0 && mctest_at >= 0 &&
                                    out_frame_beats < mctest_frames[mctest_at].width *
                                    mctest_frames[mctest_at].height) ? 2 : (mctest_writes_out > 0) ? 1 : 0);
    end
  end
end

// model

task automatic mctest_begin(int unsigned sink_permille = 950);
  tnr_begin(sink_permille);
  msa_model_dram_reset(mctest_dram);
  mctest_frames.delete();
  mctest_at = -1;
  mctest_sof_drain.delete();
  mctest_reset_ports();
  u_mem.track_frames = 0;
  mctest_watch = 1;
  clear_events();
endtask

// a frame enters the pipeline in the model, which fixes its buffers and what it reads
function automatic void mctest_enter(mctest_frame f);
  if (f.beats.size() == 0) f.predict(FRONT);
  f.merged = f.beats;
  tnr_enter(f);
  if (!f.cfg.enable) return;
  f.entered = 1;
  f.filters = (f.filter != FILTER_NONE);
  f.read_buffer = tnr_state.read_buffer;
  f.write_buffer = tnr_state.write_buffer;
  msa_model_mc_window(f.cfg, f.r0, f.r1, f.c0, f.c1, f.window_empty);
  msa_model_dram_lengths(mctest_dram, f.read_buffer, f.read_lengths);
  if (f.filters) begin
    msa_model_ref_buffer_t stored = mctest_dram.buffer[f.read_buffer];
    tb_check(stored.state == MSA_MODEL_BUF_HELD && stored.width == f.width && stored.height == f.height,
             $sformatf("%s filters against buffer %0d, which the model does not hold", f.name, f.read_buffer));
    f.prev = stored.codes;
  end
  if (f.cfg.tnr_en) begin
    mctest_frames.push_back(f);
    mctest_layout = f.cfg;
  end
endfunction

// first pixel with a reference position that carries BYPASS
function automatic int mctest_first_bypass(mctest_frame f, int start, int count);
  int first = -1;
  for (int i = 0; i < count && first < 0; i++)
    if (out_beats[start+i].data[24+MSA_SIDE_BYPASS] && msa_model_mc_has_ref(f.cfg, i % f.width, i / f.width))
      first = i;
  return first;
endfunction

// expected output of a frame, filtered up to the given pixel
function automatic void mctest_expect(mctest_frame f, int filtered);
  logic [31:0] beats[];
  logic [15:0] ref_out[];
  logic [15:0] prev[] = f.prev;
  if (prev.size() != f.width * f.height) prev = new[f.width * f.height];
  f.filtered = f.filters ? filtered : 0;
  msa_model_mc_tnr_frame(f.cfg, f.merged, prev, f.filters, f.filtered, beats, ref_out);
  f.beats = beats;
  f.ref_expected = ref_out;
endfunction

// The codes a frame wrote, fill codes included, go into the model's write buffer. A burst that
// took a write error response keeps its old contents, so its pixels or row become unknown.
function automatic void mctest_store(mctest_frame f, int sent);
  logic [15:0] fill_code = msa_model_encode_ref(f.cfg, 28'd0);
  logic [15:0] codes[] = new[f.width * f.height];
  if (!f.entered || !f.cfg.tnr_en) return;
  foreach (codes[i]) codes[i] = (f.fill_from >= 0 && i >= f.fill_from) ? fill_code : f.ref_expected[i];
  if (f.cut) begin
    msa_model_dram_lose(mctest_dram, f.write_buffer);
    return;
  end
  msa_model_dram_store(mctest_dram, f.write_buffer, f.cfg, codes, sent);
  if (f.error_write_addr >= 0 && f.write_errors != 0) begin
    bit buffer;
    int row;
    int burst;
    int beat;
    void'(mctest_locate(f, f.error_write_addr, buffer, row, burst, beat));
    if (f.cfg.ref_comp) mctest_dram.buffer[f.write_buffer].known[row] = 0;
    else for (int col = 128 * burst; col < f.width && col < 128 * burst + 128; col++)
      mctest_dram.buffer[f.write_buffer].known[row*f.width+col] = 0;
    mctest_dram.buffer[f.write_buffer].state = MSA_MODEL_BUF_UNKNOWN;
  end
endfunction

// traffic of one frame against the model
function automatic void mctest_check_traffic(mctest_frame f, int sent);
  int rows_sent = sent / f.width;
  bit exact = (f.filter == FILTER_ALL && !f.cut);
  int lengths[];
  int wrong = 0;
  longint read_expected = 0;
  longint write_expected = 0;
  logic [15:0] codes[] = new[f.width * f.height];
  logic [15:0] fill_code = msa_model_encode_ref(f.cfg, 28'd0);
  if (!f.entered || !f.cfg.tnr_en) return;
  foreach (codes[i]) codes[i] = (f.fill_from >= 0 && i >= f.fill_from) ? fill_code : f.ref_expected[i];
  checks++;
  // a frame enters the pipeline, and so makes its first request, only after the frame before has
  // ended with its last response
  foreach (mctest_frames[i]) begin
    if (mctest_frames[i] == f && i > 0 && f.first_request >= 0 && !mctest_frames[i-1].cut) begin
      mctest_frame earlier = mctest_frames[i-1];
      $display("%s: first request at cycle %0d, last response of %s at cycle %0d", f.name, f.first_request,
               earlier.name, earlier.last_response);
      tb_check(f.first_request > earlier.last_response,
               $sformatf("%s: first request at cycle %0d, not after the last response of %s at cycle %0d", f.name,
                         f.first_request, earlier.name, earlier.last_response));
    end
  end
  tb_check(f.stray_requests == 0 && f.order_faults == 0,
           $sformatf("%s: %0d requests outside its buffers, %0d out of order", f.name, f.stray_requests,
                     f.order_faults));

  // reads of each row
  for (int row = 0; row < f.height; row++) begin
    int bursts = mctest_row_bursts(f, row);
    int beats = 0;
    bit ok;
    if (f.cfg.ref_comp) beats = (bursts == 0) ? 0 : f.read_lengths[row];
    else for (int b = 0; b < bursts; b++) beats += (int'(f.cfg.width) - 128 * (f.c0 / 128 + b) >= 128) ? 16 :
        (int'(f.cfg.width) - 128 * (f.c0 / 128 + b) + 7) / 8;
    read_expected += 16 * beats;
    ok = exact ? (f.row_read_bursts[row] == bursts && f.row_read_beats[row] == beats) :
        (f.row_read_bursts[row] <= bursts && f.row_read_beats[row] <= beats);
    if (f.row_read_beats[row] > f.width / 8) ok = 0;
    if (!ok) begin
      wrong++;
      if (wrong <= 6)
        tb_error($sformatf("%s: reference row %0d read in %0d bursts of %0d beats in all, expected %0d bursts of %0d beats (%s)",
                           f.name, row, f.row_read_bursts[row], f.row_read_beats[row], bursts, beats,
                           filter_name(f.filter)));
    end
  end
  if (f.cfg.ref_comp) lengths = f.read_lengths;
  if (f.filters)
    tb_check(read_expected == msa_model_mc_read_bytes(f.cfg, lengths),
             $sformatf("%s: the rows' read figures add up to %0d bytes, the model's traffic to %0d", f.name,
                       read_expected, msa_model_mc_read_bytes(f.cfg, lengths)));
  if (exact)
    tb_check(f.read_bytes == read_expected, $sformatf("%s: %0d bytes read, expected %0d", f.name, f.read_bytes,
                                                      read_expected));
  else tb_check(f.read_bytes <= read_expected, $sformatf("%s: %0d bytes read, more than the %0d expected", f.name,
                                                         f.read_bytes, read_expected));

  // stored rows
  for (int row = 0; row < f.height; row++) begin
    longint row_addr = longint'(f.write_buffer ? f.cfg.ref_base_b : f.cfg.ref_base) + longint'(row) *
        longint'(f.cfg.ref_stride);
    logic [15:0] row_codes[] = new[f.width];
    logic [127:0] expected[];
    int length;
    int raw_start;
    bit row_fault = 0;
    if (row >= rows_sent) begin
      if (f.row_write_bursts[row] != 0 && !f.cut) begin
        wrong++;
        if (wrong <= 6) tb_error($sformatf("%s: row %0d written, but only %0d rows sent", f.name, row, rows_sent));
      end
      continue;
    end
    for (int col = 0; col < f.width; col++) row_codes[col] = codes[row*f.width+col];
    if (f.cfg.ref_comp) msa_model_ref_encode_row(row_codes, expected, length, raw_start);
    else begin
      length = f.width / 8;
      expected = new[length];
      for (int j = 0; j < length; j++) for (int k = 0; k < 8; k++) expected[j][16*k+:16] = row_codes[8*j+k];
    end
    write_expected += 16 * length;
    if (f.cut) continue;
    if (f.row_write_beats[row] != length || f.row_write_bursts[row] != msa_model_ref_bursts(length)) begin
      row_fault = 1;
      if (wrong < 6)
        tb_error($sformatf("%s: row %0d written in %0d bursts of %0d beats, expected %0d beats", f.name, row,
                           f.row_write_bursts[row], f.row_write_beats[row], length));
    end
    for (int j = 0; j < length && !row_fault; j++) begin
      longint addr = row_addr + 16 * j;
      if (!f.words.exists(addr) || f.words[addr] !== expected[j]) begin
        row_fault = 1;
        if (wrong < 6)
          tb_error($sformatf("%s: row %0d beat %0d written %032h, expected %032h", f.name, row, j,
                             f.words.exists(addr) ? f.words[addr] : 'x, expected[j]));
      end
    end
    wrong += row_fault;
  end
  if (!f.cut)
    tb_check(f.write_bytes == write_expected, $sformatf("%s: %0d bytes written, expected %0d", f.name, f.write_bytes,
                                                        write_expected));
  tb_check(wrong == 0, $sformatf("%s: %0d rows read or written against the model", f.name, wrong));
  $display("%s: buffers %0d to %0d, %s, window rows %0d..%0d columns %0d..%0d, read %0d bytes (model %0d), wrote %0d (model %0d), at most %0d reads, %0d writes, %0d bursts outstanding",
           f.name, f.read_buffer, f.write_buffer, filter_name(f.filter), f.r0, f.r1, f.c0, f.c1, f.read_bytes,
           read_expected, f.write_bytes, write_expected, f.max_reads, f.max_writes, f.max_total);
endfunction

// both buffers in memory against the model, where it knows them
function automatic void mctest_check_dram();
  msa_cfg_t cfg = mctest_layout;
  int wrong = 0;
  for (int b = 0; b < 2; b++) begin
    msa_model_ref_buffer_t stored = mctest_dram.buffer[b];
    longint base = longint'(b ? cfg.ref_base_b : cfg.ref_base);
    if (stored.state == MSA_MODEL_BUF_BLANK) continue;
    for (int row = 0; row < stored.height; row++) begin
      longint row_addr = base + longint'(row) * longint'(cfg.ref_stride);
      if (stored.comp) begin
        if (!stored.known[row]) continue;
        for (int j = 0; j < stored.lengths[row]; j++) begin
          logic [127:0] word = u_mem.peek_word(row_addr + 16 * j);
          checks++;
          if (word !== stored.rows[row*(stored.width/8)+j]) begin
            wrong++;
            if (wrong <= 6)
              tb_error($sformatf("buffer %0d row %0d beat %0d holds %032h, the model %032h", b, row, j, word,
                                 stored.rows[row*(stored.width/8)+j]));
          end
        end
      end else begin
        for (int col = 0; col < stored.width; col++) begin
          logic [15:0] code;
          if (!stored.known[row*stored.width+col]) continue;
          code = u_mem.peek_code(row_addr + 2 * col);
          checks++;
          if (code !== stored.codes[row*stored.width+col]) begin
            wrong++;
            if (wrong <= 6)
              tb_error($sformatf("buffer %0d pixel (%0d, %0d) holds %04h, the model %04h", b, row, col, code,
                                 stored.codes[row*stored.width+col]));
          end
        end
      end
    end
  end
  tb_check(wrong == 0, $sformatf("%0d words of the two buffers differ from the model", wrong));
endfunction

task automatic mctest_check_status(mctest_frame f);
  logic [31:0] status;
  read_reg(MSA_REG_STATUS, status);
  if (f.ref_valid_after >= 0)
    tb_check(status[4] == f.ref_valid_after[0] && msa_model_ref_valid(tnr_state) == f.ref_valid_after[0],
             $sformatf("%s: STATUS.REF_VALID %0d after the frame (model %0d), expected %0d", f.name, status[4],
                       msa_model_ref_valid(tnr_state), f.ref_valid_after));
  tb_check(status[8] == msa_model_ref_buffer(tnr_state),
           $sformatf("%s: STATUS.BUF %0d after the frame, the model %0d", f.name, status[8],
                     msa_model_ref_buffer(tnr_state)));
  $display("%s: STATUS %03h, REF_VALID %0d, BUF %0d (model %0d)", f.name, status, status[4], status[8],
           msa_model_ref_buffer(tnr_state));
endtask

// check a frame whose output starts at out_consumed, once its traffic has ended
task automatic mctest_finish(mctest_frame f, bit read_status = 1);
  msa_frame one[$];
  int count = out_beats.size() - out_consumed;
  bit bad = (f.expect_kind == EXPECT_BAD);
  int first = mctest_first_bypass(f, out_consumed, count);
  f.closed = 1;
  f.first_bypass = first;
  if (f.expect_kind != EXPECT_NONE) begin
    case (f.filter)
      FILTER_ALL: begin
        tb_check(first < 0, $sformatf("%s: BYPASS on pixel %0d, which has a reference position, in a frame that must filter",
                                      f.name, first));
        mctest_expect(f, f.width * f.height);
      end
      FILTER_UNTIL_BYPASS: mctest_expect(f, first < 0 ? count : first);
      default: mctest_expect(f, 0);
    endcase
  end
  one.push_back(f);
  if (!f.skip_contents) void'(check_output(one, FRONT));
  if (f.expect_kind == EXPECT_NONE) tb_check(count == 0, $sformatf("%s: %0d beats sent by a dropped frame", f.name,
                                                                   count));
  if (f.skip_contents) out_consumed = out_beats.size();
  else mctest_check_traffic(f, f.out_start >= 0 ? f.out_count : 0);
  mctest_store(f, f.out_start >= 0 ? f.out_count : 0);
  if (!f.skip_contents) mctest_check_dram();
  tnr_leave(f, bad, f.write_errors != 0);
  tnr_bad_frames += bad;
  tnr_frames_checked++;
  if (read_status) mctest_check_status(f);
endtask

task automatic mctest_prepare(mctest_frame f, bit write = 1);
  mctest_enter(f);
  if (write) write_cfg(f.pending);
  axi_forbidden = FRONT && !(f.cfg.enable && f.cfg.tnr_en);
endtask

task automatic mctest_run(mctest_frame f, bit write = 1);
  mctest_prepare(f, write);
  u_sensor.send_frame_then_blank(f);
  tnr_wait(f);
  mctest_finish(f);
endtask

// Frames sent back to back. Every frame is planned in full ahead, so each must be good and
// filter throughout or not at all.
task automatic mctest_sequence(mctest_frame frames[$]);
  msa_frame list[$];
  foreach (frames[i]) begin
    tb_check(frames[i].filter != FILTER_UNTIL_BYPASS && frames[i].expect_kind == EXPECT_GOOD,
             $sformatf("%s: a frame of a sequence must be good", frames[i].name));
    mctest_enter(frames[i]);
    mctest_expect(frames[i], frames[i].width * frames[i].height);
    mctest_store(frames[i], frames[i].width * frames[i].height);
    tnr_leave(frames[i], 1'b0, 1'b0);
    list.push_back(frames[i]);
  end
  send_frames(list);
  drain(good_beats(list), 64);
  tnr_settle();
  axi_quiet = 1;
  void'(check_output(list, FRONT));
  foreach (frames[i]) begin
    tb_check(mctest_first_bypass(frames[i], frames[i].out_start, frames[i].out_count) < 0 ||
             frames[i].filter == FILTER_NONE,
             $sformatf("%s: BYPASS on a pixel with a reference position", frames[i].name));
    mctest_check_traffic(frames[i], frames[i].width * frames[i].height);
    tnr_frames_checked++;
  end
  mctest_check_dram();
  mctest_check_status(frames[frames.size()-1]);
endtask

task automatic mctest_end(bit allow_loss = 0);
  tb_check(u_mem.violations == 0, $sformatf("%0d AXI violations", u_mem.violations));
  tb_check(u_mem.read_over_write_hits == 0, $sformatf("%0d reads over outstanding writes",
                                                      u_mem.read_over_write_hits));
  tnr_end(allow_loss);
  mctest_watch = 0;
endtask

// design review row 36: the vector and BUF of the next frame never reach the reads of the frame before,
// and the next frame's reads use its own vector, with every start of frame arriving while the frame
// before still drains
task automatic test_mc_vector_change(bit comp);
  msa_cfg_t cfg = mctest_cfg(384, 28, 3, comp, 0, 0);
  int vectors[6][2] = '{'{0, 0}, '{0, 0}, '{0, 10}, '{6, 3}, '{-6, -3}, '{5, -4}};
  mctest_frame frames[$];
  int draining = 0;
  mctest_begin();
  u_mem.set_latency(50, 1000, 300, 1000);
  foreach (vectors[i]) begin
    mctest_frame f = mctest_new($sformatf("vector%0d", i), mctest_vector(cfg, vectors[i][0], vectors[i][1]),
                                "natural", i, i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    f.vblank = 64;
    frames.push_back(f);
  end
  mctest_sequence(frames);
  foreach (mctest_sof_drain[i]) begin
    $display("start of frame %0d: the frame before %s", i, mctest_sof_drain[i] == 2 ? "still sends output" :
             mctest_sof_drain[i] == 1 ? "has writes outstanding" : "has ended");
    if (i != 0) draining += (mctest_sof_drain[i] != 0);
  end
  tb_check(draining == frames.size() - 1,
           $sformatf("only %0d of %0d starts of frame came while the frame before drained", draining,
                     frames.size() - 1));
  mctest_end();
endtask

// design review row 37: 64 rows with DY = +30 read rows 60 to 63 first, which the frame before writes
// last, with the shortest blanking; in place and with MC
task automatic test_mc_entry_order(bit comp);
  msa_cfg_t cfg = mctest_cfg(256, 64, 2, comp, 0, 30);
  mctest_frame frames[$];
  int draining = 0;
  mctest_begin();
  u_mem.set_latency(50, 300, 500, 1000);
  for (int i = 0; i < 6; i++) begin
    msa_cfg_t c = cfg;
    mctest_frame f;
    c.mc = (i >= 3);
    f = mctest_new($sformatf("%s%0d", c.mc ? "mc" : "in_place", i), c, "natural", i,
                   (i == 0) ? FILTER_NONE : FILTER_ALL, 1);
    f.vblank = 8;
    frames.push_back(f);
  end
  mctest_sequence(frames);
  foreach (mctest_sof_drain[i]) if (i != 0) draining += (mctest_sof_drain[i] != 0);
  $display("%0d of %0d starts of frame came while the frame before drained, %0d reads over outstanding writes",
           draining, frames.size() - 1, u_mem.read_over_write_hits);
  tb_check(draining == frames.size() - 1, "a start of frame came after the frame before had ended");
  tb_check(u_mem.read_over_write_check, "the memory model's check of reads over outstanding writes is off");
  mctest_end();
endtask

// design review row 38: random codes, DX of +128 and -128; the bursts of each row as the model gives
// them, and no row read with more than W/8 beats
task automatic test_mc_raw_rows(bit comp);
  msa_cfg_t cfg = mctest_cfg(3840, 6, 3, comp, 0, 0);
  int vectors[4] = '{0, 128, -128, 128};
  int most = 0;
  mctest_begin();
  comp_fixed_k(cfg, 0);
  u_mem.set_latency(50, 1000, 50, 1000);
  foreach (vectors[i]) begin
    mctest_frame f = mctest_new($sformatf("raw%0d", i), mctest_vector(cfg, vectors[i], 0), "random", i,
                                i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    mctest_run(f);
    if (i != 0) begin
      int short_rows = 0;
      foreach (f.read_lengths[row]) short_rows += comp && (f.read_lengths[row] != f.width / 8);
      tb_check(short_rows == 0, $sformatf("%s: %0d rows of the read buffer shorter than W/8 beats", f.name,
                                          short_rows));
      foreach (f.row_read_bursts[row]) begin
        if (f.row_read_bursts[row] > most) most = f.row_read_bursts[row];
        tb_check(f.row_read_bursts[row] == (comp ? 30 : 28),
                 $sformatf("%s: row %0d read in %0d bursts, the specification's example %0d", f.name, row,
                           f.row_read_bursts[row], comp ? 30 : 28));
      end
      $display("FIGURE mc_raw_rows_%s_dx%0d_bursts_per_row %0d", comp ? "compressed" : "uncompressed", vectors[i],
               f.row_read_bursts[0]);
    end
  end
  $display("at most %0d read bursts in a row of %0d", most, cfg.width / 128);
  mctest_end();
endtask

function automatic bit is_mc_review_test(string name);
  return name inside {"mc_vector_change", "mc_vector_change_comp", "mc_entry_order", "mc_entry_order_comp",
                      "mc_raw_rows", "mc_raw_rows_comp"};
endfunction

task automatic run_mc_review_test(string name);
  bit comp = name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_comp";
  if (!FRONT) begin
    tb_error($sformatf("%s runs on the front variant only", name));
    return;
  end
  case (name)
    "mc_vector_change", "mc_vector_change_comp": fork test_mc_vector_change(comp); join
    "mc_entry_order", "mc_entry_order_comp": fork test_mc_entry_order(comp); join
    "mc_raw_rows", "mc_raw_rows_comp": fork test_mc_raw_rows(comp); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
