// Payload buffer against a queue, under random and bursty traffic

module tb_payload_buffer;

  import nd_pkg::*;

  localparam int unsigned PhaseCycles = 20000;
  localparam longint unsigned WatchdogCycles = 400000;
  localparam int unsigned QueueSlack = 5;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  logic in_valid;
  logic in_ready;
  nd_payload_t in_payload;
  logic out_valid;
  logic out_ready;
  nd_payload_t out_payload;
  logic empty;
  logic full;

  nd_payload_buffer u_buffer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_payload_i (in_payload),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready),
      .out_payload_o(out_payload),
      .empty_o      (empty),
      .full_o       (full)
  );

  // Driver: a payload is held until taken
  int unsigned in_percent;
  int unsigned out_percent;
  logic in_taken;
  longint unsigned sequence_number;

  function automatic nd_payload_t make_payload(input longint unsigned number);
    nd_payload_t payload;
    payload.stream_start = number[0];
    payload.lanes = nd_lane_code_e'(int'(number[2:1]) % 3);
    payload.source_field = number[3];
    payload.data = {number[31:0], 32'($urandom)};
    return payload;
  endfunction

  always @(posedge clk) begin
    in_taken <= rst_n && in_valid && in_ready;
  end

  always @(negedge clk) begin
    if (in_valid && !in_taken) begin
      in_valid <= 1'b1;
    end else if (rst_n && ($urandom_range(99) < in_percent)) begin
      in_valid   <= 1'b1;
      in_payload <= make_payload(sequence_number);
      sequence_number++;
    end else begin
      in_valid <= 1'b0;
    end
    out_ready <= ($urandom_range(99) < out_percent);
  end

  // Reference queue
  nd_payload_t model_q[$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned starved_cycles;
  bit count_starved;

  always @(posedge clk) begin
    if (rst_n) begin
      check(empty == (model_q.size() == 0), $sformatf(
            "empty_o %b with %0d payloads held", empty, model_q.size()));
      check(in_ready || (model_q.size() >= PayloadBufferDepth), $sformatf(
            "not ready with only %0d payloads held", model_q.size()));
      check(model_q.size() <= PayloadBufferDepth + QueueSlack, "more payloads held than fit");
      check(full == !in_ready, "full_o differs from in_ready_o");
      if (full) begin
        full_cycles++;
      end
      if (count_starved && !out_valid && (model_q.size() > 1)) begin
        starved_cycles++;
      end
      if (out_valid && out_ready) begin
        check(model_q.size() > 0, "payload out of an empty buffer");
        if (model_q.size() > 0) begin
          check(out_payload == model_q[0], $sformatf(
                "payload %h, expected %h", out_payload, model_q[0]));
          void'(model_q.pop_front());
        end
        pops++;
      end
      if (in_valid && in_ready) begin
        model_q.push_back(in_payload);
        pushes++;
      end
    end
  end

  task automatic run_phase(input int unsigned in_chance, input int unsigned out_chance,
                           input int unsigned cycles);
    in_percent  = in_chance;
    out_percent = out_chance;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    in_valid = 1'b0;
    in_payload = '0;
    out_ready = 1'b0;
    in_percent = 0;
    out_percent = 0;
    sequence_number = 0;
    count_starved = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase(50, 50, PhaseCycles);
    run_phase(90, 20, PhaseCycles);
    check(full_cycles > 0, "buffer never filled");
    run_phase(50, 50, PhaseCycles);
    run_phase(30, 90, PhaseCycles);
    for (int unsigned burst = 0; burst < 200; burst++) begin
      run_phase(100, 0, $urandom_range(12, 1));
      run_phase(0, 100, $urandom_range(12, 1));
      run_phase(100, 100, $urandom_range(12, 1));
    end

    // Streaming: no cycle without output while two or more are held
    run_phase(100, 100, 100);
    count_starved = 1'b1;
    run_phase(100, 100, PhaseCycles);
    count_starved = 1'b0;
    check(starved_cycles == 0, $sformatf("%0d cycles without output while streaming", starved_cycles
          ));

    run_phase(0, 100, 2000);
    check(model_q.size() == 0, "payloads left after the drain");
    check(pushes == pops, $sformatf("%0d pushed, %0d popped", pushes, pops));

    $display("%0d payloads, %0d cycles full, %0d checks, %0d errors", pushes, full_cycles, checks,
             errors);
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
