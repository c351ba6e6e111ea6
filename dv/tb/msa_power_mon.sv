module msa_ram_sp_mon (
    input logic clk,
    input logic sleep,
    input logic ce
);
  import msa_tb_pkg::*;

  int index = -1;

  initial begin
    index = power_register($sformatf("%m"), POWER_RAM_SP);
    power_asleep_now[index] = (sleep === 1'b1);
  end

  always @(sleep) if (index >= 0) power_asleep_now[index] = (sleep === 1'b1);

  always @(posedge clk) begin
    if (ce === 1'b1) begin
      power_count(index);
    end
  end
endmodule

module msa_ram_1r1w_mon (
    input logic clk,
    input logic sleep,
    input logic re,
    input logic we
);
  import msa_tb_pkg::*;

  int index = -1;

  initial begin
    index = power_register($sformatf("%m"), POWER_RAM_1R1W);
    power_asleep_now[index] = (sleep === 1'b1);
  end

  always @(sleep) if (index >= 0) power_asleep_now[index] = (sleep === 1'b1);

  always @(posedge clk) begin
    if (re === 1'b1 || we === 1'b1) begin
      power_count(index);
    end
  end
endmodule

module msa_clk_gate_mon (
    input logic clk,
    input logic en
);
  import msa_tb_pkg::*;

  int index = -1;

  // clocks that a test marks, through a hierarchical reference, as ones in which the gate must be
  // closed, and those of them with the gate enabled
  bit watch = 1'b0;
  longint unsigned watched = 0;
  longint unsigned watched_enabled = 0;

  initial index = power_register($sformatf("%m"), POWER_CLK_GATE);

  always @(posedge clk) begin
    if (en === 1'b1) begin
      power_count(index);
    end
    if (watch) begin
      watched++;
      if (en === 1'b1) watched_enabled++;
    end
  end
endmodule

// An enable of plain registers, counted like a clock gate. It is sampled on the testbench clock,
// because the bound module's own clock name is not part of the top's interface.
module msa_enable_mon (
    input logic clk,
    input logic en
);
  import msa_tb_pkg::*;

  int index = -1;

  initial index = power_register($sformatf("%m"), POWER_CLK_GATE);

  always @(posedge clk) begin
    if (en === 1'b1) begin
      power_count(index);
    end
  end
endmodule
