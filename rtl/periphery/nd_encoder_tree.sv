// Tree code of one quarter-core map, two pipeline stages.
// Stage one turns the 15 node patterns into codewords and joins each row with
// its two pairs. The row segments are registered on load_i, and stage two
// joins rows into halves and halves under the root, so tree_o is valid in the
// cycle after the map was loaded. Unoccupied nodes give empty codewords, which
// lets a plain concatenation in pre-order skip their subtrees.

`include "nd_assert.svh"

module nd_encoder_tree
  import nd_pkg::*;
#(
    localparam int unsigned QuarterPixels = QuarterSize * QuarterSize,
    localparam int unsigned TreeMaxBits = 32,
    localparam int unsigned TreeLengthWidth = 6
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        load_i,
    input  logic [   QuarterPixels-1:0] map_i,
    input  logic [PrefixTableWidth-1:0] prefix_table_i,
    output logic [     TreeMaxBits-1:0] tree_o,
    output logic [ TreeLengthWidth-1:0] tree_length_o
);

  localparam int unsigned QuarterRows = QuarterSize;
  localparam int unsigned Halves = 2;
  localparam int unsigned PairsPerRow = 2;

  typedef struct packed {
    logic [TreeMaxBits-1:0] bits;
    logic [TreeLengthWidth-1:0] length;
  } segment_t;

  // Codeword of a two-child pattern (first child at bit 1)
  function automatic segment_t codeword(input logic [ChildPatternWidth-1:0] pattern,
                                        input logic [PrefixTableWidth-1:0] table_select);
    segment_t result;
    logic [ChildPatternWidth-1:0] short_pattern;
    logic [ChildPatternWidth-1:0] middle_pattern;
    result = '0;
    case (table_select)
      3'd1: begin
        short_pattern  = 2'b01;
        middle_pattern = 2'b11;
      end
      3'd2: begin
        short_pattern  = 2'b10;
        middle_pattern = 2'b01;
      end
      3'd3: begin
        short_pattern  = 2'b10;
        middle_pattern = 2'b11;
      end
      3'd4: begin
        short_pattern  = 2'b11;
        middle_pattern = 2'b01;
      end
      3'd5: begin
        short_pattern  = 2'b11;
        middle_pattern = 2'b10;
      end
      default: begin
        short_pattern  = 2'b01;
        middle_pattern = 2'b10;
      end
    endcase
    if (pattern == 2'b00) begin
      result.length = '0;
    end else if (pattern == short_pattern) begin
      result.bits[TreeMaxBits-1] = 1'b0;
      result.length = TreeLengthWidth'(1);
    end else if (pattern == middle_pattern) begin
      result.bits[TreeMaxBits-1-:2] = 2'b10;
      result.length = TreeLengthWidth'(2);
    end else begin
      result.bits[TreeMaxBits-1-:2] = 2'b11;
      result.length = TreeLengthWidth'(2);
    end
    return result;
  endfunction

  function automatic segment_t append(input segment_t head, input segment_t tail);
    segment_t result;
    result.bits   = head.bits | (tail.bits >> head.length);
    result.length = head.length + tail.length;
    return result;
  endfunction

  // Stage one: node occupancy, codewords and row segments
  logic [QuarterRows-1:0][PairsPerRow-1:0] pair_occupied;
  logic [QuarterRows-1:0] row_occupied;
  logic [Halves-1:0] half_occupied;
  segment_t [QuarterRows-1:0] row_segment_d, row_segment_q;
  segment_t [Halves-1:0] half_code_d, half_code_q;
  segment_t root_code_d, root_code_q;

  always_comb begin
    for (int row = 0; row < QuarterRows; row++) begin
      for (int pair = 0; pair < PairsPerRow; pair++) begin
        pair_occupied[row][pair] = map_i[4*row+2*pair] || map_i[4*row+2*pair+1];
      end
      row_occupied[row] = |pair_occupied[row];
    end
    for (int half = 0; half < Halves; half++) begin
      half_occupied[half] = row_occupied[2*half] || row_occupied[2*half+1];
    end

    for (int row = 0; row < QuarterRows; row++) begin
      row_segment_d[row] = append(
        append(
          codeword(
            {pair_occupied[row][0], pair_occupied[row][1]}, prefix_table_i
          ),
          codeword(
            {map_i[4*row], map_i[4*row+1]}, prefix_table_i)
        ),
        codeword(
          {map_i[4*row+2], map_i[4*row+3]}, prefix_table_i)
      );
    end
    for (int half = 0; half < Halves; half++) begin
      half_code_d[half] = codeword({row_occupied[2*half], row_occupied[2*half+1]}, prefix_table_i);
    end
    root_code_d = codeword({half_occupied[0], half_occupied[1]}, prefix_table_i);
  end

  // Only data moves through this register, so it has no reset
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      row_segment_q <= row_segment_d;
      half_code_q   <= half_code_d;
      root_code_q   <= root_code_d;
    end
  end

  // Stage two: halves, then the root
  segment_t [Halves-1:0] half_segment;
  segment_t tree;

  always_comb begin
    for (int half = 0; half < Halves; half++) begin
      half_segment[half] =
          append(append(half_code_q[half], row_segment_q[2*half]), row_segment_q[2*half+1]);
    end
    tree = append(append(root_code_q, half_segment[0]), half_segment[1]);
  end

  assign tree_o = tree.bits;
  assign tree_length_o = tree.length;

  // Assertions
  `ND_ASSERT_KNOWN(load_known_a, load_i, clk_i, rst_ni)

endmodule
