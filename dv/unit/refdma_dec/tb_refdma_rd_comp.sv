module tb_refdma_rd_comp;
  import msa_pkg::*;

  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;
  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned SLOTS = MSA_REF_RD_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned WATCHDOG_IDLE = 20000;
  // clocks from a table look-up to the format error of a bad entry: the answer, its check and the
  // registered pulse
  localparam int unsigned LOOKUP_BOUND = 4;

  typedef enum int {
    ERR_NONE,
    ERR_ENTRY_ZERO,
    ERR_ENTRY_LONG,
    ERR_ENTRY_RAW,
    ERR_WIDTH,
    ERR_SHORT,
    ERR_UNUSED,
    ERR_READ
  } error_e;

  typedef struct {
    logic [3:0] id;
    int         row;
    int         burst;
    int         beats;
    int         sent;
    longint     ready_cycle;
    int         error_beat;
  } read_burst_t;

  typedef struct {
    longint due;
    int     row;
    int     col;
  } pop_t;

  // clock and ports
  logic                               clk;
  logic                               rst_n;
  logic                               frame_on;
  logic                               start;
  logic                               filter_q;
  logic                               filtering;
  logic         [MSA_REF_BEATS_W-1:0] blocks;
  logic         [      MSA_COL_W-4:0] last_word;
  logic         [      MSA_COL_W-1:0] width_less2;
  logic         [                4:0] last_bcol;
  logic         [                3:0] last_len;
  logic         [         SLOT_W-1:0] slot_last;
  logic         [      MSA_ROW_W-1:0] height_last;
  logic         [               23:0] start_addr;
  logic                               start_row_end;
  logic         [               15:0] stride_pages;
  logic                               take;
  logic                               take_filter;
  logic                               head_word_first;
  logic                               head_burst_last;
  logic                               head_row_last;
  logic         [      MSA_COL_W-1:0] head_col;
  logic                               ref_ready;
  logic                               ref_pop;
  logic         [ MSA_REF_CODE_W-1:0] ref_code;
  logic                               len_req;
  logic         [      MSA_ROW_W-1:0] len_row;
  msa_ref_len_t                       len_entry;
  logic                               rd_want;
  logic                               rd_demand;
  logic                               rd_room;
  logic                               rd_grant;
  logic         [   MSA_AXI_ID_W-1:0] rd_id;
  logic         [        ENTRIES-1:0] read_busy;
  logic                               rd_release;
  logic         [   MSA_AXI_ID_W-1:0] rd_release_id;
  msa_axi_ax_t                        ar;
  logic                               ar_valid;
  logic                               ar_ready;
  msa_axi_r_t                         r;
  logic                               r_valid;
  logic                               r_ready;
  logic                               read_error;
  logic                               rd_error;
  logic                               fmt_error;
  logic                               idle;
  logic                               track_empty;
  logic         [                3:0] la_max;

  assign filtering = filter_q;

  msa_refdma_walk u_head (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .step           (take),
      .col_first      ('0),
      .col_before_last(width_less2),
      .col            (head_col),
      .burst_last     (head_burst_last),
      .row_last       (head_row_last)
  );

  assign head_word_first = head_col[2:0] == 3'h0;

  msa_refdma_track #(
      .ENTRIES(ENTRIES)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .la_max       (la_max),
      .wr_max       (4'd1),
      .rd_want      (rd_want),
      .rd_demand    (rd_demand),
      .rd_room      (rd_room),
      .rd_grant     (rd_grant),
      .rd_id        (rd_id),
      .wr_want      (1'b0),
      .wr_room      (1'b0),
      // lint_off: the write side is not under test
      /* verilator lint_off PINCONNECTEMPTY */
      .wr_grant     (),
      .wr_id        (),
      .write_busy   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_release   (rd_release),
      .rd_release_id(rd_release_id),
      .wr_release   (1'b0),
      .wr_release_id('0),
      .read_busy    (read_busy),
      .empty        (track_empty)
  );

  msa_refdma_rd #(
      .SLOTS(SLOTS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_on           (frame_on),
      .start              (start),
      .filtering          (filtering),
      .comp               (1'b1),
      .blocks             (blocks),
      .dec_run            (1'b1),
      .last_word          (last_word),
      .width_less2        (width_less2),
      .last_bcol          (last_bcol),
      .last_len           (last_len),
      .slot_last          (slot_last),
      .height_last        (height_last),
      .start_addr         (start_addr),
      .start_row_end      (start_row_end),
      .stride             (stride_pages),
      .mc                 (1'b0),
      .mc_ready           (1'b0),
      .mc_empty           (1'b0),
      .mc_row_first       ('0),
      .mc_row_last        ('0),
      .mc_col_first       ('0),
      .mc_col_last        ('0),
      .mc_rd_addr         ('0),
      .mc_lead            ('0),
      .head_ref           (1'b0),
      .head_ref_burst_last(1'b0),
      .head_ref_word_first(1'b0),
      .take               (take),
      .take_filter        (take_filter),
      .head_word_first    (head_word_first),
      .head_burst_last    (head_burst_last),
      .head_row_last      (head_row_last),
      .ref_ready          (ref_ready),
      .ref_pop            (ref_pop),
      .ref_code           (ref_code),
      .len_req            (len_req),
      .len_row            (len_row),
      .len_entry          (len_entry),
      .rd_want            (rd_want),
      .rd_demand          (rd_demand),
      .rd_room            (rd_room),
      .rd_grant           (rd_grant),
      .rd_id              (rd_id),
      .read_busy          (read_busy),
      .rd_release         (rd_release),
      .rd_release_id      (rd_release_id),
      .ar                 (ar),
      .ar_valid           (ar_valid),
      .ar_ready           (ar_ready),
      .r                  (r),
      .r_valid            (r_valid),
      .r_ready            (r_ready),
      .read_error         (read_error),
      .rd_error           (rd_error),
      .fmt_error          (fmt_error),
      .idle               (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  `include "refdma_dec_codec.svh"

  // options
  int unsigned frames;
  int          width_option;
  int          height_option;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned ar_stall_percent;
  int unsigned r_gap_percent;
  int unsigned head_gap_percent;
  int unsigned pop_delay;
  int          error_option;
  int unsigned error_percent;
  int          la_option;
  int unsigned stop_percent;
  int unsigned bad_row_min;
  bit          rate_check;
  bit          lookup_check;

  // results
  int unsigned errors;
  int unsigned checks;
  longint      cycle;
  int unsigned bursts_total;
  int unsigned pops_total;
  int unsigned error_frames;
  int unsigned row_waits;
  int unsigned stalls_total;
  int unsigned takes_total;
  int unsigned stopped_frames;
  longint      busy_clocks;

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

  // stored frame
  int                           width;
  int                           height;
  int                           stride;
  logic         [         31:0] base;
  logic         [         15:0] stored_codes     [];
  msa_ref_len_t                 table_entry      [];
  int                           row_first_bad    [];
  logic         [BEAT_BITS-1:0] stored_beat      [int];
  int                           row_bursts       [];
  int                           row_returned     [];
  error_e                       frame_error;
  int                           first_bad;
  int                           bad_row;
  int                           read_error_burst;

  task automatic build_frame();
    width = (width_option > 0) ? width_option : 8 * $urandom_range(1, 64);
    if (width_option == 0 && chance(20)) width = 8 * $urandom_range(1, MSA_REF_BLOCKS_PER_ROW);
    height = (height_option > 0) ? height_option : $urandom_range(3, 10);
    frame_error = ERR_NONE;
    if (error_option > 0) frame_error = error_e'(error_option);
    else if (chance(error_percent)) frame_error = error_e'($urandom_range(1, ERR_READ));
    if (frame_error >= ERR_WIDTH && frame_error != ERR_READ && width < 64) width = 64;
    stride = 256 * (((2 * width + 255) / 256) + $urandom_range(0, 3));
    base = 256 * $urandom_range(0, 1 << 16);
    bad_row = $urandom_range((bad_row_min < height) ? bad_row_min : height - 1, height - 1);
    first_bad = -1;
    read_error_burst = -1;
    stored_codes = new[width * height];
    table_entry = new[height];
    row_first_bad = new[height];
    row_bursts = new[height];
    row_returned = new[height];
    stored_beat.delete();

    for (int row = 0; row < height; row++) begin
      row_kind_e kind;
      error_e    row_error;
      int        beats;
      kind = row_kind_e'($urandom_range(0, ROW_SWEEP));
      row_error = (row == bad_row && frame_error != ERR_READ) ? frame_error : ERR_NONE;
      for (int attempt = 0; attempt < 50; attempt++) begin
        make_row(width, row, kind);
        encode_row();
        if (row_error == ERR_WIDTH && row_raw_start == 0) kind = ROW_LOW;
        else if (row_error == ERR_SHORT && row_beats < 2) kind = ROW_NOISE;
        else if (row_error == ERR_UNUSED && row_beats + 1 > width / 8) kind = ROW_FLAT;
        else break;
      end
      foreach (row_codes[column]) stored_codes[row*width+column] = row_codes[column];
      table_entry[row].beats     = MSA_REF_BEATS_W'(row_beats);
      table_entry[row].raw_start = MSA_REF_BEATS_W'(row_raw_start);
      row_first_bad[row]         = -1;
      beats                      = row_beats;
      case (row_error)
        ERR_ENTRY_ZERO: begin
          table_entry[row].beats = '0;
          row_first_bad[row] = 0;
        end
        ERR_ENTRY_LONG: begin
          table_entry[row].beats = MSA_REF_BEATS_W'(width / 8 + $urandom_range(1, 20));
          row_first_bad[row] = 0;
        end
        ERR_ENTRY_RAW: begin
          table_entry[row].raw_start = MSA_REF_BEATS_W'(width / 8 + $urandom_range(1, 20));
          row_first_bad[row] = 0;
        end
        ERR_WIDTH: begin
          if (row_raw_start > 0) begin
            int         block;
            logic [4:0] bad_width;
            block = $urandom_range(0, row_raw_start - 1);
            bad_width = 5'($urandom_range(MSA_REF_MAX_WIDTH + 1, 31));
            overwrite_field(block_begin[block], 5, 16'(bad_width));
            row_first_bad[row] = 8 * block;
          end
        end
        ERR_SHORT: begin
          if (row_beats >= 2) begin
            int block;
            table_entry[row].beats = MSA_REF_BEATS_W'(row_beats - 1);
            beats = row_beats - 1;
            block = 0;
            while (block_finish[block] <= 128 * (row_beats - 1)) block++;
            row_first_bad[row] = 8 * block;
          end
        end
        ERR_UNUSED: begin
          if (row_beats + 1 <= width / 8) begin
            table_entry[row].beats = MSA_REF_BEATS_W'(row_beats + 1);
            beats = row_beats + 1;
            add_random_beat();
            row_first_bad[row] = width - 1;
          end
        end
        default: ;
      endcase
      if (row_first_bad[row] >= 0 && first_bad < 0) first_bad = row * width + row_first_bad[row];
      for (int beat = 0; beat < beats; beat++) begin
        stored_beat[row*stride/16+beat] = row_data[beat];
      end
      row_bursts[row]   = msa_model_pkg::msa_model_ref_bursts(int'(table_entry[row].beats));
      row_returned[row] = 0;
    end
    if (frame_error == ERR_READ) begin
      int total;
      total = 0;
      foreach (row_bursts[row]) total += row_bursts[row];
      read_error_burst = $urandom_range(0, total - 1);
    end else if (first_bad < 0) begin
      frame_error = ERR_NONE;
    end
  endtask

  // memory
  read_burst_t reads            [$];
  int          next_row;
  int          next_burst;
  int          burst_index;
  int          r_current;
  int          head_row;
  int          takes;
  int          pixel_count;
  int          fmt_pulses;
  int          look_row;
  pop_t        pops             [$];
  longint      bad_lookup_cycle;
  longint      fmt_cycle;
  int          bad_row_reads;

  function automatic int expected_beats(input int row, input int burst);
    return msa_model_pkg::msa_model_ref_burst_beats(int'(table_entry[row].beats), burst);
  endfunction

  // address requests: raster order, exact lengths, at most two rows ahead of the head
  task automatic take_ar();
    read_burst_t burst;
    int          offset;
    offset            = int'(ar.addr - base);
    burst.id          = ar.id;
    burst.row         = offset / stride;
    burst.burst       = (offset % stride) / 256;
    burst.sent        = 0;
    burst.ready_cycle = cycle + $urandom_range(latency_min, latency_max);
    burst.error_beat  = -1;
    check(burst.row == next_row && burst.burst == next_burst, $sformatf(
          "read of row %0d burst %0d, expected row %0d burst %0d",
          burst.row,
          burst.burst,
          next_row,
          next_burst
          ));
    check(offset % 256 == 0 && ar.size == MSA_AXI_SIZE_16 && ar.burst == MSA_AXI_BURST_INCR,
          "read burst address or kind");
    check(burst.row <= head_row + 2, $sformatf(
          "read of row %0d with the head in row %0d", burst.row, head_row));
    if (burst.row < height && burst.burst < row_bursts[burst.row]) begin
      burst.beats = expected_beats(burst.row, burst.burst);
      check(int'(ar.len) + 1 == burst.beats, $sformatf(
            "row %0d burst %0d of %0d beats, expected %0d",
            burst.row,
            burst.burst,
            int'(ar.len) + 1,
            burst.beats
            ));
    end else begin
      fail($sformatf("read of row %0d burst %0d beyond the stored frame", burst.row, burst.burst));
      burst.beats = int'(ar.len) + 1;
    end
    if (burst.row == bad_row) bad_row_reads++;
    if (burst_index == read_error_burst) burst.error_beat = $urandom_range(0, burst.beats - 1);
    burst_index++;
    bursts_total++;
    next_burst++;
    if (next_row < height && next_burst >= row_bursts[next_row]) begin
      next_row++;
      next_burst = 0;
    end
    reads.push_back(burst);
  endtask

  task automatic drive_r();
    int candidates[$];
    r_valid = 1'b0;
    r       = '0;
    if (r_current < 0) begin
      foreach (reads[index]) if (reads[index].ready_cycle <= cycle) candidates.push_back(index);
      if (candidates.size() != 0) r_current = candidates[$urandom_range(0, candidates.size()-1)];
    end
    if (r_current >= 0 && !chance(r_gap_percent)) begin
      read_burst_t burst;
      burst = reads[r_current];
      r_valid = 1'b1;
      r.id = burst.id;
      r.last = burst.sent == burst.beats - 1;
      r.resp = (burst.sent == burst.error_beat) ? 2'b10 : 2'b00;
      r.data = stored_beat.exists(burst.row * stride / 16 + 16 * burst.burst + burst.sent) ?
          stored_beat[burst.row*stride/16+16*burst.burst+burst.sent] : '1;
    end
  endtask

  // the frame's geometry: the start address with the frame start, the rest registered by it
  task automatic set_geometry();
    blocks       = MSA_REF_BEATS_W'(width / 8);
    last_word    = (MSA_COL_W - 3)'((width - 1) >> 3);
    width_less2  = MSA_COL_W'(width - 2);
    last_bcol    = 5'((width - 1) >> 7);
    last_len     = 4'((width - 1) >> 3);
    slot_last    = SLOT_W'({5'((width - 1) >> 7), 1'b1});
    height_last  = MSA_ROW_W'(height - 1);
    stride_pages = 16'(stride / 256);
  endtask

  // one frame, with the head issuing every pixel and the filter reading the codes it took
  task automatic run_frame(input int index);
    int     stalls;
    longint idle_cycles;
    int     frame_pixels;
    bit     counting;
    int     stop_at;

    build_frame();
    la_max = (la_option >= 0) ? 4'(la_option) : 4'($urandom);
    start_addr = base[31:8];
    start_row_end = ((width - 1) >> 7) == 0;

    @(negedge clk);
    start    = 1'b1;
    frame_on = 1'b1;
    @(negedge clk);
    start    = 1'b0;
    filter_q = 1'b1;
    set_geometry();

    next_row = 0;
    next_burst = 0;
    burst_index = 0;
    r_current = -1;
    head_row = 0;
    takes = 0;
    fmt_pulses = 0;
    look_row = -1;
    bad_lookup_cycle = -1;
    fmt_cycle = -1;
    bad_row_reads = 0;
    stalls = 0;
    idle_cycles = 0;
    counting = 1'b0;
    frame_pixels = width * height;
    // a bad frame or a write error stops filtering from outside at a random pixel
    stop_at = (frame_error == ERR_NONE && chance(stop_percent)) ?
        $urandom_range(0, frame_pixels - 1) : -1;
    reads.delete();
    pops.delete();

    forever begin
      // inputs for this clock
      bit want;
      want        = takes < frame_pixels && !chance(head_gap_percent);
      take        = want && (!filter_q || ref_ready);
      take_filter = take && filter_q;
      ref_pop     = pops.size() != 0 && pops[0].due == cycle;
      ar_ready    = !chance(ar_stall_percent);
      drive_r();
      len_entry = (look_row >= 0) ? table_entry[look_row] : msa_ref_len_t'('x);
      look_row  = -1;
      @(posedge clk);
      if (read_error) filter_q <= 1'b0;
      if (stop_at >= 0 && takes >= stop_at && filter_q) begin
        filter_q <= 1'b0;
        stopped_frames++;
      end
      if (fmt_error) begin
        if (fmt_cycle < 0) fmt_cycle = cycle;
        fmt_pulses++;
        filter_q <= 1'b0;
      end

      // filter side
      if (ref_pop) begin
        pop_t entry;
        entry = pops.pop_front();
        check(ref_code === stored_codes[entry.row*width+entry.col], $sformatf(
              "frame %0d, row %0d, column %0d: code %04h, expected %04h",
              index,
              entry.row,
              entry.col,
              ref_code,
              stored_codes[entry.row*width+entry.col]
              ));
        pops_total++;
      end

      // head side
      if (take) begin
        int row;
        int col;
        row = takes / width;
        col = takes % width;
        if (take_filter) begin
          if (col == 0) begin
            check(row_returned[row] == row_bursts[row], $sformatf(
                  "row %0d started with %0d of its %0d bursts returned",
                  row,
                  row_returned[row],
                  row_bursts[row]
                  ));
          end
          check(first_bad < 0 || takes < first_bad, $sformatf(
                "pixel %0d taken for filtering past the fault at %0d", takes, first_bad));
          pops.push_back('{due: cycle + pop_delay, row: row, col: col});
        end
        takes++;
        takes_total++;
        if (col == width - 1) head_row++;
        if (row >= 1) counting = 1'b1;
      end else if (want && counting && filter_q && takes < frame_pixels) begin
        stalls++;
      end

      // memory side
      // AR holds a request through its stall, so the request is judged in the clock of its grant
      if (rd_grant) check(filter_q, "read requested while the frame does not filter");
      if (ar_valid && ar_ready) take_ar();
      if (r_valid && r_ready) begin
        reads[r_current].sent++;
        if (r.last) begin
          row_returned[reads[r_current].row]++;
          reads.delete(r_current);
          r_current = -1;
        end
      end
      if (dut.row_wait) row_waits++;
      if (dut.dec_en) busy_clocks++;

      // length table, answering in the next clock
      if (len_req) begin
        check(int'(len_row) < height, $sformatf("table look-up of row %0d", len_row));
        if (int'(len_row) < height) look_row = int'(len_row);
        if (int'(len_row) == bad_row && bad_lookup_cycle < 0) bad_lookup_cycle = cycle;
      end
      @(negedge clk);
      cycle++;

      if (takes == frame_pixels && pops.size() == 0 && reads.size() == 0 && track_empty &&
          idle) begin
        break;
      end
      if (take || ref_pop || r_valid && r_ready) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > WATCHDOG_IDLE) begin
        fail($sformatf(
             "frame %0d: no progress for %0d clocks, %0d of %0d pixels",
             index,
             WATCHDOG_IDLE,
             takes,
             frame_pixels
             ));
        break;
      end
    end
    take        = 1'b0;
    take_filter = 1'b0;
    ref_pop     = 1'b0;
    r_valid     = 1'b0;
    repeat (3) @(negedge clk);
    frame_on = 1'b0;
    filter_q = 1'b0;
    repeat (2) @(negedge clk);

    if (frame_error == ERR_NONE) begin
      check(fmt_pulses == 0, $sformatf("frame %0d: format error in a clean frame", index));
      if (stop_at < 0) begin
        check(next_row == height, $sformatf(
              "frame %0d: %0d of %0d rows read", index, next_row, height));
      end
    end else if (frame_error == ERR_READ) begin
      error_frames++;
      check(fmt_pulses == 0, $sformatf("frame %0d: format error after a read error", index));
    end else begin
      error_frames++;
      check(fmt_pulses == 1, $sformatf(
            "frame %0d: %0d format error pulses for fault kind %0d", index, fmt_pulses, frame_error
            ));
      // a bad table entry is found when it is looked up, and its row is never read
      if (lookup_check && frame_error <= ERR_ENTRY_RAW) begin
        check(bad_lookup_cycle >= 0, $sformatf(
              "frame %0d: row %0d with the bad entry never looked up", index, bad_row));
        check(fmt_cycle >= 0 && fmt_cycle <= bad_lookup_cycle + LOOKUP_BOUND, $sformatf(
              "frame %0d: entry of row %0d looked up at cycle %0d, format error at cycle %0d",
              index,
              bad_row,
              bad_lookup_cycle,
              fmt_cycle
              ));
        check(bad_row_reads == 0, $sformatf(
              "frame %0d: %0d bursts read of row %0d, whose entry is bad",
              index,
              bad_row_reads,
              bad_row
              ));
      end
    end
    if (rate_check && frame_error == ERR_NONE && stop_at < 0) begin
      check(stalls == 0, $sformatf(
            "frame %0d (%0dx%0d): head held %0d clocks after row 0", index, width, height, stalls));
    end
    stalls_total += stalls;
    $display("frame %0d: %0dx%0d, fault %0d, %0d bursts, head held %0d clocks after row 0", index,
             width, height, frame_error, burst_index, stalls);
  endtask

  initial begin
    frames           = 10;
    width_option     = 0;
    height_option    = 0;
    latency_min      = 1;
    latency_max      = 60;
    ar_stall_percent = 20;
    r_gap_percent    = 10;
    head_gap_percent = 10;
    pop_delay        = 35;
    error_option     = 0;
    error_percent    = 0;
    la_option        = -1;
    stop_percent     = 0;
    bad_row_min      = 0;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("width=%d", width_option));
    void'($value$plusargs("height=%d", height_option));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("ar_stall_percent=%d", ar_stall_percent));
    void'($value$plusargs("r_gap_percent=%d", r_gap_percent));
    void'($value$plusargs("head_gap_percent=%d", head_gap_percent));
    void'($value$plusargs("pop_delay=%d", pop_delay));
    void'($value$plusargs("error=%d", error_option));
    void'($value$plusargs("error_percent=%d", error_percent));
    void'($value$plusargs("la_max=%d", la_option));
    void'($value$plusargs("stop_percent=%d", stop_percent));
    void'($value$plusargs("bad_row_min=%d", bad_row_min));
    rate_check     = $test$plusargs("rate_check");
    lookup_check   = $test$plusargs("lookup_check");

    errors         = 0;
    checks         = 0;
    cycle          = 0;
    bursts_total   = 0;
    pops_total     = 0;
    error_frames   = 0;
    row_waits      = 0;
    stalls_total   = 0;
    takes_total    = 0;
    stopped_frames = 0;
    busy_clocks    = 0;

    frame_on       = 1'b0;
    start          = 1'b0;
    filter_q       = 1'b0;
    take           = 1'b0;
    take_filter    = 1'b0;
    ref_pop        = 1'b0;
    ar_ready       = 1'b0;
    r_valid        = 1'b0;
    r              = '0;
    len_entry      = '0;
    blocks         = '0;
    last_word      = '0;
    width_less2    = '0;
    last_bcol      = '0;
    last_len       = '0;
    slot_last      = '0;
    height_last    = '0;
    start_addr     = '0;
    start_row_end  = 1'b0;
    stride_pages   = '0;
    la_max         = '0;
    // a falling edge on the reset, so that the asynchronous reset acts before the first clock
    rst_n          = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int index = 0; index < frames; index++) run_frame(index);

    $display("takes %0d, pops %0d, bursts %0d, error frames %0d, row waits %0d, decoder clocks %0d",
             takes_total, pops_total, bursts_total, error_frames, row_waits, busy_clocks);
    if (pops_total == 0 || checks == 0) fail("nothing was checked");
    if (error_option > 0) check(error_frames == frames, "a frame could not take its fault");
    if (stop_percent != 0) check(stopped_frames != 0, "no frame stopped filtering");
    $display("frames stopped from outside %0d", stopped_frames);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
