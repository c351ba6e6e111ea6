module msa_refdma_rd_rows
  import msa_pkg::*;
#(
    parameter  int unsigned ENTRY_DEPTH = 4,
    localparam int unsigned ID_W        = MSA_AXI_ID_W,
    localparam int unsigned BEATS_W     = MSA_REF_BEATS_W
) (
    input  logic                         clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         start,
    input  logic                         comp,
    input  logic                         mc,
    input  logic                         filtering,
    input  logic         [  BEATS_W-1:0] blocks,
    // read pointer
    input  logic         [MSA_ROW_W-1:0] rd_row,
    input  logic                         rd_done,
    input  logic                         rd_grant,
    input  logic                         rd_row_end,
    input  logic         [     ID_W-1:0] rd_id,
    input  logic                         rd_release,
    input  logic         [     ID_W-1:0] rd_release_id,
    output logic                         row_go,
    output logic         [          4:0] last_bcol,
    output logic         [          3:0] last_len,
    // length table
    output logic                         len_req,
    output logic         [MSA_ROW_W-1:0] len_row,
    input  msa_ref_len_t                 len_entry,
    // entries for the decoder
    output logic                         entry_valid,
    output msa_ref_len_t                 entry,
    input  logic                         entry_take,
    output logic                         entry_error,
    // head
    input  logic                         take,
    input  logic                         head_row_last,
    output logic                         row_wait_next
);

  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int unsigned ROWS = 4;
  localparam int unsigned PENDING_W = 6;
  localparam int unsigned LEAD_W = 3;
  localparam int unsigned AHEAD_ROWS = 2;

  typedef logic [$clog2(ROWS)-1:0] row_tag_t;

  // table look-up of the pointer's row
  // The look-up waits for room among the decoder's entries, and the row's reads wait for its entry.
  // A bad entry is a format error at once. It holds the row's reads and never reaches the decoder.
  logic                     len_req_q;
  logic [    MSA_ROW_W-1:0] len_row_q;
  logic                     len_back_q;
  logic                     len_valid_q;
  logic                     len_bad_q;
  logic                     entry_bad;
  logic                     entry_error_q;
  logic [              4:0] last_bcol_q;
  logic [              3:0] last_len_q;
  logic [ENTRY_COUNT_W-1:0] entry_count;
  logic                     look;
  logic                     row_advance;
  logic [      BEATS_W-1:0] beats_less1;

  assign row_advance = comp & rd_grant & rd_row_end;
  assign look = comp & filtering & ~start & ~rd_done & ~len_req_q & ~len_back_q & ~len_valid_q &
      (32'(entry_count) + 32'(len_req_q) + 32'(len_back_q) < ENTRY_DEPTH);
  assign beats_less1 = len_entry.beats - 1'b1;
  assign entry_bad = len_entry.beats == '0 || len_entry.beats > blocks ||
      len_entry.raw_start > blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_req_q     <= 1'b0;
      len_back_q    <= 1'b0;
      len_valid_q   <= 1'b0;
      len_bad_q     <= 1'b0;
      entry_error_q <= 1'b0;
    end else if (start) begin
      len_req_q     <= 1'b0;
      len_back_q    <= 1'b0;
      len_valid_q   <= 1'b0;
      len_bad_q     <= 1'b0;
      entry_error_q <= 1'b0;
    end else begin
      len_req_q     <= look;
      len_back_q    <= len_req_q;
      entry_error_q <= len_back_q & entry_bad;
      if (len_back_q) begin
        len_valid_q <= 1'b1;
        len_bad_q   <= entry_bad;
      end else if (row_advance) begin
        len_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look) len_row_q <= rd_row;
    if (len_back_q) begin
      last_bcol_q <= beats_less1[8:4];
      last_len_q  <= beats_less1[3:0];
    end
  end

  assign len_req     = len_req_q;
  assign entry_error = entry_error_q;
  assign len_row     = len_row_q;
  assign last_bcol   = last_bcol_q;
  assign last_len    = last_len_q;

  // entries waiting for the decoder, in row order
  logic entry_empty;

  msa_fifo #(
      .WIDTH(MSA_REF_LEN_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(start),
      .push (len_back_q & ~entry_bad),
      .wdata(len_entry),
      .pop  (entry_take),
      .rdata(entry),
      .empty(entry_empty),
      // lint_off: the count gives the room
      /* verilator lint_off PINCONNECTEMPTY */
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(entry_count)
  );

  assign entry_valid = ~entry_empty;

  // rows of the pointer ahead of the head row, and bursts of each row not yet returned
  row_tag_t                 head_row_q;
  logic                     head_first_q;
  logic     [   LEAD_W-1:0] lead_q;
  logic     [PENDING_W-1:0] pending_q     [               ROWS];
  row_tag_t                 entry_row_q   [MSA_TRACKER_ENTRIES];
  logic                     head_advance;
  logic                     pointer_advance;
  logic                     grant_count;
  logic                     release_count;
  logic     [   LEAD_W-1:0] lead_up;
  row_tag_t                 grant_row;
  row_tag_t                 release_row;

  // the counts stand still in uncompressed frames and in frames with MC
  assign head_advance    = comp & ~mc & take & head_row_last;
  assign pointer_advance = row_advance & ~mc;
  assign grant_count     = comp & ~mc & rd_grant;
  assign release_count   = comp & ~mc & rd_release;
  assign lead_up         = lead_q + LEAD_W'(pointer_advance);
  assign grant_row       = row_tag_t'(rd_row);
  assign release_row     = entry_row_q[rd_release_id];
  // a frame with MC limits its rows by the head's reference row instead
  assign row_go          = len_valid_q & ~len_bad_q & (mc | lead_q <= LEAD_W'(AHEAD_ROWS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_row_q   <= '0;
      head_first_q <= 1'b1;
      lead_q       <= '0;
    end else if (start) begin
      head_row_q   <= '0;
      head_first_q <= 1'b1;
      lead_q       <= '0;
    end else begin
      if (comp && take) head_first_q <= head_row_last;
      if (head_advance) head_row_q <= head_row_q + 1'b1;
      if (pointer_advance || head_advance) begin
        lead_q <= (head_advance && lead_up != '0) ? lead_up - 1'b1 : lead_up;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < ROWS; row++) pending_q[row] <= '0;
    end else if (start) begin
      for (int row = 0; row < ROWS; row++) pending_q[row] <= '0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        if (grant_count && grant_row == row_tag_t'(row) &&
            !(release_count && release_row == row_tag_t'(row))) begin
          pending_q[row] <= pending_q[row] + 1'b1;
        end else if (release_count && release_row == row_tag_t'(row) &&
                     !(grant_count && grant_row == row_tag_t'(row))) begin
          pending_q[row] <= pending_q[row] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_count) entry_row_q[rd_id] <= grant_row;
  end

  // A pixel that starts a row waits until the pointer has passed the row and every burst of the
  // row has returned. The flag is worked out from this clock's state for the pixel after the take,
  // which can only make it late by a clock. Frames with MC do not update in place and never wait.
  logic     next_first;
  logic     next_done;
  row_tag_t next_row;

  assign next_first = take ? head_row_last : head_first_q;
  assign next_row = head_advance ? head_row_q + 1'b1 : head_row_q;
  assign next_done     = (lead_q > (head_advance ? LEAD_W'(1) : LEAD_W'(0))) &&
      pending_q[next_row] == '0;
  assign row_wait_next = ~mc & next_first & ~next_done;

  // assertions
`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, rd_grant, rd_release, take, entry_take}
  ))
  else $error("%m: unknown control");

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_back_q |-> 32'(entry_count) < ENTRY_DEPTH || entry_take)
  else $error("%m: table entry with no room left");

  a_entry_take :
  assert property (@(posedge clk) disable iff (!rst_n) entry_take |-> entry_valid)
  else $error("%m: decoder took an entry that is not there");

  a_grant_known_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant && comp |-> len_valid_q && !len_bad_q)
  else $error("%m: read of a row without its good table entry");

  a_lead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) comp && filtering |-> 32'(lead_q) <= 3)
  else $error("%m: reads %0d rows ahead of the head", lead_q);

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(release_count && pending_q[release_row] == '0 &&
        !(grant_count && grant_row == release_row)))
  else $error("%m: burst returned for row tag %0d with none outstanding", release_row);

  a_entry_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid |-> entry.beats != '0 && entry.beats <= blocks && entry.raw_start <= blocks)
  else $error("%m: bad table entry queued for the decoder");

  a_look_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) len_req_q |-> !start)
  else $error("%m: table look-up across a frame start");
`endif

endmodule
