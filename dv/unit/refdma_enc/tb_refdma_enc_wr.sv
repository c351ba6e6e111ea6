module tb_refdma_enc_wr;
  import msa_pkg::*;

  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;
  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned ID_W = MSA_AXI_ID_W;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned watchdog_cycles;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $error("%s", message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  `include "refdma_enc_model.svh"

  // frame settings
  logic                               frame_on = 1'b0;
  logic                               start = 1'b0;
  logic         [                4:0] last_bcol = '0;
  logic         [                3:0] last_len = '0;
  logic         [               23:0] start_addr = '0;
  logic                               start_row_end = 1'b0;
  logic         [               15:0] stride = '0;
  logic                               comp = 1'b0;
  logic         [MSA_REF_BEATS_W-1:0] blocks = '0;
  logic                               enc_run = 1'b0;
  logic         [                3:0] wr_max = 4'd8;

  // head and filter
  logic                               take;
  logic                               head_first;
  logic                               head_burst_last;
  logic                               head_word_first;
  logic                               head_word_last;
  logic                               wr_ready;
  logic                               wr_valid = 1'b0;
  logic         [ MSA_REF_CODE_W-1:0] wr_code = '0;
  logic                               wr_row_end = 1'b0;

  // tracker and bus
  logic                               wr_want;
  logic                               wr_room;
  logic                               wr_grant;
  logic         [           ID_W-1:0] wr_id;
  logic         [        ENTRIES-1:0] write_busy;
  logic                               wr_release;
  logic         [           ID_W-1:0] wr_release_id;
  logic                               track_empty;
  msa_axi_ax_t                        aw;
  logic                               aw_valid;
  logic                               aw_ready = 1'b0;
  msa_axi_w_t                         w;
  logic                               w_valid;
  logic                               w_ready = 1'b0;
  msa_axi_b_t                         b = '0;
  logic                               b_valid = 1'b0;
  logic                               b_ready;
  logic                               len_wr;
  logic         [      MSA_ROW_W-1:0] len_wr_row;
  msa_ref_len_t                       len_wr_entry;
  logic                               write_error;
  logic                               wr_error;
  logic                               empty;

  msa_refdma_wr dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_on       (frame_on),
      .start          (start),
      .last_bcol      (last_bcol),
      .last_len       (last_len),
      .start_addr     (start_addr),
      .start_row_end  (start_row_end),
      .stride         (stride),
      .comp           (comp),
      .blocks         (blocks),
      .enc_run        (enc_run),
      .take           (take),
      .head_first     (head_first),
      .head_burst_last(head_burst_last),
      .head_word_first(head_word_first),
      .head_word_last (head_word_last),
      .wr_ready       (wr_ready),
      .wr_valid       (wr_valid),
      .wr_code        (wr_code),
      .wr_row_end     (wr_row_end),
      .wr_want        (wr_want),
      .wr_room        (wr_room),
      .wr_grant       (wr_grant),
      .wr_id          (wr_id),
      .write_busy     (write_busy),
      .wr_release     (wr_release),
      .wr_release_id  (wr_release_id),
      .aw             (aw),
      .aw_valid       (aw_valid),
      .aw_ready       (aw_ready),
      .w              (w),
      .w_valid        (w_valid),
      .w_ready        (w_ready),
      .b              (b),
      .b_valid        (b_valid),
      .b_ready        (b_ready),
      .len_wr         (len_wr),
      .len_wr_row     (len_wr_row),
      .len_wr_entry   (len_wr_entry),
      .write_error    (write_error),
      .wr_error       (wr_error),
      .empty          (empty)
  );

  // lint_off: the tracker's read side is idle in this bench
  /* verilator lint_off PINCONNECTEMPTY */
  msa_refdma_track #(
      .ENTRIES(ENTRIES)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .la_max       (4'd1),
      .wr_max       (wr_max),
      .rd_want      (1'b0),
      .rd_demand    (1'b0),
      .rd_room      (1'b0),
      .rd_grant     (),
      .rd_id        (),
      .wr_want      (wr_want),
      .wr_room      (wr_room),
      .wr_grant     (wr_grant),
      .wr_id        (wr_id),
      .rd_release   (1'b0),
      .rd_release_id('0),
      .wr_release   (wr_release),
      .wr_release_id(wr_release_id),
      .read_busy    (),
      .write_busy   (write_busy),
      .empty        (track_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // knobs
  int unsigned head_gap_percent = 10;
  int unsigned aw_stall_percent = 20;
  int unsigned w_stall_percent = 20;
  int unsigned b_latency_min = 5;
  int unsigned b_latency_max = 60;
  int unsigned filter_latency = 24;

  // frame being written
  int unsigned width;
  int unsigned height;
  int unsigned frame_pixels;
  longint unsigned row_base[$];
  int unsigned frame_codes[$];

  // head: the pixel at the head is offered in every clock that wr_ready allows
  logic head_active = 1'b0;
  logic head_go_q = 1'b0;
  int unsigned head_pixel = 0;
  int unsigned head_col;
  int unsigned stall_clocks = 0;
  int unsigned take_clocks = 0;

  assign head_col = width == 0 ? 0 : head_pixel % width;
  assign head_word_first = head_col % MSA_REF_BLOCK == 0;
  assign head_word_last = head_col % MSA_REF_BLOCK == MSA_REF_BLOCK - 1;
  assign head_first = head_col % MSA_REF_PIX_PER_BURST == 0;
  assign head_burst_last = (head_col % MSA_REF_PIX_PER_BURST == MSA_REF_PIX_PER_BURST - 1) ||
      (head_col + 1 == width);
  assign take = head_active & head_go_q & wr_ready;

  typedef struct {
    int unsigned due;
    int unsigned code;
    bit          row_end;
  } filter_m;

  filter_m filter_queue[$];

  int unsigned room_most = 0;

  always @(posedge clk) begin
    filter_m entry;
    head_go_q <= $urandom_range(99) >= head_gap_percent;
    if (rst_n && head_active && head_go_q && !wr_ready) begin
      stall_clocks++;
      if (comp)
        check(head_word_first, $sformatf(
              "head held by write room at column %0d, which takes no charge", head_col));
    end
    if (rst_n && comp && 32'(dut.room_q) > room_most) room_most = 32'(dut.room_q);
    if (take) begin
      take_clocks++;
      entry.due     = cycle + filter_latency;
      entry.code    = frame_codes[head_pixel];
      entry.row_end = head_col + 1 == width;
      filter_queue.push_back(entry);
      head_pixel <= head_pixel + 1;
      if (head_pixel + 1 == frame_pixels) head_active <= 1'b0;
    end
    // the filter's codes leave at a fixed latency, at most one a clock
    if (filter_queue.size() != 0 && filter_queue[0].due <= cycle) begin
      entry = filter_queue.pop_front();
      wr_valid   <= 1'b1;
      wr_code    <= 16'(entry.code);
      wr_row_end <= entry.row_end;
    end else begin
      wr_valid   <= 1'b0;
      wr_code    <= 16'($urandom);
      wr_row_end <= 1'($urandom);
    end
  end

  // expected traffic of the frame
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } burst_m;

  burst_m burst_expect[$];
  logic [BEAT_BITS-1:0] mem_expect[longint unsigned];
  logic [BEAT_BITS-1:0] mem[longint unsigned];
  int unsigned mem_writes[longint unsigned];
  msa_ref_len_t entry_expect[$];
  int unsigned bursts_seen = 0;
  int unsigned beats_seen = 0;
  int unsigned entries_seen = 0;
  int unsigned one_beat_bursts = 0;
  int unsigned rows_before = 0;
  int unsigned short_bursts = 0;

  // slave: AW and W in order, W possibly ahead of AW, responses after both
  burst_m aw_queue[$];
  int unsigned aw_id_queue[$];
  logic [BEAT_BITS-1:0] w_queue[$];
  bit w_last_queue[$];

  typedef struct {
    int unsigned due;
    int unsigned id;
  } response_m;

  response_m response_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_valid && aw_ready) begin
        burst_m burst;
        burst.addr = aw.addr;
        burst.len  = aw.len;
        bursts_seen++;
        if (aw.len == 0) one_beat_bursts++;
        if (aw.len != 15) short_bursts++;
        check(aw.size == MSA_AXI_SIZE_16 && aw.burst == MSA_AXI_BURST_INCR, "AW size or burst");
        if (burst_expect.size() == 0)
          fail($sformatf("AW %h len %0d not expected", aw.addr, aw.len));
        else begin
          burst_m wanted;
          wanted = burst_expect.pop_front();
          check(burst.addr == wanted.addr && burst.len == wanted.len, $sformatf(
                "AW %h len %0d, expected %h len %0d", burst.addr, burst.len, wanted.addr, wanted.len
                ));
        end
        aw_queue.push_back(burst);
        aw_id_queue.push_back(aw.id);
      end
      if (w_valid && w_ready) begin
        check(w.strb == '1, "WSTRB not all set");
        w_queue.push_back(w.data);
        w_last_queue.push_back(w.last);
      end
      // match beats to their bursts
      while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        burst_m burst;
        response_m response;
        burst = aw_queue.pop_front();
        for (int unsigned beat = 0; beat <= burst.len; beat++) begin
          longint unsigned addr;
          bit last;
          addr = burst.addr + 16 * beat;
          last = w_last_queue.pop_front();
          check(last == (beat == burst.len), $sformatf(
                "WLAST %b on beat %0d of %0d at %h", last, beat, burst.len + 1, burst.addr));
          mem[addr] = w_queue.pop_front();
          if (mem_writes.exists(addr)) mem_writes[addr]++;
          else mem_writes[addr] = 1;
          beats_seen++;
        end
        response.due = cycle + $urandom_range(b_latency_min, b_latency_max);
        response.id  = aw_id_queue.pop_front();
        response_queue.push_back(response);
      end
      if (len_wr) begin
        entries_seen++;
        if (entry_expect.size() == 0) fail("length table write not expected");
        else begin
          msa_ref_len_t wanted;
          wanted = entry_expect.pop_front();
          check(len_wr_entry == wanted && len_wr_row == MSA_ROW_W'(entries_seen - 1 - rows_before),
                $sformatf(
                "table row %0d entry %0d/%0d, expected row %0d entry %0d/%0d",
                len_wr_row,
                len_wr_entry.raw_start,
                len_wr_entry.beats,
                entries_seen - 1 - rows_before,
                wanted.raw_start,
                wanted.beats
                ));
        end
      end
      check(!write_error && !wr_error, "write error without an error response");
    end
  end

  // response channel
  int unsigned w_pause = 0;
  int unsigned w_pause_until = 0;

  always @(posedge clk) begin
    aw_ready <= $urandom_range(99) >= aw_stall_percent;
    w_ready  <= cycle >= w_pause_until && $urandom_range(99) >= w_stall_percent;
    if (b_valid && b_ready) b_valid <= 1'b0;
    // the slave is reset with the block, so no response of an abandoned burst comes back
    if (!rst_n) b_valid <= 1'b0;
    else if (!b_valid || b_ready) begin
      int pick;
      pick = -1;
      foreach (response_queue[index]) begin
        if (pick < 0 && response_queue[index].due <= cycle) pick = index;
      end
      if (pick >= 0) begin
        b_valid <= 1'b1;
        b.id    <= ID_W'(response_queue[pick].id);
        b.resp  <= MSA_AXI_RESP_OKAY;
        response_queue.delete(pick);
      end
    end
  end

  function automatic int unsigned pick_width(int unsigned option);
    if (option != 0) return option;
    case ($urandom_range(
        7
    ))
      0: return 8;
      1: return 16;
      2: return 3840;
      3: return MSA_REF_BLOCK * $urandom_range(1, 40);
      default: return MSA_REF_BLOCK * $urandom_range(1, 480);
    endcase
  endfunction

  bit expect_full_room = 1'b0;
  int unsigned frames = 6;
  int unsigned width_option = 0;
  int unsigned height_option = 0;
  int unsigned comp_percent = 70;
  string pattern = "all";
  int unsigned expect_last_raw = 0;
  int unsigned comp_frames = 0;
  int unsigned plain_frames = 0;
  longint unsigned total_takes = 0;
  longint unsigned total_clocks = 0;

  function automatic row_kind_e pick_kind();
    case (pattern)
      "flat": return ROW_FLAT;
      "ramp": return ROW_RAMP;
      "random": return ROW_RANDOM;
      "noisy": return ROW_NOISY;
      "mixed": return ROW_MIXED;
      "last_raw": return ROW_LAST_RAW;
      default: return row_kind_e'($urandom_range(ROW_KINDS - 1));
    endcase
  endfunction

  // Core reset in the middle of a row. The slave is reset with the block, so the bursts in
  // flight are abandoned, and the master must be quiet in reset and empty after it.
  int unsigned reset_frames = 0;
  int unsigned resets_done = 0;

  task automatic core_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    head_active <= 1'b0;
    repeat (3) @(posedge clk);
    check(aw_valid === 1'b0 && w_valid === 1'b0 && b_ready === 1'b0 && len_wr === 1'b0 &&
            wr_ready === 1'b0, "write side not quiet in a core reset");
    filter_queue.delete();
    aw_queue.delete();
    aw_id_queue.delete();
    w_queue.delete();
    w_last_queue.delete();
    response_queue.delete();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(empty === 1'b1 && track_empty === 1'b1 && aw_valid === 1'b0 && w_valid === 1'b0 &&
            dut.enc_busy === 1'b0, "write side not empty after a core reset");
    resets_done++;
  endtask

  task automatic run_frame(int unsigned frame);
    bit frame_comp;
    int unsigned row_codes[$];
    longint unsigned base;
    int unsigned stride_bytes;
    int unsigned begin_cycle;
    int unsigned cut_pixel;
    bit cut;

    width = pick_width(width_option);
    height = height_option != 0 ? height_option : $urandom_range(3, width <= 64 ? 80 : 10);
    frame_pixels = width * height;
    frame_comp = $urandom_range(99) < comp_percent;
    stride_bytes = 256 * $urandom_range((2 * width + 255) / 256, (2 * width + 255) / 256 + 3);
    base = 256 * longint'($urandom_range(0, 1 << 16));
    if (frame_comp) comp_frames++;
    else plain_frames++;

    frame_codes.delete();
    burst_expect.delete();
    mem_expect.delete();
    mem.delete();
    mem_writes.delete();
    entry_expect.delete();
    row_base.delete();
    rows_before = entries_seen;
    for (int unsigned r = 0; r < height; r++) begin
      longint unsigned row_addr;
      int unsigned beats;
      row_addr = base + longint'(r) * stride_bytes;
      row_base.push_back(row_addr);
      make_row(pick_kind(), width, row_codes);
      foreach (row_codes[i]) frame_codes.push_back(row_codes[i]);
      if (frame_comp) begin
        msa_ref_len_t wanted;
        model_row(r, row_codes);
        rows_sent++;
        beats = 0;
        while (beat_queue.size() != 0) begin
          beat_m beat;
          beat = beat_queue.pop_front();
          mem_expect[row_addr+16*beats] = beat.data;
          beats++;
        end
        block_queue.delete();
        wanted.raw_start = row_queue[0].raw_start[MSA_REF_BEATS_W-1:0];
        wanted.beats = row_queue[0].beats[MSA_REF_BEATS_W-1:0];
        void'(row_queue.pop_front());
        check(32'(wanted.beats) == beats, "model length and beats disagree");
        entry_expect.push_back(wanted);
      end else begin
        beats = width / MSA_REF_PIX_PER_BEAT;
        for (int unsigned beat = 0; beat < beats; beat++) begin
          logic [BEAT_BITS-1:0] data;
          for (int unsigned lane = 0; lane < MSA_REF_PIX_PER_BEAT; lane++)
          data[16*lane+:16] = 16'(row_codes[MSA_REF_PIX_PER_BEAT*beat+lane]);
          mem_expect[row_addr+16*beat] = data;
        end
      end
      for (int j = 0; j < msa_model_pkg::msa_model_ref_bursts(beats); j++) begin
        burst_m burst;
        burst.addr = row_addr + 256 * j;
        burst.len  = msa_model_pkg::msa_model_ref_burst_beats(beats, j) - 1;
        burst_expect.push_back(burst);
      end
    end

    // frame start as the integration gives it: comp and blocks from the clock after start
    @(posedge clk);
    frame_on      <= 1'b1;
    start         <= 1'b1;
    enc_run       <= frame_comp;
    start_addr    <= 24'(base >> 8);
    stride        <= 16'(stride_bytes >> 8);
    last_bcol     <= 5'((width - 1) >> 7);
    last_len      <= 4'(((width - 1) >> 3) & 15);
    start_row_end <= ((width - 1) >> 7) == 0;
    @(posedge clk);
    start      <= 1'b0;
    comp       <= frame_comp;
    blocks     <= MSA_REF_BEATS_W'(width / MSA_REF_BLOCK);
    head_pixel <= 0;
    repeat ($urandom_range(1, 3)) @(posedge clk);
    head_active <= 1'b1;
    begin_cycle = cycle;
    w_pause_until = cycle + w_pause;
    // the cut falls inside a row, never on its first pixel
    cut = frame_comp && resets_done < reset_frames && frame % 2 == 0;
    cut_pixel = width * $urandom_range(height - 1) + $urandom_range(1, width - 1);
    @(posedge clk);
    while (head_active || filter_queue.size() != 0 || !empty || !track_empty || b_valid ||
           response_queue.size() != 0 || aw_valid || w_valid) begin
      if (cut && head_pixel >= cut_pixel) begin
        core_reset();
        break;
      end
      @(posedge clk);
    end
    if (!cut) begin
      total_takes += frame_pixels;
      total_clocks += cycle - begin_cycle;
    end
    repeat (2) @(posedge clk);
    frame_on <= 1'b0;
    if (cut) begin
      $display("frame %0d: %0d x %0d, compressed, cut by a core reset at pixel %0d", frame, width,
               height, cut_pixel);
      return;
    end

    // every expected beat written once, nothing else written
    check(burst_expect.size() == 0, $sformatf(
          "frame %0d: %0d bursts not issued", frame, burst_expect.size()));
    check(entry_expect.size() == 0, $sformatf(
          "frame %0d: %0d table entries not written", frame, entry_expect.size()));
    foreach (mem_expect[addr]) begin
      if (!mem.exists(addr)) fail($sformatf("frame %0d: beat at %h not written", frame, addr));
      else begin
        check(mem[addr] === mem_expect[addr], $sformatf(
              "frame %0d: beat at %h is %h, expected %h", frame, addr, mem[addr], mem_expect[addr]
              ));
        check(mem_writes[addr] == 1, $sformatf(
              "frame %0d: beat at %h written %0d times", frame, addr, mem_writes[addr]));
      end
    end
    foreach (mem[addr]) begin
      if (!mem_expect.exists(addr)) fail($sformatf("frame %0d: beat at %h written", frame, addr));
    end
    $display("frame %0d: %0d x %0d, %s, %0d clocks for %0d pixels", frame, width, height,
             frame_comp ? "compressed" : "plain", cycle - begin_cycle, frame_pixels);
  endtask

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("width=%d", width_option));
    void'($value$plusargs("height=%d", height_option));
    void'($value$plusargs("comp_percent=%d", comp_percent));
    void'($value$plusargs("pattern=%s", pattern));
    void'($value$plusargs("head_gap_percent=%d", head_gap_percent));
    void'($value$plusargs("aw_stall_percent=%d", aw_stall_percent));
    void'($value$plusargs("w_stall_percent=%d", w_stall_percent));
    void'($value$plusargs("b_latency_min=%d", b_latency_min));
    void'($value$plusargs("b_latency_max=%d", b_latency_max));
    void'($value$plusargs("filter_latency=%d", filter_latency));
    void'($value$plusargs("wr_max=%d", wr_max));
    void'($value$plusargs("expect_last_raw=%d", expect_last_raw));
    void'($value$plusargs("reset_frames=%d", reset_frames));
    void'($value$plusargs("w_pause=%d", w_pause));
    expect_full_room = $test$plusargs("expect_full_room");

    // a falling edge on the reset, so that the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int unsigned frame = 0; frame < frames; frame++) run_frame(frame);

    $display("frames %0d compressed, %0d plain; bursts %0d (%0d short, %0d of one beat), beats %0d",
             comp_frames, plain_frames, bursts_seen, short_bursts, one_beat_bursts, beats_seen);
    $display("rows %0d compressed (raw from block 0 %0d, raw later %0d, last block raw %0d)",
             rows_sent, rows_raw, rows_partly_raw, rows_last_raw);
    $display("takes %0d in %0d clocks, head held by write room in %0d clocks", total_takes,
             total_clocks, stall_clocks);
    $display("highest beat room %0d, core resets %0d", room_most, resets_done);
    check(resets_done == reset_frames, $sformatf(
          "%0d core resets in a frame, %0d asked for", resets_done, reset_frames));
    // with W held, the head must go on until all 64 beats of room are charged
    if (expect_full_room)
      check(room_most == MSA_REF_WR_BEATS && stall_clocks != 0, $sformatf(
            "beat room reached %0d of %0d, head held in %0d clocks", room_most, MSA_REF_WR_BEATS,
            stall_clocks));
    check(rows_last_raw >= expect_last_raw, $sformatf(
          "%0d rows with a plain last block, expected %0d or more", rows_last_raw, expect_last_raw
          ));
    if (bursts_seen == 0 || beats_seen == 0) fail("nothing was checked");
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
