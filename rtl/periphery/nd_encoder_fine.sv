// Fine time fields of one quarter-core record, two pipeline stages.
// Stage one gives every hit pixel its piece, a presence bit followed by the
// 4-bit value when the pixel has one, and joins the pieces of each map row.
// The row segments are registered on load_i, and stage two joins them behind
// the record's crossing, so fine_o is valid in the cycle after the load, like
// the tree code beside it.

`include "nd_assert.svh"

module nd_encoder_fine
  import nd_pkg::*;
#(
    localparam int unsigned QuarterPixels = QuarterSize * QuarterSize,
    localparam int unsigned PieceWidth = 1 + FineWidth,
    localparam int unsigned FineMaxBits = StampLowWidth + QuarterPixels * PieceWidth,
    localparam int unsigned FineLengthWidth = $clog2(FineMaxBits + 1)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      load_i,
    input  logic [  QuarterPixels-1:0]                map_i,
    input  logic [  QuarterPixels-1:0][FineWidth-1:0] fine_i,
    input  logic [  StampLowWidth-1:0]                crossing_i,
    output logic [    FineMaxBits-1:0]                fine_o,
    output logic [FineLengthWidth-1:0]                fine_length_o
);

  localparam int unsigned QuarterRows = QuarterSize;
  localparam int unsigned Halves = 2;
  localparam int unsigned PairWidth = 2 * PieceWidth;
  localparam int unsigned RowWidth = QuarterSize * PieceWidth;
  localparam int unsigned HalfWidth = 2 * RowWidth;
  localparam int unsigned BodyWidth = Halves * HalfWidth;
  localparam int unsigned PieceLengthWidth = $clog2(PieceWidth + 1);
  localparam int unsigned PairLengthWidth = $clog2(PairWidth + 1);
  localparam int unsigned RowLengthWidth = $clog2(RowWidth + 1);
  localparam int unsigned HalfLengthWidth = $clog2(HalfWidth + 1);
  localparam int unsigned BodyLengthWidth = $clog2(BodyWidth + 1);

  // Stage one: pieces, pairs and rows
  logic [QuarterPixels-1:0][PieceWidth-1:0] piece;
  logic [QuarterPixels-1:0][PieceLengthWidth-1:0] piece_length;
  logic [QuarterRows-1:0][1:0][PairWidth-1:0] pair;
  logic [QuarterRows-1:0][1:0][PairLengthWidth-1:0] pair_length;
  logic [QuarterRows-1:0][RowWidth-1:0] row_d, row_q;
  logic [QuarterRows-1:0][RowLengthWidth-1:0] row_length_d, row_length_q;
  logic [StampLowWidth-1:0] crossing_q;

  always_comb begin
    for (int pixel = 0; pixel < QuarterPixels; pixel++) begin
      piece[pixel] = '0;
      piece_length[pixel] = '0;
      if (map_i[pixel] && (fine_i[pixel] <= FineWidth'(FinePhaseMax))) begin
        piece[pixel] = {1'b1, fine_i[pixel]};
        piece_length[pixel] = PieceLengthWidth'(PieceWidth);
      end else if (map_i[pixel]) begin
        piece_length[pixel] = PieceLengthWidth'(1);
      end
    end

    for (int row = 0; row < QuarterRows; row++) begin
      for (int half = 0; half < 2; half++) begin
        automatic int unsigned left = 4 * row + 2 * half;
        pair[row][half] = {piece[left], {PieceWidth{1'b0}}}
            | ({piece[left+1], {PieceWidth{1'b0}}} >> piece_length[left]);
        pair_length[row][half] = PairLengthWidth'(piece_length[left])
            + PairLengthWidth'(piece_length[left+1]);
      end
      row_d[row] = {pair[row][0], {PairWidth{1'b0}}}
          | ({pair[row][1], {PairWidth{1'b0}}} >> pair_length[row][0]);
      row_length_d[row] = RowLengthWidth'(pair_length[row][0])
          + RowLengthWidth'(pair_length[row][1]);
    end
  end

  // Only data moves through this register, so it has no reset
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      row_q <= row_d;
      row_length_q <= row_length_d;
      crossing_q <= crossing_i;
    end
  end

  // Stage two: halves, then the body behind the crossing
  logic [Halves-1:0][HalfWidth-1:0] half_bits;
  logic [Halves-1:0][HalfLengthWidth-1:0] half_length;
  logic [BodyWidth-1:0] body_bits;
  logic [BodyLengthWidth-1:0] body_length;

  always_comb begin
    for (int half = 0; half < Halves; half++) begin
      half_bits[half] = {row_q[2*half], {RowWidth{1'b0}}}
          | ({row_q[2*half+1], {RowWidth{1'b0}}} >> row_length_q[2*half]);
      half_length[half] = HalfLengthWidth'(row_length_q[2*half])
          + HalfLengthWidth'(row_length_q[2*half+1]);
    end
    body_bits = {half_bits[0], {HalfWidth{1'b0}}}
        | ({half_bits[1], {HalfWidth{1'b0}}} >> half_length[0]);
    body_length = BodyLengthWidth'(half_length[0]) + BodyLengthWidth'(half_length[1]);
  end

  assign fine_o = {crossing_q, body_bits};
  assign fine_length_o = FineLengthWidth'(StampLowWidth) + body_length;

  // Assertions
  `ND_ASSERT_KNOWN(load_known_a, load_i, clk_i, rst_ni)

endmodule
