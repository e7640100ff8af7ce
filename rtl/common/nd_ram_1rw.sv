// Single-port RAM wrapper with one cycle of read latency.

`include "nd_assert.svh"

module nd_ram_1rw #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024,
    localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic                    write_enable_i,
    input  logic [AddressWidth-1:0] address_i,
    input  logic [       WIDTH-1:0] write_data_i,
    output logic [       WIDTH-1:0] read_data_o
);

  // A write cycle leaves the read data unchanged, and so does an idle cycle.
  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_enable_i) begin
        memory_q[address_i] <= write_data_i;
      end else begin
        read_data_q <= memory_q[address_i];
      end
    end
  end

  assign read_data_o = read_data_q;

  // Assertions
  `ND_ASSERT_KNOWN(enable_known_a, enable_i, clk_i, rst_ni)
  `ND_ASSERT(write_enable_known_a, enable_i |-> !$isunknown(write_enable_i), clk_i, rst_ni)
  `ND_ASSERT(address_known_a, enable_i |-> !$isunknown(address_i), clk_i, rst_ni)
  `ND_ASSERT(address_in_range_a, enable_i |-> (32'(address_i) < DEPTH), clk_i, rst_ni)

endmodule
