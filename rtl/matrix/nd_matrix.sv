// Pixel matrix: COLS/8 core columns of ROWS/8 cores each.
// The crossing strobe and broadcast word reach every core exactly three cycles
// after they enter the matrix, through one register here, one per column and
// one per group of cores inside the column, so the crossing edge of every core
// is at the end of phase 8. The crossing sums of the columns are merged in two
// register stages, and the pixel vectors are mapped between matrix and core
// order. Each column drives its own link to the periphery, which carries its
// records, done markers and readback items.

`include "nd_assert.svh"

module nd_matrix
  import nd_pkg::*;
#(
    parameter int unsigned ROWS = MatrixRows,
    parameter int unsigned COLS = MatrixCols,
    localparam int unsigned NC = COLS / CoreSize,
    localparam int unsigned HitsWidth = HitSumWidth,
    localparam int unsigned DropsWidth = HitDropSumWidth
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     crossing_stb_i,
    input  nd_bcast_t                                bcast_i,
    input  logic           [                 NC-1:0] column_enable_i,
    input  logic           [          ROWS*COLS-1:0] disc_i,
    output logic           [ROWS*COLS*TrimWidth-1:0] trim_o,
    output logic           [          ROWS*COLS-1:0] inject_o,
    output logic           [                 NC-1:0] link_valid_o,
    output nd_chain_item_t [                 NC-1:0] link_item_o,
    input  logic           [                 NC-1:0] link_credit_i,
    output logic                                     hitor_valid_o,
    output logic                                     hitor_o,
    output logic           [         StampWidth-1:0] hitor_stamp_o,
    output logic                                     hits_valid_o,
    output logic           [          HitsWidth-1:0] hits_stored_o,
    output logic           [          HitsWidth-1:0] hits_lost_o,
    output logic           [         DropsWidth-1:0] hits_dropped_o,
    output logic                                     read_dropped_o
);

  localparam int unsigned CoreRows = ROWS / CoreSize;
  localparam int unsigned CorePixels = CoreSize * CoreSize;
  localparam int unsigned ColumnSumWidth = $clog2(CoreRows * CorePixels + 1);
  localparam int unsigned SumGroupColumns = 8;
  localparam int unsigned SumGroups = (NC + SumGroupColumns - 1) / SumGroupColumns;
  localparam int unsigned GroupSumWidth = $clog2(SumGroupColumns * CoreRows * CorePixels + 1);
  localparam int unsigned ColumnDropWidth = $clog2(CoreRows * CoreDropMax + 1);
  localparam int unsigned GroupDropWidth = $clog2(SumGroupColumns * CoreRows * CoreDropMax + 1);

  if ((ROWS % CoreSize != 0) || (COLS % CoreSize != 0) || (NC > 50) || (CoreRows > 48)) begin
    : gen_size_check
    $error("nd_matrix: ROWS and COLS must be multiples of 8, with at most 48 x 50 cores");
  end

  // Broadcast stage of the matrix
  logic stb_stage_q;
  nd_bcast_t bcast_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stb_stage_q   <= 1'b0;
      bcast_stage_q <= '0;
    end else begin
      stb_stage_q   <= crossing_stb_i;
      bcast_stage_q <= bcast_i;
    end
  end

  // Columns
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0] column_disc;
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0][TrimWidth-1:0] column_trim;
  logic [NC-1:0][ROWS-1:0][CoreSize-1:0] column_inject;
  logic [NC-1:0] sum_valid;
  logic [NC-1:0][StampWidth-1:0] sum_stamp;
  logic [NC-1:0] sum_hitor;
  logic [NC-1:0][ColumnSumWidth-1:0] sum_stored;
  logic [NC-1:0][ColumnSumWidth-1:0] sum_lost;
  logic [NC-1:0][ColumnDropWidth-1:0] sum_hits_dropped;
  logic [NC-1:0] sum_dropped;

  for (genvar column = 0; column < NC; column++) begin : gen_column
    logic column_stb_q;
    nd_bcast_t column_bcast_q;
    logic column_enable_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        column_stb_q <= 1'b0;
        column_bcast_q <= '0;
        column_enable_q <= 1'b0;
      end else begin
        column_stb_q <= stb_stage_q;
        column_bcast_q <= bcast_stage_q;
        column_enable_q <= column_enable_i[column];
      end
    end

    nd_column #(
        .CORE_ROWS(CoreRows)
    ) u_column (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .crossing_stb_i    (column_stb_q),
        .bcast_i           (column_bcast_q),
        .column_enable_i   (column_enable_q),
        .core_col_i        (CoreColWidth'(column)),
        .disc_i            (column_disc[column]),
        .trim_o            (column_trim[column]),
        .inject_o          (column_inject[column]),
        .link_valid_o      (link_valid_o[column]),
        .link_item_o       (link_item_o[column]),
        .link_credit_i     (link_credit_i[column]),
        .sum_valid_o       (sum_valid[column]),
        .sum_stamp_o       (sum_stamp[column]),
        .sum_hitor_o       (sum_hitor[column]),
        .sum_stored_o      (sum_stored[column]),
        .sum_lost_o        (sum_lost[column]),
        .sum_hits_dropped_o(sum_hits_dropped[column]),
        .sum_dropped_o     (sum_dropped[column])
    );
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

  // Crossing sums, first stage over groups of columns
  // Every column produces its sums in the same cycle, so column 0 gives the
  // valid strobe and the stamp for all of them.
  logic group_valid_q;
  logic [StampWidth-1:0] group_stamp_q;
  logic [SumGroups-1:0] group_hitor_q;
  logic [SumGroups-1:0][GroupSumWidth-1:0] group_stored_q;
  logic [SumGroups-1:0][GroupSumWidth-1:0] group_lost_q;
  logic [SumGroups-1:0][GroupDropWidth-1:0] group_hits_dropped_q;
  logic [SumGroups-1:0] group_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_stamp_q <= '0;
    end else begin
      group_valid_q <= sum_valid[0];
      if (sum_valid[0]) begin
        group_stamp_q <= sum_stamp[0];
      end
    end
  end

  for (genvar group = 0; group < SumGroups; group++) begin : gen_sum_group
    localparam int unsigned FirstColumn = group * SumGroupColumns;
    localparam int unsigned LastColumn = (FirstColumn + SumGroupColumns > NC) ?
        NC - 1 : FirstColumn + SumGroupColumns - 1;

    logic hitor_d;
    logic [GroupSumWidth-1:0] stored_d;
    logic [GroupSumWidth-1:0] lost_d;
    logic [GroupDropWidth-1:0] hits_dropped_d;
    logic drop_d;

    always_comb begin
      hitor_d = 1'b0;
      stored_d = '0;
      lost_d = '0;
      hits_dropped_d = '0;
      drop_d = 1'b0;
      for (int unsigned column = FirstColumn; column <= LastColumn; column++) begin
        hitor_d |= sum_hitor[column];
        stored_d += GroupSumWidth'(sum_stored[column]);
        lost_d += GroupSumWidth'(sum_lost[column]);
        hits_dropped_d += GroupDropWidth'(sum_hits_dropped[column]);
        drop_d |= sum_dropped[column];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_hitor_q[group] <= 1'b0;
        group_stored_q[group] <= '0;
        group_lost_q[group] <= '0;
        group_hits_dropped_q[group] <= '0;
        group_drop_q[group] <= 1'b0;
      end else if (sum_valid[0]) begin
        group_hitor_q[group] <= hitor_d;
        group_stored_q[group] <= stored_d;
        group_lost_q[group] <= lost_d;
        group_hits_dropped_q[group] <= hits_dropped_d;
        group_drop_q[group] <= drop_d;
      end
    end
  end

  // Crossing sums, second stage
  logic total_valid_q;
  logic [StampWidth-1:0] total_stamp_q;
  logic total_hitor_q;
  logic [HitsWidth-1:0] total_stored_q;
  logic [HitsWidth-1:0] total_lost_q;
  logic [DropsWidth-1:0] total_hits_dropped_q;
  logic total_drop_q;
  logic total_hitor_d;
  logic [HitsWidth-1:0] total_stored_d;
  logic [HitsWidth-1:0] total_lost_d;
  logic [DropsWidth-1:0] total_hits_dropped_d;

  always_comb begin
    total_hitor_d = 1'b0;
    total_stored_d = '0;
    total_lost_d = '0;
    total_hits_dropped_d = '0;
    for (int unsigned group = 0; group < SumGroups; group++) begin
      total_hitor_d |= group_hitor_q[group];
      total_stored_d += HitsWidth'(group_stored_q[group]);
      total_lost_d += HitsWidth'(group_lost_q[group]);
      total_hits_dropped_d += DropsWidth'(group_hits_dropped_q[group]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
      total_stamp_q <= '0;
      total_hitor_q <= 1'b0;
      total_stored_q <= '0;
      total_lost_q <= '0;
      total_hits_dropped_q <= '0;
      total_drop_q <= 1'b0;
    end else begin
      total_valid_q <= group_valid_q;
      if (group_valid_q) begin
        total_stamp_q <= group_stamp_q;
        total_hitor_q <= total_hitor_d;
        total_stored_q <= total_stored_d;
        total_lost_q <= total_lost_d;
        total_hits_dropped_q <= total_hits_dropped_d;
        total_drop_q <= |group_drop_q;
      end
    end
  end

  assign hitor_valid_o = total_valid_q;
  assign hitor_o = total_hitor_q;
  assign hitor_stamp_o = total_stamp_q;
  assign hits_valid_o = total_valid_q;
  assign hits_stored_o = total_stored_q;
  assign hits_lost_o = total_lost_q;
  assign hits_dropped_o = total_hits_dropped_q;
  assign read_dropped_o = total_valid_q && total_drop_q;

  // Assertions
  `ND_ASSERT(column_sums_aligned_a, (sum_valid == '0) || (sum_valid == '1), clk_i, rst_ni)
  `ND_ASSERT(column_stamps_equal_a, sum_valid[0] |-> (sum_stamp == {NC{sum_stamp[0]}}), clk_i,
             rst_ni)
  `ND_ASSERT(one_dropping_column_a, sum_valid[0] |-> $onehot0(sum_dropped), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(inputs_known_a, {crossing_stb_i, column_enable_i, link_credit_i}, clk_i, rst_ni)

endmodule
