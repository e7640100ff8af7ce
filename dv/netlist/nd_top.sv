// Stand-in for nd_top in the netlist tests: the synthesized chip of one size,
// whose top was renamed nd_top_netlist, behind the parameters of the RTL top.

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

  // The netlist was built for one size only
  if (ROWS != `NETLIST_ROWS || COLS != `NETLIST_COLS) begin : gen_size_check
    $error(
        "nd_top netlist is %0d x %0d, asked for %0d x %0d", `NETLIST_ROWS, `NETLIST_COLS, ROWS, COLS
    );
  end

  nd_top_netlist u_netlist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .chip_id_i    (chip_id_i),
      .cmd_symbol_i (cmd_symbol_i),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_lock_i   (cmd_lock_i),
      .disc_i       (disc_i),
      .trim_o       (trim_o),
      .inject_o     (inject_o),
      .lane_frame_o (lane_frame_o),
      .lane_valid_o (lane_valid_o),
      .lane_ready_i (lane_ready_i),
      .merge_frame_i(merge_frame_i),
      .merge_valid_i(merge_valid_i),
      .merge_lock_i (merge_lock_i)
  );

endmodule
