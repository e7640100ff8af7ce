// One RAM macro of the single-port RAM wrapper, chosen by depth.

module nd_ram_1rw_tile #(
    parameter int unsigned DEPTH = 256,
    localparam int unsigned WIDTH = (DEPTH == 2048) ? 39 : ((DEPTH == 256) ? 32 : 21),
    localparam int unsigned AddressWidth = $clog2(DEPTH)
) (
    input  logic                    clk_i,
    input  logic                    enable_i,
    input  logic                    write_enable_i,
    input  logic [AddressWidth-1:0] address_i,
    input  logic [       WIDTH-1:0] write_data_i,
    output logic [       WIDTH-1:0] read_data_o
);

  if (DEPTH == 2048) begin : gen_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_enable_i),
        .addr_in(address_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else if (DEPTH == 256) begin : gen_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_enable_i),
        .addr_in(address_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else if (DEPTH == 64) begin : gen_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_enable_i),
        .addr_in(address_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else begin : gen_no_macro
    $error("nd_ram_1rw_tile: no RAM macro of depth %0d", DEPTH);
  end

endmodule
