// Service frame count of one lane. The position counts the frames since the
// last service frame, and the frame at position N-1 of the ratio in use is the
// next service frame. The lane loads SERVICE_RATIO only when it chooses a
// service frame, or at every frame while its ratio is 0, so a new ratio takes
// effect from the lane's next service frame and needs no frame count.

`include "nd_assert.svh"

module nd_framer_service_count
  import nd_pkg::*;
  import nd_reg_pkg::ResetServiceRatio;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         take_i,
    input  logic [ServiceRatioWidth-1:0] service_ratio_i,
    output logic                         service_due_o
);

  // Frame 0 is chosen at reset, so the count starts at frame 1
  localparam logic [ServiceRatioWidth-1:0] FirstPosition = (ResetServiceRatio == 0) ? '0 : 1;
  localparam logic FirstDue = (ResetServiceRatio != 0) &&
      (FirstPosition == ResetServiceRatio - 1'b1);

  logic [ServiceRatioWidth-1:0] ratio_d, ratio_q;
  logic [ServiceRatioWidth-1:0] position_d, position_q;
  logic due_d, due_q;
  logic reload;
  logic due_after_reload;
  logic due_after_step;
  logic [ServiceRatioWidth:0] position_after_next;

  // The frame chosen at this take is a service frame when the flag is set.
  // The flag is registered, which keeps the ratio off the path from a pull
  // to the readback pop, and both of its next values are ready before the
  // pull, which then only selects.
  assign reload = due_q || (ratio_q == '0);
  assign due_after_reload = (service_ratio_i == ServiceRatioWidth'(1));
  assign position_after_next = {1'b0, position_q} + (ServiceRatioWidth + 1)'(2);
  assign due_after_step = (ratio_q != '0) && (position_after_next == {1'b0, ratio_q});

  always_comb begin
    ratio_d = ratio_q;
    position_d = position_q;
    due_d = due_q;
    if (take_i) begin
      if (reload) begin
        ratio_d = service_ratio_i;
        position_d = '0;
        due_d = due_after_reload;
      end else begin
        position_d = position_q + 1'b1;
        due_d = due_after_step;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q <= ResetServiceRatio;
      position_q <= FirstPosition;
      due_q <= FirstDue;
    end else begin
      ratio_q <= ratio_d;
      position_q <= position_d;
      due_q <= due_d;
    end
  end

  assign service_due_o = due_q;

  // Assertions
  `ND_ASSERT(position_below_ratio_a, (ratio_q != '0) |-> (position_q < ratio_q), clk_i, rst_ni)
  `ND_ASSERT(position_zero_without_ratio_a, (ratio_q == '0) |-> (position_q == '0), clk_i, rst_ni)
  `ND_ASSERT(due_matches_position_a,
             service_due_o == ((ratio_q != '0) && (position_q == ratio_q - 1'b1)), clk_i, rst_ni)

endmodule
