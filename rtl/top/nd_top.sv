`include "nd_assert.svh"

// Naiad-ROC chip top
//
// The pixel matrix and the periphery share one clock. Reset is asserted
// asynchronously and released through a synchronizer, so every unit leaves
// reset on the same edge.

module nd_top
  import nd_pkg::*;
#(
  parameter int unsigned ROWS = MatrixRows,
  parameter int unsigned COLS = MatrixCols
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [      ChipIdWidth-1:0]         chip_id_i,
  input  logic [      SymbolWidth-1:0]         cmd_symbol_i,
  input  logic                                 cmd_valid_i,
  input  logic                                 cmd_lock_i,
  input  logic [        ROWS*COLS-1:0]         disc_i,
  output logic [ROWS*COLS*TrimWidth-1:0]       trim_o,
  output logic [        ROWS*COLS-1:0]         inject_o,
  output logic [         NumLanes-1:0][FrameWidth-1:0] lane_frame_o,
  output logic [         NumLanes-1:0]         lane_valid_o,
  input  logic [         NumLanes-1:0]         lane_ready_i
);

  localparam int unsigned NumColumns = COLS / CoreSize;

  logic rst_n;

  // Reset release
  logic lanes_on;

  nd_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n),
    .copy_no(lanes_on)
  );

  // Matrix to periphery
  logic [NumLanes-1:0] framer_valid;
  logic crossing_stb;
  nd_bcast_t bcast;
  logic [NumColumns-1:0] column_enable;
  logic [NumColumns-1:0] link_valid;
  nd_chain_item_t [NumColumns-1:0] link_item;
  logic [NumColumns-1:0] link_credit;
  logic hitor_valid;
  logic hitor;
  logic [StampWidth-1:0] hitor_stamp;
  logic hits_valid;
  logic [HitSumWidth-1:0] hits_stored;
  logic [HitSumWidth-1:0] hits_lost;
  logic [HitDropSumWidth-1:0] hits_dropped;
  logic read_dropped;

  nd_matrix #(
    .ROWS(ROWS),
    .COLS(COLS)
  ) u_matrix (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .crossing_stb_i   (crossing_stb),
    .bcast_i          (bcast),
    .column_enable_i  (column_enable),
    .disc_i           (disc_i),
    .trim_o           (trim_o),
    .inject_o         (inject_o),
    .link_valid_o     (link_valid),
    .link_item_o      (link_item),
    .link_credit_i    (link_credit),
    .hitor_valid_o    (hitor_valid),
    .hitor_o          (hitor),
    .hitor_stamp_o    (hitor_stamp),
    .hits_valid_o     (hits_valid),
    .hits_stored_o    (hits_stored),
    .hits_lost_o      (hits_lost),
    .hits_dropped_o   (hits_dropped),
    .read_dropped_o   (read_dropped)
  );

  nd_periphery #(
    .NumColumns(NumColumns)
  ) u_periphery (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .chip_id_i        (chip_id_i),
    .cmd_symbol_i     (cmd_symbol_i),
    .cmd_valid_i      (cmd_valid_i),
    .cmd_lock_i       (cmd_lock_i),
    .lane_frame_o     (lane_frame_o),
    .lane_valid_o     (framer_valid),
    .lane_ready_i     (lane_ready_i),
    .crossing_stb_o   (crossing_stb),
    .bcast_o          (bcast),
    .column_enable_o  (column_enable),
    .link_valid_i     (link_valid),
    .link_item_i      (link_item),
    .link_credit_o    (link_credit),
    .hitor_valid_i    (hitor_valid),
    .hitor_i          (hitor),
    .hitor_stamp_i    (hitor_stamp),
    .hits_valid_i     (hits_valid),
    .hits_stored_i    (hits_stored),
    .hits_lost_i      (hits_lost),
    .hits_dropped_i   (hits_dropped),
    .read_dropped_i   (read_dropped)
  );

  // Lane valids
  // They come from a copy of the last reset synchronizer stage, so that the
  // outputs do not hang on the reset tree, which reaches every register.
  assign lane_valid_o = {NumLanes{lanes_on}};

  `ND_ASSERT(no_frame_in_reset_a, !rst_n |-> (lane_valid_o == '0), clk_i, 1'b1)
  `ND_ASSERT(lane_valid_copy_a, lane_valid_o == framer_valid, clk_i, rst_ni)

  // Credits of each column link
  // The column's credits, its foot register and what is on the far side of
  // the link always add up to the depth of the far buffer.
`ifndef SYNTHESIS
  for (genvar column = 0; column < NumColumns; column++) begin : gen_link_check
    logic [EocCountWidth+1:0] total;

    assign total = (EocCountWidth + 2)'(u_matrix.gen_column[column].u_column.credits_q)
        + (EocCountWidth + 2)'(link_valid[column] && (link_item[column].kind != ItemFlush))
        + (EocCountWidth + 2)'(u_periphery.gen_link[column].u_link.in_flight);

    `ND_ASSERT(link_credits_conserved_a, total == (EocCountWidth + 2)'(EocDepth), clk_i, rst_n)
  end
`endif

endmodule
