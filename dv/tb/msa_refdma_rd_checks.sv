module msa_refdma_rd_checks
  import msa_pkg::*;
#(
    parameter int unsigned DEMAND_BOUND = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    comp,
    input logic                    filtering,
    input logic                    ref_ready,
    input logic                    head_first,
    input logic                    pointer_in_head_row,
    input logic                    rd_done,
    input logic                    rd_want,
    input logic                    rd_demand,
    input logic                    rd_room,
    input logic                    rd_grant,
    input logic [MSA_AXI_ID_W-1:0] rd_id,
    input logic                    rd_release,
    input logic [MSA_AXI_ID_W-1:0] rd_release_id
);

  // the demand read of a compressed frame, from its grant to the release of its entry
  logic                    demand_open_q;
  logic [MSA_AXI_ID_W-1:0] demand_id_q;
  logic                    waiting;

  assign waiting = comp && filtering && !ref_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_open_q <= 1'b0;
      demand_id_q   <= '0;
    end else if (start) begin
      demand_open_q <= 1'b0;
    end else if (comp && rd_grant && rd_demand) begin
      demand_open_q <= 1'b1;
      demand_id_q   <= rd_id;
    end else if (rd_release && rd_release_id == demand_id_q) begin
      demand_open_q <= 1'b0;
    end
  end

  a_demand_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && !start && !demand_open_q && rd_want |-> rd_demand)
  else $error("%m: the head waits and the next read is not the demand read");

  a_demand_waits :
  assert property (@(posedge clk) disable iff (!rst_n) comp && rd_grant && rd_demand |-> waiting)
  else $error("%m: demand read granted while the head does not wait");

  a_one_demand :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp && rd_grant && rd_demand |-> !demand_open_q)
  else $error("%m: second demand read outstanding");

  // The head needs a read while it waits at a row start that the pointer has not passed. Clocks
  // in which AR still holds the previous request are not counted, because the bus sets them.
  logic        need;
  int unsigned need_clocks_q;

  assign need = waiting && head_first && pointer_in_head_row && !rd_done && !demand_open_q;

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
    .filtering          (filtering),
    .ref_ready          (ref_ready),
    .head_first         (u_rows.head_first_q),
    .pointer_in_head_row(u_rows.lead_q == '0),
    .rd_done            (rd_done_q),
    .rd_want            (rd_want),
    .rd_demand          (rd_demand),
    .rd_room            (rd_room),
    .rd_grant           (rd_grant),
    .rd_id              (rd_id),
    .rd_release         (rd_release),
    .rd_release_id      (rd_release_id)
);
