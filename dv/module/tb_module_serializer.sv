// Serializer model of one lane: pulls a frame every pace cycles on average

module tb_module_serializer #(
    parameter int unsigned Index = 0
) (
    input  logic clk,
    input  logic started,
    input  int   run_seed,
    input  int   pace_x100,
    input  int   jitter_pct,
    input  int   stall_permille,
    input  int   stall_max,
    input  logic hold,
    input  logic lane_valid,
    output logic lane_ready
);

  int credit;
  int threshold;
  int stall_left;
  logic want;

  // Every lane draws from a generator of its own, so that no two lanes pull in
  // step, which one generator shared by copies of this module could give
  int unsigned random_state;

  function automatic int unsigned next_random(input int unsigned limit);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state % limit;
  endfunction

  function automatic int next_threshold();
    int spread;
    spread = pace_x100 * jitter_pct / 100;
    if (spread == 0) return pace_x100;
    return pace_x100 - spread + int'(next_random(2 * spread + 1));
  endfunction

  assign lane_ready = lane_valid & want;

  initial begin
    want = 1'b0;
    stall_left = 0;
    wait (started);
    random_state = 32'h9E37_79B9 * (Index + 1) ^ run_seed;
    if (random_state == 0) random_state = 1;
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
      end else if (stall_permille > 0 && next_random(1000) < stall_permille) begin
        stall_left = 1 + int'(next_random(stall_max));
      end
      want <= !hold && stall_left == 0 && (pace_x100 == 0 || credit + 100 >= threshold);
    end
  end

endmodule
