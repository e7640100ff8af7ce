// Readback arbiter under contention: round-robin fairness and per-input order

module tb_readback_arbiter;

  localparam int unsigned NumInputs = 5;
  localparam int unsigned IndexWidth = $clog2(NumInputs);
  localparam int unsigned SequenceWidth = 16;
  localparam int unsigned Width = IndexWidth + SequenceWidth;
  localparam int unsigned PhaseCycles = 5000;
  localparam longint unsigned WatchdogCycles = 200000;

  typedef struct packed {
    logic [IndexWidth-1:0]    source;
    logic [SequenceWidth-1:0] sequence_number;
  } item_t;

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

  logic [NumInputs-1:0] in_valid;
  logic [NumInputs-1:0] in_ready;
  logic [NumInputs-1:0][Width-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [Width-1:0] out_data;

  nd_readback_arbiter #(
      .NUM_INPUTS(NumInputs),
      .WIDTH     (Width)
  ) u_arbiter (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // Drivers: an offered item is held until taken
  int unsigned in_percent;
  int unsigned out_percent;
  logic [NumInputs-1:0] in_taken;
  int unsigned next_sequence[NumInputs];

  function automatic item_t make_item(input int unsigned source, input int unsigned number);
    item_t item;
    item.source = IndexWidth'(source);
    item.sequence_number = SequenceWidth'(number);
    return item;
  endfunction

  always @(posedge clk) begin
    in_taken <= rst_n ? (in_valid & in_ready) : '0;
  end

  always @(negedge clk) begin
    for (int unsigned source = 0; source < NumInputs; source++) begin
      if (in_valid[source] && !in_taken[source]) begin
        in_valid[source] <= 1'b1;
      end else if (rst_n && ($urandom_range(99) < in_percent)) begin
        in_valid[source] <= 1'b1;
        in_data[source]  <= make_item(source, next_sequence[source]);
        next_sequence[source]++;
      end else begin
        in_valid[source] <= 1'b0;
      end
    end
    out_ready <= ($urandom_range(99) < out_percent);
  end

  // Reference: fairness count per waiting input, and the accepted items in order
  int unsigned others_granted[NumInputs];
  int unsigned expected_sequence[NumInputs];
  int unsigned worst_wait;
  int unsigned contended_grants;
  item_t accepted_q[$];
  int unsigned grants;
  int unsigned outputs;

  always @(posedge clk) begin
    if (rst_n) begin
      check($onehot0(in_valid & in_ready), $sformatf(
            "more than one input taken at once (%b)", in_valid & in_ready));
      if ((in_valid & in_ready) != '0) begin
        grants++;
        if (!$onehot(in_valid)) begin
          contended_grants++;
        end
      end

      for (int unsigned source = 0; source < NumInputs; source++) begin
        if (in_valid[source] && in_ready[source]) begin
          check(in_data[source] == make_item(source, expected_sequence[source]), $sformatf(
                "input %0d offered %h, expected sequence %0d",
                source,
                in_data[source],
                expected_sequence[source]
                ));
          expected_sequence[source]++;
          accepted_q.push_back(item_t'(in_data[source]));
          others_granted[source] = 0;
        end else if (in_valid[source] && ((in_valid & in_ready) != '0)) begin
          others_granted[source]++;
          if (others_granted[source] > worst_wait) begin
            worst_wait = others_granted[source];
          end
          check(others_granted[source] < NumInputs, $sformatf(
                "input %0d waited through %0d grants to others", source, others_granted[source]));
        end else if (!in_valid[source]) begin
          others_granted[source] = 0;
        end
      end

      if (out_valid && out_ready) begin
        check(accepted_q.size() > 0, $sformatf("item %h out of an empty arbiter", out_data));
        if (accepted_q.size() > 0) begin
          check(out_data == accepted_q[0], $sformatf(
                "output %h, expected %h", out_data, accepted_q[0]));
          void'(accepted_q.pop_front());
        end
        outputs++;
      end
    end
  end

  // Output sequence per input, independent of the grant order
  int unsigned output_sequence[NumInputs];

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      item_t item;
      item = item_t'(out_data);
      check(item.source < NumInputs, $sformatf("output %h from no input", out_data));
      if (item.source < NumInputs) begin
        check(item.sequence_number == SequenceWidth'(output_sequence[item.source]), $sformatf(
              "input %0d item %0d out, expected %0d",
              item.source,
              item.sequence_number,
              output_sequence[item.source]
              ));
        output_sequence[item.source] = item.sequence_number + 1;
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
    in_valid = '0;
    in_data = '0;
    out_ready = 1'b0;
    in_percent = 0;
    out_percent = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase(100, 100, PhaseCycles);
    run_phase(100, 40, PhaseCycles);
    run_phase(70, 60, PhaseCycles);
    run_phase(30, 80, PhaseCycles);
    for (int unsigned burst = 0; burst < 200; burst++) begin
      run_phase(100, 0, $urandom_range(8, 1));
      run_phase(100, 100, $urandom_range(8, 1));
      run_phase(0, 100, $urandom_range(4, 1));
    end

    run_phase(0, 100, 200);
    check(!out_valid && (in_valid == '0), "items left after the drain");
    check(accepted_q.size() == 0, $sformatf("%0d accepted items never came out", accepted_q.size()
          ));
    check(grants == outputs, $sformatf("%0d taken, %0d out", grants, outputs));
    for (int unsigned source = 0; source < NumInputs; source++) begin
      check(output_sequence[source] == next_sequence[source], $sformatf(
            "input %0d offered %0d items, %0d came out",
            source,
            next_sequence[source],
            output_sequence[source]
            ));
    end
    check(contended_grants > 1000, $sformatf("only %0d grants under contention", contended_grants));
    check(worst_wait == NumInputs - 1, $sformatf(
          "longest wait %0d grants, expected %0d with every input requesting",
          worst_wait,
          NumInputs - 1
          ));

    $display("%0d items, %0d under contention, longest wait %0d grants, %0d checks, %0d errors",
             grants, contended_grants, worst_wait, checks, errors);
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
