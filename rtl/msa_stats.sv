module msa_stats
  import msa_pkg::*;
#(
    parameter type stats_req_t = msa_stats_req_t,
    parameter type stats_rsp_t = msa_stats_rsp_t
) (
    input  logic       clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // lint_off: the unit reads only its own fields of the pipeline set and of the pixel
    /* verilator lint_off UNUSEDSIGNAL */
    input  msa_cfg_t   cfg_pipe,
    input  logic       in_valid,
    input  msa_sat_t   sat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msa_lin_t   short_px,
    input  logic       frame_done,
    input  logic       frame_end,
    input  logic       frame_bad,
    input  logic       sleep,
    input  stats_req_t stats_req,
    output stats_rsp_t stats_rsp,
    output logic       busy,
    output logic       window_busy
);

  // a pixel's last count is written LATENCY clocks after its in_valid
  localparam int unsigned LATENCY = 4;

  localparam int unsigned COUNT_W = 24;
  localparam int unsigned HIST_BINS = 256;
  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned ZONES_PER_SIDE = 8;
  localparam int unsigned ZONE_INDEX_W = $clog2(ZONES_PER_SIDE);
  localparam int unsigned ZONES = ZONES_PER_SIDE * ZONES_PER_SIDE;
  localparam int unsigned ZONE_W = $clog2(ZONES);
  localparam int unsigned BANKS = 2;

  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [ZONE_INDEX_W-1:0] zone_index_t;
  typedef logic [ZONE_W-1:0] zone_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam zone_index_t LAST_ZONE = zone_index_t'(ZONES_PER_SIDE - 1);

  // window regions, selected by address bits [12:8]
  localparam logic [4:0] REGION_LONG_HIST_LOW = 5'b10000;
  localparam logic [4:0] REGION_LONG_HIST_HIGH = 5'b10011;
  localparam logic [4:0] REGION_SHORT_HIST_LOW = 5'b10100;
  localparam logic [4:0] REGION_SHORT_HIST_HIGH = 5'b10111;
  localparam logic [4:0] REGION_LONG_ZONE = 5'b11000;
  localparam logic [4:0] REGION_SHORT_ZONE = 5'b11001;
  localparam logic [4:0] REGION_VSHORT_HIST_LOW = 5'b11100;
  localparam logic [MSA_APB_ADDR_W-1:0] VALID_ADDR = 13'h1A00;

  typedef enum logic [2:0] {
    SOURCE_LONG_HIST,
    SOURCE_SHORT_HIST,
    SOURCE_LONG_ZONE,
    SOURCE_SHORT_ZONE,
    SOURCE_VALID,
    SOURCE_VSHORT_HIST,
    SOURCE_NONE
  } source_e;

  typedef enum int unsigned {
    ARRAY_LONG_HIST,
    ARRAY_SHORT_HIST,
    ARRAY_LONG_ZONE,
    ARRAY_SHORT_ZONE,
    ARRAYS
  } array_e;

  // banks
  logic                                         running_q;
  logic                                         finished;
  logic         [         BANKS-1:0]            good_q;
  logic         [         BANKS-1:0]            vshort_good_q;
  logic                                         bad_q;
  logic                                         triple_q;
  logic                                         triple_now;
  logic                                         frame_open_q;
  logic                                         swap;
  logic                                         discard;

  // zone position
  logic                                         first_col;
  logic                                         first_row;
  zone_index_t                                  col_start_zone;
  zone_index_t                                  row_start_zone;
  zone_index_t                                  col_zone;
  zone_index_t                                  row_zone;
  msa_col_idx_t                                 col_before;
  msa_row_idx_t                                 row_before;
  msa_col_idx_t                                 col_run;
  msa_row_idx_t                                 row_run;
  zone_index_t                                  col_zone_q;
  zone_index_t                                  row_zone_q;
  msa_col_idx_t                                 col_before_q;
  msa_row_idx_t                                 row_before_q;
  logic                                         counted;

  // stage a: flags and zone
  logic                                         split_frame;
  msa_lin_t                                     short_limit;
  logic                                         a_valid;
  logic                                         a_bank;
  logic                                         a_short_on;
  logic                                         a_clipped;
  msa_lin_t                                     a_short_limit;
  zone_t                                        a_zone;
  msa_lin_t                                     a_long_px;
  msa_lin_t                                     a_short_px;
  logic                                         a_vshort_on;
  msa_lin_t                                     a_vshort_px;

  // stage b: bins, issued to the count arrays
  logic                                         b_valid;
  logic                                         b_bank;
  logic                                         b_short_on;
  logic                                         b_clipped;
  logic                                         b_short_high;
  zone_t                                        b_zone;
  bin_t                                         b_long_bin;
  bin_t                                         b_short_bin;
  logic                                         b_vshort_on;
  bin_t                                         b_vshort_bin;

  // stage c: reads of the count arrays
  logic                                         c_valid;
  logic                                         c_bank;

  // count arrays
  logic         [        ARRAYS-1:0]            array_hit;
  bin_t         [        ARRAYS-1:0]            array_bin;
  logic         [        ARRAYS-1:0]            array_read;
  count_t       [        ARRAYS-1:0]            array_count;
  logic         [        ARRAYS-1:0][BANKS-1:0] array_pending;

  // very-short histogram, updated by triple pixels only
  logic                                         vshort_hit;
  logic                                         vshort_read;
  count_t                                       vshort_count;
  logic         [         BANKS-1:0]            vshort_pending;

  // window read
  logic         [               4:0]            region;
  source_e                                      source;
  logic         [         BANKS-1:0]            in_flight_q;
  logic                                         finished_in_flight;
  logic                                         window_match;
  logic                                         window_own;
  logic                                         window_accept;
  logic                                         window_accepted_q;
  logic                                         window_capture;
  logic                                         window_answer;
  logic                                         window_issue;
  logic         [MSA_APB_ADDR_W-1:0]            window_addr_q;
  logic                                         window_waiting_q;
  logic                                         window_done_q;
  source_e                                      window_source_q;
  logic                                         window_flag_q;
  logic                                         window_vshort_flag_q;
  count_t                                       window_count;
  logic         [              31:0]            window_data_q;

  // banks
  assign finished = ~running_q;
  assign swap = frame_done & cfg_pipe.stats_en;

  // A bad frame that stops between rows ends at the head without frame_done. Its partial counts
  // are dropped by clearing the running bank, and the finished bank stays readable.
  assign discard = frame_end & frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      good_q       <= '0;
      bad_q        <= 1'b0;
      frame_open_q <= 1'b0;
    end else begin
      if (swap) begin
        running_q          <= ~running_q;
        good_q[running_q]  <= ~(bad_q | frame_bad);
        good_q[~running_q] <= 1'b0;
        bad_q              <= 1'b0;
      end else if (discard) begin
        bad_q <= 1'b0;
      end else if (frame_bad && cfg_pipe.stats_en) begin
        bad_q <= 1'b1;
      end
      if (frame_done || discard) begin
        frame_open_q <= 1'b0;
      end else if (counted) begin
        frame_open_q <= 1'b1;
      end
    end
  end

  // A frame ran triple when its pixels say so, which follows any fallback to dual or linear.
  assign triple_now = triple_q | (counted & sat.meta.triple);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vshort_good_q <= '0;
      triple_q      <= 1'b0;
    end else begin
      if (swap) begin
        vshort_good_q[running_q]  <= ~(bad_q | frame_bad) & triple_now;
        vshort_good_q[~running_q] <= 1'b0;
      end
      if (swap || discard) begin
        triple_q <= 1'b0;
      end else if (counted && sat.meta.triple) begin
        triple_q <= 1'b1;
      end
    end
  end

  // zone position
  // Pixels arrive in raster order, so the zone of each pixel follows from run counters that
  // restart with every row and frame, with no divide by the zone size.
  assign first_col = sat.meta.col == '0;
  assign first_row = sat.meta.row == '0;
  assign col_start_zone = (cfg_pipe.zone_width == '0) ? LAST_ZONE : '0;
  assign row_start_zone = (cfg_pipe.zone_height == '0) ? LAST_ZONE : '0;

  assign row_run = row_before_q + 1'b1;
  assign col_run = col_before + 1'b1;

  always_comb begin
    if (!first_col) begin
      row_zone   = row_zone_q;
      row_before = row_before_q;
    end else if (first_row) begin
      row_zone   = row_start_zone;
      row_before = '0;
    end else if (row_run == cfg_pipe.zone_height && row_zone_q != LAST_ZONE) begin
      row_zone   = row_zone_q + 1'b1;
      row_before = '0;
    end else begin
      row_zone   = row_zone_q;
      row_before = row_run;
    end
  end

  assign col_zone   = first_col ? col_start_zone : col_zone_q;
  assign col_before = first_col ? '0 : col_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_zone_q   <= '0;
      row_zone_q   <= '0;
      col_before_q <= '0;
      row_before_q <= '0;
    end else if (in_valid) begin
      row_zone_q   <= row_zone;
      row_before_q <= row_before;
      if (col_run == cfg_pipe.zone_width && col_zone != LAST_ZONE) begin
        col_zone_q   <= col_zone + 1'b1;
        col_before_q <= '0;
      end else begin
        col_zone_q   <= col_zone;
        col_before_q <= col_run;
      end
    end
  end

  // stage a
  assign counted = in_valid & cfg_pipe.stats_en & ~sat.meta.fill;
  // the low-gain capture of a split frame clips at its own threshold
  assign split_frame = msa_split_frame(cfg_pipe);
  assign short_limit = split_frame ? cfg_pipe.clip2_hi : cfg_pipe.clip_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= counted;
    end
  end

  always_ff @(posedge clk) begin
    if (counted) begin
      a_bank        <= running_q;
      a_short_on    <= ~sat.meta.linear;
      a_clipped     <= sat.clipped;
      a_short_limit <= short_limit;
      a_zone        <= {row_zone, col_zone};
      a_long_px     <= sat.long_px;
      a_short_px    <= short_px;
      a_vshort_on   <= sat.meta.triple;
    end
  end

  always_ff @(posedge clk) begin
    if (counted && sat.meta.triple) begin
      a_vshort_px <= sat.vshort_px;
    end
  end

  // stage b
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_bank       <= a_bank;
      b_short_on   <= a_short_on;
      b_clipped    <= a_clipped;
      b_short_high <= a_short_px >= a_short_limit;
      b_zone       <= a_zone;
      b_long_bin   <= bin_t'(msa_log2q4(48'(a_long_px)));
      b_short_bin  <= bin_t'(msa_log2q4(48'(a_short_px)));
      b_vshort_on  <= a_vshort_on;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && a_vshort_on) begin
      b_vshort_bin <= bin_t'(msa_log2q4(48'(a_vshort_px)));
    end
  end

  // stage c
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_bank <= b_bank;
    end
  end

  // count arrays
  always_comb begin
    array_hit[ARRAY_LONG_HIST]  = b_valid;
    array_hit[ARRAY_SHORT_HIST] = b_valid & b_short_on;
    array_hit[ARRAY_LONG_ZONE]  = b_valid & b_clipped;
    array_hit[ARRAY_SHORT_ZONE] = b_valid & b_short_on & b_short_high;
    array_bin[ARRAY_LONG_HIST]  = b_long_bin;
    array_bin[ARRAY_SHORT_HIST] = b_short_bin;
    array_bin[ARRAY_LONG_ZONE]  = bin_t'(b_zone);
    array_bin[ARRAY_SHORT_ZONE] = bin_t'(b_zone);
  end

  for (genvar array = 0; array < ARRAYS; array++) begin : g_array
    localparam int unsigned DEPTH = (array < ARRAY_LONG_ZONE) ? HIST_BINS : ZONES;
    localparam int unsigned INDEX_W = $clog2(DEPTH);

    msa_stats_hist #(
        .BINS   (DEPTH),
        .COUNT_W(COUNT_W)
    ) u_counts (
        .clk       (clk),
        .rst_n     (rst_n),
        .sleep     (sleep),
        .hit_valid (array_hit[array]),
        .hit_bank  (b_bank),
        .hit_bin   (array_bin[array][INDEX_W-1:0]),
        .clear     (swap | discard),
        .clear_bank(swap ? finished : running_q),
        .read_valid(array_read[array]),
        .read_bank (finished),
        .read_bin  (window_addr_q[INDEX_W+1:2]),
        .read_count(array_count[array]),
        .pending   (array_pending[array])
    );
  end

  assign vshort_hit = b_valid & b_vshort_on;

  msa_stats_hist #(
      .BINS   (HIST_BINS),
      .COUNT_W(COUNT_W)
  ) u_vshort_counts (
      .clk       (clk),
      .rst_n     (rst_n),
      .sleep     (sleep),
      .hit_valid (vshort_hit),
      .hit_bank  (b_bank),
      .hit_bin   (b_vshort_bin),
      .clear     (swap | discard),
      .clear_bank(swap ? finished : running_q),
      .read_valid(vshort_read),
      .read_bank (finished),
      .read_bin  (window_addr_q[BIN_W+1:2]),
      .read_count(vshort_count),
      .pending   (vshort_pending)
  );

  // window decode
  assign region = stats_req.addr[MSA_APB_ADDR_W-1:8];

  always_comb begin
    if (region >= REGION_LONG_HIST_LOW && region <= REGION_LONG_HIST_HIGH) begin
      source = SOURCE_LONG_HIST;
    end else if (region >= REGION_SHORT_HIST_LOW && region <= REGION_SHORT_HIST_HIGH) begin
      source = SOURCE_SHORT_HIST;
    end else if (region == REGION_LONG_ZONE) begin
      source = SOURCE_LONG_ZONE;
    end else if (region == REGION_SHORT_ZONE) begin
      source = SOURCE_SHORT_ZONE;
    end else if (stats_req.addr == VALID_ADDR) begin
      source = SOURCE_VALID;
    end else if (region >= REGION_VSHORT_HIST_LOW) begin
      source = SOURCE_VSHORT_HIST;
    end else begin
      source = SOURCE_NONE;
    end
  end

  // The finished bank can still have updates in flight when the next frame starts without
  // blanking, so a read waits until they are written. The flag of each bank is registered from
  // the stages that feed it, one clock ahead, because an OR over the pending flags of the count
  // arrays sits too deep in front of the RAM read enables. The long histogram counts every pixel,
  // so stages a to c and its own write stage cover the updates of all arrays.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        in_flight_q[bank] <= (counted && running_q == 1'(bank)) ||
            (a_valid && a_bank == 1'(bank)) || (b_valid && b_bank == 1'(bank)) ||
            (c_valid && c_bank == 1'(bank));
      end
    end
  end

  assign finished_in_flight = in_flight_q[finished];

  // A read takes the address into a register, reads the RAM from it and then answers, so no
  // path runs from the request port to a RAM enable. A read left behind by a dropped request
  // (blanking or a reset) retires within two clocks. The run enable falls with the request when
  // the pipeline set has STATS_EN 0, so window_busy asks for those clocks on its own. A request
  // that comes in the meantime is served by the read left behind if it is for the same address,
  // and otherwise starts again once that read has retired.
  assign window_match = stats_req.addr == window_addr_q;
  assign window_own = stats_req.valid & window_match;
  assign window_accept = stats_req.valid && source != SOURCE_NONE &&
      !window_accepted_q && !window_waiting_q && !window_done_q;
  assign window_issue = window_accepted_q & ~sleep & ~finished_in_flight;
  assign window_capture = window_own & window_waiting_q;
  assign window_answer = window_own & window_done_q;

  always_comb begin
    array_read = '0;
    array_read[ARRAY_LONG_HIST] = window_issue && window_source_q == SOURCE_LONG_HIST;
    array_read[ARRAY_SHORT_HIST] = window_issue && window_source_q == SOURCE_SHORT_HIST;
    array_read[ARRAY_LONG_ZONE] = window_issue && window_source_q == SOURCE_LONG_ZONE;
    array_read[ARRAY_SHORT_ZONE] = window_issue && window_source_q == SOURCE_SHORT_ZONE;
  end

  // A bank whose frame did not run triple reads zero without touching the RAM.
  assign vshort_read = window_issue && window_source_q == SOURCE_VSHORT_HIST &&
      vshort_good_q[finished];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_accepted_q <= 1'b0;
      window_waiting_q  <= 1'b0;
      window_done_q     <= 1'b0;
    end else begin
      window_accepted_q <= window_accept | (stats_req.valid & window_accepted_q & ~window_issue);
      window_waiting_q  <= window_issue;
      window_done_q     <= window_capture;
    end
  end

  always_ff @(posedge clk) begin
    if (window_accept) begin
      window_addr_q   <= stats_req.addr;
      window_source_q <= source;
    end
  end

  always_ff @(posedge clk) begin
    if (window_issue) begin
      window_flag_q        <= good_q[finished];
      window_vshort_flag_q <= vshort_good_q[finished];
    end
  end

  always_comb begin
    case (window_source_q)
      SOURCE_LONG_HIST:  window_count = array_count[ARRAY_LONG_HIST];
      SOURCE_SHORT_HIST: window_count = array_count[ARRAY_SHORT_HIST];
      SOURCE_LONG_ZONE:  window_count = array_count[ARRAY_LONG_ZONE];
      SOURCE_SHORT_ZONE: window_count = array_count[ARRAY_SHORT_ZONE];
      SOURCE_VSHORT_HIST: window_count = window_vshort_flag_q ? vshort_count : '0;
      default:           window_count = count_t'({window_vshort_flag_q, window_flag_q});
    endcase
  end

  always_ff @(posedge clk) begin
    if (window_capture) begin
      window_data_q <= 32'(window_count);
    end
  end

  always_comb begin
    stats_rsp       = '0;
    stats_rsp.ready = window_answer | (stats_req.valid & source == SOURCE_NONE);
    stats_rsp.error = stats_req.valid & source == SOURCE_NONE;
    stats_rsp.data  = window_answer ? window_data_q : '0;
  end

  assign window_busy = window_accepted_q | window_waiting_q | window_done_q;

  // A frame in progress keeps the clock running so that its frame_done is seen.
  assign busy = frame_open_q | a_valid | b_valid | (|array_pending) | (|vshort_pending) |
      stats_req.valid |
      window_accepted_q | window_waiting_q | window_done_q;

  // assertions
  msa_col_idx_t last_col_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      last_col_q <= sat.meta.col;
    end
  end

  a_raster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    counted && !first_col |-> sat.meta.col == last_col_q + 1'b1)
  else $error("msa_stats: pixels out of raster order");

  // The latency and response checks start from registered antecedents, which the reset clears,
  // because the gated clock can stop across a reset, and a simulator that samples disable iff
  // only at the clock would keep an attempt from before the reset. The quiet count saturates
  // at LATENCY clocks without a counted pixel.
  localparam int unsigned QUIET_W = $clog2(LATENCY + 1);

  logic [QUIET_W-1:0] quiet_count_q;
  logic               answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count_q <= '0;
      answered_q    <= 1'b0;
    end else begin
      if (counted) quiet_count_q <= '0;
      else if (quiet_count_q != QUIET_W'(LATENCY)) quiet_count_q <= quiet_count_q + 1'b1;
      answered_q <= stats_req.valid && stats_rsp.ready;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet_count_q == QUIET_W'(LATENCY) |->
    !(a_valid || b_valid || (|array_pending) || (|vshort_pending)))
  else $error("msa_stats: update still in flight after LATENCY clocks");

  logic pending_finished;

  always_comb begin
    pending_finished = (a_valid && a_bank == finished) || (b_valid && b_bank == finished);
    for (int array = 0; array < ARRAYS; array++) begin
      pending_finished |= array_pending[array][finished];
    end
    pending_finished |= vshort_pending[finished];
  end

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) finished_in_flight == pending_finished)
  else $error("msa_stats: in-flight flag of the finished bank differs from the pending updates");

  a_no_pixel_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) !(sleep && (in_valid || a_valid || b_valid)))
  else $error("msa_stats: pixel while sleep is high");

  a_response_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    answered_q |-> !window_done_q)
  else $error("msa_stats: two responses to one read");

  a_known_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, frame_done, frame_end, frame_bad, sleep, stats_req.valid}
  ))
  else $error("msa_stats: unknown control input");

  a_known_pixel :
  assert property (@(posedge clk) disable iff (!rst_n) counted |-> !$isunknown(
      {sat.meta.row, sat.meta.col, sat.long_px, sat.clipped, short_px}
  ))
  else $error("msa_stats: unknown pixel");

  a_known_vshort :
  assert property (@(posedge clk) disable iff (!rst_n)
    counted && sat.meta.triple |-> !$isunknown(sat.vshort_px))
  else $error("msa_stats: unknown very-short pixel");

  a_short_limit_of_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_valid |-> a_short_limit == (split_frame ? cfg_pipe.clip2_hi : cfg_pipe.clip_hi))
  else $error("msa_stats: short zone threshold differs from the frame's mode");

  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) stats_rsp.ready |-> !$isunknown(stats_rsp))
  else $error("msa_stats: unknown response");

endmodule
