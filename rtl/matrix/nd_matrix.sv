// Pixel matrix: COLS/8 core columns of ROWS/8 cores each.
// Each column takes its own crossing strobe, broadcast word, enable and reset
// from the periphery at its foot, and gives back its own crossing sums, which
// the periphery merges. Each column also drives its own link to the periphery,
// which carries its records, done markers, readback items and flush markers,
// and the pixel vectors are mapped between matrix and core order.

`include "nd_assert.svh"

module nd_matrix
  import nd_pkg::*;
#(
    parameter int unsigned ROWS = MatrixRows,
    parameter int unsigned COLS = MatrixCols,
    localparam int unsigned NC = COLS / CoreSize,
    localparam int unsigned SumWidth = ColumnSumWidth,
    localparam int unsigned DropWidth = ColumnDropSumWidth,
    localparam int unsigned ReadDropWidth = ColumnReadDropWidth
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic           [                 NC-1:0]                    column_rst_ni,
    input  logic           [                 NC-1:0]                    column_stb_i,
    input  nd_bcast_t      [                 NC-1:0]                    column_bcast_i,
    input  logic           [                 NC-1:0]                    column_enable_i,
    input  logic           [          ROWS*COLS-1:0]                    disc_i,
    output logic           [ROWS*COLS*TrimWidth-1:0]                    trim_o,
    output logic           [          ROWS*COLS-1:0]                    inject_o,
    output logic           [                 NC-1:0]                    link_valid_o,
    output nd_chain_item_t [                 NC-1:0]                    link_item_o,
    input  logic           [                 NC-1:0]                    link_credit_i,
    output logic           [                 NC-1:0]                    sum_valid_o,
    output logic           [                 NC-1:0][   StampWidth-1:0] sum_stamp_o,
    output logic           [                 NC-1:0]                    sum_hitor_o,
    output logic           [                 NC-1:0][     SumWidth-1:0] sum_stored_o,
    output logic           [                 NC-1:0][     SumWidth-1:0] sum_lost_o,
    output logic           [                 NC-1:0][    DropWidth-1:0] sum_hits_dropped_o,
    output logic           [                 NC-1:0][ReadDropWidth-1:0] sum_dropped_o
);

  localparam int unsigned CoreRows = ROWS / CoreSize;
  localparam int unsigned CorePixels = CoreSize * CoreSize;
  localparam int unsigned OwnSumWidth = $clog2(CoreRows * CorePixels + 1);
  localparam int unsigned OwnDropWidth = $clog2(CoreRows * CoreDropMax + 1);
  localparam int unsigned OwnReadDropWidth = $clog2(CoreRows * CoreReadDropMax + 1);

  if ((ROWS % CoreSize != 0) || (COLS % CoreSize != 0) || (NC > 50) || (CoreRows > 48)) begin
    : gen_size_check
    $error("nd_matrix: ROWS and COLS must be multiples of 8, with at most 48 x 50 cores");
  end

  // Columns
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0] column_disc;
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0][TrimWidth-1:0] column_trim;
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0] column_inject;

  for (genvar column = 0; column < NC; column++) begin : gen_column

    nd_column #(
        .CORE_ROWS(CoreRows)
    ) u_column (
        .clk_i             (clk_i),
        .rst_ni            (column_rst_ni[column]),
        .crossing_stb_i    (column_stb_i[column]),
        .bcast_i           (column_bcast_i[column]),
        .column_enable_i   (column_enable_i[column]),
        .core_col_i        (CoreColWidth'(column)),
        .disc_i            (column_disc[column]),
        .trim_o            (column_trim[column]),
        .inject_o          (column_inject[column]),
        .link_valid_o      (link_valid_o[column]),
        .link_item_o       (link_item_o[column]),
        .link_credit_i     (link_credit_i[column]),
        .sum_valid_o       (sum_valid_o[column]),
        .sum_stamp_o       (sum_stamp_o[column]),
        .sum_hitor_o       (sum_hitor_o[column]),
        .sum_stored_o      (sum_stored_o[column][OwnSumWidth-1:0]),
        .sum_lost_o        (sum_lost_o[column][OwnSumWidth-1:0]),
        .sum_hits_dropped_o(sum_hits_dropped_o[column][OwnDropWidth-1:0]),
        .sum_dropped_o     (sum_dropped_o[column][OwnReadDropWidth-1:0])
    );

    // Columns shorter than the full height give narrower sums
    if (OwnSumWidth < SumWidth) begin : gen_extend
      assign sum_stored_o[column][SumWidth-1:OwnSumWidth] = '0;
      assign sum_lost_o[column][SumWidth-1:OwnSumWidth]   = '0;
    end

    if (OwnDropWidth < DropWidth) begin : gen_extend_drops
      assign sum_hits_dropped_o[column][DropWidth-1:OwnDropWidth] = '0;
    end

    if (OwnReadDropWidth < ReadDropWidth) begin : gen_extend_read_drops
      assign sum_dropped_o[column][ReadDropWidth-1:OwnReadDropWidth] = '0;
    end
  end

  // Pixel order
  // Matrix row r, pixels 8k to 8k+7, is row r mod 8 of core r/8 in column k, so
  // each column holds its pixels in core order as one slice per matrix row. The
  // transpose is written as loops, which lint and simulation take far faster
  // than one assignment per slice.
  logic [ROWS-1:0][NC-1:0][CoreSize-1:0] disc_rows;
  logic [ROWS-1:0][NC-1:0][CoreSize-1:0] inject_rows;
  logic [ROWS-1:0][NC-1:0][CoreSize-1:0][TrimWidth-1:0] trim_rows;

  assign disc_rows = disc_i;

  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned column = 0; column < NC; column++) begin
        column_disc[column][row] = disc_rows[row][column];
        inject_rows[row][column] = column_inject[column][row];
        trim_rows[row][column]   = column_trim[column][row];
      end
    end
  end

  assign inject_o = inject_rows;
  assign trim_o   = trim_rows;

  // Assertions
  `ND_ASSERT(column_sums_aligned_a, (sum_valid_o == '0) || (sum_valid_o == '1), clk_i, rst_ni)
  `ND_ASSERT(column_stamps_equal_a, sum_valid_o[0] |-> (sum_stamp_o == {NC{sum_stamp_o[0]}}),
             clk_i, rst_ni)
  `ND_ASSERT(column_strobes_equal_a, (column_stb_i == '0) || (column_stb_i == '1), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {column_stb_i, column_enable_i, link_credit_i}, clk_i, rst_ni)

endmodule
