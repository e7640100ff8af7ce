// Stand-in for nd_top that only sends scrambled idle frames, to bring up the testbench

module tb_loopback #(
    parameter int unsigned ROWS = 16,
    parameter int unsigned COLS = 16
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic [nd_pkg::ChipIdWidth-1:0]                         chip_id_i,
    input  logic [nd_pkg::SymbolWidth-1:0]                         cmd_symbol_i,
    input  logic                                                   cmd_valid_i,
    input  logic                                                   cmd_lock_i,
    input  logic [          ROWS*COLS-1:0]                         disc_i,
    output logic [        4*ROWS*COLS-1:0]                         trim_o,
    output logic [          ROWS*COLS-1:0]                         inject_o,
    output logic [   nd_pkg::NumLanes-1:0][nd_pkg::FrameWidth-1:0] lane_frame_o,
    output logic [   nd_pkg::NumLanes-1:0]                         lane_valid_o,
    input  logic [   nd_pkg::NumLanes-1:0]                         lane_ready_i
);

  import nd_pkg::*;

  localparam logic [PayloadWidth-1:0] IdlePayload = {BlockIdle, 56'h0};

  logic [1:0] reset_q;
  logic [NumLanes-1:0][ScramblerWidth-1:0] scrambler_q;

  function automatic logic [PayloadWidth+ScramblerWidth-1:0] scramble(
      input logic [PayloadWidth-1:0] payload, input logic [ScramblerWidth-1:0] state);
    logic [PayloadWidth-1:0] out;
    for (int i = 0; i < PayloadWidth; i++) begin
      out[i] = payload[i] ^ state[38] ^ state[57];
      state  = {state[ScramblerWidth-2:0], out[i]};
    end
    return {out, state};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_q <= '0;
    else reset_q <= {reset_q[0], 1'b1};
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [PayloadWidth+ScramblerWidth-1:0] next;
    assign next = scramble(IdlePayload, scrambler_q[lane]);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) scrambler_q[lane] <= '1;
      else if (lane_valid_o[lane] && lane_ready_i[lane])
        scrambler_q[lane] <= next[ScramblerWidth-1:0];
    end
    assign lane_frame_o[lane] = {SyncControl, next[PayloadWidth+ScramblerWidth-1:ScramblerWidth]};
    assign lane_valid_o[lane] = reset_q[1];
  end

  assign trim_o   = '0;
  assign inject_o = '0;

endmodule
