module tb_refdma;
  import msa_pkg::*;

  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned BURST_PIXELS = MSA_REF_PIX_PER_BURST;
  localparam int unsigned BEAT_PIXELS = MSA_REF_PIX_PER_BEAT;
  localparam int unsigned MAX_STALL = 6;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef enum int {
    HEAD_IDLE,
    HEAD_RUN,
    HEAD_STOP
  } head_state_e;

  typedef struct {
    int                 n;
    logic [3:0]         id;
    logic [31:0]        addr;
    int                 beats;
    int                 sent;
    longint             ready_cycle;
    int                 error_beat;
    logic [1:0]         error_resp;
    logic [15:0][127:0] data;
  } read_burst_t;

  typedef struct {
    int          n;
    logic [3:0]  id;
    logic [31:0] addr;
    int          beats;
    int          got;
  } write_burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } write_beat_t;

  typedef struct {
    logic [3:0] id;
    longint     ready_cycle;
    logic [1:0] resp;
    int         n;
  } write_response_t;

  typedef struct {
    longint due;
    int     row;
    int     col;
    bit     filtered;
    logic [15:0] code;
  } filter_event_t;

  // clocks and ports
  logic         clk;
  logic         dma_clk;
  logic         gate_en;
  logic         rst_n;
  msa_cfg_t     cfg;
  logic         frame_start;
  logic         frame_filters;
  logic         frame_bad;
  logic         frame_end;
  logic         frame_done;
  logic         head_end;
  logic         filter;
  logic         ref_ready;
  logic         wr_ready;
  logic         take;
  logic         take_filter;
  logic         ref_pop;
  logic [15:0]  ref_code;
  logic         wr_valid;
  logic [15:0]  wr_code;
  logic         wr_row_end;
  msa_axi_req_t axi_req;
  msa_axi_rsp_t axi_rsp;
  logic         rd_error;
  logic         wr_error;
  logic         fmt_error;
  logic         codec_run;
  logic         drained;
  logic         busy;

  msa_clk_gate u_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(1'b0),
      .gclk   (dma_clk)
  );

  assign codec_run = cfg.enable && cfg.tnr_en && cfg.ref_comp;

  msa_refdma dut (
      .clk          (dma_clk),
      .rst_n        (rst_n),
      .cfg_pipe     (cfg),
      .frame_start  (frame_start),
      .frame_filters(frame_filters),
      .frame_bad    (frame_bad),
      .frame_end    (frame_end),
      .frame_done   (frame_done),
      .head_end     (head_end),
      .filter       (filter),
      .ref_ready    (ref_ready),
      .wr_ready     (wr_ready),
      .take         (take),
      .take_filter  (take_filter),
      .enc_run      (codec_run),
      .dec_run      (codec_run),
      .ref_pop      (ref_pop),
      .ref_code     (ref_code),
      .wr_valid     (wr_valid),
      .wr_code      (wr_code),
      .wr_row_end   (wr_row_end),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .rd_error     (rd_error),
      .wr_error     (wr_error),
      .fmt_error    (fmt_error),
      .drained      (drained),
      .busy         (busy)
  );

  // options
  int unsigned frames;
  int          width_option;
  int          height_option;
  int          stride_option;
  int          la_option;
  int          wr_option;
  int unsigned rd_latency_min;
  int unsigned rd_latency_max;
  int unsigned wr_latency_min;
  int unsigned wr_latency_max;
  int unsigned stall_percent;
  int unsigned r_gap_percent;
  int unsigned b_gap_percent;
  int unsigned head_gap_percent;
  int unsigned pop_delay;
  int unsigned wr_delay;
  int unsigned filter_percent;
  int unsigned error_percent;
  int          rd_error_burst;
  int          wr_error_burst;
  int          error_frame;
  int unsigned bad_percent;
  int          bad_at_take;
  int          bad_after_read;
  int unsigned error_slack;
  int unsigned watchdog_cycles;
  int          ar_hold_burst;
  int unsigned ar_hold_clocks;
  int unsigned reads_after_write;
  bit          interleave;
  bit          use_gate;
  bit          measure_rate;
  bit          check_rate;
  bit          expect_reserved;
  bit          expect_return_pass;
  bit          expect_demand;
  bit          end_after_drained;
  bit          follow_validity;
  bit          reference_valid;
  int unsigned demand_bound;

  // bookkeeping
  longint      cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned frame_index;

  logic [15:0] memory[int unsigned];
  logic [15:0] frame_old[int unsigned];
  logic [15:0] frame_sent[int unsigned];

  // frame geometry and state
  int          width;
  int          height;
  int          bursts_per_row;
  int          burst_count;
  logic [31:0] ref_base;
  logic [31:0] ref_stride;
  int          la_limit;
  int          wr_limit;
  bit          frame_active;
  bit          frame_filtering;
  bit          frame_end_sampled;
  bit          frame_done_seen;
  bit          drained_end_seen;
  bit          end_expected;
  int          rd_state[];
  bit          wr_requested[];
  int          popped[];
  int          codes_received[];
  bit          wr_completed[];
  int          rd_next;
  int          wr_next;
  int          places_freed;
  int          rows_output;
  int          frame_rd_error_bursts;
  int          frame_wr_error_bursts;
  int          frame_rd_error_pulses;
  int          frame_wr_error_pulses;
  int          frame_rd_error_burst;
  int          frame_wr_error_burst;
  longint      error_cycle;
  longint      bad_cycle;
  longint      start_cycle;
  bit          bad_requested;
  int          frame_bad_at_take;
  int          frame_bad_after_read;
  longint      last_read_cycle;

  // head
  head_state_e head_state;
  int          head_row;
  int          head_col;
  bit          head_fill;
  int          head_rows;
  bit          head_hold;
  bit          head_delay;
  bit          head_wanted;
  int          taken;
  filter_event_t pop_q[$];
  filter_event_t code_q[$];
  longint      codes_sent;
  longint      codes_written;

  // tracker as seen at the port
  bit          id_held[ENTRIES];
  int          id_kind[ENTRIES];
  int          held_total;
  int          held_lookahead;
  int          held_write;
  int          held_demand;
  bit          ar_wait;
  bit          aw_wait;
  bit          w_wait;
  msa_axi_ax_t ar_hold;
  msa_axi_ax_t aw_hold;
  msa_axi_w_t  w_hold;
  bit          r_presented;
  bit          b_presented;
  int          r_current;
  int          r_burst_in_progress;
  logic [3:0]  b_current;

  // slave
  read_burst_t     read_list[$];
  write_burst_t    aw_fifo[$];
  write_beat_t     w_fifo[$];
  write_response_t b_list[$];
  int unsigned     ar_stall_run;
  int unsigned     aw_stall_run;
  int unsigned     w_stall_run;
  longint          ar_hold_end;

  // demand tracking
  int          demand_burst;
  int          demand_burst_before;
  bit          demand_pending;
  int unsigned demand_wait;
  int unsigned demand_wait_max;

  // totals
  longint      total_takes;
  longint      total_reads;
  longint      total_writes;
  int unsigned reserved_uses;
  int unsigned demand_reads;
  int unsigned lookahead_reads;
  int unsigned rd_error_pulses;
  int unsigned wr_error_pulses;
  int unsigned late_beats_dropped;
  int unsigned return_passes;
  int unsigned return_passes_all;
  longint      return_pass_after_bad_min;
  longint      return_pass_after_bad_max;
  longint      rate_takes;
  longint      rate_stalls;
  longint      rate_first;
  longint      rate_last;
  longint      all_first;
  int unsigned max_held;

  logic        ar_new;
  logic        aw_new;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign gate_en = use_gate ? (frame_start | busy) : 1'b1;
  assign ar_new = axi_req.ar_valid && !ar_wait;
  assign aw_new = axi_req.aw_valid && !aw_wait;

  // helpers

  function automatic int burst_pixels(input int n);
    int column;
    column = (n % bursts_per_row) * BURST_PIXELS;
    return (width - column < BURST_PIXELS) ? width - column : BURST_PIXELS;
  endfunction

  function automatic logic [31:0] burst_address(input int n);
    return ref_base + (n / bursts_per_row) * ref_stride + (n % bursts_per_row) * 2 * BURST_PIXELS;
  endfunction

  function automatic int unsigned pixel_half(input int row, input int col);
    return (ref_base + row * ref_stride + 2 * col) >> 1;
  endfunction

  function automatic logic [15:0] memory_read(input int unsigned half);
    logic [31:0] mixed;
    if (memory.exists(half)) return memory[half];
    mixed = half * 32'h9E37_79B1;
    return mixed[31:16] ^ mixed[15:0];
  endfunction

  function automatic logic [15:0] frame_start_value(input int unsigned half);
    if (frame_old.exists(half)) return frame_old[half];
    return memory_read(half);
  endfunction

  function automatic int effective_limit(input logic [3:0] value);
    return (value == 0) ? 1 : int'(value);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  function automatic bit filtering_now();
    return frame_active && frame_filtering && error_cycle < 0 && bad_cycle < 0;
  endfunction

  function automatic int head_burst();
    return head_row * bursts_per_row + head_col / BURST_PIXELS;
  endfunction

  // demand burst from the head position at the start of a clock
  function automatic int current_demand();
    int n;
    if (!filtering_now() || head_state != HEAD_RUN || head_fill) return -1;
    n = head_burst();
    if (n >= burst_count || rd_state[n] != 0) return -1;
    return n;
  endfunction

  // address request checks shared by both channels
  task automatic check_burst_shape(input msa_axi_ax_t request, input int n, input string channel);
    int beats;
    logic [31:0] address;
    beats = burst_pixels(n) / BEAT_PIXELS;
    address = burst_address(n);
    check(request.burst == MSA_AXI_BURST_INCR, $sformatf("%s burst type %0d", channel, request.burst));
    check(request.size == MSA_AXI_SIZE_16, $sformatf("%s size %0d", channel, request.size));
    check(request.len == 8'(beats - 1), $sformatf("%s burst %0d len %0d, expected %0d", channel, n,
                                                  request.len, beats - 1));
    check(request.addr == address, $sformatf("%s burst %0d address %h, expected %h", channel, n,
                                             request.addr, address));
    check((request.addr & 32'hFFF) + (int'(request.len) + 1) * 16 <= 4096,
          $sformatf("%s address %h len %0d crosses 4 KB", channel, request.addr, request.len));
    check(request.lock == 0 && request.cache == 0 && request.prot == 0 && request.qos == 0,
          $sformatf("%s lock, cache, prot or qos not zero", channel));
  endtask

  // these frames are uncompressed, so no format error and no access to the length table
  always @(posedge clk) begin
    if (rst_n) begin
      if (fmt_error !== 1'b0) fail("format error in an uncompressed frame");
      if (dut.u_length_table.ce !== 1'b0) fail("length table accessed in an uncompressed frame");
    end
  end

  // monitor: checks use the state at the start of the clock, updates follow
  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi_req.ar_valid !== 1'b0 || axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 ||
          axi_req.r_ready !== 1'b0 || axi_req.b_ready !== 1'b0)
        fail("AXI valid or ready high in reset");
    end else begin
      int ar_burst;
      int aw_burst;
      int demand_now;
      bit ar_is_demand;
      ar_burst = -1;
      aw_burst = -1;
      ar_is_demand = 0;
      demand_now = demand_pending ? demand_burst : -1;

      // held payloads
      if (ar_wait) begin
        check(axi_req.ar_valid === 1'b1, "ARVALID fell before ARREADY");
        check(axi_req.ar === ar_hold, "AR payload changed while waiting");
      end
      if (aw_wait) begin
        check(axi_req.aw_valid === 1'b1, "AWVALID fell before AWREADY");
        check(axi_req.aw === aw_hold, "AW payload changed while waiting");
      end
      if (w_wait) begin
        check(axi_req.w_valid === 1'b1, "WVALID fell before WREADY");
        check(axi_req.w === w_hold, "W payload changed while waiting");
      end

      // new read request
      if (ar_new) begin
        ar_burst = rd_next;
        check(frame_active && !drained_end_seen && !frame_done_seen,
              "read request outside a frame");
        check(frame_filtering, "read request in a frame that does not filter");
        check(error_cycle < 0 || cycle <= error_cycle + 1 + error_slack,
              "read request after an error response");
        check(bad_cycle < 0 || cycle <= bad_cycle + 1 + error_slack, "read request after frame_bad");
        check(!id_held[axi_req.ar.id], $sformatf("read ID %0d already outstanding", axi_req.ar.id));
        check(rd_next < burst_count, $sformatf("read of burst %0d past the frame", rd_next));
        if (rd_next < burst_count) begin
          check_burst_shape(axi_req.ar, rd_next, "AR");
          check(!wr_requested[rd_next], $sformatf("read of burst %0d after its write", rd_next));
          check(rd_next - places_freed < 2 * bursts_per_row,
                $sformatf("read of burst %0d with %0d places freed", rd_next, places_freed));
        end
        ar_is_demand = (rd_next == demand_now) || (rd_next == demand_burst_before);
        if (ar_is_demand) begin
          demand_reads++;
          if (held_total == ENTRIES - 1) reserved_uses++;
          check(held_total < ENTRIES, "demand read with no free entry");
        end else begin
          lookahead_reads++;
          check(held_lookahead < la_limit, $sformatf(
                "look-ahead read with %0d look-ahead reads outstanding, LA_MAX %0d", held_lookahead,
                la_limit));
          check(ENTRIES - held_total >= 2, $sformatf(
                "look-ahead read takes the last free entry (%0d held)", held_total));
        end
        if (axi_req.ar.id < ENTRIES) begin
          id_held[axi_req.ar.id] = 1'b1;
          id_kind[axi_req.ar.id] = ar_is_demand ? 1 : 0;
        end
        held_total++;
        if (ar_is_demand) held_demand++;
        else held_lookahead++;
        if (rd_next < burst_count) rd_state[rd_next] = 1;
        rd_next++;
        total_reads++;
      end

      // new write request
      if (aw_new) begin
        aw_burst = wr_next;
        check(frame_active && !drained_end_seen && !frame_done_seen, "write request outside a frame");
        check(!id_held[axi_req.aw.id], $sformatf("write ID %0d already outstanding", axi_req.aw.id));
        check(held_write < wr_limit, $sformatf("write with %0d writes outstanding, WR_MAX %0d",
                                               held_write, wr_limit));
        check(ENTRIES - held_total >= 2, $sformatf("write takes the last free entry (%0d held)",
                                                   held_total));
        check(wr_next < burst_count, $sformatf("write of burst %0d past the frame", wr_next));
        if (wr_next < burst_count) begin
          check_burst_shape(axi_req.aw, wr_next, "AW");
          check(codes_received[wr_next] == burst_pixels(wr_next), $sformatf(
                "write of burst %0d with %0d of %0d codes received", wr_next,
                codes_received[wr_next], burst_pixels(wr_next)));
          wr_requested[wr_next] = 1'b1;
        end
        if (axi_req.aw.id < ENTRIES) begin
          id_held[axi_req.aw.id] = 1'b1;
          id_kind[axi_req.aw.id] = 2;
        end
        held_total++;
        held_write++;
        wr_next++;
        total_writes++;
      end
      if (held_total > max_held) max_held = held_total;
      check(held_total <= ENTRIES, $sformatf("%0d bursts outstanding", held_total));

      // the frame state the head saw
      if (take) begin
        check(frame_active && head_state == HEAD_RUN, "take outside the head's frame");
        if (take_filter) begin
          int n;
          n = head_burst();
          check(filter === 1'b1, "filtered take while filter is low");
          check(rd_state[n] == 2, $sformatf("filtered take of pixel (%0d, %0d) before burst %0d returned",
                                            head_row, head_col, n));
        end
      end

      // read return into the slot that the head leaves
      // A filtering head leaves a slot only after the slot's burst has returned, so the two meet
      // only once the frame has stopped filtering.
      if (dut.u_rd.rd_release === 1'b1 && dut.u_rd.pass === 1'b1 &&
          dut.u_rd.beat_slot === dut.u_rd.head_slot_q) begin
        check(dut.u_rd.filtering === 1'b0, "burst returned into the slot that a filtering head leaves");
        return_passes_all++;
        if (bad_cycle >= 0) begin
          return_passes++;
          if (return_pass_after_bad_min < 0 || cycle - bad_cycle < return_pass_after_bad_min)
            return_pass_after_bad_min = cycle - bad_cycle;
          if (cycle - bad_cycle > return_pass_after_bad_max)
            return_pass_after_bad_max = cycle - bad_cycle;
        end
      end

      // filter output
      if (frame_active && head_state == HEAD_RUN && cycle >= start_cycle + 2) begin
        if (!frame_filtering) check(filter === 1'b0, "filter high in a frame that does not filter");
        else if (error_cycle >= 0 && cycle > error_cycle + error_slack)
          check(filter === 1'b0, "filter high after an error response");
        else if (bad_cycle >= 0 && cycle > bad_cycle + error_slack)
          check(filter === 1'b0, "filter high after frame_bad");
        else if (error_cycle < 0 && bad_cycle < 0)
          check(filter === 1'b1, "filter low in a filtering frame without an error");
      end

      // RREADY while a bad frame drains
      if (bad_cycle >= 0 && cycle > bad_cycle + 1 + error_slack && axi_req.r_ready !== 1'b1 &&
          axi_rsp.r_valid)
        fail("RREADY low while a bad frame drains");

      // frame done
      // The frame ends in the first clock that has seen frame_end and finds the DMA drained,
      // which can be the clock of frame_end itself.
      if (frame_active && !frame_done_seen && (frame_end_sampled || frame_end) && drained === 1'b1)
        check(frame_done === 1'b1, "frame_done later than frame_end and drained");
      if (frame_done === 1'b1) begin
        check(frame_active && (frame_end_sampled || frame_end) && !frame_done_seen,
              "frame_done without frame_end");
        check(held_total == 0, $sformatf("frame_done with %0d bursts outstanding", held_total));
        check(wr_next == rows_output * bursts_per_row && codes_written == codes_sent,
              $sformatf("frame_done with %0d of %0d bursts written, %0d of %0d codes", wr_next,
                        rows_output * bursts_per_row, codes_written, codes_sent));
        check(!axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid,
              "frame_done with a request valid");
        frame_done_seen = 1'b1;
      end else if (frame_done !== 1'b0) fail("frame_done is X");

      // drained
      if (drained === 1'b1 && frame_active) begin
        checks++;
        if (held_total != 0 || axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)
          fail($sformatf("drained with %0d bursts outstanding", held_total));
      end

      // busy covers outstanding bursts
      if (held_total != 0 || axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) begin
        checks++;
        if (busy !== 1'b1) fail("busy low with bursts outstanding");
      end

      // error pulses
      if (rd_error === 1'b1) begin
        rd_error_pulses++;
        frame_rd_error_pulses++;
        check(frame_rd_error_pulses <= frame_rd_error_bursts, "rd_error without an error burst");
      end
      if (wr_error === 1'b1) begin
        wr_error_pulses++;
        frame_wr_error_pulses++;
        check(frame_wr_error_pulses <= frame_wr_error_bursts, "wr_error without an error response");
      end

      // rate
      if (frame_active && head_state == HEAD_RUN) begin
        if (take) begin
          if (all_first < 0) all_first = cycle;
          if (head_row >= 1) begin
            if (rate_first < 0) rate_first = cycle;
            rate_takes++;
            rate_last = cycle;
          end
        end else if (head_wanted && head_row >= 1 && rate_first >= 0) rate_stalls++;
      end

      // address handshakes
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_burst_t burst;
        int n;
        n = ar_new ? ar_burst : rd_next - 1;
        burst.n = n;
        if (n >= 0 && n < burst_count && wr_requested[n]) reads_after_write++;
        if ((frame_index == 1 || frames == 1) && n == ar_hold_burst)
          ar_hold_end = cycle + ar_hold_clocks;
        burst.id = axi_req.ar.id;
        burst.addr = axi_req.ar.addr;
        burst.beats = int'(axi_req.ar.len) + 1;
        if (burst.beats > 16) burst.beats = 16;
        burst.sent = 0;
        burst.ready_cycle = cycle + $urandom_range(rd_latency_min, rd_latency_max);
        burst.error_beat = -1;
        burst.error_resp = MSA_AXI_RESP_OKAY;
        if (frame_index == error_frame && n == frame_rd_error_burst) begin
          burst.error_beat = $urandom_range(0, burst.beats - 1);
          burst.error_resp = $urandom_range(0, 1) ? RESP_SLVERR : RESP_DECERR;
        end
        for (int beat = 0; beat < 16; beat++)
          for (int lane = 0; lane < BEAT_PIXELS; lane++)
            burst.data[beat][16*lane+:16] = memory_read((burst.addr >> 1) + beat * BEAT_PIXELS + lane);
        read_list.push_back(burst);
        if (n == burst_count - 1) last_read_cycle = cycle;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        write_burst_t burst;
        burst.n = aw_new ? aw_burst : wr_next - 1;
        burst.id = axi_req.aw.id;
        burst.addr = axi_req.aw.addr;
        burst.beats = int'(axi_req.aw.len) + 1;
        burst.got = 0;
        aw_fifo.push_back(burst);
      end

      // write data, in the order of the write addresses
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        write_beat_t beat;
        beat.data = axi_req.w.data;
        beat.strb = axi_req.w.strb;
        beat.last = axi_req.w.last;
        check(beat.strb == '1, $sformatf("WSTRB %h", beat.strb));
        w_fifo.push_back(beat);
      end
      while (w_fifo.size() != 0 && aw_fifo.size() != 0) begin
        write_beat_t beat;
        int unsigned half;
        beat = w_fifo.pop_front();
        half = (aw_fifo[0].addr >> 1) + aw_fifo[0].got * BEAT_PIXELS;
        check(beat.last == (aw_fifo[0].got == aw_fifo[0].beats - 1), $sformatf(
              "WLAST %b on beat %0d of %0d of burst %0d", beat.last, aw_fifo[0].got,
              aw_fifo[0].beats, aw_fifo[0].n));
        for (int lane = 0; lane < BEAT_PIXELS; lane++) begin
          logic [15:0] code;
          code = beat.data[16*lane+:16];
          checks++;
          if (!frame_sent.exists(half + lane)) begin
            fail($sformatf("write of half-word %h that the filter has not sent", half + lane));
          end else if (code !== frame_sent[half+lane]) begin
            fail($sformatf("burst %0d beat %0d lane %0d wrote %h, filter sent %h", aw_fifo[0].n,
                           aw_fifo[0].got, lane, code, frame_sent[half+lane]));
          end
          if (!frame_old.exists(half + lane)) frame_old[half+lane] = memory_read(half + lane);
          memory[half+lane] = code;
          codes_written++;
        end
        aw_fifo[0].got++;
        if (aw_fifo[0].got == aw_fifo[0].beats) begin
          write_response_t response;
          response.id = aw_fifo[0].id;
          response.n = aw_fifo[0].n;
          response.ready_cycle = cycle + $urandom_range(wr_latency_min, wr_latency_max);
          response.resp = MSA_AXI_RESP_OKAY;
          if (frame_index == error_frame && aw_fifo[0].n == frame_wr_error_burst)
            response.resp = $urandom_range(0, 1) ? RESP_SLVERR : RESP_DECERR;
          b_list.push_back(response);
          void'(aw_fifo.pop_front());
        end
      end

      // read data
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        int index;
        index = r_current;
        r_presented = 1'b0;
        if (bad_cycle >= 0) late_beats_dropped++;
        if (read_list[index].sent == read_list[index].error_beat) begin
          frame_rd_error_bursts++;
          if (error_cycle < 0) error_cycle = cycle;
        end
        read_list[index].sent++;
        r_burst_in_progress = read_list[index].id;
        if (read_list[index].sent == read_list[index].beats) begin
          logic [3:0] id;
          id = read_list[index].id;
          if (read_list[index].n >= 0 && read_list[index].n < burst_count)
            rd_state[read_list[index].n] = 2;
          id_held[id] = 1'b0;
          held_total--;
          if (id_kind[id] == 1) held_demand--;
          else held_lookahead--;
          read_list.delete(index);
          r_burst_in_progress = -1;
        end
      end

      // write responses
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        int index;
        index = -1;
        foreach (b_list[position]) if (b_list[position].id == b_current && index < 0) index = position;
        b_presented = 1'b0;
        if (index >= 0) begin
          if (b_list[index].resp != MSA_AXI_RESP_OKAY) begin
            frame_wr_error_bursts++;
            if (error_cycle < 0) error_cycle = cycle;
          end
          if (b_list[index].n >= 0 && b_list[index].n < burst_count) wr_completed[b_list[index].n] = 1'b1;
          id_held[b_current] = 1'b0;
          held_total--;
          held_write--;
          b_list.delete(index);
        end
      end

      // head
      if (take) begin
        filter_event_t event_entry;
        taken++;
        total_takes++;
        event_entry.row = head_row;
        event_entry.col = head_col;
        event_entry.filtered = take_filter;
        event_entry.code = 16'($urandom);
        event_entry.due = cycle + pop_delay;
        if (take_filter) pop_q.push_back(event_entry);
        event_entry.due = cycle + wr_delay;
        code_q.push_back(event_entry);
        head_col++;
        if (head_col == width) begin
          head_col = 0;
          head_row++;
          rows_output++;
          if (head_row >= head_rows) head_state = HEAD_STOP;
        end
      end

      // filter
      if (ref_pop) begin
        filter_event_t event_entry;
        int n;
        event_entry = pop_q.pop_front();
        n = event_entry.row * bursts_per_row + event_entry.col / BURST_PIXELS;
        check(ref_code === frame_start_value(pixel_half(event_entry.row, event_entry.col)),
              $sformatf("ref_code %h for pixel (%0d, %0d), memory held %h at frame start", ref_code,
                        event_entry.row, event_entry.col,
                        frame_start_value(pixel_half(event_entry.row, event_entry.col))));
        popped[n]++;
        if (popped[n] == burst_pixels(n)) places_freed++;
      end
      if (wr_valid) begin
        filter_event_t event_entry;
        int n;
        event_entry = code_q.pop_front();
        n = event_entry.row * bursts_per_row + event_entry.col / BURST_PIXELS;
        frame_sent[pixel_half(event_entry.row, event_entry.col)] = event_entry.code;
        codes_received[n]++;
        codes_sent++;
      end

      if (frame_end) frame_end_sampled = 1'b1;

      // channel state for the next clock
      ar_wait = axi_req.ar_valid && !axi_rsp.ar_ready;
      aw_wait = axi_req.aw_valid && !axi_rsp.aw_ready;
      w_wait = axi_req.w_valid && !axi_rsp.w_ready;
      ar_hold = axi_req.ar;
      aw_hold = axi_req.aw;
      w_hold = axi_req.w;

      // demand for the next clock
      demand_burst_before = demand_pending ? demand_burst : -1;
      demand_burst = current_demand();
      demand_pending = (demand_burst >= 0);
      if (demand_pending) demand_wait++;
      else demand_wait = 0;
      if (demand_wait > demand_wait_max) demand_wait_max = demand_wait;
      if (bad_requested == 0 && frame_bad_at_take > 0 && taken >= frame_bad_at_take &&
          frame_active)
        bad_requested = 1'b1;
      if (bad_requested == 0 && frame_bad_after_read >= 0 && last_read_cycle >= 0 &&
          cycle >= last_read_cycle + frame_bad_after_read && frame_active)
        bad_requested = 1'b1;

      cycle++;
    end
  end

  // properties for the formal proofs

  // the reserved entry is free whenever the head waits on a read that is not yet requested
  property reserved_entry_free;
    @(posedge clk) disable iff (!rst_n) demand_pending |-> (held_total < ENTRIES);
  endproperty
  assert property (reserved_entry_free)
  else fail("no free entry while a demand read is due");

  // the demand read is requested within demand_bound clocks while memory answers in bounded time
  property demand_read_bounded;
    @(posedge clk) disable iff (!rst_n) demand_wait <= demand_bound;
  endproperty
  assert property (demand_read_bounded)
  else fail($sformatf("demand read of burst %0d waited %0d clocks", demand_burst, demand_wait));

  property read_id_free;
    @(posedge clk) disable iff (!rst_n) ar_new |-> !id_held[axi_req.ar.id];
  endproperty
  assert property (read_id_free)
  else fail("read ID reused while outstanding");

  property write_id_free;
    @(posedge clk) disable iff (!rst_n) aw_new |-> !id_held[axi_req.aw.id];
  endproperty
  assert property (write_id_free)
  else fail("write ID reused while outstanding");

  property same_clock_ids_differ;
    @(posedge clk) disable iff (!rst_n) (ar_new && aw_new) |-> (axi_req.ar.id != axi_req.aw.id);
  endproperty
  assert property (same_clock_ids_differ)
  else fail("one ID on a read and a write in one clock");

  // admission rules of the tracker, the simulation form of the tracker proofs
  property look_ahead_leaves_one;
    @(posedge clk) disable iff (!rst_n)
        dut.u_track.rd_grant && !dut.u_track.rd_demand |-> dut.u_track.free_q >= 2;
  endproperty
  assert property (look_ahead_leaves_one)
  else fail("a look-ahead read took the last free entry");

  property write_leaves_one;
    @(posedge clk) disable iff (!rst_n)
        dut.u_track.wr_grant |-> 32'(dut.u_track.free_q) >= 2 + 32'(dut.u_track.rd_grant);
  endproperty
  assert property (write_leaves_one)
  else fail("a write took the last free entry");

  property one_demand_read;
    @(posedge clk) disable iff (!rst_n)
        dut.u_track.rd_want && dut.u_track.rd_demand |-> dut.u_track.demand_count_q == '0;
  endproperty
  assert property (one_demand_read)
  else fail("a demand read requested while another is outstanding");

  // drivers, a little after the falling edge so that the registered outputs have settled

  task automatic drive_slave();
    // address and data ready with bounded stall runs
    axi_rsp.ar_ready = !(chance(stall_percent) && ar_stall_run < MAX_STALL) &&
        cycle >= ar_hold_end;
    ar_stall_run = axi_rsp.ar_ready ? 0 : ar_stall_run + 1;
    axi_rsp.aw_ready = !(chance(stall_percent) && aw_stall_run < MAX_STALL);
    aw_stall_run = axi_rsp.aw_ready ? 0 : aw_stall_run + 1;
    axi_rsp.w_ready = !(chance(stall_percent) && w_stall_run < MAX_STALL);
    w_stall_run = axi_rsp.w_ready ? 0 : w_stall_run + 1;

    // read data, held until accepted
    if (!r_presented) begin
      int candidates[$];
      int chosen;
      chosen = -1;
      if (!interleave && r_burst_in_progress >= 0) begin
        foreach (read_list[index]) if (read_list[index].id == r_burst_in_progress) chosen = index;
      end else begin
        foreach (read_list[index]) if (read_list[index].ready_cycle <= cycle) candidates.push_back(index);
        if (candidates.size() != 0) chosen = candidates[$urandom_range(0, candidates.size() - 1)];
      end
      if (chosen >= 0 && !chance(r_gap_percent)) begin
        read_burst_t burst;
        burst = read_list[chosen];
        r_current = chosen;
        r_presented = 1'b1;
        axi_rsp.r_valid = 1'b1;
        axi_rsp.r.id = burst.id;
        axi_rsp.r.data = burst.data[burst.sent];
        axi_rsp.r.resp = (burst.sent == burst.error_beat) ? burst.error_resp : MSA_AXI_RESP_OKAY;
        axi_rsp.r.last = (burst.sent == burst.beats - 1);
      end else begin
        axi_rsp.r_valid = 1'b0;
        axi_rsp.r = 'x;
      end
    end

    // write responses, in any order
    if (!b_presented) begin
      int candidates[$];
      foreach (b_list[index]) if (b_list[index].ready_cycle <= cycle) candidates.push_back(index);
      if (candidates.size() != 0 && !chance(b_gap_percent)) begin
        int chosen;
        chosen = candidates[$urandom_range(0, candidates.size() - 1)];
        b_presented = 1'b1;
        b_current = b_list[chosen].id;
        axi_rsp.b_valid = 1'b1;
        axi_rsp.b.id = b_list[chosen].id;
        axi_rsp.b.resp = b_list[chosen].resp;
      end else begin
        axi_rsp.b_valid = 1'b0;
        axi_rsp.b = 'x;
      end
    end
  endtask

  task automatic drive_filter();
    ref_pop = (pop_q.size() != 0 && pop_q[0].due == cycle);
    if (code_q.size() != 0 && code_q[0].due == cycle) begin
      wr_valid = 1'b1;
      wr_code = code_q[0].code;
      wr_row_end = (code_q[0].col == width - 1);
    end else begin
      wr_valid = 1'b0;
      wr_code = 'x;
      wr_row_end = 'x;
    end
    if (pop_q.size() != 0 && pop_q[0].due < cycle) fail("filter pop missed its clock");
  endtask

  task automatic drive_head();
    bit need_ref;
    bit can_take;
    if (bad_requested && !frame_bad && frame_active && head_state != HEAD_STOP) begin
      frame_bad = 1'b1;
      bad_cycle = cycle;
      head_hold = 1'b0;
      if (head_state == HEAD_RUN) begin
        if (head_col != 0) begin
          head_fill = 1'b1;
          head_rows = head_row + 1;
          end_expected = 1'b1;
        end else begin
          head_rows = head_row;
          head_state = HEAD_STOP;
          end_expected = 1'b0;
        end
      end
    end
    take = 1'b0;
    take_filter = 1'b0;
    head_wanted = 1'b0;
    if (head_state == HEAD_RUN && !head_hold && !head_delay) begin
      need_ref = filter && !head_fill;
      can_take = (wr_ready === 1'b1) && (!need_ref || ref_ready === 1'b1);
      head_wanted = !chance(head_gap_percent);
      if (head_wanted && can_take) begin
        take = 1'b1;
        take_filter = need_ref;
      end
    end
  endtask

  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      drive_slave();
      drive_filter();
      #1;
      drive_head();
    end
  end

  // frames

  task automatic choose_frame(input int index);
    msa_cfg_t config_set;
    int stride_pages;
    config_set = msa_cfg_t'(0);
    config_set.enable = 1'b1;
    config_set.tnr_en = 1'b1;
    width = (width_option > 0) ? width_option : 8 * $urandom_range(1, 60);
    if (width_option == 0 && chance(20)) width = 8 * $urandom_range(1, 480);
    height = (height_option > 0) ? height_option : $urandom_range(3, 8);
    stride_pages = (2 * width + 255) / 256;
    if (stride_option > 0) ref_stride = stride_option;
    else ref_stride = 256 * (stride_pages + (chance(50) ? 0 : $urandom_range(1, 20)));
    ref_base = 256 * $urandom_range(0, 1 << 20);
    if (chance(10)) ref_base = 32'h4000_0000 - 256 * $urandom_range(1, 40);
    config_set.width = 12'(width);
    config_set.height = 12'(height);
    config_set.ref_base = ref_base;
    config_set.ref_stride = 24'(ref_stride);
    config_set.la_max = (la_option >= 0) ? 4'(la_option) : 4'($urandom);
    config_set.wr_max = (wr_option >= 0) ? 4'(wr_option) : 4'($urandom);
    // fields the DMA must not use
    config_set.stagger = 6'($urandom);
    config_set.tnr_a = 24'($urandom);
    config_set.ref_nseg = 5'($urandom);
    la_limit = effective_limit(config_set.la_max);
    wr_limit = effective_limit(config_set.wr_max);
    bursts_per_row = (width + BURST_PIXELS - 1) / BURST_PIXELS;
    burst_count = bursts_per_row * height;
    cfg = config_set;
  endtask

  task automatic reset_frame_state();
    rd_state = new[burst_count];
    wr_requested = new[burst_count];
    popped = new[burst_count];
    codes_received = new[burst_count];
    wr_completed = new[burst_count];
    foreach (rd_state[n]) begin
      rd_state[n] = 0;
      wr_requested[n] = 0;
      popped[n] = 0;
      codes_received[n] = 0;
      wr_completed[n] = 0;
    end
    frame_old.delete();
    frame_sent.delete();
    rd_next = 0;
    wr_next = 0;
    places_freed = 0;
    rows_output = 0;
    frame_rd_error_bursts = 0;
    frame_wr_error_bursts = 0;
    frame_rd_error_pulses = 0;
    frame_wr_error_pulses = 0;
    error_cycle = -1;
    bad_cycle = -1;
    bad_requested = 0;
    last_read_cycle = -1;
    frame_end_sampled = 0;
    frame_done_seen = 0;
    drained_end_seen = 0;
    end_expected = 1;
    head_row = 0;
    head_col = 0;
    head_fill = 0;
    head_rows = height;
    taken = 0;
    codes_sent = 0;
    codes_written = 0;
    pop_q.delete();
    code_q.delete();
  endtask

  task automatic run_frame(input int index);
    bit filters;
    int error_kind;
    frame_index = index;
    choose_frame(index);
    filters = chance(filter_percent);
    if (follow_validity && !reference_valid) filters = 1'b0;
    frame_rd_error_burst = -1;
    frame_wr_error_burst = -1;
    error_frame = -1;
    if (rd_error_burst >= 0 || wr_error_burst >= 0) begin
      if (index == 1 || frames == 1) begin
        error_frame = index;
        frame_rd_error_burst = rd_error_burst;
        frame_wr_error_burst = wr_error_burst;
      end
    end else if (chance(error_percent)) begin
      error_frame = index;
      error_kind = $urandom_range(0, 2);
      if (error_kind != 1) frame_rd_error_burst = $urandom_range(0, burst_count - 1);
      if (error_kind != 0) frame_wr_error_burst = $urandom_range(0, burst_count - 1);
    end
    reset_frame_state();
    frame_bad_at_take = -1;
    frame_bad_after_read = (bad_after_read >= 0) ? bad_after_read + index : -1;
    head_hold = 0;
    head_delay = 0;
    if (bad_at_take >= 0 && (index == 1 || frames == 1)) frame_bad_at_take = bad_at_take;
    else if (chance(bad_percent)) begin
      case ($urandom_range(0, 3))
        0: frame_bad_at_take = 0;
        1: frame_bad_at_take = width * $urandom_range(1, height - 1);
        default: frame_bad_at_take = $urandom_range(1, width * height - 1);
      endcase
    end
    if (frame_bad_at_take == 0) head_hold = 1;

    // start
    frame_start = 1'b1;
    frame_filters = filters;
    frame_bad = 1'b0;
    frame_filtering = filters;
    frame_active = 1'b1;
    start_cycle = cycle;
    head_state = HEAD_RUN;
    head_delay = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;

    // the first output pixel follows two head rows that are not output
    repeat (16 + $urandom_range(0, 2 * width)) @(negedge clk);
    head_delay = 1'b0;
    if (head_hold) begin
      repeat ($urandom_range(2, 400)) @(negedge clk);
      bad_requested = 1'b1;
    end

    // run the head to its end and let the filter finish
    while (head_state != HEAD_STOP || pop_q.size() != 0 || code_q.size() != 0) @(negedge clk);

    if (end_expected) begin
      repeat ($urandom_range(1, 20)) @(negedge clk);
      if (end_after_drained) begin
        while (drained !== 1'b1) @(negedge clk);
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end
      frame_end = 1'b1;
      @(negedge clk);
      frame_end = 1'b0;
      while (!frame_done_seen) @(negedge clk);
      repeat ($urandom_range(1, 3)) @(negedge clk);
      head_end = 1'b1;
      @(negedge clk);
      head_end = 1'b0;
    end else begin
      while (drained !== 1'b1) @(negedge clk);
      drained_end_seen = 1'b1;
      head_end = 1'b1;
      @(negedge clk);
      head_end = 1'b0;
      check(frame_done_seen == 0, "frame_done for a bad frame that stopped between rows");
    end

    // frame totals
    check(held_total == 0, $sformatf("frame %0d ended with %0d bursts outstanding", index, held_total));
    check(wr_next == rows_output * bursts_per_row, $sformatf(
          "frame %0d wrote %0d bursts, expected %0d", index, wr_next, rows_output * bursts_per_row));
    check(codes_written == codes_sent && codes_sent == longint'(rows_output) * width, $sformatf(
          "frame %0d wrote %0d codes of %0d sent", index, codes_written, codes_sent));
    check(read_list.size() == 0 && aw_fifo.size() == 0 && w_fifo.size() == 0 && b_list.size() == 0,
          $sformatf("frame %0d ended with %0d reads, %0d write addresses, %0d write beats, %0d responses open",
                    index, read_list.size(), aw_fifo.size(), w_fifo.size(), b_list.size()));
    if (!filters) check(rd_next == 0, $sformatf("frame %0d does not filter but read %0d bursts", index,
                                                 rd_next));
    else if (error_cycle < 0 && bad_cycle < 0)
      check(rd_next == burst_count, $sformatf("frame %0d read %0d of %0d bursts", index, rd_next,
                                              burst_count));
    repeat (4) @(negedge clk);
    check(frame_rd_error_pulses == frame_rd_error_bursts, $sformatf(
          "frame %0d: %0d rd_error pulses for %0d read error bursts", index, frame_rd_error_pulses,
          frame_rd_error_bursts));
    check(frame_wr_error_pulses == frame_wr_error_bursts, $sformatf(
          "frame %0d: %0d wr_error pulses for %0d write error responses", index,
          frame_wr_error_pulses, frame_wr_error_bursts));
    check(busy === 1'b0, $sformatf("busy high in blanking after frame %0d", index));
    $display("frame %0d: %0dx%0d base %h stride %h LA %0d WR %0d filters %0b, %0d rows out, reads %0d, writes %0d, errors rd %0d wr %0d, bad %0b",
             index, width, height, ref_base, ref_stride, la_limit, wr_limit, filters, rows_output,
             rd_next, wr_next, frame_rd_error_bursts, frame_wr_error_bursts, bad_cycle >= 0);
    reference_valid = frame_done_seen && frame_wr_error_bursts == 0 && bad_cycle < 0;
    frame_active = 1'b0;
    head_state = HEAD_IDLE;
    frame_bad = 1'b0;
    repeat ($urandom_range(2, 30)) @(negedge clk);
  endtask

  // watchdog
  initial begin
    #1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    repeat (watchdog_cycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles (frame %0d, head %0d,%0d, %0d held, %0d taken)",
           watchdog_cycles, frame_index, head_row, head_col, held_total, taken);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    frames = 6;
    width_option = 0;
    height_option = 0;
    stride_option = 0;
    la_option = -1;
    wr_option = -1;
    rd_latency_min = 1;
    rd_latency_max = 60;
    wr_latency_min = 1;
    wr_latency_max = 60;
    stall_percent = 20;
    r_gap_percent = 10;
    b_gap_percent = 10;
    head_gap_percent = 10;
    pop_delay = 32;
    wr_delay = 40;
    filter_percent = 85;
    error_percent = 0;
    rd_error_burst = -1;
    wr_error_burst = -1;
    bad_percent = 0;
    bad_at_take = -1;
    bad_after_read = -1;
    error_slack = 0;
    ar_hold_burst = -1;
    ar_hold_clocks = 0;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("width=%d", width_option));
    void'($value$plusargs("height=%d", height_option));
    void'($value$plusargs("stride=%d", stride_option));
    void'($value$plusargs("la_max=%d", la_option));
    void'($value$plusargs("wr_max=%d", wr_option));
    void'($value$plusargs("rd_latency_min=%d", rd_latency_min));
    void'($value$plusargs("rd_latency_max=%d", rd_latency_max));
    void'($value$plusargs("wr_latency_min=%d", wr_latency_min));
    void'($value$plusargs("wr_latency_max=%d", wr_latency_max));
    void'($value$plusargs("stall_percent=%d", stall_percent));
    void'($value$plusargs("r_gap_percent=%d", r_gap_percent));
    void'($value$plusargs("b_gap_percent=%d", b_gap_percent));
    void'($value$plusargs("head_gap_percent=%d", head_gap_percent));
    void'($value$plusargs("pop_delay=%d", pop_delay));
    void'($value$plusargs("wr_delay=%d", wr_delay));
    void'($value$plusargs("filter_percent=%d", filter_percent));
    void'($value$plusargs("error_percent=%d", error_percent));
    void'($value$plusargs("rd_error_burst=%d", rd_error_burst));
    void'($value$plusargs("wr_error_burst=%d", wr_error_burst));
    void'($value$plusargs("bad_percent=%d", bad_percent));
    void'($value$plusargs("bad_at_take=%d", bad_at_take));
    void'($value$plusargs("bad_after_read=%d", bad_after_read));
    void'($value$plusargs("error_slack=%d", error_slack));
    void'($value$plusargs("ar_hold_burst=%d", ar_hold_burst));
    void'($value$plusargs("ar_hold=%d", ar_hold_clocks));
    interleave = $test$plusargs("interleave");
    use_gate = $test$plusargs("gate");
    check_rate = $test$plusargs("rate_check");
    measure_rate = check_rate || $test$plusargs("rate_report");
    expect_reserved = $test$plusargs("expect_reserved");
    expect_return_pass = $test$plusargs("expect_return_pass");
    expect_demand = $test$plusargs("expect_demand");
    end_after_drained = $test$plusargs("end_after_drained");
    follow_validity = $test$plusargs("follow_validity");
    reference_valid = 1'b1;
    if (pop_delay < 30) pop_delay = 30;
    if (wr_delay < pop_delay) wr_delay = pop_delay;
    demand_bound = pop_delay + MAX_STALL + 16;

    cycle = 0;
    errors = 0;
    checks = 0;
    frame_index = 0;
    foreach (id_held[id]) begin
      id_held[id] = 0;
      id_kind[id] = 0;
    end
    {held_total, held_lookahead, held_write, held_demand} = '0;
    {ar_wait, aw_wait, w_wait, r_presented, b_presented} = '0;
    r_current = -1;
    r_burst_in_progress = -1;
    {ar_stall_run, aw_stall_run, w_stall_run} = '0;
    ar_hold_end = 0;
    reads_after_write = 0;
    demand_burst = -1;
    demand_burst_before = -1;
    demand_pending = 0;
    demand_wait = 0;
    demand_wait_max = 0;
    {total_takes, total_reads, total_writes} = '0;
    {reserved_uses, demand_reads, lookahead_reads, rd_error_pulses, wr_error_pulses} = '0;
    late_beats_dropped = 0;
    return_passes = 0;
    return_passes_all = 0;
    return_pass_after_bad_min = -1;
    return_pass_after_bad_max = -1;
    rate_takes = 0;
    rate_stalls = 0;
    rate_first = -1;
    rate_last = -1;
    all_first = -1;
    max_held = 0;
    frame_active = 0;
    frame_filtering = 0;
    head_state = HEAD_IDLE;
    width = 8;
    height = 3;
    bursts_per_row = 1;
    burst_count = 3;
    reset_frame_state();
    frame_bad_at_take = -1;
    frame_bad_after_read = -1;

    cfg = msa_cfg_t'(0);
    frame_start = 0;
    frame_filters = 0;
    frame_bad = 0;
    frame_end = 0;
    head_end = 0;
    take = 0;
    take_filter = 0;
    ref_pop = 0;
    wr_valid = 0;
    wr_code = 'x;
    wr_row_end = 'x;
    axi_rsp = '0;
    // a falling edge on the reset, so that the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    check(busy === 1'b0 && frame_done === 1'b0 && rd_error === 1'b0 && wr_error === 1'b0 &&
          fmt_error === 1'b0, "outputs not idle in reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int index = 0; index < frames; index++) run_frame(index);

    repeat (20) @(negedge clk);
    check(busy === 1'b0, "busy high at the end");
    check(!axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid, "request valid at the end");

    $display("takes %0d, reads %0d (demand %0d, look-ahead %0d), writes %0d, most held %0d",
             total_takes, total_reads, demand_reads, lookahead_reads, total_writes, max_held);
    $display("reserved entry uses %0d, longest demand wait %0d clocks (bound %0d)", reserved_uses,
             demand_wait_max, demand_bound);
    $display("rd_error pulses %0d, wr_error pulses %0d, read beats after frame_bad %0d",
             rd_error_pulses, wr_error_pulses, late_beats_dropped);
    $display("bursts returned into the slot that the head leaves %0d, in a bad frame %0d, %0d to %0d clocks after frame_bad",
             return_passes_all, return_passes, return_pass_after_bad_min, return_pass_after_bad_max);
    if (measure_rate) begin
      if (rate_first < 0 || rate_takes == 0) fail("no takes after the first row to measure the rate");
      else begin
        real rate;
        rate = real'(rate_takes) / real'(rate_last - rate_first + 1);
        $display("take rate after row 0: %0.4f pixel per clock over %0d takes, %0d stall clocks",
                 rate, rate_takes, rate_stalls);
        $display("take rate from the first take: %0.4f pixel per clock",
                 real'(total_takes) / real'(rate_last - all_first + 1));
        if (check_rate)
          check(rate_stalls == 0, $sformatf("head waited %0d clocks after row 0", rate_stalls));
      end
    end
    if (ar_hold_burst >= 0 && ar_hold_clocks != 0)
      check(reads_after_write != 0, "no read held on AR until after its burst's write");
    if (expect_reserved) check(reserved_uses != 0, "no demand read took the reserved entry");
    if (expect_demand) check(demand_reads > frames, "too few demand reads to exercise the limits");
    if (bad_after_read >= 0)
      check(return_passes != 0, "no burst returned into the slot that the head leaves");
    if (expect_return_pass)
      check(return_passes_all != 0, "no burst returned into the slot that the head leaves");
    if (total_takes == 0 || checks == 0) fail("nothing was checked");
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
