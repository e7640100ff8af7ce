// Serializer model of one lane: pulls a frame every pace cycles on average

module tb_module_serializer (
    input  logic clk,
    input  logic started,
    input  int   pace_x100,
    input  int   jitter_pct,
    input  int   stall_permille,
    input  int   stall_max,
    input  logic hold,
    input  logic lane_valid,
    output logic lane_ready
);

  int   credit;
  int   threshold;
  int   stall_left;
  logic want;

  function automatic int next_threshold();
    int spread;
    spread = pace_x100 * jitter_pct / 100;
    if (spread == 0) return pace_x100;
    return pace_x100 - spread + int'($urandom_range(2 * spread, 0));
  endfunction

  assign lane_ready = lane_valid & want;

  initial begin
    want = 1'b0;
    stall_left = 0;
    wait (started);
    threshold = next_threshold();
    credit = threshold;
  end

  always @(posedge clk) begin
    if (started) begin
      if (lane_valid && lane_ready) begin
        credit -= threshold;
        threshold = next_threshold();
      end
      if (credit < threshold) credit += 100;
      if (stall_left > 0) begin
        stall_left--;
      end else if (stall_permille > 0 && $urandom_range(999, 0) < stall_permille) begin
        stall_left = 1 + $urandom_range(stall_max - 1, 0);
      end
      want <= !hold && stall_left == 0 && (pace_x100 == 0 || credit + 100 >= threshold);
    end
  end

endmodule
