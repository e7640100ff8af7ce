// Random-stimulus run of the nd_merge_rx proof harness, so its properties are also checked in simulation

module tb_formal_merge_rx;
  import nd_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned ShippedDepth = ForwardDepth;
  localparam int unsigned Episodes = 150;
  localparam int unsigned EpisodeCycles = 400;

  logic                       clk;
  logic                       rst_n;
  logic [     FrameWidth-1:0] frame;
  logic                       valid;
  logic                       lock;
  logic                       control_enable;
  logic [LaneSelectWidth-1:0] control_lane;
  logic                       source_field;
  logic                       forward_pop;
  logic [       NumLanes-1:0] cut_take;
  logic                       shipped_pop;
  logic [       NumLanes-1:0] shipped_take;
  logic                       readback_ready;
  logic                       watch;

  formal_merge_rx #(
      .FORWARD_DEPTH(Depth)
  ) harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .frame_i         (frame),
      .valid_i         (valid),
      .lock_i          (lock),
      .control_enable_i(control_enable),
      .control_lane_i  (control_lane),
      .source_field_i  (source_field),
      .forward_pop_i   (forward_pop),
      .cut_take_i      (cut_take),
      .readback_ready_i(readback_ready),
      .watch_i         (watch)
  );

  // The same stimulus into a receiver with the shipped forward FIFO, whose
  // lane framer pulls more slowly so that the FIFO fills
  formal_merge_rx #(
      .FORWARD_DEPTH(ShippedDepth)
  ) shipped (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .frame_i         (frame),
      .valid_i         (valid),
      .lock_i          (lock),
      .control_enable_i(control_enable),
      .control_lane_i  (control_lane),
      .source_field_i  (source_field),
      .forward_pop_i   (shipped_pop),
      .cut_take_i      (shipped_take),
      .readback_ready_i(readback_ready),
      .watch_i         (watch)
  );

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Sending scrambler
  logic [ScramblerWidth-1:0] send_state;

  function automatic logic [PayloadWidth-1:0] scramble(input logic [PayloadWidth-1:0] plain);
    logic [PayloadWidth-1:0] line;
    for (int i = 0; i < PayloadWidth; i++) begin
      line[i] = plain[i] ^ send_state[38] ^ send_state[57];
      send_state = {send_state[ScramblerWidth-2:0], line[i]};
    end
    return line;
  endfunction

  // States reached
  int unsigned watched_left;
  int unsigned watched_started;
  int unsigned full_cycles;
  int unsigned flushes;
  int unsigned cuts;
  int unsigned shipped_left;
  int unsigned shipped_full_cycles;
  int unsigned shipped_flushes;

  always @(posedge clk) begin
    if (rst_n) begin
      watched_left += harness.watched_leaves;
      watched_started += harness.watch_start;
      full_cycles += (harness.held_now == Depth);
      flushes += (!source_field && harness.held_now != 0);
      cuts += $countones(cut_take);
      shipped_left += shipped.watched_leaves;
      shipped_full_cycles += (shipped.held_now == ShippedDepth);
      shipped_flushes += (!source_field && shipped.held_now != 0);
    end
  end

  logic send_layout;
  int unsigned stream_left;

  function automatic void drive();
    logic [PayloadWidth-1:0] plain;
    logic [1:0] sync;
    int unsigned choice;

    valid = ($urandom % 3) == 0;
    watch = ($urandom % 20) == 0;
    frame = '0;
    if (valid) begin
      sync   = 2'b10;
      plain  = {$urandom, $urandom};
      choice = $urandom % 100;
      if (choice < 75) begin
        sync = 2'b01;
        plain[63] = (stream_left == 0);
        if (stream_left == 0) stream_left = 1 + ($urandom % 6);
        stream_left--;
        plain[62:61] = (($urandom % 50) == 0) ? 2'b11 : 2'b00;
        plain[60] = watch && !harness.watch_used_q;
      end else if (choice < 90) begin
        if (($urandom % 20) == 0) send_layout = !send_layout;
        plain = {8'h1E, 55'd0, send_layout};
      end else if (choice < 95) begin
        plain = {8'h4B, 4'($urandom), 20'($urandom), 13'd0, send_layout, 2'd0, 16'($urandom)};
      end else if (choice < 98) begin
        sync = ($urandom % 2) ? 2'b00 : 2'b11;
      end
      frame = {sync, scramble(plain)};
    end

    if (($urandom % 200) == 0) lock = !lock;
    if (($urandom % 100) == 0) control_enable = ($urandom % 4) != 0;
    control_lane = 2'($urandom);
    if (($urandom % 150) == 0) source_field = !source_field;
    readback_ready = $urandom % 2;
  endfunction

  initial begin
    watched_left = 0;
    watched_started = 0;
    full_cycles = 0;
    flushes = 0;
    cuts = 0;
    shipped_left = 0;
    shipped_full_cycles = 0;
    shipped_flushes = 0;
    send_state = '1;
    send_layout = 1'b1;
    stream_left = 0;
    valid = 1'b0;
    frame = '0;
    lock = 1'b1;
    control_enable = 1'b1;
    control_lane = '0;
    source_field = 1'b1;
    forward_pop = 1'b0;
    cut_take = '0;
    shipped_pop = 1'b0;
    shipped_take = '0;
    readback_ready = 1'b0;
    watch = 1'b0;

    for (int episode = 0; episode < Episodes; episode++) begin
      rst_n = 1'b0;
      lock = 1'b1;
      source_field = 1'b1;
      send_layout = 1'b1;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      for (int cycle = 0; cycle < EpisodeCycles; cycle++) begin
        drive();
        #0.1;
        forward_pop = harness.forward_valid && (($urandom % 4) == 0);
        for (int lane = 0; lane < NumLanes; lane++) begin
          cut_take[lane] = harness.cut_valid[lane] && (($urandom % 2) == 0);
          shipped_take[lane] = shipped.cut_valid[lane] && (($urandom % 2) == 0);
        end
        shipped_pop = shipped.forward_valid && (($urandom % 8) == 0);
        @(negedge clk);
      end
    end

    $display("%0d watched payloads held, %0d left in order, %0d full cycles, %0d flushes, %0d cuts",
             watched_started, watched_left, full_cycles, flushes, cuts);
    $display("shipped depth: %0d left in order, %0d full cycles, %0d flushes", shipped_left,
             shipped_full_cycles, shipped_flushes);
    if (watched_left == 0 || watched_started == 0 || full_cycles == 0 || flushes == 0 || cuts == 0
        || shipped_left == 0 || shipped_full_cycles == 0 || shipped_flushes == 0) begin
      $error("the stimulus missed a behaviour the properties are about");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(2.0 * Episodes * (EpisodeCycles + 2) + 1000);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
