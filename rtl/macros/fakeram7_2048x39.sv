// Simulation model of the 2048 x 39 single-port RAM macro

`ifndef SYNTHESIS

module fakeram7_2048x39 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [11-1:0] addr_in,
    input  logic [39-1:0] wd_in,
    output logic [39-1:0] rd_out
);

  nd_model_sram #(
      .WIDTH(39),
      .DEPTH(2048)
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
