// Formal harness of nd_fifo: occupancy, data order and the full flag

`include "nd_assert.svh"

module formal_fifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             watch_i
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic                  in_ready;
  logic                  out_valid;
  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  nd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  start_in_reset_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Occupancy model
  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] model_count_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Watched item
  // One pushed item, picked by watch_i, is followed to the output. Its
  // position counts the items ahead of it, so it must leave exactly when the
  // position is zero and with the data it entered with.
  logic                  watching_q;
  logic [CountWidth-1:0] position_q;
  logic [     WIDTH-1:0] watched_data_q;
  logic                  watch_start;
  logic                  watch_leaves;

  assign watch_start  = push && watch_i && !watching_q;
  assign watch_leaves = watching_q && pop && (position_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      position_q <= '0;
      watched_data_q <= '0;
    end else if (flush_i) begin
      watching_q <= 1'b0;
    end else if (watch_start) begin
      watching_q <= 1'b1;
      position_q <= model_count_q - CountWidth'(pop);
      watched_data_q <= in_data_i;
    end else if (watch_leaves) begin
      watching_q <= 1'b0;
    end else if (watching_q && pop) begin
      position_q <= position_q - 1'b1;
    end
  end

  // Properties
  count_tracks_a :
  assert property (@(posedge clk_i) !rst_ni || (count == model_count_q));
  count_in_range_a :
  assert property (@(posedge clk_i) !rst_ni || (model_count_q <= FullCount));
  ready_when_not_full_a :
  assert property (@(posedge clk_i) !rst_ni || (in_ready == (model_count_q != FullCount)));
  valid_when_not_empty_a :
  assert property (@(posedge clk_i) !rst_ni || (out_valid == (model_count_q != '0)));
  no_push_when_full_a :
  assert property (@(posedge clk_i) !rst_ni || !(push && (model_count_q == FullCount)));
  watched_in_place_a :
  assert property (@(posedge clk_i) !rst_ni || !watching_q || (position_q < model_count_q));
  watched_data_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_leaves || (out_data == watched_data_q));

endmodule
