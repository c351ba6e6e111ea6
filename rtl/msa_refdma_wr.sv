module msa_refdma_wr
  import msa_pkg::*;
(
    input  logic                                   clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // frame
    input  logic                                   frame_on,
    input  logic                                   start,
    input  logic         [                    4:0] last_bcol,
    input  logic         [                    3:0] last_len,
    input  logic         [                   23:0] start_addr,
    input  logic                                   start_row_end,
    input  logic         [                   15:0] stride,
    input  logic                                   comp,
    input  logic         [    MSA_REF_BEATS_W-1:0] blocks,
    input  logic                                   enc_run,
    // head
    input  logic                                   take,
    input  logic                                   head_first,
    input  logic                                   head_burst_last,
    input  logic                                   head_word_first,
    input  logic                                   head_word_last,
    output logic                                   wr_ready,
    // reference codes from the filter
    input  logic                                   wr_valid,
    input  logic         [     MSA_REF_CODE_W-1:0] wr_code,
    input  logic                                   wr_row_end,
    // tracker
    output logic                                   wr_want,
    output logic                                   wr_room,
    input  logic                                   wr_grant,
    input  logic         [       MSA_AXI_ID_W-1:0] wr_id,
    input  logic         [MSA_TRACKER_ENTRIES-1:0] write_busy,
    output logic                                   wr_release,
    output logic         [       MSA_AXI_ID_W-1:0] wr_release_id,
    // axi write channels
    output msa_axi_ax_t                            aw,
    output logic                                   aw_valid,
    input  logic                                   aw_ready,
    output msa_axi_w_t                             w,
    output logic                                   w_valid,
    input  logic                                   w_ready,
    input  msa_axi_b_t                             b,
    input  logic                                   b_valid,
    output logic                                   b_ready,
    // length table
    output logic                                   len_wr,
    output logic         [          MSA_ROW_W-1:0] len_wr_row,
    output msa_ref_len_t                           len_wr_entry,
    // status
    output logic                                   write_error,
    output logic                                   wr_error,
    output logic                                   empty
);

  localparam int unsigned BURSTS = MSA_REF_WR_SLOTS;
  localparam int unsigned WORDS = MSA_BURST_BEATS;
  localparam int unsigned BURST_W = $clog2(BURSTS);
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned COUNT_W = $clog2(BURSTS + 1);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned LANES = MSA_REF_PIX_PER_BEAT;
  localparam int unsigned LANES_W = $clog2(LANES);
  localparam int unsigned BEATS = MSA_REF_WR_BEATS;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned ROOM_W = $clog2(BEATS + 1);
  localparam int unsigned BURST_LEN_W = $clog2(WORDS);

  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [ROOM_W-1:0] room_t;

  // room in beats, charged at the first pixel of each block of 8 in compressed frames
  room_t room_q;
  room_t room_next;
  logic  charge;
  logic  beat_sent;
  logic  next_charge;
  logic  beat_ready_next;
  logic  enc_give_back;

  assign charge          = comp & take & head_word_first;
  assign room_next       = room_q + room_t'(charge) - room_t'(enc_give_back) - room_t'(beat_sent);
  assign next_charge     = take ? head_word_last : head_word_first;
  assign beat_ready_next = ~next_charge | (32'(room_next) < BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_q <= '0;
    else if (!start) room_q <= room_next;
  end

  // room per burst, reserved at the head
  count_t reserved_q;
  count_t reserved_next;
  logic   reserve;
  logic   release_room;
  logic   next_first;
  logic   wr_ready_q;

  assign reserve       = take & head_first & ~comp;
  assign reserved_next = reserved_q + count_t'(reserve) - count_t'(release_room);
  assign next_first    = take ? head_burst_last : head_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      wr_ready_q <= 1'b0;
    end else if (start) begin
      wr_ready_q <= 1'b1;
    end else begin
      reserved_q <= reserved_next;
      wr_ready_q <= comp ? beat_ready_next : ~next_first | (32'(reserved_next) < BURSTS);
    end
  end

  assign wr_ready = wr_ready_q;

  // word assembly, first pixel in the low lane
  logic   [                      LANES_W-1:0] lane_q;
  logic   [MSA_AXI_DATA_W-MSA_REF_CODE_W-1:0] word_q;
  logic   [               MSA_AXI_DATA_W-1:0] word_next;
  word_t                                      fill_word_q;
  burst_t                                     fill_burst_q;
  logic                                       word_valid;
  logic                                       word_done;
  logic                                       burst_done;
  word_t                                      burst_len_q  [BURSTS];

  assign word_valid = wr_valid & ~comp;
  assign word_next  = {wr_code, word_q};
  assign word_done  = word_valid & (lane_q == '1);
  assign burst_done = word_done & (wr_row_end | (fill_word_q == word_t'(WORDS - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q       <= '0;
      fill_word_q  <= '0;
      fill_burst_q <= '0;
    end else if (start) begin
      lane_q       <= '0;
      fill_word_q  <= '0;
      fill_burst_q <= '0;
    end else if (word_valid) begin
      lane_q <= lane_q + 1'b1;
      if (word_done) fill_word_q <= burst_done ? '0 : fill_word_q + 1'b1;
      if (burst_done) fill_burst_q <= fill_burst_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) word_q <= word_next[MSA_AXI_DATA_W-1:MSA_REF_CODE_W];
    if (burst_done) burst_len_q[fill_burst_q] <= fill_word_q;
  end

  // encoder, on its own clock
  logic                              enc_clk;
  logic                              enc_en;
  logic                              enc_in_valid;
  logic                              enc_beat_valid;
  logic         [MSA_AXI_DATA_W-1:0] enc_beat_data;
  logic                              enc_beat_row_end;
  logic                              enc_entry_valid;
  msa_ref_len_t                      enc_entry;
  logic                              enc_active;
  logic                              enc_busy;

  // The clock stops in pauses inside a row, once nothing is left to pack or flush.
  assign enc_in_valid = wr_valid & comp;
  assign enc_en       = enc_run & (start | enc_in_valid | enc_active);

  msa_clk_gate u_enc_gate (
      .clk    (clk),
      .en     (enc_en),
      .test_en(1'b0),
      .gclk   (enc_clk)
  );

  msa_refdma_enc u_enc (
      .clk         (enc_clk),
      .rst_n       (rst_n),
      .start       (start),
      .blocks      (blocks),
      .in_valid    (enc_in_valid),
      .in_code     (wr_code),
      .in_row_end  (wr_row_end),
      .beat_valid  (enc_beat_valid),
      .beat_data   (enc_beat_data),
      .beat_row_end(enc_beat_row_end),
      .give_back   (enc_give_back),
      .entry_valid (enc_entry_valid),
      .entry       (enc_entry),
      .active      (enc_active),
      .busy        (enc_busy)
  );

  // length table write with the row's last beat
  logic [MSA_ROW_W-1:0] table_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_row_q <= '0;
    else if (start) table_row_q <= '0;
    else if (len_wr) table_row_q <= table_row_q + 1'b1;
  end

  assign len_wr       = comp & enc_entry_valid;
  assign len_wr_row   = table_row_q;
  assign len_wr_entry = enc_entry;

  // packed beats in a ring
  beat_t                   ring_write_q;
  beat_t                   ring_read_q;
  logic  [BURST_LEN_W-1:0] burst_fill_q;
  logic                    packed_burst_end;
  logic                    packed_burst_done;

  assign packed_burst_end  = enc_beat_row_end | (burst_fill_q == '1);
  assign packed_burst_done = enc_beat_valid & packed_burst_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_q <= '0;
      burst_fill_q <= '0;
    end else if (start) begin
      ring_write_q <= '0;
      burst_fill_q <= '0;
    end else if (enc_beat_valid) begin
      ring_write_q <= ring_write_q + 1'b1;
      burst_fill_q <= packed_burst_end ? '0 : burst_fill_q + 1'b1;
    end
  end

  // Every packed burst holds a beat of the ring until its address is granted, so the queue
  // needs one place per beat for rows of a single beat.
  logic                   burst_queue_empty;
  logic                   burst_queue_full;
  logic [  BURST_LEN_W:0] burst_queue_head;
  logic                   queue_row_end;
  logic [BURST_LEN_W-1:0] queue_len;
  logic                   burst_grant;
  logic                   word_grant;

  assign burst_grant = wr_grant & comp;
  assign word_grant  = wr_grant & ~comp;

  msa_fifo #(
      .WIDTH(BURST_LEN_W + 1),
      .DEPTH(BEATS)
  ) u_bursts (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push (packed_burst_done),
      .wdata({enc_beat_row_end, burst_fill_q}),
      .pop  (burst_grant),
      .rdata(burst_queue_head),
      .empty(burst_queue_empty),
      .full (burst_queue_full),
      // lint_off: the queue is never fuller than the ring, which the assertions check
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {queue_row_end, queue_len} = burst_queue_head;

  // bursts waiting for their address, then for their data
  // Data starts with the address request and never waits for AWREADY, because a slave may hold
  // AWREADY low until it sees write data.
  count_t pend_aw_q;
  count_t pend_w_q;
  logic   send_read;
  logic   send_last;
  logic   send_done;

  assign send_done = send_read & send_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_aw_q <= '0;
      pend_w_q  <= '0;
    end else begin
      pend_aw_q <= pend_aw_q + count_t'(burst_done) - count_t'(word_grant);
      pend_w_q  <= pend_w_q + count_t'(word_grant) - count_t'(send_done);
    end
  end

  // address generation, by accumulation
  logic [23:0] wa_addr_q;
  logic [23:0] wa_base_q;
  logic [23:0] wa_base_next;
  logic [ 4:0] wa_bcol_q;
  logic        wa_row_end_q;

  assign wa_base_next = wa_base_q + 24'(stride);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wa_addr_q    <= '0;
      wa_base_q    <= '0;
      wa_bcol_q    <= '0;
      wa_row_end_q <= 1'b0;
    end else if (start) begin
      wa_addr_q    <= start_addr;
      wa_base_q    <= start_addr;
      wa_bcol_q    <= '0;
      wa_row_end_q <= start_row_end;
    end else if (burst_grant) begin
      if (queue_row_end) begin
        wa_addr_q <= wa_base_next;
        wa_base_q <= wa_base_next;
      end else begin
        wa_addr_q <= wa_addr_q + 1'b1;
      end
    end else if (wr_grant) begin
      if (wa_row_end_q) begin
        wa_addr_q    <= wa_base_next;
        wa_base_q    <= wa_base_next;
        wa_bcol_q    <= '0;
        wa_row_end_q <= last_bcol == '0;
      end else begin
        wa_addr_q    <= wa_addr_q + 1'b1;
        wa_bcol_q    <= wa_bcol_q + 1'b1;
        wa_row_end_q <= wa_bcol_q + 1'b1 == last_bcol;
      end
    end
  end

  // address request
  logic        aw_valid_q;
  msa_axi_ax_t aw_q;

  assign wr_want = comp ? ~burst_queue_empty : pend_aw_q != '0;
  // A new request waits for the previous handshake, so that the port's ready reaches no more
  // than its own valid register. One request per two clocks is far above the burst rate.
  assign wr_room = ~aw_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_valid_q <= 1'b0;
    else if (wr_grant) aw_valid_q <= 1'b1;
    else if (aw_ready) aw_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (wr_grant) begin
      aw_q       <= '0;
      aw_q.id    <= wr_id;
      aw_q.addr  <= {wa_addr_q, 8'h00};
      aw_q.len   <= {4'h0, comp ? queue_len : (wa_row_end_q ? last_len : 4'hF)};
      aw_q.size  <= MSA_AXI_SIZE_16;
      aw_q.burst <= MSA_AXI_BURST_INCR;
    end
  end

  assign aw       = aw_q;
  assign aw_valid = aw_valid_q;

  // data beats, read from the buffer a clock ahead of the output register
  burst_t send_burst_q;
  word_t send_word_q;
  logic send_pend_q;
  logic send_pend_last_q;
  logic w_valid_q;
  msa_axi_w_t w_q;
  logic out_free;
  logic w_done;
  logic skid_push;
  logic skid_pop;
  logic skid_empty;
  logic skid_full;
  logic [1:0] skid_count;
  logic [MSA_AXI_DATA_W:0] skid_rdata;
  logic [MSA_AXI_DATA_W-1:0] ram_rdata;
  logic out_room;
  logic beat_read;
  logic read_now;
  logic granted_empty;
  logic granted_full;
  logic [BURST_LEN_W-1:0] granted_len;

  assign out_room  = 32'(w_valid_q) + 32'(skid_count) + 32'(send_pend_q) < OUT_DEPTH;
  assign send_last = send_word_q == (comp ? granted_len : burst_len_q[send_burst_q]);
  assign send_read = ~comp & (pend_w_q != '0) & out_room;

  // compressed frames read the ring in order, burst by burst as their addresses are granted
  assign beat_read = comp & ~granted_empty & out_room;
  assign read_now  = send_read | beat_read;

  // lengths of the granted bursts, until their last beat is read from the ring
  msa_fifo #(
      .WIDTH(BURST_LEN_W),
      .DEPTH(MSA_TRACKER_ENTRIES)
  ) u_granted (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push (burst_grant),
      .wdata(queue_len),
      .pop  (beat_read & send_last),
      .rdata(granted_len),
      .empty(granted_empty),
      .full (granted_full),
      // lint_off: a write holds a tracker entry until its response, so the queue never overflows
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_read_q <= '0;
    else if (start) ring_read_q <= '0;
    else if (beat_read) ring_read_q <= ring_read_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_burst_q <= '0;
      send_word_q  <= '0;
    end else if (start) begin
      send_burst_q <= '0;
      send_word_q  <= '0;
    end else if (read_now) begin
      send_word_q <= send_last ? '0 : send_word_q + 1'b1;
      if (send_read && send_last) send_burst_q <= send_burst_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) send_pend_q <= 1'b0;
    else send_pend_q <= read_now;
  end

  always_ff @(posedge clk) begin
    if (read_now) send_pend_last_q <= send_last;
  end

  msa_ram_1r1w #(
      .WIDTH(MSA_AXI_DATA_W),
      .DEPTH(BURSTS * WORDS)
  ) u_buffer (
      .clk  (clk),
      .sleep(~frame_on),
      .re   (read_now),
      .raddr(comp ? ring_read_q : {send_burst_q, send_word_q}),
      .rdata(ram_rdata),
      .we   (comp ? enc_beat_valid : word_done),
      .waddr(comp ? ring_write_q : {fill_burst_q, fill_word_q}),
      .wdata(comp ? enc_beat_data : word_next)
  );

  assign out_free  = ~w_valid_q | w_ready;
  assign w_done    = w_valid_q & w_ready;
  assign skid_pop  = out_free & ~skid_empty;
  assign skid_push = send_pend_q & ~(out_free & skid_empty);

  msa_fifo #(
      .WIDTH(MSA_AXI_DATA_W + 1),
      .DEPTH(2)
  ) u_skid (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push (skid_push),
      .wdata({send_pend_last_q, ram_rdata}),
      .pop  (skid_pop),
      .rdata(skid_rdata),
      .empty(skid_empty),
      .full (skid_full),
      .count(skid_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_valid_q <= 1'b0;
    else if (out_free) w_valid_q <= ~skid_empty | send_pend_q;
  end

  always_ff @(posedge clk) begin
    if (out_free && (!skid_empty || send_pend_q)) begin
      w_q.strb <= '1;
      if (!skid_empty) {w_q.last, w_q.data} <= skid_rdata;
      else {w_q.last, w_q.data} <= {send_pend_last_q, ram_rdata};
    end
  end

  assign w            = w_q;
  assign w_valid      = w_valid_q;

  assign release_room = w_done & w_q.last & ~comp;
  assign beat_sent    = w_done & comp;

  // write responses, registered once
  logic                    b_ready_q;
  logic                    b_take;
  logic                    resp_valid_q;
  logic [MSA_AXI_ID_W-1:0] resp_id_q;
  logic                    resp_err_q;
  logic                    wr_error_q;

  assign b_take = b_valid & b_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q    <= 1'b0;
      resp_valid_q <= 1'b0;
      wr_error_q   <= 1'b0;
    end else begin
      b_ready_q    <= 1'b1;
      resp_valid_q <= b_take;
      wr_error_q   <= resp_valid_q & resp_err_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      resp_id_q  <= b.id;
      resp_err_q <= b.resp[1];
    end
  end

  assign b_ready = b_ready_q;
  assign wr_release = resp_valid_q;
  assign wr_release_id = resp_id_q;
  assign write_error = b_take & b.resp[1];
  assign wr_error = wr_error_q;
  assign empty         = comp ? (room_q == '0) & ~enc_busy & ~resp_valid_q :
      (reserved_q == '0) & ~resp_valid_q;

  // assertions
`ifndef SYNTHESIS
  burst_t aw_burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_burst_q <= '0;
    else if (start) aw_burst_q <= '0;
    else if (word_grant) aw_burst_q <= aw_burst_q + 1'b1;
  end

  a_aw_len_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_grant |-> (wa_row_end_q ? last_len : 4'hF) == burst_len_q[aw_burst_q])
  else $error("%m: write burst length differs from the buffered words");

  // The hold checks start from registered antecedents, which the reset clears, because the gated
  // clock can stop across a reset, and a simulator that samples disable iff only at the clock
  // would keep an attempt from before the reset.
  logic        aw_stalled_q;
  logic        w_stalled_q;
  msa_axi_ax_t aw_stalled_request_q;
  msa_axi_w_t  w_stalled_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stalled_q         <= 1'b0;
      w_stalled_q          <= 1'b0;
      aw_stalled_request_q <= '0;
      w_stalled_beat_q     <= '0;
    end else begin
      aw_stalled_q         <= aw_valid_q && !aw_ready;
      w_stalled_q          <= w_valid_q && !w_ready;
      aw_stalled_request_q <= aw_q;
      w_stalled_beat_q     <= w_q;
    end
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_stalled_q |-> aw_valid_q && aw_q == aw_stalled_request_q)
  else $error("%m: AW changed before it was accepted");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_stalled_q |-> w_valid_q && w_q == w_stalled_beat_q)
  else $error("%m: W changed before it was accepted");

  // rows from the frame's start address at the stride, burst j of a row 256 j bytes into it
  // A compressed row ends at any burst shorter than 16 beats, or at a full burst when the next
  // one starts the next row.
  logic        aw_take;
  logic [23:0] check_row_q;
  logic [ 4:0] check_bcol_q;
  logic        check_open_q;
  logic        check_first_q;
  logic [23:0] check_next_row;
  logic        check_continues;
  logic [ 4:0] check_index;
  logic [23:0] check_addr;
  logic [ 3:0] check_len;

  assign aw_take = aw_valid_q & aw_ready;
  assign check_continues = check_open_q &&
      (!comp || aw_q.addr == {check_row_q + 24'(check_bcol_q), 8'h00});
  assign check_index = check_continues ? check_bcol_q : '0;
  assign check_next_row = check_first_q ? check_row_q : check_row_q + 24'(stride);
  assign check_addr = check_continues ? check_row_q + 24'(check_bcol_q) : check_next_row;
  assign check_len = (check_index == last_bcol) ? last_len : 4'hF;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_row_q   <= '0;
      check_bcol_q  <= '0;
      check_open_q  <= 1'b0;
      check_first_q <= 1'b0;
    end else if (start) begin
      check_row_q   <= start_addr;
      check_bcol_q  <= '0;
      check_open_q  <= 1'b0;
      check_first_q <= 1'b1;
    end else if (aw_take) begin
      check_row_q   <= check_continues ? check_row_q : check_next_row;
      check_first_q <= 1'b0;
      check_bcol_q  <= check_index + 1'b1;
      check_open_q  <= check_index != last_bcol && (!comp || aw_q.len == 8'h0F);
    end
  end

  a_aw_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_take |-> aw_q.size == MSA_AXI_SIZE_16 && aw_q.burst == MSA_AXI_BURST_INCR &&
      aw_q.addr == {check_addr, 8'h00} && (comp || aw_q.len == {4'h0, check_len}))
  else $error("%m: write burst at %08h, length %0d, off its row", aw_q.addr, aw_q.len);

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_want && wr_room)
  else $error("%m: write granted without a buffered burst or while AW is held");

  a_response_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid_q |-> write_busy[resp_id_q])
  else $error("%m: write response for id %0d, which holds no write", resp_id_q);

  a_take_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> wr_ready_q)
  else $error("%m: pixel taken without write buffer room");

  a_code_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> reserved_q != '0)
  else $error("%m: reference code for a burst that holds no room");

  a_row_end_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && wr_row_end |-> lane_q == '1)
  else $error("%m: row ends inside a beat");

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(reserved_q) <= BURSTS && 32'(pend_aw_q) + 32'(pend_w_q) <= BURSTS &&
      !(reserved_q == '0 && release_room))
  else $error("%m: write buffer count out of range");

  a_buffer_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_read && word_done |-> {send_burst_q, send_word_q} != {fill_burst_q, fill_word_q})
  else $error("%m: write buffer word read while it is written");

  a_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_now || word_done || enc_beat_valid |-> frame_on)
  else $error("%m: write buffer accessed outside a frame");

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) skid_push |-> !skid_full)
  else $error("%m: write data skid overrun");

  a_known_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {aw_ready, w_ready, b_valid, wr_valid}
  ))
  else $error("%m: unknown write handshake");

  a_empty_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> reserved_q == '0 && pend_aw_q == '0 && pend_w_q == '0 && !w_valid_q && lane_q == '0)
  else $error("%m: write buffer not empty at frame start");

  // compressed frames
  int unsigned ring_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_beats_q <= 0;
    else ring_beats_q <= ring_beats_q + 32'(enc_beat_valid) - 32'(beat_sent);
  end

  a_packed_within_room :
  assert property (@(posedge clk) disable iff (!rst_n) ring_beats_q <= 32'(room_q))
  else $error("%m: %0d beats packed with %0d beats of room charged", ring_beats_q, room_q);

  a_room_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(room_q) <= BEATS &&
      32'(room_q) + 32'(charge) >= 32'(enc_give_back) + 32'(beat_sent))
  else $error("%m: beat room %0d out of range", room_q);

  a_comp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !comp |-> !enc_beat_valid && !enc_give_back && !enc_entry_valid && room_q == '0 &&
      burst_queue_empty && granted_empty)
  else $error("%m: compressed write path active in an uncompressed frame");

  a_granted_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_grant |-> !granted_full)
  else $error("%m: granted burst queue overrun");

  a_burst_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) packed_burst_done |-> !burst_queue_full)
  else $error("%m: burst queue overrun");

  a_ring_ports :
  assert property (@(posedge clk) disable iff (!rst_n) beat_read |-> ring_beats_q != 0)
  else $error("%m: beat read from an empty ring");

  a_comp_empty_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> room_q == '0 && burst_queue_empty && granted_empty && ring_beats_q == 0 &&
      !enc_busy)
  else $error("%m: compressed write buffer not empty at frame start");
`endif

endmodule
