module msa_apb_bfm (
    input  logic                clk,
    output msa_pkg::msa_apb_req_t req,
    input  msa_pkg::msa_apb_rsp_t rsp
);
  import msa_pkg::*;
  import msa_tb_pkg::*;

  int unsigned wait_limit = 20000;
  int unsigned last_wait_states;
  bit busy;

  initial req = '0;

  task automatic setup(bit write, logic [MSA_APB_ADDR_W-1:0] addr, logic [31:0] wdata, logic [3:0] strb);
    req.paddr <= addr;
    req.pprot <= 3'b000;
    req.psel <= 1'b1;
    req.penable <= 1'b0;
    req.pwrite <= write;
    req.pwdata <= write ? wdata : 32'h0;
    req.pstrb <= write ? strb : 4'h0;
  endtask

  // one transfer; the setup phase is driven at the next clock edge, or at this one when immediate
  task automatic transfer(bit write, logic [MSA_APB_ADDR_W-1:0] addr, logic [31:0] wdata, logic [3:0] strb,
                          output logic [31:0] rdata, output bit slverr, input bit immediate = 0);
    int waits = 0;
    busy = 1;
    if (!immediate) @(posedge clk);
    setup(write, addr, wdata, strb);
    @(posedge clk);
    req.penable <= 1'b1;
    @(posedge clk);
    while (rsp.pready !== 1'b1) begin
      waits++;
      if (waits == wait_limit) begin
        tb_error($sformatf("APB %s of %03h got no PREADY in %0d clocks", write ? "write" : "read", addr,
                           wait_limit));
        break;
      end
      @(posedge clk);
    end
    last_wait_states = waits;
    rdata = rsp.prdata;
    slverr = rsp.pslverr;
    req.psel <= 1'b0;
    req.penable <= 1'b0;
    busy = 0;
  endtask

  task automatic write(logic [MSA_APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    transfer(1, addr, data, strb, rdata, slverr);
    tb_check(!slverr, $sformatf("APB write of %03h ended with PSLVERR", addr));
  endtask

  task automatic read(logic [MSA_APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(0, addr, 32'h0, 4'h0, data, slverr);
    tb_check(!slverr, $sformatf("APB read of %03h ended with PSLVERR", addr));
    tb_check(!$isunknown(data), $sformatf("APB read of %03h returned unknown bits", addr));
  endtask

  task automatic read_expect(logic [MSA_APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    tb_check((data & mask) === (expected & mask),
             $sformatf("APB read of %03h: expected %08h, seen %08h (mask %08h)", addr, expected, data, mask));
  endtask

  task automatic expect_error(bit write, logic [MSA_APB_ADDR_W-1:0] addr);
    logic [31:0] data;
    bit slverr;
    transfer(write, addr, 32'hA5A5_5A5A, 4'hF, data, slverr);
    tb_check(slverr, $sformatf("APB %s of %03h: PSLVERR expected", write ? "write" : "read", addr));
    if (!write) tb_check(data === 32'h0, $sformatf("APB read of %03h with PSLVERR returned %08h", addr, data));
  endtask

  // back-to-back reads with PSEL held high from the first setup to the last access
  task automatic read_chain(logic [MSA_APB_ADDR_W-1:0] addr, int count);
    busy = 1;
    @(posedge clk);
    for (int i = 0; i < count; i++) begin
      int waits = 0;
      setup(0, addr, 32'h0, 4'h0);
      @(posedge clk);
      req.penable <= 1'b1;
      @(posedge clk);
      while (rsp.pready !== 1'b1 && waits < wait_limit) begin
        waits++;
        @(posedge clk);
      end
      tb_check(waits < wait_limit, $sformatf("APB read of %03h got no PREADY", addr));
    end
    req.psel <= 1'b0;
    req.penable <= 1'b0;
    busy = 0;
  endtask

  a_rsp_known : assert property (@(posedge clk) req.psel && req.penable |-> !$isunknown(rsp.pready))
    else tb_error("PREADY unknown in an access phase");
  a_err_known : assert property (@(posedge clk) req.psel && req.penable && rsp.pready |->
                                 !$isunknown(rsp.pslverr))
    else tb_error("PSLVERR unknown at the end of a transfer");
endmodule
