// ports of the ASAP7 cells that the RTL instantiates, for checks that read no cell library

module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);
endmodule
