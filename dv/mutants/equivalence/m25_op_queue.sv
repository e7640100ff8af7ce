// Operation queue of nd_config, with its data typed as the operation

module m25_op_queue
  import nd_pkg::*;
#(
    parameter  int unsigned DEPTH      = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  nd_bcast_op_t                  in_data_i,
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output nd_bcast_op_t                  out_data_o,
    output logic         [CountWidth-1:0] count_o
);

  nd_fifo #(
      .WIDTH($bits(nd_bcast_op_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o)
  );

endmodule
