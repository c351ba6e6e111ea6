// motion compensation: AXI, format and input errors, resets, the Q-channel, the DMA limits and
// overlapping buffers

localparam logic [31:0] MCTEST_ALL_EVENTS = 32'h1_FFFF;

// first frame writes buffer 1, second filters against it and writes buffer 0
task automatic mcerr_lead_in(msa_cfg_t cfg);
  mctest_run(mctest_new("lead0", cfg, "natural", 0, FILTER_NONE, 1));
  mctest_run(mctest_new("lead1", cfg, "natural", 1, FILTER_ALL, 1));
  u_apb.write(MSA_REG_EVENT, MCTEST_ALL_EVENTS);
  clear_counters();
endtask

function automatic longint mcerr_row_addr(msa_cfg_t cfg, bit buffer, int row);
  return longint'(buffer ? cfg.ref_base_b : cfg.ref_base) + longint'(row) * longint'(cfg.ref_stride);
endfunction

// output pixel of a reference pixel
function automatic int mcerr_pixel_of(mctest_frame f, int row, int col);
  return (row - mctest_dy(f)) * f.width + col - mctest_dx(f);
endfunction

// A read or a write error in a frame with MC: filtering stops, BUF has toggled, and the next frame
// reads the buffer that the faulty frame wrote when REF_VALID says so
task automatic test_mc_axi_error(bit write, bit comp);
  msa_cfg_t cfg = mctest_cfg(384, 16, 3, comp, 20, 2);
  mctest_frame faulty;
  int error_row = 9;
  int error_burst = comp ? 0 : 1;
  longint addr;
  int first_allowed;
  int last_allowed;
  mctest_begin();
  u_mem.set_latency(50, 1000, 50, 1000);
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_AXI_ERR));
  mcerr_lead_in(cfg);
  faulty = mctest_new(write ? "write_error" : "read_error", cfg, "natural", 2, FILTER_UNTIL_BYPASS, write ? 0 : 1);
  mctest_prepare(faulty);
  if (write) begin
    error_row = 4;
    error_burst = 0;
    addr = mcerr_row_addr(cfg, faulty.write_buffer, error_row) + 256 * error_burst;
    faulty.error_write_addr = addr;
  end else begin
    addr = mcerr_row_addr(cfg, faulty.read_buffer, error_row) + 256 * error_burst;
    faulty.error_read_addr = addr;
  end
  u_mem.error_at(write, addr);
  $display("%s error on row %0d burst %0d of buffer %0d (%08h)", write ? "write" : "read", error_row, error_burst,
           write ? faulty.write_buffer : faulty.read_buffer, addr);
  tb_check(irq === 1'b0, "irq high before the error");
  u_sensor.send_frame_then_blank(faulty);
  tnr_wait(faulty);
  mctest_finish(faulty);
  tb_check(write ? faulty.write_errors == 1 : faulty.read_errors == 1,
           $sformatf("%0d read and %0d write error responses seen, so the case was not exercised",
                     faulty.read_errors, faulty.write_errors));

  // the first BYPASS pixel: after the pixels sent when the response came, and for a read error no
  // later than the first pixel whose reference lies in the failed burst
  first_allowed = int'((write ? faulty.out_total_at_write_error : faulty.out_total_at_read_error) -
                       faulty.out_start);
  if (first_allowed < 0) first_allowed = 0;
  if (write) begin
    last_allowed = -1;
    for (int i = first_allowed + faulty.width; i < faulty.width * faulty.height && last_allowed < 0; i++)
      if (msa_model_mc_has_ref(faulty.cfg, i % faulty.width, i / faulty.width)) last_allowed = i;
  end else begin
    int col = (128 * error_burst > faulty.c0) ? 128 * error_burst : faulty.c0;
    last_allowed = mcerr_pixel_of(faulty, error_row, col);
  end
  $display("%s: first BYPASS pixel with a reference position %0d, expected from %0d to %0d", faulty.name,
           faulty.first_bypass, first_allowed, last_allowed);
  tb_check(faulty.first_bypass >= first_allowed && (last_allowed < 0 || faulty.first_bypass <= last_allowed) &&
           (faulty.first_bypass >= 0 || last_allowed < 0),
           $sformatf("%s: first BYPASS pixel %0d outside %0d to %0d", faulty.name, faulty.first_bypass, first_allowed,
                     last_allowed));
  expect_events(event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_REF_FMT));
  expect_counter(MSA_CNT_AXI_RD, write ? 0 : 1, write ? 0 : 1);
  expect_counter(MSA_CNT_AXI_WR, write ? 1 : 0, write ? 1 : 0);
  tb_check(irq === 1'b1, "irq low after an AXI error with its enable set");
  u_apb.write(MSA_REG_EVENT, MCTEST_ALL_EVENTS);
  u_mem.set_latency(50, 1000, 50, 1000);

  // a read error leaves the reference valid, a write error clears it
  mctest_run(mctest_new("next0", cfg, "natural", 3, write ? FILTER_NONE : FILTER_ALL, 1));
  if (write) mctest_run(mctest_new("next1", cfg, "natural", 4, FILTER_ALL, 1));
  mctest_end();
endtask

// A format error in the codes dropped at the end of the last needed row. No pixel has its
// reference there, so the frame may filter to its end, but the error must be found before the
// frame ends, and the next frame filters against the rows the faulty frame wrote.
bit mcerr_polling;
int mcerr_polls;
int mcerr_done_first;

task automatic mcerr_poll_events(mctest_frame f);
  int total = f.width * f.height;
  while (out_beats.size() - out_consumed < total) @(posedge aclk);
  while (mcerr_polling) begin
    logic [31:0] data;
    bit slverr;
    u_apb.transfer(0, MSA_REG_EVENT, 0, 0, data, slverr, 0);
    mcerr_polls++;
    if (data[MSA_EV_FRAME_DONE] && mcerr_done_first < 0) mcerr_done_first = mcerr_polls;
    if (data[MSA_EV_FRAME_DONE]) begin
      tb_check(data[MSA_EV_REF_FMT] === 1'b1,
               $sformatf("%s: EVENT %05h at cycle %0d shows FRAME_DONE before REF_FMT", f.name, data, cycle));
      mcerr_polling = 0;
    end
  end
endtask

task automatic test_mc_format_error();
  msa_cfg_t cfg = mctest_cfg(384, 16, 3, 1, -8, -2);
  mctest_frame faulty;
  logic [15:0] codes[];
  refcomp_row encoded;
  int fault_row;
  int fault_block = -1;
  int blocks = cfg.width / 8;
  int found_low;
  mctest_begin();
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_REF_FMT));
  mcerr_lead_in(cfg);
  faulty = mctest_new("format_error", cfg, "natural", 2, FILTER_UNTIL_BYPASS, 1);
  mctest_prepare(faulty);

  // a coded block wholly right of c1 in the last needed row of the buffer the frame reads
  fault_row = faulty.r1;
  codes = mctest_dram.buffer[faulty.read_buffer].codes;
  encoded = refcomp_encode(codes, fault_row * faulty.width, faulty.width);
  void'(refcomp_model_agrees(encoded, codes, fault_row * faulty.width, $sformatf("row %0d", fault_row)));
  for (int k = blocks - 1; k >= 0 && 8 * k > faulty.c1 && fault_block < 0; k--)
    if (encoded.block_width[k] >= 0) fault_block = k;
  tb_check(fault_block >= 0, $sformatf("no coded block right of column %0d in row %0d, so the case was not exercised",
                                       faulty.c1, fault_row));
  if (fault_block < 0) begin
    mctest_end();
    return;
  end
  $display("format fault: row %0d of buffer %0d, block %0d (columns %0d..%0d, window ends at column %0d), width %0d -> 24",
           fault_row, faulty.read_buffer, fault_block, 8 * fault_block, 8 * fault_block + 7, faulty.c1,
           encoded.block_width[fault_block]);
  refcomp_poke(mcerr_row_addr(cfg, faulty.read_buffer, fault_row), encoded.block_start[fault_block], 5, 128'd24);
  mctest_dram.buffer[faulty.read_buffer].known[fault_row] = 0;
  mctest_dram.buffer[faulty.read_buffer].state = MSA_MODEL_BUF_UNKNOWN;

  mcerr_polling = 1;
  mcerr_polls = 0;
  mcerr_done_first = -1;
  fork
    u_sensor.send_frame_then_blank(faulty);
    mcerr_poll_events(faulty);
  join
  tnr_wait(faulty);
  mctest_finish(faulty);
  $display("%s: %0d EVENT reads from the last output beat, FRAME_DONE first seen in read %0d", faulty.name,
           mcerr_polls, mcerr_done_first);
  tb_check(mcerr_polls > 1, "FRAME_DONE was already set in the first read after the last output beat");

  // reads of the faulty row start when the head is two rows before the row that needs it
  found_low = (mcerr_pixel_of(faulty, fault_row, faulty.c0) / faulty.width - 2) * faulty.width;
  $display("%s: first BYPASS pixel with a reference position %0d, allowed from %0d or none", faulty.name,
           faulty.first_bypass, found_low);
  tb_check(faulty.first_bypass < 0 || faulty.first_bypass >= found_low,
           $sformatf("%s: first BYPASS pixel %0d before pixel %0d", faulty.name, faulty.first_bypass, found_low));
  expect_events(event_bit(MSA_EV_REF_FMT) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_REF_FMT, 1, 1);
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  tb_check(irq === 1'b1, "irq low after a format error with its enable set");
  u_apb.write(MSA_REG_EVENT, MCTEST_ALL_EVENTS);
  mctest_run(mctest_new("next0", cfg, "natural", 3, FILTER_ALL, 1));
  mctest_run(mctest_new("next1", cfg, "natural", 4, FILTER_ALL, 1));
  mctest_end();
endtask

// A frame with MC made bad while the output is held inside a row: fill from that pixel, the rows
// sent stored, REF_VALID clear, and the next frame writing without filtering
task automatic test_mc_bad_mid_row(bit comp);
  msa_cfg_t cfg = mctest_cfg(512, 16, 4, comp, 4, 1);
  mctest_frame bad;
  int base;
  mctest_begin();
  mcerr_lead_in(cfg);
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_FRAME_BAD));
  bad = mctest_new("bad", cfg, "natural", 2, FILTER_UNTIL_BYPASS, 0);
  bad.expect_kind = EXPECT_BAD;
  mctest_prepare(bad);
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
        $display("output held at pixel %0d of the frame, line %0d dropped", out_beats.size() - out_consumed, next);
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
  mctest_finish(bad);
  expect_events(event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_ORDER_ERR),
                event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_REF_FMT));
  $display("bad frame: %0d pixels sent, fill from pixel %0d (column %0d)", bad.out_count, bad.fill_from,
           bad.fill_from < 0 ? -1 : bad.fill_from % bad.width);
  tb_check(bad.fill_from >= 0 && bad.fill_from % bad.width != 0,
           $sformatf("fill from pixel %0d, not in mid-row, so the case was not exercised", bad.fill_from));
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  mctest_run(mctest_new("after0", cfg, "natural", 3, FILTER_NONE, 1));
  mctest_run(mctest_new("after1", cfg, "natural", 4, FILTER_ALL, 1));
  mctest_end();
