// RAM wrappers at sizes that map to each macro and at a flop size, each under
// random traffic against its own array model.

module tb_ram_macros;

  localparam int unsigned Checkers = 8;

  logic clk;
  logic rst_n;
  logic [Checkers-1:0] done;
  int unsigned errors[Checkers];

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Two-port: 128 x 64 macros in 8 banks of 2, 32 x 46 macros in 2 banks of
  // 3, 64 x 64 macros in 1 bank of 2, and flops
  tb_ram_1r1w_check #(
      .WIDTH(67),
      .DEPTH(1024)
  ) u_1r1w_regfile_128 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(50)
  ) u_1r1w_regfile_32 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_ram_1r1w_check #(
      .WIDTH(80),
      .DEPTH(64)
  ) u_1r1w_regfile_64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_ram_1r1w_check #(
      .WIDTH(8),
      .DEPTH(6)
  ) u_1r1w_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // Single-port: 256 x 32 macros in 4 banks of 2, 2048 x 39 macros in 2 banks
  // of 2, 64 x 21 macros in 2 banks of 5, and flops
  tb_ram_1rw_check #(
      .WIDTH(64),
      .DEPTH(1024)
  ) u_1rw_ram_256 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  tb_ram_1rw_check #(
      .WIDTH(40),
      .DEPTH(4096)
  ) u_1rw_ram_2048 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_ram_1rw_check #(
      .WIDTH(100),
      .DEPTH(100)
  ) u_1rw_ram_64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  tb_ram_1rw_check #(
      .WIDTH(8),
      .DEPTH(6)
  ) u_1rw_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  initial begin
    int unsigned total;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      wait (done == '1);
      begin
        repeat (100_000) @(posedge clk);
        $fatal(1, "watchdog: the checkers did not finish");
      end
    join_any
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED, %0d errors", total);
    $finish;
  end

endmodule
