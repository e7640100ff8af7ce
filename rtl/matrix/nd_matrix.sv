// Pixel matrix: COLS/8 core columns of ROWS/8 cores each.
// Each column takes its own crossing strobe, broadcast word, enable and reset
// from the periphery at its foot, and gives back its own crossing sums, which
// the periphery merges. Readback items leave through a two-level round-robin
// arbiter, and the pixel vectors are mapped between matrix and core order.

`include "nd_assert.svh"

module nd_matrix
  import nd_pkg::*;
#(
    parameter int unsigned ROWS = MatrixRows,
    parameter int unsigned COLS = MatrixCols,
    localparam int unsigned NC = COLS / CoreSize,
    localparam int unsigned SumWidth = ColumnSumWidth,
    localparam int unsigned DropWidth = ColumnDropSumWidth
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic           [                 NC-1:0]                        column_rst_ni,
    input  logic           [                 NC-1:0]                        column_stb_i,
    input  nd_bcast_t      [                 NC-1:0]                        column_bcast_i,
    input  logic           [                 NC-1:0]                        column_enable_i,
    input  logic           [          ROWS*COLS-1:0]                        disc_i,
    output logic           [ROWS*COLS*TrimWidth-1:0]                        trim_o,
    output logic           [          ROWS*COLS-1:0]                        inject_o,
    output logic           [                 NC-1:0]                        eoc_valid_o,
    output nd_chain_item_t [                 NC-1:0]                        eoc_item_o,
    input  logic           [                 NC-1:0]                        eoc_pop_i,
    output logic                                                            readback_valid_o,
    output nd_chain_item_t                                                  readback_item_o,
    output logic           [       CoreColWidth-1:0]                        readback_column_o,
    input  logic                                                            readback_ready_i,
    output logic           [                 NC-1:0]                        sum_valid_o,
    output logic           [                 NC-1:0][       StampWidth-1:0] sum_stamp_o,
    output logic           [                 NC-1:0]                        sum_hitor_o,
    output logic           [                 NC-1:0][         SumWidth-1:0] sum_stored_o,
    output logic           [                 NC-1:0][         SumWidth-1:0] sum_lost_o,
    output logic           [                 NC-1:0][        DropWidth-1:0] sum_hits_dropped_o,
    output logic           [                 NC-1:0]                        sum_dropped_o,
    output logic           [                 NC-1:0][EocDropCountWidth-1:0] eoc_hits_dropped_o
);

  localparam int unsigned CoreRows = ROWS / CoreSize;
  localparam int unsigned CorePixels = CoreSize * CoreSize;
  localparam int unsigned OwnSumWidth = $clog2(CoreRows * CorePixels + 1);
  localparam int unsigned OwnDropWidth = $clog2(CoreRows * CoreDropMax + 1);
  localparam int unsigned ReadbackGroupColumns = 8;
  localparam int unsigned ReadbackGroups = (NC + ReadbackGroupColumns - 1) / ReadbackGroupColumns;
  localparam int unsigned ItemWidth = $bits(nd_chain_item_t);
  localparam int unsigned ReadbackWidth = CoreColWidth + ItemWidth;

  if ((ROWS % CoreSize != 0) || (COLS % CoreSize != 0) || (NC > 50) || (CoreRows > 48)) begin
    : gen_size_check
    $error("nd_matrix: ROWS and COLS must be multiples of 8, with at most 48 x 50 cores");
  end

  // Columns
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0] column_disc;
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0][TrimWidth-1:0] column_trim;
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0] column_inject;
  logic [NC-1:0] column_readback_valid;
  logic [NC-1:0] column_readback_ready;
  nd_chain_item_t [NC-1:0] column_readback_item;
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
        .eoc_valid_o       (eoc_valid_o[column]),
        .eoc_item_o        (eoc_item_o[column]),
        .eoc_pop_i         (eoc_pop_i[column]),
        .readback_valid_o  (column_readback_valid[column]),
        .readback_item_o   (column_readback_item[column]),
        .readback_ready_i  (column_readback_ready[column]),
        .sum_valid_o       (sum_valid_o[column]),
        .sum_stamp_o       (sum_stamp_o[column]),
        .sum_hitor_o       (sum_hitor_o[column]),
        .sum_stored_o      (sum_stored_o[column][OwnSumWidth-1:0]),
        .sum_lost_o        (sum_lost_o[column][OwnSumWidth-1:0]),
        .sum_hits_dropped_o(sum_hits_dropped_o[column][OwnDropWidth-1:0]),
        .sum_dropped_o     (sum_dropped_o[column]),
        .eoc_hits_dropped_o(eoc_hits_dropped_o[column])
    );

    // Columns shorter than the full height give narrower sums
    if (OwnSumWidth < SumWidth) begin : gen_extend
      assign sum_stored_o[column][SumWidth-1:OwnSumWidth] = '0;
      assign sum_lost_o[column][SumWidth-1:OwnSumWidth]   = '0;
    end

    if (OwnDropWidth < DropWidth) begin : gen_extend_drops
      assign sum_hits_dropped_o[column][DropWidth-1:OwnDropWidth] = '0;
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

  // Readback arbiter, first level over groups of columns
  logic [ReadbackGroups-1:0] group_readback_valid;
  logic [ReadbackGroups-1:0] group_readback_ready;
  logic [ReadbackGroups-1:0][ReadbackWidth-1:0] group_readback_data;
  logic [ReadbackWidth-1:0] readback_data;

  for (genvar group = 0; group < ReadbackGroups; group++) begin : gen_readback_group
    localparam int unsigned FirstColumn = group * ReadbackGroupColumns;
    localparam int unsigned Inputs = (FirstColumn + ReadbackGroupColumns > NC) ?
        NC - FirstColumn : ReadbackGroupColumns;

    logic [Inputs-1:0][ReadbackWidth-1:0] tagged_items;

    for (genvar input_index = 0; input_index < Inputs; input_index++) begin : gen_tag
      assign tagged_items[input_index] = {
        CoreColWidth'(FirstColumn + input_index), column_readback_item[FirstColumn+input_index]
      };
    end

    nd_readback_arbiter #(
        .NUM_INPUTS(Inputs),
        .WIDTH     (ReadbackWidth)
    ) u_arbiter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (column_readback_valid[FirstColumn+:Inputs]),
        .in_ready_o (column_readback_ready[FirstColumn+:Inputs]),
        .in_data_i  (tagged_items),
        .out_valid_o(group_readback_valid[group]),
        .out_ready_i(group_readback_ready[group]),
        .out_data_o (group_readback_data[group])
    );
  end

  // Readback arbiter, second level
  nd_readback_arbiter #(
      .NUM_INPUTS(ReadbackGroups),
      .WIDTH     (ReadbackWidth)
  ) u_readback_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (group_readback_valid),
      .in_ready_o (group_readback_ready),
      .in_data_i  (group_readback_data),
      .out_valid_o(readback_valid_o),
      .out_ready_i(readback_ready_i),
      .out_data_o (readback_data)
  );

  assign {readback_column_o, readback_item_o} = readback_data;

  // Assertions
  logic [NC-1:0] column_eoc_dropping;

  for (genvar column = 0; column < NC; column++) begin : gen_eoc_dropping
    assign column_eoc_dropping[column] = (eoc_hits_dropped_o[column] != '0);
  end

  `ND_ASSERT(one_eoc_dropping_a, $onehot0(column_eoc_dropping), clk_i, rst_ni)
  `ND_ASSERT(column_sums_aligned_a, (sum_valid_o == '0) || (sum_valid_o == '1), clk_i, rst_ni)
  `ND_ASSERT(column_stamps_equal_a, sum_valid_o[0] |-> (sum_stamp_o == {NC{sum_stamp_o[0]}}),
             clk_i, rst_ni)
  `ND_ASSERT(one_dropping_column_a, sum_valid_o[0] |-> $onehot0(sum_dropped_o), clk_i, rst_ni)
  `ND_ASSERT(column_strobes_equal_a, (column_stb_i == '0) || (column_stb_i == '1), clk_i, rst_ni)
  `ND_ASSERT(pop_only_valid_a, (eoc_pop_i & ~eoc_valid_o) == '0, clk_i, rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {column_stb_i, column_enable_i, eoc_pop_i, readback_ready_i},
                   clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(readback_handshake_a, readback_valid_o, readback_ready_i, readback_data,
                       clk_i, rst_ni)

endmodule
