// Equal-depth adder tree from every column foot to the middle of the periphery.
// The columns of each side are grouped by their hop distance, and each group is
// summed into one register at its own place along the periphery. A chain of
// registers one hop apart carries the far groups inwards and adds each nearer
// group after padding it, so every column reaches the output through exactly
// DEPTH registers. Sums are added and flags are ORed.

`include "nd_assert.svh"

module nd_floor_sum
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS = 50,
    parameter int unsigned NUM_SUMS = 2,
    parameter int unsigned NUM_FLAGS = 2,
    parameter int unsigned IN_WIDTH = 12,
    parameter int unsigned OUT_WIDTH = HitSumWidth,
    parameter int unsigned DEPTH = SumPeripheryStages
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic [NUM_COLUMNS-1:0][ NUM_SUMS-1:0][IN_WIDTH-1:0] sums_i,
    input  logic [NUM_COLUMNS-1:0][NUM_FLAGS-1:0]               flags_i,
    output logic [   NUM_SUMS-1:0][OUT_WIDTH-1:0]               sums_o,
    output logic [  NUM_FLAGS-1:0]                              flags_o
);

  localparam int unsigned Hops = DEPTH - 1;

  typedef struct packed {
    logic [NUM_SUMS-1:0][OUT_WIDTH-1:0] sums;
    logic [NUM_FLAGS-1:0] flags;
  } part_t;

  localparam int unsigned PartWidth = $bits(part_t);

  if ((DEPTH < 3) || (nd_column_hops(0, NUM_COLUMNS) > Hops)) begin : gen_depth_check
    $error("nd_floor_sum: DEPTH must be at least 3 and cover the farthest column");
  end

  function automatic part_t join_parts(input part_t a, input part_t b);
    part_t result;
    for (int unsigned index = 0; index < NUM_SUMS; index++) begin
      result.sums[index] = a.sums[index] + b.sums[index];
    end
    result.flags = a.flags | b.flags;
    return result;
  endfunction

  function automatic part_t column_part(input int unsigned column);
    part_t result;
    for (int unsigned index = 0; index < NUM_SUMS; index++) begin
      result.sums[index] = OUT_WIDTH'(sums_i[column][index]);
    end
    result.flags = flags_i[column];
    return result;
  endfunction

  // Group registers, hop 0 being a middle column of an odd count
  part_t [1:0][Hops:0] group_q;
  part_t [1:0][Hops:0] group_d;

  always_comb begin
    group_d = '0;
    for (int unsigned column = 0; column < NUM_COLUMNS; column++) begin
      int unsigned side;
      int unsigned hops;
      side = (2 * column + 1 > NUM_COLUMNS) ? 1 : 0;
      hops = nd_column_hops(column, NUM_COLUMNS);
      group_d[side][hops] = join_parts(group_d[side][hops], column_part(column));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      group_q <= group_d;
    end
  end

  // Padded groups and the chains inwards
  part_t [1:0][Hops-1:0] padded;
  part_t [1:0][Hops-1:1] chain_q;

  for (genvar side = 0; side < 2; side++) begin : gen_side
    for (genvar hop = 0; hop < Hops; hop++) begin : gen_pad
      nd_pipe #(
          .WIDTH(PartWidth),
          .DEPTH(DEPTH - 2 - hop)
      ) u_pad (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .d_i   (group_q[side][hop]),
          .q_o   (padded[side][hop])
      );
    end

    for (genvar hop = 1; hop < Hops; hop++) begin : gen_chain
      part_t outer;

      if (hop == Hops - 1) begin : gen_far
        assign outer = group_q[side][Hops];
      end else begin : gen_near
        assign outer = chain_q[side][hop+1];
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          chain_q[side][hop] <= '0;
        end else begin
          chain_q[side][hop] <= join_parts(outer, padded[side][hop]);
        end
      end
    end
  end

  // Root
  part_t root_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
    end else begin
      root_q <= join_parts(join_parts(chain_q[0][1], chain_q[1][1]), padded[0][0]);
    end
  end

  assign sums_o  = root_q.sums;
  assign flags_o = root_q.flags;

  // Only an odd column count has a middle column on side 0
  logic unused_middle;
  assign unused_middle = ^padded[1][0];

endmodule
