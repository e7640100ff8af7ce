// Calibration. A CAL command arms a countdown of crossing strobes, and two
// crossings before the injection crossing f, inject_req_o asks the trigger unit
// to put the inject operation into the broadcast word of f. The row mask can
// step after every injection, so a scan needs no pixel writes between steps.

`include "nd_assert.svh"

module nd_calibration
  import nd_pkg::*;
  import nd_reg_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               crossing_stb_i,
    input  logic                               cal_i,
    input  logic                               cal_digital_i,
    input  logic         [SymbolDataWidth-1:0] cal_delay_i,
    input  nd_config_t                         config_i,
    input  logic                               mask_reload_i,
    output logic                               inject_req_o,
    output nd_bcast_op_t                       inject_op_o
);

  localparam logic [SymbolDataWidth-1:0] DelayMin = SymbolDataWidth'(2);

  // Countdown
  // The count is the number of crossing strobes still to pass, the last of
  // them being the strobe of crossing f-2, in which the request is sampled.
  logic pending_q;
  logic digital_q;
  logic [SymbolDataWidth-1:0] count_q;
  logic [SymbolDataWidth-1:0] delay;
  logic fire;

  assign delay = (cal_delay_i < DelayMin) ? DelayMin : cal_delay_i;

  assign fire  = crossing_stb_i && pending_q && (count_q == SymbolDataWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      digital_q <= 1'b0;
      count_q   <= '0;
    end else if (cal_i) begin
      pending_q <= 1'b1;
      digital_q <= cal_digital_i;
      count_q   <= delay - SymbolDataWidth'(1);
    end else if (fire) begin
      pending_q <= 1'b0;
    end else if (crossing_stb_i && pending_q) begin
      count_q <= count_q - SymbolDataWidth'(1);
    end
  end

  // Masks
  // The reload is taken one cycle after its pulse, when a mask written in the
  // same cycle has reached the register outputs.
  logic reload_q;
  logic [InjectMaskWidth-1:0] row_mask_q;
  logic [InjectMaskWidth-1:0] col_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q   <= 1'b0;
      row_mask_q <= ResetInjectMask;
      col_mask_q <= ResetInjectMask;
    end else begin
      reload_q <= mask_reload_i;
      if (reload_q) begin
        row_mask_q <= config_i.inject_row_mask;
        col_mask_q <= config_i.inject_col_mask;
      end else if (fire && config_i.inject_step) begin
        row_mask_q <= {row_mask_q[InjectMaskWidth-2:0], row_mask_q[InjectMaskWidth-1]};
      end
    end
  end

  // Request
  // The digital fine phase rides in the row field, which an inject leaves free
  always_comb begin
    inject_op_o = '0;
    inject_op_o.op = BcastInject;
    inject_op_o.digital = digital_q;
    inject_op_o.width = (config_i.inject_width == '0) ? InjectWidthWidth'(1) :
        config_i.inject_width;
    inject_op_o.data = {col_mask_q, row_mask_q};
    inject_op_o.row = PixelRowWidth'(config_i.inject_fine_phase);
  end

  assign inject_req_o = pending_q && (count_q == SymbolDataWidth'(1));

  // Fields of the configuration used by other units
  logic unused_config;
  assign unused_config = ^config_i;

  // Assertions
  `ND_ASSERT(count_in_range_a, pending_q |-> count_q >= SymbolDataWidth'(1), clk_i, rst_ni)
  `ND_ASSERT(fire_clears_a, fire && !cal_i |=> !pending_q, clk_i, rst_ni)
  `ND_ASSERT(fine_phase_in_window_a,
             inject_req_o |-> inject_op_o.row <= PixelRowWidth'(FinePhaseMax), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(request_known_a, inject_req_o, clk_i, rst_ni)

endmodule
