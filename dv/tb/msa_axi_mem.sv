module msa_axi_mem (
    input  logic                  clk,
    input  logic                  rst_n,
    input  msa_pkg::msa_axi_req_t req,
    output msa_pkg::msa_axi_rsp_t rsp
);
  import msa_pkg::*;
  import msa_tb_pkg::*;

  int unsigned latency_min = 50;
  int unsigned latency_max = 1000;
  int unsigned ready_permille = 900;
  int unsigned beat_permille = 950;
  int read_error_burst = -1;
  int write_error_burst = -1;

  typedef struct {
    logic [MSA_AXI_ID_W-1:0] id;
    logic [31:0]             addr;
    int                      len;
    longint unsigned         due;
    bit                      error;
  } burst_t;

  typedef struct {
    logic [MSA_AXI_DATA_W-1:0] data;
    logic [MSA_AXI_STRB_W-1:0] strb;
    logic                      last;
  } wbeat_t;

  byte unsigned memory[longint unsigned];
  burst_t read_q[16][$];
  burst_t aw_q[$];
  wbeat_t w_q[$];
  burst_t b_q[16][$];
  int read_bursts;
  int write_bursts;
  int r_id;
  int r_beat;
  bit r_busy;
  bit b_busy;
  int b_id;
  int w_beat;

  function automatic longint unsigned due_time();
    return cycle + longint'($urandom_range(latency_min, latency_max));
  endfunction

  function automatic void check_ax(msa_axi_ax_t ax, string channel);
    int bytes = (int'(ax.len) + 1) * 16;
    tb_check(ax.burst == MSA_AXI_BURST_INCR, $sformatf("AXI %s burst type %0d", channel, ax.burst));
    tb_check(ax.size == 3'd4, $sformatf("AXI %s size %0d", channel, ax.size));
    tb_check(ax.len <= 8'd15, $sformatf("AXI %s length %0d beats", channel, ax.len + 1));
    tb_check(ax.addr[3:0] == 4'h0, $sformatf("AXI %s address %08h not aligned", channel, ax.addr));
    tb_check(int'(ax.addr[11:0]) + bytes <= 4096,
             $sformatf("AXI %s burst at %08h of %0d bytes crosses 4 KB", channel, ax.addr, bytes));
    tb_check(ax.lock == 0 && ax.cache == 0 && ax.prot == 0 && ax.qos == 0,
             $sformatf("AXI %s lock, cache, prot or qos not zero", channel));
  endfunction

  function automatic logic [127:0] read_word(logic [31:0] addr);
    logic [127:0] word;
    for (int i = 0; i < 16; i++) begin
      longint unsigned a = longint'(addr) + i;
      word[8*i+:8] = memory.exists(a) ? memory[a] : 8'h00;
    end
    return word;
  endfunction

  initial rsp = '0;

  always @(posedge clk) begin
    msa_axi_rsp_t next;
    next = rsp;
    if (!rst_n) begin
      foreach (read_q[i]) read_q[i].delete();
      foreach (b_q[i]) b_q[i].delete();
      aw_q.delete();
      w_q.delete();
      r_busy = 0;
      b_busy = 0;
      w_beat = 0;
      axi_writes_outstanding = 0;
      next = '0;
    end else begin
      if (req.ar_valid || req.aw_valid || req.w_valid) axi_requests++;

      // read address
      if (req.ar_valid && rsp.ar_ready) begin
        burst_t burst;
        check_ax(req.ar, "read");
        burst.id = req.ar.id;
        burst.addr = req.ar.addr;
        burst.len = int'(req.ar.len);
        burst.due = due_time();
        burst.error = (read_bursts == read_error_burst);
        read_bursts++;
        read_q[burst.id].push_back(burst);
      end
      next.ar_ready = $urandom_range(0, 999) < ready_permille;

      // read data, whole bursts, in any order between ids
      if (r_busy && rsp.r_valid && req.r_ready) begin
        axi_read_bytes += 16;
        if (r_beat == read_q[r_id][0].len) begin
          void'(read_q[r_id].pop_front());
          r_busy = 0;
        end else r_beat++;
      end
      if (!r_busy) begin
        int ready_ids[$];
        for (int id = 0; id < 16; id++)
          if (read_q[id].size() != 0 && read_q[id][0].due <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() != 0) begin
          r_id = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
          r_beat = 0;
          r_busy = 1;
        end
      end
      // a beat on offer stays until it is taken
      if (r_busy && (!rsp.r_valid || req.r_ready)) begin
        automatic burst_t burst = read_q[r_id][0];
        next.r_valid = $urandom_range(0, 999) < beat_permille;
        next.r.id = burst.id;
        next.r.data = read_word(burst.addr + 32'(16 * r_beat));
        next.r.resp = burst.error ? 2'b10 : 2'b00;
        next.r.last = (r_beat == burst.len);
      end
      if (!r_busy) next.r_valid = 1'b0;

      // write address and data, data in address order
      if (req.aw_valid && rsp.aw_ready) begin
        burst_t burst;
        check_ax(req.aw, "write");
        burst.id = req.aw.id;
        burst.addr = req.aw.addr;
        burst.len = int'(req.aw.len);
        burst.error = (write_bursts == write_error_burst);
        write_bursts++;
        aw_q.push_back(burst);
        axi_writes_outstanding++;
      end
      next.aw_ready = $urandom_range(0, 999) < ready_permille;
      if (req.w_valid && rsp.w_ready) begin
        wbeat_t beat;
        beat.data = req.w.data;
        beat.strb = req.w.strb;
        beat.last = req.w.last;
        w_q.push_back(beat);
      end
      next.w_ready = $urandom_range(0, 999) < ready_permille;
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        automatic wbeat_t beat = w_q.pop_front();
        automatic burst_t burst = aw_q[0];
        for (int i = 0; i < 16; i++) begin
          if (beat.strb[i]) begin
            memory[longint'(burst.addr) + 16 * w_beat + i] = beat.data[8*i+:8];
            axi_write_bytes++;
          end
        end
        tb_check(beat.last == (w_beat == burst.len),
                 $sformatf("AXI WLAST %0d on beat %0d of a %0d-beat burst", beat.last, w_beat, burst.len + 1));
        if (w_beat == burst.len) begin
          burst.due = due_time();
          b_q[burst.id].push_back(burst);
          void'(aw_q.pop_front());
          w_beat = 0;
        end else w_beat++;
      end

      // write response
      if (b_busy && rsp.b_valid && req.b_ready) begin
        void'(b_q[b_id].pop_front());
        b_busy = 0;
        axi_writes_outstanding--;
      end
      if (!b_busy) begin
        int ready_ids[$];
        for (int id = 0; id < 16; id++)
          if (b_q[id].size() != 0 && b_q[id][0].due <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() != 0) begin
          b_id = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
          b_busy = 1;
        end
      end
      next.b_valid = b_busy;
      if (b_busy) begin
        next.b.id = 4'(b_id);
        next.b.resp = b_q[b_id][0].error ? 2'b10 : 2'b00;
      end
    end
    rsp <= next;
  end

  // requests hold until accepted
  a_ar_hold : assert property (@(posedge clk) disable iff (!rst_n) req.ar_valid && !rsp.ar_ready |=>
                               req.ar_valid && $stable(req.ar))
    else tb_error("AXI AR changed before it was accepted");
  a_aw_hold : assert property (@(posedge clk) disable iff (!rst_n) req.aw_valid && !rsp.aw_ready |=>
                               req.aw_valid && $stable(req.aw))
    else tb_error("AXI AW changed before it was accepted");
  a_w_hold : assert property (@(posedge clk) disable iff (!rst_n) req.w_valid && !rsp.w_ready |=>
                              req.w_valid && $stable(req.w))
    else tb_error("AXI W changed before it was accepted");
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
                             !$isunknown({req.ar_valid, req.aw_valid, req.w_valid, req.r_ready, req.b_ready}))
    else tb_error("AXI master handshake unknown");
endmodule
