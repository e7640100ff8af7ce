// Random-stimulus run of the nd_fifo proof harness, so its properties are also checked in simulation

module tb_formal_fifo;

  localparam int unsigned Width = 4;
  localparam int unsigned Depth = 3;
  localparam int unsigned Cycles = 20000;

  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             in_valid;
  logic [Width-1:0] in_data;
  logic             out_ready;
  logic             watch;

  formal_fifo #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .out_ready_i(out_ready),
      .watch_i    (watch)
  );

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // States reached
  int unsigned full_cycles;
  int unsigned watched;

  initial begin
    full_cycles = 0;
    watched = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      full_cycles += !harness.in_ready;
      watched += harness.watch_leaves;
    end
  end

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    watch = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Busy and idle phases, so the FIFO runs both full and empty
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      flush = ($urandom_range(199) == 0);
      in_valid = ($urandom_range(3) < ((cycle / 500) % 2 == 0 ? 3 : 1));
      in_data = Width'($urandom);
      out_ready = ($urandom_range(3) < ((cycle / 500) % 2 == 0 ? 1 : 3));
      watch = ($urandom_range(3) == 0);
    end

    $display("full cycles %0d, watched items %0d", full_cycles, watched);
    if ((full_cycles == 0) || (watched == 0)) begin
      $error("stimulus did not fill the FIFO or follow an item through it");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