endtask

// Core reset in mid-traffic of a frame that set BUF: BUF reads 0 in the first clock after the
// release, the next frame does not filter, writes buffer 1 and sets BUF, and the one after filters
task automatic test_mc_reset_core(bit comp);
  msa_cfg_t cfg = mctest_cfg(256, 16, 4, comp, -6, 3);
  mctest_frame cut;
  mctest_frame after;
  logic [31:0] status;
  mctest_begin();
  u_mem.set_latency(200, 1000, 200, 1000);
  mctest_run(mctest_new("before0", cfg, "natural", 0, FILTER_NONE, 1));
  mctest_run(mctest_new("before1", cfg, "natural", 1, FILTER_ALL, 1));
  cut = mctest_new("cut", cfg, "natural", 2, FILTER_ALL, 0);
  cut.expect_kind = EXPECT_CUT;
  cut.cut = 1;
  mctest_prepare(cut);
  tb_check(cut.write_buffer == 1'b1, "the cut frame does not set BUF, so the case was not exercised");
  fork
    u_sensor.send_frame_then_blank(cut);
    begin
      logic [31:0] data;
      bit slverr;
      int waited = 0;
      while (!(out_beats.size() - out_consumed > 3 * 256 && ((u_mem.r_busy && u_mem.r_beat > 0) || u_mem.w_beat > 0) &&
               axi_outstanding >= 2) && waited < 200000) begin
        @(posedge aclk);
        waited++;
      end
      tb_check(waited < 200000, "no burst in progress to cut");
      read_reg(MSA_REG_STATUS, status);
      tb_check(status[8] == 1'b1, $sformatf("STATUS %03h before the core reset, BUF expected 1", status));
      $display("core reset at cycle %0d: %0d bursts outstanding, read beat %0d, write beat %0d", cycle,
               axi_outstanding, u_mem.r_beat, u_mem.w_beat);
      aresetn <= 1'b0;
      repeat (5) @(posedge aclk);
      aresetn <= 1'b1;
      repeat (2) @(posedge aclk);
      u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr, 1);
      tb_check(!slverr && data[8] == 1'b0 && data[4] == 1'b0,
               $sformatf("STATUS read in the first clock after the core reset: %08h, PSLVERR %0d (BUF and REF_VALID expected 0)",
                         data, slverr));
    end
  join
  tnr_settle();
  axi_quiet = 1;
  mctest_finish(cut, 0);
  // beats of the cut frame that follow the reset are discarded, which raises FRAME_BAD once
  msa_model_ref_event(tnr_state, 1'b1, 1'b0, 1'b0);
  after = mctest_new("after0", cfg, "natural", 3, FILTER_NONE, 1);
  mctest_run(after);
  tb_check(after.write_buffer == 1'b1 && after.read_bytes == 0,
           $sformatf("%s wrote buffer %0d and read %0d bytes, expected buffer 1 and none", after.name,
                     after.write_buffer, after.read_bytes));
  mctest_run(mctest_new("after1", cfg, "natural", 4, FILTER_ALL, 1));
  mctest_end(1);
endtask

// APB reset alone while a frame with MC filters: the frame keeps its vector and buffers, BUF is
// kept, and the pending MC, MC_VEC and REF_BASE_B are back at 0
task automatic test_mc_reset_apb();
  msa_cfg_t cfg = mctest_cfg(256, 16, 4, 0, 10, -3);
  msa_cfg_t defaults = msa_model_default_cfg();
  mctest_frame running;
  mctest_frame dropped;
  logic [31:0] status_before;
  logic [31:0] status_after;
  mctest_begin();
  mctest_run(mctest_new("before0", cfg, "natural", 0, FILTER_NONE, 1));
  running = mctest_new("running", cfg, "natural", 1, FILTER_ALL, 1);
  mctest_prepare(running);
  fork
    u_sensor.send_frame_then_blank(running);
    begin
      logic [31:0] data;
      bit slverr;
      while (out_beats.size() - out_consumed < 4 * 256) @(posedge aclk);
      read_reg(MSA_REG_STATUS, status_before);
      presetn <= 1'b0;
      repeat (6) @(posedge aclk);
      presetn <= 1'b1;
      repeat (2) @(posedge aclk);
      u_apb.transfer(0, MSA_REG_CTRL, 0, 0, data, slverr, 1);
      tb_check(!slverr && data === 32'h0,
               $sformatf("CTRL read in the first clock after presetn rose: %08h, PSLVERR %0d", data, slverr));
      u_apb.read_expect(MSA_REG_MC_VEC, 32'h0);
      u_apb.read_expect(MSA_REG_REF_BASE_B, 32'h0);
      read_reg(MSA_REG_STATUS, status_after);
      tb_check(status_before[8] == 1'b0 && status_after[8] == status_before[8],
               $sformatf("STATUS %03h before presetn and %03h after it, BUF expected 0 in both", status_before,
                         status_after));
    end
  join
  tnr_wait(running);
  mctest_finish(running);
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
  mctest_run(dropped, 0);
  mctest_run(mctest_new("after0", cfg, "natural", 2, FILTER_NONE, 1));
  mctest_run(mctest_new("after1", cfg, "natural", 3, FILTER_ALL, 1));
  mctest_end();
endtask

// Q-channel requests between frames with MC: accepted, BUF kept while stopped, and the next frame
// filters against the buffer and table bank written before the request
task automatic test_mc_q(bit comp);
  msa_cfg_t cfg = mctest_cfg(256, 12, 3, comp, -4, 2);
  bit accepted;
  mctest_begin();
  mctest_run(mctest_new("q_first", cfg, "natural", 0, FILTER_NONE, 1));
  for (int i = 1; i < 3; i++) begin
    logic [31:0] status_before;
    logic [31:0] status_after;
    read_reg(MSA_REG_STATUS, status_before);
    q_request(accepted);
    tb_check(accepted, $sformatf("quiescence request %0d between frames with MC was denied", i));
    tnr_stopped_window();
    q_exit();
    axi_quiet = 1;
    read_reg(MSA_REG_STATUS, status_after);
    tb_check(status_after[8] == status_before[8] && status_after[4] == status_before[4],
             $sformatf("STATUS %03h before the request and %03h after the wake-up", status_before, status_after));
    mctest_run(mctest_new($sformatf("q_filter%0d", i), cfg, "natural", i, FILTER_ALL, 1));
  end
  expect_events(0, event_bit(MSA_EV_Q_DENY) | ERROR_EVENTS | event_bit(MSA_EV_REF_FMT));
  mctest_end();
endtask

// DMA_LIMIT at 1 and 15 with MC
task automatic test_mc_dma_limits(bit comp);
  int limit;
  msa_cfg_t cfg = mctest_cfg(1024, 12, 3, comp, 20, -2);
  mctest_frame frames[$];
  if (!$value$plusargs("limit=%d", limit)) limit = 1;
  cfg.la_max = 4'(limit);
  cfg.wr_max = 4'(limit);
  mctest_begin();
  u_mem.set_latency(200, 1000, 500, 2000);
  for (int i = 0; i < 3; i++) begin
    mctest_frame f = mctest_new($sformatf("limits%0d", i), mctest_vector(cfg, i == 2 ? -20 : 20, i == 2 ? 2 : -2),
                                "natural", i, i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    mctest_run(f);
    frames.push_back(f);
    $display("%s: LA_MAX %0d WR_MAX %0d, at most %0d reads, %0d writes and %0d bursts outstanding", f.name, limit,
             limit, f.max_reads, f.max_writes, f.max_total);
  end
  tb_check(frames[2].max_writes == limit || limit == 15,
           $sformatf("writes never reached WR_MAX %0d, so the limit was not exercised", limit));
  mctest_end();
endtask

// Buffers that overlap: the block does not hang and every frame ends with FRAME_DONE. The
// reference contents, the filtered values and any format error are unspecified.
task automatic test_mc_overlap(bit comp);
  msa_cfg_t cfg = mctest_cfg(384, 16, 3, comp, 0, 0);
  int frames = 5;
  int dy[5] = '{0, 3, -3, 2, -1};
  logic [31:0] status;
  tnr_begin();
  u_mem.track_frames = 0;
  cfg.ref_base_b = cfg.ref_base + 4 * cfg.ref_stride;
  clear_events();
  tb_check(!u_mem.read_over_write_check, "this test runs with +read_over_write_allowed");
  for (int i = 0; i < frames; i++) begin
    mctest_frame f = mctest_new($sformatf("overlap%0d", i), mctest_vector(cfg, 2 * i - 4, dy[i]), "natural", i,
                                FILTER_NONE, -1);
    int count;
    int faults = 0;
    write_cfg(f.pending);
    u_sensor.send_frame_then_blank(f);
    drain(f.width * f.height, 64);
    tnr_settle();
    axi_quiet = 1;
    count = out_beats.size() - out_consumed;
    for (int j = 0; j < count; j++) begin
      msa_beat_t beat = out_beats[out_consumed+j];
      if (beat.sof != (j == 0) || beat.last != (j % f.width == f.width - 1)) faults++;
    end
    tb_check(count == f.width * f.height && faults == 0,
             $sformatf("%s: %0d beats of %0d, %0d with wrong SOF or TLAST", f.name, count, f.width * f.height,
                       faults));
    out_consumed = out_beats.size();
    read_reg(MSA_REG_STATUS, status);
    tb_check(status[2] == 1'b1 && status[1] == 1'b0, $sformatf("%s: STATUS %03h after the frame, not in blanking",
                                                               f.name, status));
  end
  expect_counter(MSA_CNT_FRAME, frames, frames);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  expect_counter(MSA_CNT_AXI_WR, 0, 0);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
  $display("overlapping buffers: %0d frames ended, %0d read and %0d write bytes, %0d AXI violations", frames,
           axi_read_bytes, axi_write_bytes, u_mem.violations);
  tb_check(u_mem.violations == 0, $sformatf("%0d AXI violations", u_mem.violations));
  tnr_frames_checked = frames;
endtask

function automatic bit is_mc_err_test(string name);
  return name inside {"mc_read_error", "mc_read_error_comp", "mc_write_error", "mc_write_error_comp",
                      "mc_format_error", "mc_bad_mid_row", "mc_bad_mid_row_comp", "mc_reset_core",
                      "mc_reset_core_comp", "mc_reset_apb", "mc_q", "mc_q_comp", "mc_dma_limits",
                      "mc_dma_limits_comp", "mc_overlap", "mc_overlap_comp"};
endfunction

task automatic run_mc_err_test(string name);
  bit comp = name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_comp";
  if (!FRONT) begin
    tb_error($sformatf("%s runs on the front variant only", name));
    return;
  end
  case (name)
    "mc_read_error", "mc_read_error_comp": fork test_mc_axi_error(0, comp); join
    "mc_write_error", "mc_write_error_comp": fork test_mc_axi_error(1, comp); join
    "mc_format_error": fork test_mc_format_error(); join
    "mc_bad_mid_row", "mc_bad_mid_row_comp": fork test_mc_bad_mid_row(comp); join
    "mc_reset_core", "mc_reset_core_comp": fork test_mc_reset_core(comp); join
    "mc_reset_apb": fork test_mc_reset_apb(); join
    "mc_q", "mc_q_comp": fork test_mc_q(comp); join
    "mc_dma_limits", "mc_dma_limits_comp": fork test_mc_dma_limits(comp); join
    "mc_overlap", "mc_overlap_comp": fork test_mc_overlap(comp); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
