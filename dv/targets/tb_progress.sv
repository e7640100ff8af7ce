// Progress lines of a long run, with the wall-clock time since its start
module tb_progress (
    input logic clk_i
);

  import "DPI-C" function real tb_wall_seconds();

  localparam longint unsigned Every = 24000;

  longint unsigned cycles = 0;

  always @(posedge clk_i) begin
    cycles++;
    if (cycles % Every == 0) begin
      $display("progress: %0d crossings after %0.1f s", cycles / 12, tb_wall_seconds());
      $fflush();
    end
  end

endmodule
