// Self-checking test of nd_fifo and nd_tmr_reg against models kept in the testbench

module tb_common;

  localparam int unsigned FifoWidth = 16;
  localparam int unsigned FifoDepth = 5;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned TmrWidth = 12;
  localparam logic [TmrWidth-1:0] TmrResetValue = 12'hA5C;
  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  int unsigned errors;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // FIFO under test
  logic fifo_flush;
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [FifoWidth-1:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [FifoWidth-1:0] fifo_out_data;
  logic [FifoCountWidth-1:0] fifo_count;

  nd_fifo #(
      .WIDTH(FifoWidth),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (fifo_flush),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in_data),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out_data),
      .count_o    (fifo_count)
  );

  // TMR register under test
  logic tmr_write;
  logic [TmrWidth-1:0] tmr_wdata;
  logic [TmrWidth-1:0] tmr_q;
  logic tmr_corrected;

  nd_tmr_reg #(
      .WIDTH      (TmrWidth),
      .RESET_VALUE(TmrResetValue)
  ) u_tmr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .write_i    (tmr_write),
      .wdata_i    (tmr_wdata),
      .q_o        (tmr_q),
      .corrected_o(tmr_corrected)
  );

  // Reference state
  logic [FifoWidth-1:0] fifo_model[$];
  int unsigned fifo_pushes;
  int unsigned fifo_pops;
  int unsigned fifo_full_cycles;
  logic [TmrWidth-1:0] tmr_model;
  int unsigned tmr_flips;
  int unsigned tmr_corrections;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Upset one copy
  // A force and release in the same step leaves the flop holding the flipped
  // value until its next clock edge, as a real upset would.
  logic [TmrWidth-1:0] upset;

  task automatic flip_copy(input int unsigned copy, input int unsigned bit_index);
    case (copy)
      0: begin
        upset = u_tmr.gen_copy[0].u_copy.value_q ^ (TmrWidth'(1) << bit_index);
        force u_tmr.gen_copy[0].u_copy.value_q = upset;
        release u_tmr.gen_copy[0].u_copy.value_q;
      end
      1: begin
        upset = u_tmr.gen_copy[1].u_copy.value_q ^ (TmrWidth'(1) << bit_index);
        force u_tmr.gen_copy[1].u_copy.value_q = upset;
        release u_tmr.gen_copy[1].u_copy.value_q;
      end
      default: begin
        upset = u_tmr.gen_copy[2].u_copy.value_q ^ (TmrWidth'(1) << bit_index);
        force u_tmr.gen_copy[2].u_copy.value_q = upset;
        release u_tmr.gen_copy[2].u_copy.value_q;
      end
    endcase
    tmr_flips++;
  endtask

  // Scoreboard, sampled before each edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (32'(fifo_count) != fifo_model.size()) begin
        fail($sformatf("fifo count %0d, model %0d", fifo_count, fifo_model.size()));
      end
      if (fifo_out_valid != (fifo_model.size() != 0)) begin
        fail($sformatf("fifo out_valid %0b with %0d stored", fifo_out_valid, fifo_model.size()));
      end
      if (fifo_in_ready != (fifo_model.size() < FifoDepth)) begin
        fail($sformatf("fifo in_ready %0b with %0d stored", fifo_in_ready, fifo_model.size()));
      end
      if (!fifo_in_ready) begin
        fifo_full_cycles++;
      end

      if (fifo_out_valid && fifo_out_ready && fifo_model.size() != 0) begin
        if (fifo_out_data !== fifo_model[0]) begin
          fail($sformatf("fifo data %h, model %h", fifo_out_data, fifo_model[0]));
        end
        void'(fifo_model.pop_front());
        fifo_pops++;
      end
      if (fifo_flush) begin
        fifo_model.delete();
      end else if (fifo_in_valid && fifo_in_ready) begin
        fifo_model.push_back(fifo_in_data);
        fifo_pushes++;
      end

      if (tmr_q !== tmr_model) begin
        fail($sformatf("tmr q %h, model %h", tmr_q, tmr_model));
      end
      if (tmr_corrected) begin
        tmr_corrections++;
      end
      if (tmr_write) begin
        tmr_model = tmr_wdata;
      end
    end
  end

  // Stimulus, driven on the falling edge
  initial begin
    int unsigned in_percent;
    int unsigned out_percent;
    int unsigned phase_cycles;

    errors = 0;
    fifo_pushes = 0;
    fifo_pops = 0;
    fifo_full_cycles = 0;
    tmr_flips = 0;
    tmr_corrections = 0;
    tmr_model = TmrResetValue;
    rst_n = 1'b0;
    fifo_flush = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    fifo_out_ready = 1'b0;
    tmr_write = 1'b0;
    tmr_wdata = '0;
    in_percent = 50;
    out_percent = 50;
    phase_cycles = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Change the traffic mix every few hundred cycles
      if (phase_cycles == 0) begin
        in_percent   = $urandom_range(10, 100);
        out_percent  = $urandom_range(10, 100);
        phase_cycles = $urandom_range(50, 400);
      end
      phase_cycles--;

      // Hold data while a push is refused
      if (!(fifo_in_valid && !fifo_in_ready) || fifo_flush) begin
        fifo_in_valid = ($urandom_range(99) < in_percent);
        fifo_in_data  = FifoWidth'($urandom);
      end
      fifo_out_ready = ($urandom_range(99) < out_percent);
      fifo_flush = ($urandom_range(999) < 3);

      tmr_write = ($urandom_range(99) < 5);
      tmr_wdata = TmrWidth'($urandom);
      if (!tmr_write && $urandom_range(99) < 10) begin
        flip_copy($urandom_range(2), $urandom_range(TmrWidth - 1));
      end
    end

    @(negedge clk);
    fifo_in_valid = 1'b0;
    fifo_out_ready = 1'b0;
    fifo_flush = 1'b0;
    tmr_write = 1'b0;
    repeat (2) @(negedge clk);

    // Every upset must have been seen and repaired exactly once
    if (tmr_corrections != tmr_flips) begin
      fail($sformatf("tmr corrections %0d, flips %0d", tmr_corrections, tmr_flips));
    end
    if (fifo_pushes < Cycles / 10 || fifo_pops < Cycles / 10 || fifo_full_cycles == 0) begin
      fail($sformatf(
           "fifo traffic too thin: %0d pushes, %0d pops, %0d full cycles",
           fifo_pushes,
           fifo_pops,
           fifo_full_cycles
           ));
    end
    if (tmr_flips == 0) begin
      fail("no tmr upset injected");
    end

    $display("fifo: %0d pushes, %0d pops, %0d full cycles", fifo_pushes, fifo_pops,
             fifo_full_cycles);
    $display("tmr: %0d upsets, %0d corrections", tmr_flips, tmr_corrections);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
