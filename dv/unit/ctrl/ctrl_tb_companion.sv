`timescale 1ns / 1ps

module tb_companion;

  tb #(.ID_VALUE(msa_pkg::MSA_ID_COMPANION)) u_tb ();

endmodule
