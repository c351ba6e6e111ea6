module tb_gate_reset;
  import msa_pkg::*;

`ifdef MSA_TB_COMPANION
  localparam bit FRONT = 1'b0;
  localparam int unsigned OUT_W = MSA_COMP_OUT_W;
  localparam logic [31:0] ID_VALUE = MSA_ID_COMPANION;
`else
  localparam bit FRONT = 1'b1;
  localparam int unsigned OUT_W = MSA_FRONT_OUT_W;
  localparam logic [31:0] ID_VALUE = MSA_ID_FRONT;
`endif
  localparam int unsigned HALF_PERIOD = 870;
  localparam int unsigned ASSERT_EDGES = 3;
  localparam int unsigned RESET_CLOCKS = 8;
  localparam int unsigned RELEASE_EDGES = 2;
  localparam int unsigned WATCH_CLOCKS = 64;
  localparam int unsigned PREADY_LIMIT = 8;

  logic                     aclk = 1'b0;
  logic                     aresetn;
  logic                     presetn;
  logic         [     47:0] s_tdata;
  logic         [      1:0] s_tuser;
  logic                     s_tlast;
  logic                     s_tvalid;
  logic                     s_tready;
  logic         [OUT_W-1:0] m_tdata;
  logic                     m_tuser;
  logic                     m_tlast;
  logic                     m_tvalid;
  logic                     m_tready;
  msa_apb_req_t             apb_req;
  msa_apb_rsp_t             apb_rsp;
  msa_axi_req_t             axi_req;
  msa_axi_rsp_t             axi_rsp;
  logic                     qreqn;
  logic                     qacceptn;
  logic                     qdeny;
  logic                     qactive;
  logic                     irq;

  // no parameter overrides, so the same instance takes the RTL or a netlist
  `include "tb_gate_dut.svh"

  always #(HALF_PERIOD) aclk = ~aclk;

  // control outputs and their names, in one order
  localparam int unsigned NUM_CONTROLS = 13;
  localparam string CONTROL_NAMES[NUM_CONTROLS] = '{
      "s_axis_tready",
      "m_axis_tvalid",
      "qacceptn",
      "qdeny",
      "qactive",
      "irq",
      "pready",
      "pslverr",
      "axi aw_valid",
      "axi w_valid",
      "axi b_ready",
      "axi ar_valid",
      "axi r_ready"
  };
  localparam int unsigned NUM_CHECKED = FRONT ? NUM_CONTROLS : NUM_CONTROLS - 5;

  logic [NUM_CONTROLS-1:0] controls;
  assign controls = {
    axi_req.r_ready,
    axi_req.ar_valid,
    axi_req.b_ready,
    axi_req.w_valid,
    axi_req.aw_valid,
    apb_rsp.pslverr,
    apb_rsp.pready,
    irq,
    qactive,
    qdeny,
    qacceptn,
    m_tvalid,
    s_tready
  };

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR at clock %0d: %s", cycle, message);
    end
  endfunction

  function automatic void check_known(string phase);
    for (int n = 0; n < NUM_CHECKED; n++) begin
      string name = CONTROL_NAMES[n];
      check(!$isunknown(controls[n]), $sformatf("%s is %b %s", name, controls[n], phase));
    end
  endfunction

  function automatic void check_value(logic actual, logic expected, string name, string phase);
    string message = $sformatf("%s is %b %s, expected %b", name, actual, phase, expected);
    check(actual === expected, message);
  endfunction

  function automatic void check_axi_idle(string phase);
    if (!FRONT) return;
    check_value(axi_req.aw_valid, 1'b0, "axi aw_valid", phase);
    check_value(axi_req.w_valid, 1'b0, "axi w_valid", phase);
    check_value(axi_req.b_ready, 1'b0, "axi b_ready", phase);
    check_value(axi_req.ar_valid, 1'b0, "axi ar_valid", phase);
    check_value(axi_req.r_ready, 1'b0, "axi r_ready", phase);
  endfunction

  always @(posedge aclk) cycle <= cycle + 1;

  task automatic apb_read(logic [MSA_APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic slverr, output bit answered);
    int waits = 0;
    @(negedge aclk);
    apb_req.paddr = addr;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    @(negedge aclk);
    apb_req.penable = 1'b1;
    answered = 1'b0;
    while (!answered && waits < PREADY_LIMIT) begin
      #1;
      check_known("during an APB read");
      answered = (apb_rsp.pready === 1'b1);
      if (!answered) begin
        @(negedge aclk);
        waits++;
      end
    end
    data   = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(posedge aclk);
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  initial begin
    logic [31:0] id;
    logic slverr;
    bit answered;

    // inputs idle and both reset pins low from the start, every register unknown
    aresetn = 1'b0;
    presetn = 1'b0;
    qreqn = 1'b1;
    s_tdata = '0;
    s_tuser = '0;
    s_tlast = 1'b0;
    s_tvalid = 1'b0;
    m_tready = 1'b1;
    apb_req = '0;
    axi_rsp = '0;

    // The assertion reaches the registers on the third edge, so the design's own assertions of an
    // RTL run are switched on only then.
    $assertoff;
    repeat (ASSERT_EDGES) @(posedge aclk);
    $asserton;
    for (int n = ASSERT_EDGES; n < RESET_CLOCKS; n++) begin
      #1;
      check_known("in reset");
      check_value(s_tready, 1'b0, "s_axis_tready", "in reset");
      check_value(m_tvalid, 1'b0, "m_axis_tvalid", "in reset");
      check_value(apb_rsp.pready, 1'b0, "pready", "in reset");
      check_axi_idle("in reset");
      @(posedge aclk);
    end

    @(negedge aclk);
    aresetn = 1'b1;
    presetn = 1'b1;
    repeat (RELEASE_EDGES) @(posedge aclk);
    for (int n = 0; n < WATCH_CLOCKS; n++) begin
      #1;
      check_known("after release");
      check_value(m_tvalid, 1'b0, "m_axis_tvalid", "after release");
      check_value(qacceptn, 1'b1, "qacceptn", "after release");
      check_value(qdeny, 1'b0, "qdeny", "after release");
      check_value(irq, 1'b0, "irq", "after release");
      check_axi_idle("after release");
      @(posedge aclk);
    end
    #1;
    check_value(s_tready, 1'b1, "s_axis_tready", "after release");
    check_value(qactive, 1'b0, "qactive", "with the block idle since the release");

    // one register read through the released APB port
    apb_read(MSA_REG_ID, id, slverr, answered);
    check(answered, $sformatf("no PREADY in %0d clocks on a read of ID", PREADY_LIMIT));
    check(id === ID_VALUE, $sformatf("ID reads %08h, expected %08h", id, ID_VALUE));
    check(slverr === 1'b0, $sformatf("PSLVERR is %b on a read of ID", slverr));
    repeat (4) begin
      @(posedge aclk);
      #1;
      check_known("after the read");
    end

    $display("%s variant: %0d control outputs, checks %0d, errors %0d",
             FRONT ? "front" : "companion", NUM_CHECKED, checks, errors);
    if (errors == 0 && checks != 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end
endmodule
