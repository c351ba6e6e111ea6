module tb_refdma_rd_mc;
  import msa_pkg::*;

  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;
  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned SLOTS = MSA_REF_RD_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned WATCHDOG_IDLE = 20000;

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
    longint     addr;
    int         row;
    int         beats;
    int         sent;
    longint     ready_cycle;
    int         error_beat;
  } read_burst_t;

  typedef struct {
    longint addr;
    int     beats;
    int     row;
  } expected_read_t;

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
  logic                               comp;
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
  logic                               mc;
  logic                               mc_ready;
  logic                               mc_empty;
  logic         [      MSA_ROW_W-1:0] mc_row_first;
  logic         [      MSA_ROW_W-1:0] mc_row_last;
  logic         [      MSA_COL_W-1:0] mc_col_first;
  logic         [      MSA_COL_W-1:0] mc_col_last;
  logic         [               23:0] mc_rd_addr;
  logic         [                6:0] mc_lead;
  logic                               take;
  logic                               take_filter;
  logic                               head_word_first;
  logic                               head_burst_last;
  logic                               head_row_last;
  logic                               head_ref;
  logic                               head_ref_burst_last;
  logic                               head_ref_word_first;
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
      .comp               (comp),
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
      .mc                 (mc),
      .mc_ready           (mc_ready),
      .mc_empty           (mc_empty),
      .mc_row_first       (mc_row_first),
      .mc_row_last        (mc_row_last),
      .mc_col_first       (mc_col_first),
      .mc_col_last        (mc_col_last),
      .mc_rd_addr         (mc_rd_addr),
      .mc_lead            (mc_lead),
      .take               (take),
      .take_filter        (take_filter),
      .head_word_first    (head_word_first),
      .head_burst_last    (head_burst_last),
      .head_row_last      (head_row_last),
      .head_ref           (head_ref),
      .head_ref_burst_last(head_ref_burst_last),
      .head_ref_word_first(head_ref_word_first),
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
  int          dx_option;
  int          dy_option;
  bit          dx_given;
  bit          dy_given;
  int          dx_limit;
  int          dy_limit;
  int          comp_option;
  int unsigned mc_percent;
  int unsigned filter_percent;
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
  bit          rate_check;
  bit          need_empty;
  bit          need_drop;
  bit          bad_row_last;
  bit          need_return_pass;

  // results
  int unsigned errors;
  int unsigned checks;
  longint      cycle;
  int unsigned bursts_total;
  int unsigned pops_total;
  int unsigned mc_frames;
  int unsigned empty_frames;
  int unsigned error_frames;
  int unsigned stopped_frames;
  int unsigned skipped_total;
  int unsigned dropped_total;
  int unsigned stalls_total;
  int unsigned return_passes;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // frame and stored reference
  int                             width;
  int                             height;
  int                             stride;
  longint                         base;
  bit                             frame_mc;
  bit                             frame_comp;
  bit                             frame_filters;
  int                             dx;
  int                             dy;
  int                             row_first;
  int                             row_last;
  int                             col_first;
  int                             col_last;
  bit                             window_empty;
  logic           [         15:0] stored_codes     [];
  msa_ref_len_t                   table_entry      [];
  logic           [BEAT_BITS-1:0] stored_beat      [longint];
  error_e                         frame_error;
  int                             bad_row;
  int                             bad_point;
  bit                             bad_read;
  bit                             bad_seen;
  int                             read_error_burst;
  expected_read_t                 expected         [$ ];

  // The vector: a fixed one when given, else zero, a limit, one that empties the window of a
  // small frame, or a random one.
  task automatic pick_vector();
    int kind;
    int dx_range;
    int dy_range;
    kind = $urandom_range(0, 9);
    // mostly vectors that leave a window, sometimes any in range
    dx_range = chance(80) ? min2(dx_limit, (width - 2) / 2) : dx_limit;
    dy_range = chance(80) ? min2(dy_limit, (height - 1) / 2) : dy_limit;
    dx = $urandom_range(0, 2 * dx_range) - dx_range;
    dy = $urandom_range(0, 2 * dy_range) - dy_range;
    case (kind)
      0: begin
        dx = 0;
        dy = 0;
      end
      1: dx = chance(50) ? dx_limit : -dx_limit;
      2: dy = chance(50) ? dy_limit : -dy_limit;
      3: begin
        dx = chance(50) ? dx_limit : -dx_limit;
        dy = chance(50) ? dy_limit : -dy_limit;
      end
      4: dx = 0;
      5: dy = 0;
      default: ;
    endcase
    if (need_empty && chance(30)) begin
      if (chance(50)) dx = (chance(50) ? 1 : -1) * min2(dx_limit, max2(1, width / 2));
      else dy = (chance(50) ? 1 : -1) * min2(dy_limit, max2(1, (height + 1) / 2));
    end
    if (dx_given) dx = dx_option;
    if (dy_given) dy = dy_option;
  endtask

  task automatic build_frame();
    width = (width_option > 0) ? width_option : 8 * $urandom_range(1, 64);
    height = (height_option > 0) ? height_option : $urandom_range(3, 40);
    frame_comp = (comp_option >= 0) ? comp_option[0] : chance(50);
    frame_mc = chance(mc_percent);
    frame_filters = chance(filter_percent);
    stride = 256 * (((2 * width + 255) / 256) + $urandom_range(0, 3));
    base = 256 * longint'($urandom_range(0, 1 << 16));

    pick_vector();
    if (!frame_mc) begin
      dx = 0;
      dy = 0;
    end
    row_first = max2(0, 2 * dy);
    row_last = min2(height - 1, height - 1 + 2 * dy);
    col_first = max2(0, 2 * dx);
    col_last = min2(width - 1, width - 1 + 2 * dx);
    window_empty = 2 * (dx < 0 ? -dx : dx) >= width || 2 * (dy < 0 ? -dy : dy) >= height;

    frame_error = ERR_NONE;
    if (frame_comp) begin
      if (error_option > 0) frame_error = error_e'(error_option);
      else if (chance(error_percent)) frame_error = error_e'($urandom_range(1, ERR_READ));
      if (frame_error >= ERR_WIDTH && frame_error != ERR_READ && width < 64) width = 64;
    end else if (error_option == ERR_READ || chance(error_percent)) begin
      frame_error = ERR_READ;
    end
    if (frame_comp && frame_error >= ERR_WIDTH && frame_error != ERR_READ) begin
      // the fixed width may have grown, so the window follows it
      col_last = min2(width - 1, width - 1 + 2 * dx);
      window_empty = 2 * (dx < 0 ? -dx : dx) >= width || 2 * (dy < 0 ? -dy : dy) >= height;
      stride = 256 * (((2 * width + 255) / 256) + $urandom_range(0, 3));
    end
    // faults are put in a needed row more often than not
    bad_row = (!window_empty && chance(75)) ? $urandom_range(row_first, row_last) :
        $urandom_range(0, height - 1);
    if (bad_row_last && !window_empty) bad_row = row_last;
    bad_point = -1;
    read_error_burst = -1;

    stored_codes = new[width * height];
    table_entry = new[height];
    stored_beat.delete();
    for (int row = 0; row < height; row++) begin
      longint row_beat;
      row_beat = (base + longint'(row) * stride) / 16;
      if (frame_comp) begin
        row_kind_e kind;
        error_e    row_error;
        int        beats;
        int        fault_col;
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
        beats                      = row_beats;
        fault_col                  = -1;
        case (row_error)
          ERR_ENTRY_ZERO: begin
            table_entry[row].beats = '0;
            fault_col = 0;
          end
          ERR_ENTRY_LONG: begin
            table_entry[row].beats = MSA_REF_BEATS_W'(width / 8 + $urandom_range(1, 20));
            fault_col = 0;
          end
          ERR_ENTRY_RAW: begin
            table_entry[row].raw_start = MSA_REF_BEATS_W'(width / 8 + $urandom_range(1, 20));
            fault_col = 0;
          end
          ERR_WIDTH: begin
            if (row_raw_start > 0) begin
              int         block;
              logic [4:0] bad_width;
              block = $urandom_range(0, row_raw_start - 1);
              bad_width = 5'($urandom_range(MSA_REF_MAX_WIDTH + 1, 31));
              overwrite_field(block_begin[block], 5, 16'(bad_width));
              fault_col = 8 * block;
            end
          end
          ERR_SHORT: begin
            if (row_beats >= 2) begin
              int block;
              table_entry[row].beats = MSA_REF_BEATS_W'(row_beats - 1);
              beats = row_beats - 1;
              block = 0;
              while (block_finish[block] <= 128 * (row_beats - 1)) block++;
              fault_col = 8 * block;
            end
          end
          ERR_UNUSED: begin
            if (row_beats + 1 <= width / 8) begin
              table_entry[row].beats = MSA_REF_BEATS_W'(row_beats + 1);
              beats = row_beats + 1;
              add_random_beat();
              // the faulty point is column 0 of the next row
              fault_col = width;
            end
          end
          default: ;
        endcase
        if (fault_col >= 0) bad_point = row * width + fault_col;
        for (int beat = 0; beat < beats; beat++) stored_beat[row_beat+beat] = row_data[beat];
      end else begin
        for (int column = 0; column < width; column++) begin
          stored_codes[row*width+column] = 16'($urandom);
        end
        for (int beat = 0; beat < width / 8; beat++) begin
          logic [BEAT_BITS-1:0] data;
          for (int lane = 0; lane < 8; lane++) begin
            data[16*lane+:16] = stored_codes[row*width+8*beat+lane];
          end
          stored_beat[row_beat+beat] = data;
        end
      end
    end
    if (bad_point < 0 && frame_error != ERR_READ) frame_error = ERR_NONE;
    // a fault in a row that the frame does not read is never seen
    bad_read = bad_point >= 0 && frame_filters && !(frame_mc && window_empty) &&
        (!frame_mc || (bad_row >= row_first && bad_row <= row_last));

    // reads that the frame must make, from the specification's formulas
    expected.delete();
    if (frame_filters && !(frame_mc && window_empty)) begin
      int first;
      int last;
      first = frame_mc ? row_first : 0;
      last  = frame_mc ? row_last : height - 1;
      for (int row = first; row <= last; row++) begin
        longint row_addr;
        row_addr = base + longint'(row) * stride;
        if (frame_comp) begin
          int length;
          length = int'(table_entry[row].beats);
          for (int burst = 0; 16 * burst < length; burst++) begin
            expected.push_back('{addr: row_addr + 256 * burst,
                               beats: min2(16, length - 16 * burst), row: row});
          end
        end else begin
          int burst_first;
          int burst_last;
          burst_first = frame_mc ? col_first / 128 : 0;
          burst_last  = frame_mc ? col_last / 128 : (width - 1) / 128;
          for (int burst = burst_first; burst <= burst_last; burst++) begin
            expected.push_back('{addr: row_addr + 256 * burst,
                               beats: min2(128, width - 128 * burst) / 8, row: row});
          end
        end
      end
    end
    if (frame_error == ERR_READ) begin
      if (expected.size() == 0) frame_error = ERR_NONE;
      else read_error_burst = $urandom_range(0, expected.size() - 1);
    end
  endtask

  // memory
  read_burst_t reads       [$];
  int          r_current;
  int          burst_index;
  int          head_row;
  int          grant_rows  [$];
  longint      bytes_read;

  task automatic take_ar();
    read_burst_t burst;
    int          grant_row;
    burst.id          = ar.id;
    burst.addr        = longint'(ar.addr);
    burst.sent        = 0;
    burst.beats       = int'(ar.len) + 1;
    burst.ready_cycle = cycle + $urandom_range(latency_min, latency_max);
    burst.error_beat  = -1;
    burst.row         = -1;
    grant_row         = (grant_rows.size() != 0) ? grant_rows.pop_front() : 0;
    check(ar.size == MSA_AXI_SIZE_16 && ar.burst == MSA_AXI_BURST_INCR, "read burst kind");
    if (expected.size() == 0) begin
      fail($sformatf("read of %08h (%0d beats) beyond the reads of the frame", ar.addr, burst.beats
           ));
    end else begin
      expected_read_t next;
      next = expected.pop_front();
      burst.row = next.row;
      check(burst.addr == next.addr && burst.beats == next.beats, $sformatf(
            "read of %08h, %0d beats, expected %08h, %0d beats (row %0d)",
            ar.addr,
            burst.beats,
            next.addr,
            next.beats,
            next.row
            ));
      // the head's output row at the grant limits the reference row of the read
      check(next.row - 2 * dy <= grant_row + 2, $sformatf(
            "read of reference row %0d with the head in output row %0d, vector DY %0d",
            next.row,
            grant_row,
            dy
            ));
    end
    if (burst_index == read_error_burst) burst.error_beat = $urandom_range(0, burst.beats - 1);
    burst_index++;
    bursts_total++;
    bytes_read += 16 * burst.beats;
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
      longint      beat;
      burst = reads[r_current];
      beat = burst.addr / 16 + burst.sent;
      r_valid = 1'b1;
      r.id = burst.id;
      r.last = burst.sent == burst.beats - 1;
      r.resp = (burst.sent == burst.error_beat) ? 2'b10 : 2'b00;
      r.data = stored_beat.exists(beat) ? stored_beat[beat] : '1;
    end
  endtask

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

  // the window as the descriptor gives it, and nothing before mc_ready
  task automatic set_window();
    mc_empty = window_empty;
    mc_row_first = MSA_ROW_W'(row_first);
    mc_row_last = MSA_ROW_W'(row_last);
    mc_col_first = MSA_COL_W'(col_first);
    mc_col_last = MSA_COL_W'(col_last);
    mc_rd_addr   = 24'((base + longint'(row_first) * stride) / 256 +
                       (frame_comp ? 0 : col_first / 128));
    mc_lead = 7'(max2(0, -2 * dy));
  endtask

  task automatic clear_window();
    mc_ready     = 1'b0;
    mc_empty     = 1'($urandom);
    mc_row_first = MSA_ROW_W'($urandom);
    mc_row_last  = MSA_ROW_W'($urandom);
    mc_col_first = MSA_COL_W'($urandom);
    mc_col_last  = MSA_COL_W'($urandom);
    mc_rd_addr   = 24'($urandom);
    mc_lead      = 7'($urandom);
  endtask

  // flags of the head's pixel, from the vector
  bit pixel_ref;
  int pixel_ref_row;
  int pixel_ref_col;

  task automatic head_flags(input int index);
    int x;
    int y;
    x = index % width;
    y = index / width;
    head_word_first = x % 8 == 0;
    head_burst_last = x % 128 == 127 || x == width - 1;
    head_row_last = x == width - 1;
    pixel_ref_col = x + 2 * dx;
    pixel_ref_row = y + 2 * dy;
    pixel_ref = frame_mc && index < width * height && pixel_ref_col >= 0 && pixel_ref_col <= width - 1 &&
        pixel_ref_row >= 0 && pixel_ref_row <= height - 1;
    if (!frame_mc) begin
      pixel_ref_col = x;
      pixel_ref_row = y;
    end
    head_ref = pixel_ref;
    head_ref_burst_last = pixel_ref &&
        pixel_ref_col == min2(128 * (pixel_ref_col / 128) + 127, col_last);
    head_ref_word_first = pixel_ref && (pixel_ref_col == col_first || pixel_ref_col % 8 == 0);
    if (frame_mc && !mc_ready) begin
      head_ref            = 1'($urandom);
      head_ref_burst_last = 1'($urandom);
      head_ref_word_first = 1'($urandom);
    end
  endtask

  // one frame, with the head issuing every pixel and the filter reading the codes it took
  task automatic run_frame(input int index);
    int     takes;
    int     frame_pixels;
    int     ready_delay;
    int     stop_at;
    int     fmt_pulses;
    int     look_row;
    int     stalls;
    int     first_ref_row;
    longint idle_cycles;
    pop_t   pops          [$];
    bit     stopped;

    build_frame();
    la_max = (la_option >= 0) ? 4'(la_option) : 4'($urandom);
    start_addr = 24'(base / 256);
    start_row_end = ((width - 1) >> 7) == 0;
    mc_frames += frame_mc;
    empty_frames += frame_mc && window_empty;

    // mc and the window of the previous frame hold through the start clock, and mc_ready may too
    @(negedge clk);
    start    = 1'b1;
    frame_on = 1'b1;
    if (chance(50)) clear_window();
    @(negedge clk);
    clear_window();
    start    = 1'b0;
    filter_q = frame_filters;
    comp     = frame_comp;
    mc       = frame_mc;
    set_geometry();

    ready_delay = frame_mc ? $urandom_range(1, 6) : -1;
    takes = 0;
    frame_pixels = width * height;
    stop_at = (frame_filters && frame_error == ERR_NONE && chance(stop_percent)) ?
        $urandom_range(0, frame_pixels - 1) : -1;
    fmt_pulses = 0;
    look_row = -1;
    stalls = 0;
    first_ref_row = frame_mc ? max2(0, -2 * dy) : 0;
    idle_cycles = 0;
    stopped = 1'b0;
    bad_seen = 1'b0;
    burst_index = 0;
    bytes_read = 0;
    r_current = -1;
    head_row = 0;
    reads.delete();
    grant_rows.delete();

    forever begin
      bit want;
      bit pixel_filter;
      if (frame_mc && !mc_ready) begin
        if (ready_delay == 0) begin
          mc_ready = 1'b1;
          set_window();
        end else begin
          ready_delay--;
        end
      end
      head_flags(takes);
      // ref_ready follows the head's flags within the clock
      #1;
      // the head waits for mc_ready in frames with MC
      want         = takes < frame_pixels && (!frame_mc || mc_ready) && !chance(head_gap_percent);
      pixel_filter = filter_q && (!frame_mc || pixel_ref);
      take         = want && (!pixel_filter || ref_ready);
      take_filter  = take && pixel_filter;
      ref_pop      = pops.size() != 0 && pops[0].due == cycle;
      ar_ready     = !chance(ar_stall_percent);
      drive_r();
      len_entry = (look_row >= 0) ? table_entry[look_row] : msa_ref_len_t'('x);
      look_row  = -1;
      @(posedge clk);
      if (read_error) filter_q <= 1'b0;
      if (stop_at >= 0 && takes >= stop_at && filter_q) begin
        filter_q <= 1'b0;
        stopped = 1'b1;
      end
      if (fmt_error) begin
        fmt_pulses++;
        filter_q <= 1'b0;
      end

      // filter side: the code at the reference position
      if (ref_pop) begin
        pop_t entry;
        entry = pops.pop_front();
        check(ref_code === stored_codes[entry.row*width+entry.col], $sformatf(
              "frame %0d, reference row %0d, column %0d: code %04h, expected %04h",
              index,
              entry.row,
              entry.col,
              ref_code,
              stored_codes[entry.row*width+entry.col]
              ));
        pops_total++;
      end

      // the head's output row when the read was granted, before this clock's take
      if (rd_grant) begin
        check(filter_q, "read requested while the frame does not filter");
        grant_rows.push_back(head_row);
      end

      // head side
      if (take) begin
        if (take_filter) begin
          int position;
          position = pixel_ref_row * width + pixel_ref_col;
          check(!bad_read || position < bad_point, $sformatf(
                "pixel %0d filtered against reference position %0d past the fault at %0d",
                takes,
                position,
                bad_point
                ));
          pops.push_back('{due: cycle + pop_delay, row: pixel_ref_row, col: pixel_ref_col});
        end
        takes++;
        if (head_row_last) head_row++;
      end else if (want && filter_q && head_row > first_ref_row && takes < frame_pixels) begin
        stalls++;
      end

      // memory side
      if (ar_valid && ar_ready) take_ar();
      if (r_valid && r_ready) begin
        reads[r_current].sent++;
        if (r.last) begin
          reads.delete(r_current);
          r_current = -1;
        end
      end

      // read return into the slot that the head leaves, uncompressed
      // Harmless once the frame stops filtering. A compressed slot is released by the decoder's
      // fetch, not by the head, so there the two can meet while the frame filters.
      if (dut.rd_release === 1'b1 && dut.pass === 1'b1 && dut.beat_slot === dut.head_slot_q &&
          dut.comp === 1'b0) begin
        check(dut.filtering === 1'b0, "burst returned into the slot that a filtering head leaves");
        return_passes++;
      end

      // length table, answering in the next clock
      if (len_req) begin
        check(frame_comp && int'(len_row) < height, $sformatf("table look-up of row %0d", len_row));
        check(!frame_mc || (int'(len_row) >= row_first && int'(len_row) <= row_last), $sformatf(
              "table look-up of row %0d outside rows %0d to %0d", len_row, row_first, row_last));
        if (int'(len_row) < height) look_row = int'(len_row);
      end
      @(negedge clk);
      cycle++;

      if (takes == frame_pixels && pops.size() == 0 && reads.size() == 0 && track_empty &&
          idle) begin
        break;
      end
      if (take || ref_pop || r_valid && r_ready || fmt_error) idle_cycles = 0;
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

    // reads and format errors against the specification
    if (!frame_filters || (frame_mc && window_empty)) begin
      check(burst_index == 0, $sformatf(
            "frame %0d: %0d reads in a frame that reads nothing", index, burst_index));
    end
    if (frame_error == ERR_NONE && stop_at < 0) begin
      check(expected.size() == 0, $sformatf(
            "frame %0d: %0d expected reads never requested", index, expected.size()));
      check(fmt_pulses == 0, $sformatf("frame %0d: format error in a clean frame", index));
      if (frame_filters && frame_mc && !frame_comp && !window_empty) begin
        longint bytes_expected;
        bytes_expected = longint'(row_last - row_first + 1) * 2 *
            (min2(128 * (col_last / 128 + 1), width) - 128 * (col_first / 128));
        check(bytes_read == bytes_expected, $sformatf(
              "frame %0d: %0d bytes read, expected %0d", index, bytes_read, bytes_expected));
      end
      if (frame_filters && frame_mc && !frame_comp && !window_empty) begin
        skipped_total += (width + 127) / 128 - (col_last / 128 - col_first / 128 + 1);
      end
      if (frame_filters && frame_mc && frame_comp && !window_empty) begin
        dropped_total += (row_last - row_first + 1) * (width - (col_last - col_first + 1));
      end
    end else if (frame_error == ERR_READ) begin
      error_frames++;
      check(fmt_pulses == 0, $sformatf("frame %0d: format error after a read error", index));
    end else begin
      // a fault in a row that the frame reads is found before the frame ends, once
      error_frames++;
      check(fmt_pulses == (bad_read ? 1 : 0), $sformatf(
            "frame %0d: %0d format error pulses for fault kind %0d in row %0d (rows %0d to %0d)",
            index,
            fmt_pulses,
            frame_error,
            bad_row,
            row_first,
            row_last
            ));
    end
    if (rate_check && frame_error == ERR_NONE && stop_at < 0 && frame_filters) begin
      check(stalls == 0, $sformatf(
            "frame %0d (%0dx%0d, DX %0d, DY %0d): head held %0d clocks",
            index,
            width,
            height,
            dx,
            dy,
            stalls
            ));
    end
    stopped_frames += stopped;
    stalls_total += stalls;
    $display("frame %0d: %0dx%0d, %s%s, DX %0d, DY %0d, %s, fault %0d, %0d bursts, held %0d",
             index, width, height, frame_comp ? "compressed" : "uncompressed",
             frame_mc ? " with MC" : "", dx, dy, frame_filters ? "filters" : "does not filter",
             frame_error, burst_index, stalls);
  endtask

  initial begin
    frames           = 10;
    width_option     = 0;
    height_option    = 0;
    dx_limit         = MSA_MC_DX_MAX;
    dy_limit         = MSA_MC_DY_MAX;
    comp_option      = -1;
    mc_percent       = 80;
    filter_percent   = 90;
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
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("width=%d", width_option));
    void'($value$plusargs("height=%d", height_option));
    dx_given = $value$plusargs("dx=%d", dx_option);
    dy_given = $value$plusargs("dy=%d", dy_option);
    void'($value$plusargs("dx_limit=%d", dx_limit));
    void'($value$plusargs("dy_limit=%d", dy_limit));
    void'($value$plusargs("comp=%d", comp_option));
    void'($value$plusargs("mc_percent=%d", mc_percent));
    void'($value$plusargs("filter_percent=%d", filter_percent));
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
    rate_check          = $test$plusargs("rate_check");
    need_empty          = $test$plusargs("need_empty");
    need_drop           = $test$plusargs("need_drop");
    bad_row_last        = $test$plusargs("bad_row_last");
    need_return_pass    = $test$plusargs("need_return_pass");

    errors              = 0;
    checks              = 0;
    cycle               = 0;
    bursts_total        = 0;
    pops_total          = 0;
    mc_frames           = 0;
    empty_frames        = 0;
    error_frames        = 0;
    stopped_frames      = 0;
    skipped_total       = 0;
    dropped_total       = 0;
    stalls_total        = 0;
    return_passes       = 0;

    frame_on            = 1'b0;
    start               = 1'b0;
    filter_q            = 1'b0;
    comp                = 1'b0;
    mc                  = 1'b0;
    take                = 1'b0;
    take_filter         = 1'b0;
    ref_pop             = 1'b0;
    ar_ready            = 1'b0;
    r_valid             = 1'b0;
    r                   = '0;
    len_entry           = '0;
    blocks              = '0;
    last_word           = '0;
    width_less2         = '0;
    last_bcol           = '0;
    last_len            = '0;
    slot_last           = '0;
    height_last         = '0;
    start_addr          = '0;
    start_row_end       = 1'b0;
    stride_pages        = '0;
    la_max              = '0;
    head_word_first     = 1'b0;
    head_burst_last     = 1'b0;
    head_row_last       = 1'b0;
    head_ref            = 1'b0;
    head_ref_burst_last = 1'b0;
    head_ref_word_first = 1'b0;
    clear_window();
    // a falling edge on the reset, so that the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int index = 0; index < frames; index++) run_frame(index);

    $display("frames with MC %0d, empty windows %0d, bursts %0d, codes read %0d", mc_frames,
             empty_frames, bursts_total, pops_total);
    $display("bursts skipped %0d, codes dropped %0d, error frames %0d, stopped %0d, held %0d",
             skipped_total, dropped_total, error_frames, stopped_frames, stalls_total);
    if (checks == 0 || (pops_total == 0 && empty_frames < frames)) fail("nothing was checked");
    if (mc_percent != 0) check(mc_frames != 0, "no frame with MC");
    if (need_empty) check(empty_frames != 0, "no frame with an empty window");
    if (need_drop) check(dropped_total != 0 || skipped_total != 0, "nothing skipped or dropped");
    if (error_option > 0) check(error_frames == frames, "a frame could not take its fault");
    if (stop_percent != 0) check(stopped_frames != 0, "no frame stopped filtering");
    $display("bursts returned into the slot that the head leaves %0d", return_passes);
    if (need_return_pass) check(return_passes != 0, "no burst returned into the slot that the head leaves");
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
