module msa_refdma_rd_checks
  import msa_pkg::*;
#(
    parameter int unsigned DEMAND_BOUND = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start,
    input logic                           comp,
    input logic                           mc,
    input logic                           filtering,
    input logic                           ref_ready,
    input logic                           take_filter,
    input logic                           take,
    input logic                           head_row_last,
    input logic                           head_first,
    input logic                           pointer_in_head_row,
    input logic        [   MSA_ROW_W-1:0] rd_row,
    input logic                           rd_done,
    input logic                           rd_demand,
    input logic                           rd_room,
    input logic                           rd_grant,
    input logic        [MSA_AXI_ID_W-1:0] rd_id,
    input msa_axi_ax_t                    ar,
    input logic                           ar_valid,
    input logic                           ar_ready,
    input msa_axi_r_t                     r,
    input logic                           r_valid,
    input logic                           r_ready
);

  localparam int unsigned IDS = 2 ** MSA_AXI_ID_W;

  logic waiting;
  logic demand_grant;
  logic ar_take;
  logic r_last;

  assign waiting      = comp && filtering && !ref_ready;
  assign demand_grant = comp && rd_grant && rd_demand;
  assign ar_take      = ar_valid && ar_ready;
  assign r_last       = r_valid && r_ready && r.last;

  // demand read as seen at the port, from its grant through its request to its last beat
  logic                    demand_granted_q;
  logic                    demand_open_q;
  logic [MSA_AXI_ID_W-1:0] demand_granted_id_q;
  logic [MSA_AXI_ID_W-1:0] demand_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_granted_q <= 1'b0;
      demand_open_q    <= 1'b0;
    end else begin
      if (demand_grant) begin
        demand_granted_q    <= 1'b1;
        demand_granted_id_q <= rd_id;
      end else if (demand_granted_q && ar_take) begin
        demand_granted_q <= 1'b0;
      end
      if (demand_granted_q && ar_take) begin
        demand_open_q <= 1'b1;
        demand_id_q   <= ar.id;
      end else if (demand_open_q && r_last && r.id == demand_id_q) begin
        demand_open_q <= 1'b0;
      end
    end
  end

  a_demand_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      demand_granted_q && ar_take |-> ar.id == demand_granted_id_q)
  else $error("%m: demand read granted as id %0d went out as id %0d", demand_granted_id_q, ar.id);

  a_one_demand :
  assert property (@(posedge clk) disable iff (!rst_n)
      demand_grant |-> !demand_granted_q && !demand_open_q)
  else $error("%m: second demand read while id %0d has not returned", demand_id_q);

  // reads of each row not yet returned at the port, and the head's row
  int unsigned row_of_id       [         IDS];
  int unsigned row_open        [2**MSA_ROW_W];
  int unsigned head_row_q;
  bit          head_at_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || start) begin
      foreach (row_open[row]) row_open[row] = 0;
      head_row_q      = 0;
      head_at_start_q = 1'b1;
    end else begin
      if (rd_grant) begin
        row_of_id[rd_id] = rd_row;
        row_open[rd_row]++;
      end
      if (r_last && row_open[row_of_id[r.id]] != 0) row_open[row_of_id[r.id]]--;
      if (comp && take) begin
        head_at_start_q = head_row_last;
        if (head_row_last) head_row_q++;
      end
    end
  end

  // An in-place compressed row is filtered only once the pointer has left it and all its reads
  // are back. A frame with MC waits for its codes alone.
  a_row_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp && !mc && take_filter && head_at_start_q && !start |->
      (rd_done || rd_row > head_row_q) && row_open[head_row_q] == 0)
  else $error("%m: row %0d started with reads of it outstanding or still to request", head_row_q);

  // The head needs a read while it waits at a row start that the pointer has not passed. Clocks
  // in which AR still holds the previous request are not counted, because the bus sets them.
  logic        need;
  int unsigned need_clocks_q;

  assign need = waiting && !mc && head_first && pointer_in_head_row && !rd_done &&
      !demand_granted_q && !demand_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) need_clocks_q <= 0;
    else if (start || !need || rd_grant) need_clocks_q <= 0;
    else if (rd_room) need_clocks_q <= need_clocks_q + 1;
  end

  a_demand_bound :
  assert property (@(posedge clk) disable iff (!rst_n) need_clocks_q < DEMAND_BOUND)
  else $error("%m: the head waited %0d clocks for its demand read", need_clocks_q);

endmodule

bind msa_refdma_rd msa_refdma_rd_checks u_rd_checks (
    .clk                (clk),
    .rst_n              (rst_n),
    .start              (start),
    .comp               (comp),
    .mc                 (mc),
    .filtering          (filtering),
    .ref_ready          (ref_ready),
    .take_filter        (take_filter),
    .take               (take),
    .head_row_last      (head_row_last),
    .head_first         (u_rows.head_first_q),
    .pointer_in_head_row(u_rows.lead_q == '0),
    .rd_row             (rd_row_q),
    .rd_done            (rd_done_q),
    .rd_demand          (rd_demand),
    .rd_room            (rd_room),
    .rd_grant           (rd_grant),
    .rd_id              (rd_id),
    .ar                 (ar),
    .ar_valid           (ar_valid),
    .ar_ready           (ar_ready),
    .r                  (r),
    .r_valid            (r_valid),
    .r_ready            (r_ready)
);
