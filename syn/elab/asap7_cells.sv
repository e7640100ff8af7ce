// Port declarations of the ASAP7 cells that the RTL instantiates by name

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
endmodule
