module msa_ctrl_qch (
    input  logic clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic qreqn,
    input  logic quiescent,
    input  logic apb_busy,
    input  logic stream_valid,
    output logic stopped,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,
    output logic deny_event
);

  typedef enum logic [3:0] {
    Q_RUN     = 4'b0001,
    Q_STOPPED = 4'b0010,
    Q_EXIT    = 4'b0100,
    Q_DENIED  = 4'b1000
  } q_state_e;

  q_state_e state_q;
  q_state_e state_d;
  logic     qreqn_sync;
  logic     request;
  logic     accept_ok;
  logic     qacceptn_q;
  logic     qdeny_q;
  logic     active_q;

  // request synchronizer
  msa_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_request_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (qreqn),
      .q    (qreqn_sync)
  );

  assign request   = ~qreqn_sync;

  // accept or deny
  assign accept_ok = quiescent & ~apb_busy & ~stream_valid;

  always_comb begin
    state_d = state_q;
    case (state_q)
      Q_RUN:     if (request) state_d = accept_ok ? Q_STOPPED : Q_DENIED;
      Q_STOPPED: if (!request) state_d = Q_EXIT;
      Q_EXIT:    state_d = Q_RUN;
      Q_DENIED:  if (!request) state_d = Q_RUN;
      default:   state_d = Q_RUN;
    endcase
  end

  assign deny_event = (state_q == Q_RUN) & request & ~accept_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= Q_RUN;
      qacceptn_q <= 1'b1;
      qdeny_q    <= 1'b0;
    end else begin
      state_q    <= state_d;
      qacceptn_q <= ~(state_d inside {Q_STOPPED, Q_EXIT});
      qdeny_q    <= state_d == Q_DENIED;
    end
  end

  // activity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= ~quiescent;
    end
  end

  // outputs
  // The clock controller may stop this clock once a request is accepted, so the two wake sources
  // reach qactive without a register. Registered, they could never raise it while stopped.
  assign stopped  = state_q == Q_STOPPED;
  assign qacceptn = qacceptn_q;
  assign qdeny    = qdeny_q;
  assign qactive  = stream_valid | apb_busy | active_q;

  // assertions
  a_state_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot(state_q));

  a_accept_deny_exclusive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(qdeny_q && !qacceptn_q));

  a_accept_only_quiescent :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      state_q == Q_RUN && state_d == Q_STOPPED |-> accept_ok);

  a_accept_rises_after_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && state_q == Q_EXIT |-> !qacceptn_q ##1 qacceptn_q);

  a_request_held_in_exit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) state_q == Q_EXIT |-> !request);

endmodule
