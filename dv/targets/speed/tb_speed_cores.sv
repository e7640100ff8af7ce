// Idle cores under a crossing strobe and broadcast word, for the cost per crossing
module tb_speed_cores;

  import nd_pkg::*;

`ifndef SPEED_CORES
  `define SPEED_CORES 288
`endif
`ifndef SPEED_CROSSINGS
  `define SPEED_CROSSINGS 600
`endif
`ifndef SPEED_STROBE
  `define SPEED_STROBE 1
`endif
`ifndef SPEED_BCAST
  `define SPEED_BCAST 1
`endif

  localparam int unsigned Cores = `SPEED_CORES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic strobe = 1'b0;
  nd_bcast_t bcast = '0;
  logic [Cores-1:0] out_valid;
  nd_chain_item_t [Cores-1:0] out_item;

  // Each crossing moves the stamp and decides the stamp of 500 crossings
  // before, as the trigger unit does with no trigger
  initial begin
    repeat (4) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    rst_n = 1'b1;
    for (int crossing = 0; crossing < `SPEED_CROSSINGS; crossing++) begin
      for (int cycle = 0; cycle < CyclesPerCrossing; cycle++) begin
        strobe = (cycle == 0) && `SPEED_STROBE;
        if (cycle == 0 && `SPEED_BCAST) begin
          bcast.stamp = bcast.stamp + 1'b1;
          bcast.decide_valid = 1'b1;
          bcast.decide_stamp = bcast.stamp - StampWidth'(500);
        end
        #1 clk = 1'b1;
        #1 clk = 1'b0;
      end
    end
    $finish;
  end

  for (genvar core = 0; core < Cores; core++) begin : gen_core
    nd_core u_core (
`ifdef SPEED_CLOCK_OFF
        .clk_i          (1'b0),
`else
        .clk_i          (clk),
`endif
        .rst_ni         (rst_n),
        .crossing_stb_i (strobe),
        .bcast_i        (bcast),
        .core_row_i     (CoreRowWidth'(core % 48)),
        .core_col_i     (CoreColWidth'(core / 48)),
        .is_top_i       (1'b1),
        .column_enable_i(1'b1),
        .disc_i         ('0),
        .trim_o         (),
        .inject_o       (),
        .in_valid_i     (1'b0),
        .in_ready_o     (),
        .in_item_i      ('0),
        .out_valid_o    (out_valid[core]),
        .out_ready_i    (1'b1),
        .out_item_o     (out_item[core]),
        .hitor_o        (),
        .stored_o       (),
        .lost_o         (),
        .read_dropped_o ()
    );
  end

endmodule
