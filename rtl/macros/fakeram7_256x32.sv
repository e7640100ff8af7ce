// Simulation model of the 256 x 32 single-port RAM macro

`ifndef SYNTHESIS

module fakeram7_256x32 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [ 8-1:0] addr_in,
    input  logic [32-1:0] wd_in,
    output logic [32-1:0] rd_out
);

  nd_model_sram #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

`endif
