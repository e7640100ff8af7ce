// Service frame count of one lane: frame n is a service frame when n mod N is
// N-1. The lane counts its frames from reset and keeps n mod N in a wrapping
// position counter, starting from the reset value of SERVICE_RATIO. When the
// ratio changes, the remainder of the frame count by the new ratio is found one
// bit a cycle, the frames taken meanwhile are added back two a cycle, and only
// then does the lane switch to the new ratio. Until the switch it keeps to the
// old ratio.

`include "nd_assert.svh"

module nd_framer_service_count
  import nd_reg_pkg::ResetServiceRatio;
#(
    parameter int unsigned COUNT_WIDTH = 48
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       take_i,
    input  logic [7:0] service_ratio_i,
    output logic       service_due_o
);

  localparam int unsigned RatioWidth = 8;
  localparam int unsigned BitIndexWidth = $clog2(COUNT_WIDTH);
  localparam int unsigned LagWidth = $clog2(COUNT_WIDTH + 4);
  localparam logic [LagWidth-1:0] OneStep = 1;
  localparam logic [LagWidth-1:0] TwoSteps = 2;
  localparam logic [BitIndexWidth-1:0] LastBit = BitIndexWidth'(COUNT_WIDTH - 1);

  // Frame 0 is chosen at reset, so the count starts at frame 1
  localparam logic [RatioWidth-1:0] FirstPosition = (ResetServiceRatio == 0) ? 1 :
      RatioWidth'(1 % ResetServiceRatio);
  localparam logic FirstDue = (ResetServiceRatio != 0) &&
      (FirstPosition == RatioWidth'(ResetServiceRatio - 1));

  typedef enum logic [1:0] {
    Tracking,
    Dividing,
    CatchingUp
  } count_state_e;

  count_state_e state_d, state_q;
  logic due_d, due_q;
  logic [COUNT_WIDTH-1:0] frame_count_d, frame_count_q;
  logic [RatioWidth-1:0] ratio_d, ratio_q;
  logic [RatioWidth-1:0] position_d, position_q;
  logic [RatioWidth-1:0] target_d, target_q;
  logic [COUNT_WIDTH-1:0] dividend_d, dividend_q;
  logic [BitIndexWidth-1:0] bit_index_d, bit_index_q;
  logic [RatioWidth-1:0] remainder_d, remainder_q;
  logic [LagWidth-1:0] lag_d, lag_q;

  logic [RatioWidth-1:0] last_position;
  logic [RatioWidth-1:0] position_next;
  logic ratio_changed;
  logic [RatioWidth:0] shifted;
  logic [RatioWidth-1:0] reduced;
  logic [LagWidth-1:0] lag_total;
  logic [RatioWidth-1:0] step_one;
  logic [RatioWidth-1:0] step_two;

  // Ratio in use
  // The due flag is registered, which keeps the ratio off the path from a
  // pull to the readback pop.
  assign last_position = ratio_q - 1'b1;
  assign position_next = (position_q >= last_position) ? '0 : position_q + 1'b1;
  assign service_due_o = due_q;
  assign due_d = (ratio_d != '0) && (position_d == ratio_d - 1'b1);

  // Remainder, one bit of the frame count a cycle
  assign shifted = {remainder_q, dividend_q[COUNT_WIDTH-1]};
  assign reduced = (shifted >= {1'b0, target_q}) ? RatioWidth'(shifted - {1'b0, target_q})
                                                 : RatioWidth'(shifted);

  // Frames taken since the snapshot, added back two a cycle
  assign lag_total = lag_q + LagWidth'(take_i);
  assign step_one = (remainder_q + 1'b1 == target_q) ? '0 : remainder_q + 1'b1;
  assign step_two = (step_one + 1'b1 == target_q) ? '0 : step_one + 1'b1;

  assign ratio_changed = (state_q == Tracking) ? (service_ratio_i != ratio_q)
                                               : (service_ratio_i != target_q);

  always_comb begin
    state_d = state_q;
    frame_count_d = take_i ? frame_count_q + 1'b1 : frame_count_q;
    ratio_d = ratio_q;
    position_d = take_i ? position_next : position_q;
    target_d = target_q;
    dividend_d = dividend_q;
    bit_index_d = bit_index_q;
    remainder_d = remainder_q;
    lag_d = lag_q;

    if (ratio_changed) begin
      target_d = service_ratio_i;
      if (service_ratio_i == '0) begin
        state_d = Tracking;
        ratio_d = '0;
      end else begin
        state_d = Dividing;
        dividend_d = frame_count_q;
        bit_index_d = '0;
        remainder_d = '0;
        lag_d = LagWidth'(take_i);
      end
    end else begin
      case (state_q)
        Dividing: begin
          dividend_d = {dividend_q[COUNT_WIDTH-2:0], 1'b0};
          remainder_d = reduced;
          bit_index_d = bit_index_q + 1'b1;
          lag_d = lag_total;
          if (bit_index_q == LastBit) begin
            state_d = CatchingUp;
          end
        end
        CatchingUp: begin
          if (lag_total > TwoSteps) begin
            remainder_d = step_two;
            lag_d = lag_total - TwoSteps;
          end else begin
            // Caught up: the remainder now matches the next frame number
            state_d = Tracking;
            ratio_d = target_q;
            lag_d   = '0;
            if (lag_total == TwoSteps) begin
              position_d = step_two;
            end else if (lag_total == OneStep) begin
              position_d = step_one;
            end else begin
              position_d = remainder_q;
            end
          end
        end
        default: begin
          // Tracking: nothing to do
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Tracking;
      due_q <= FirstDue;
      frame_count_q <= COUNT_WIDTH'(1);
      ratio_q <= ResetServiceRatio;
      position_q <= FirstPosition;
      target_q <= '0;
      dividend_q <= '0;
      bit_index_q <= '0;
      remainder_q <= '0;
      lag_q <= '0;
    end else begin
      state_q <= state_d;
      due_q <= due_d;
      frame_count_q <= frame_count_d;
      ratio_q <= ratio_d;
      position_q <= position_d;
      target_q <= target_d;
      dividend_q <= dividend_d;
      bit_index_q <= bit_index_d;
      remainder_q <= remainder_d;
      lag_q <= lag_d;
    end
  end

  // Assertions
  // The modulo here is a check only and is never built.
  `ND_ASSERT(
      position_matches_count_a,
      ((state_q == Tracking) && (ratio_q != '0)) |-> (COUNT_WIDTH'(position_q) == frame_count_q % COUNT_WIDTH'(ratio_q)),
      clk_i, rst_ni)
  `ND_ASSERT(due_matches_position_a,
             service_due_o == ((ratio_q != '0) && (position_q == ratio_q - 1'b1)), clk_i, rst_ni)
  `ND_ASSERT(remainder_below_target_a, (state_q != Tracking) |-> (remainder_q < target_q), clk_i,
             rst_ni)
  `ND_ASSERT(lag_bounded_a, lag_q <= LagWidth'(COUNT_WIDTH + 2), clk_i, rst_ni)
  `ND_ASSERT(state_legal_a, state_q inside {Tracking, Dividing, CatchingUp}, clk_i, rst_ni)

endmodule
