// One register file macro of the two-port RAM wrapper, chosen by depth.

module nd_ram_1r1w_tile #(
    parameter int unsigned DEPTH = 128,
    localparam int unsigned WIDTH = (DEPTH == 32) ? 46 : 64,
    localparam int unsigned AddressWidth = $clog2(DEPTH)
) (
    input  logic                    clk_i,
    input  logic                    read_enable_i,
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       WIDTH-1:0] read_data_o,
    input  logic                    write_enable_i,
    input  logic [AddressWidth-1:0] write_address_i,
    input  logic [       WIDTH-1:0] write_data_i
);

  localparam logic [WIDTH-1:0] FullMask = '1;

  if (DEPTH == 128) begin : gen_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_enable_i),
        .raddr_in (read_address_i),
        .rdata_out(read_data_o),
        .wclk     (clk_i),
        .wen_in   (write_enable_i),
        .waddr_in (write_address_i),
        .wdata_in (write_data_i),
        .wmask_in (FullMask)
    );
  end else if (DEPTH == 64) begin : gen_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_enable_i),
        .raddr_in (read_address_i),
        .rdata_out(read_data_o),
        .wclk     (clk_i),
        .wen_in   (write_enable_i),
        .waddr_in (write_address_i),
        .wdata_in (write_data_i),
        .wmask_in (FullMask)
    );
  end else if (DEPTH == 32) begin : gen_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_enable_i),
        .raddr_in (read_address_i),
        .rdata_out(read_data_o),
        .wclk     (clk_i),
        .wen_in   (write_enable_i),
        .waddr_in (write_address_i),
        .wdata_in (write_data_i),
        .wmask_in (FullMask)
    );
  end else begin : gen_no_macro
    $error("nd_ram_1r1w_tile: no register file macro of depth %0d", DEPTH);
  end

endmodule
