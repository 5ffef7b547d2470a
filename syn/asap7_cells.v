// Ports of the library cells that the RTL instantiates, for tools that read the RTL without the library
module ICGx2_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);
endmodule
