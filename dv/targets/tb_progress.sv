// Progress lines of a long run, with the wall-clock time since its start
module tb_progress
  import nd_pkg::CyclesPerCrossing;
(
    input logic clk_i
);

  import "DPI-C" function real tb_wall_seconds();
  import "DPI-C" function real tb_cpu_seconds();
  import "DPI-C" function real tb_resident_mb();
  import "DPI-C" function real tb_heap_mb();
  import "DPI-C" function real tb_model_mb();

  // Crossings between two lines, +progress_every=N to change
  longint unsigned every = 24000;
  longint unsigned cycles = 0;

  initial begin
    int crossings;
    if ($value$plusargs("progress_every=%d", crossings) && crossings > 0)
      every = CyclesPerCrossing * longint'(crossings);
    void'(tb_wall_seconds());
    void'(tb_cpu_seconds());
  end

  always @(posedge clk_i) begin
    cycles++;
    if (cycles % every == 0) begin
      $display(
          "progress: %0d crossings after %0.1f s, %0.1f s of CPU, resident %0.0f MB, heap %0.0f MB, model tables %0.1f MB",
          cycles / CyclesPerCrossing, tb_wall_seconds(), tb_cpu_seconds(), tb_resident_mb(),
          tb_heap_mb(), tb_model_mb());
      $fflush();
    end
  end

endmodule
