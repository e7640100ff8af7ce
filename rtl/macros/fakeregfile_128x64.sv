// Simulation model of the 128 x 64 register file macro

`ifndef SYNTHESIS

module fakeregfile_128x64 (
    input  logic          rclk,
    input  logic          ren_in,
    input  logic [ 7-1:0] raddr_in,
    output logic [64-1:0] rdata_out,
    input  logic          wclk,
    input  logic          wen_in,
    input  logic [ 7-1:0] waddr_in,
    input  logic [64-1:0] wdata_in,
    input  logic [64-1:0] wmask_in
);

  nd_model_regfile #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

`endif
