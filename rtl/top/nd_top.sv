`include "nd_assert.svh"

// Naiad-ROC chip top
//
// The pixel matrix and the periphery share one clock. Reset is asserted
// asynchronously and released through a synchronizer and then an equal-depth
// register tree to every core and periphery unit, so every unit leaves reset on
// the same edge.

module nd_top
  import nd_pkg::*;
#(
    parameter int unsigned ROWS = MatrixRows,
    parameter int unsigned COLS = MatrixCols
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic [        ChipIdWidth-1:0]                 chip_id_i,
    input  logic [        SymbolWidth-1:0]                 cmd_symbol_i,
    input  logic                                           cmd_valid_i,
    input  logic                                           cmd_lock_i,
    input  logic [          ROWS*COLS-1:0]                 disc_i,
    output logic [ROWS*COLS*TrimWidth-1:0]                 trim_o,
    output logic [          ROWS*COLS-1:0]                 inject_o,
    output logic [           NumLanes-1:0][FrameWidth-1:0] lane_frame_o,
    output logic [           NumLanes-1:0]                 lane_valid_o,
    input  logic [           NumLanes-1:0]                 lane_ready_i,
    input  logic [          NumInputs-1:0][FrameWidth-1:0] merge_frame_i,
    input  logic [          NumInputs-1:0]                 merge_valid_i,
    input  logic [          NumInputs-1:0]                 merge_lock_i
);

  localparam int unsigned NumColumns = COLS / CoreSize;

  logic rst_sync_n;
  logic unit_rst_n;
  logic lanes_on;
  logic [NumColumns-1:0] column_rst_n;

  // Reset synchronizer
  logic unused_sync_copy;

  nd_reset_sync u_reset_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (rst_sync_n),
      .copy_no(unused_sync_copy)
  );

  // Matrix to periphery
  logic [NumLanes-1:0] framer_valid;
  logic [NumColumns-1:0] column_stb;
  nd_bcast_t [NumColumns-1:0] column_bcast;
  logic [NumColumns-1:0] column_enable;
  logic [NumColumns-1:0] link_valid;
  nd_chain_item_t [NumColumns-1:0] link_item;
  logic [NumColumns-1:0] link_credit;
  logic [NumColumns-1:0] sum_valid;
  logic [NumColumns-1:0][StampWidth-1:0] sum_stamp;
  logic [NumColumns-1:0] sum_hitor;
  logic [NumColumns-1:0][ColumnSumWidth-1:0] sum_stored;
  logic [NumColumns-1:0][ColumnSumWidth-1:0] sum_lost;
  logic [NumColumns-1:0][ColumnDropSumWidth-1:0] sum_hits_dropped;
  logic [NumColumns-1:0][ColumnReadDropWidth-1:0] sum_dropped;

  nd_matrix #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_matrix (
      .clk_i             (clk_i),
      .rst_ni            (unit_rst_n),
      .column_rst_ni     (column_rst_n),
      .column_stb_i      (column_stb),
      .column_bcast_i    (column_bcast),
      .column_enable_i   (column_enable),
      .disc_i            (disc_i),
      .trim_o            (trim_o),
      .inject_o          (inject_o),
      .link_valid_o      (link_valid),
      .link_item_o       (link_item),
      .link_credit_i     (link_credit),
      .sum_valid_o       (sum_valid),
      .sum_stamp_o       (sum_stamp),
      .sum_hitor_o       (sum_hitor),
      .sum_stored_o      (sum_stored),
      .sum_lost_o        (sum_lost),
      .sum_hits_dropped_o(sum_hits_dropped),
      .sum_dropped_o     (sum_dropped)
  );

  nd_periphery #(
      .NUM_COLUMNS  (NumColumns),
      .NUM_CORE_ROWS(ROWS / CoreSize)
  ) u_periphery (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .chip_id_i         (chip_id_i),
      .cmd_symbol_i      (cmd_symbol_i),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_lock_i        (cmd_lock_i),
      .lane_frame_o      (lane_frame_o),
      .lane_valid_o      (framer_valid),
      .lane_ready_i      (lane_ready_i),
      .merge_frame_i     (merge_frame_i),
      .merge_valid_i     (merge_valid_i),
      .merge_lock_i      (merge_lock_i),
      .unit_rst_no       (unit_rst_n),
      .lanes_on_o        (lanes_on),
      .column_rst_no     (column_rst_n),
      .column_stb_o      (column_stb),
      .column_bcast_o    (column_bcast),
      .column_enable_o   (column_enable),
      .link_valid_i      (link_valid),
      .link_item_i       (link_item),
      .link_credit_o     (link_credit),
      .sum_valid_i       (sum_valid),
      .sum_stamp_i       (sum_stamp),
      .sum_hitor_i       (sum_hitor),
      .sum_stored_i      (sum_stored),
      .sum_lost_i        (sum_lost),
      .sum_hits_dropped_i(sum_hits_dropped),
      .sum_dropped_i     (sum_dropped)
  );

  // Lane valids
  // They come from a copy of the last stage of the periphery's reset release,
  // so that the outputs do not hang on the reset tree.
  assign lane_valid_o = {NumLanes{lanes_on}};

  // Reset release of every unit
  // Each column checks that its cores and its foot leave reset together, so
  // here one core reset of each column stands for the whole column.
  logic [NumColumns-1:0] core_rst_n;

`ifndef SYNTHESIS
  for (genvar column = 0; column < NumColumns; column++) begin : gen_core_reset
    assign core_rst_n[column] = u_matrix.gen_column[column].u_column.core_rst_n[0];
  end
`else
  assign core_rst_n = '0;
`endif

  logic unused_core_reset;
  assign unused_core_reset = ^core_rst_n;

  `ND_ASSERT(no_frame_in_reset_a, !unit_rst_n |-> (lane_valid_o == '0), clk_i, 1'b1)
  `ND_ASSERT(lane_valid_copy_a, lane_valid_o == framer_valid, clk_i, rst_ni)
  `ND_ASSERT(units_leave_reset_together_a,
             (core_rst_n == {NumColumns{unit_rst_n}}) && (lanes_on == unit_rst_n), clk_i, rst_ni)

  // Credits of each column link
  // The column's credits, its foot register and what is on the far side of
  // the link always add up to the depth of the far buffer.
`ifndef SYNTHESIS
  for (genvar column = 0; column < NumColumns; column++) begin : gen_link_check
    logic [EocCountWidth+1:0] total;

    assign total = (EocCountWidth + 2)'(u_matrix.gen_column[column].u_column.credits_q)
        + (EocCountWidth + 2)'(link_valid[column] && (link_item[column].kind != ItemFlush))
        + (EocCountWidth + 2)'(u_periphery.gen_link[column].u_link.in_flight);

    `ND_ASSERT(link_credits_conserved_a, total == (EocCountWidth + 2)'(EocDepth), clk_i, unit_rst_n)
  end
`endif

endmodule
