// Pixel matrix with the column words in one port of the chip's width, of which
// the first COLS/8 words feed the columns

module m25_matrix
  import nd_pkg::*;
  import m25_proof_pkg::*;
#(
    parameter  int unsigned ROWS = MatrixRows,
    parameter  int unsigned COLS = MatrixCols,
    localparam int unsigned NC   = COLS / CoreSize
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic           [                 NC-1:0]                          column_rst_ni,
    input  logic           [                 NC-1:0]                          column_stb_i,
    input  column_words_t                                                     column_bcast_i,
    input  logic           [                 NC-1:0]                          column_enable_i,
    input  logic           [          ROWS*COLS-1:0]                          disc_i,
    output logic           [ROWS*COLS*TrimWidth-1:0]                          trim_o,
    output logic           [          ROWS*COLS-1:0]                          inject_o,
    output logic           [                 NC-1:0]                          link_valid_o,
    output nd_chain_item_t [                 NC-1:0]                          link_item_o,
    input  logic           [                 NC-1:0]                          link_credit_i,
    output logic           [                 NC-1:0]                          sum_valid_o,
    output logic           [                 NC-1:0][         StampWidth-1:0] sum_stamp_o,
    output logic           [                 NC-1:0]                          sum_hitor_o,
    output logic           [                 NC-1:0][     ColumnSumWidth-1:0] sum_stored_o,
    output logic           [                 NC-1:0][     ColumnSumWidth-1:0] sum_lost_o,
    output logic           [                 NC-1:0][ ColumnDropSumWidth-1:0] sum_hits_dropped_o,
    output logic           [                 NC-1:0][ColumnReadDropWidth-1:0] sum_dropped_o
);

  nd_matrix #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_matrix (
      .column_bcast_i(column_bcast_i[NC-1:0]),
      .*
  );

endmodule
