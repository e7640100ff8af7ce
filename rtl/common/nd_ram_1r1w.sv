// Two-port RAM wrapper, one write port and one read port with one cycle of read latency.

`include "nd_assert.svh"

module nd_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024,
    localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    read_enable_i,
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       WIDTH-1:0] read_data_o,
    input  logic                    write_enable_i,
    input  logic [AddressWidth-1:0] write_address_i,
    input  logic [       WIDTH-1:0] write_data_i
);

  // Collision rule: a read and a write of the same address in one cycle return
  // the old data. The read data holds its value in cycles without a read, like
  // the register file macros that large instances will map to.
  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      memory_q[write_address_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      read_data_q <= memory_q[read_address_i];
    end
  end

  assign read_data_o = read_data_q;

  // Assertions
  `ND_ASSERT_KNOWN(enables_known_a, {read_enable_i, write_enable_i}, clk_i, rst_ni)
  `ND_ASSERT(read_address_known_a, read_enable_i |-> !$isunknown(read_address_i), clk_i, rst_ni)
  `ND_ASSERT(write_address_known_a, write_enable_i |-> !$isunknown(write_address_i), clk_i, rst_ni)
  `ND_ASSERT(read_address_in_range_a, read_enable_i |-> (32'(read_address_i) < DEPTH), clk_i,
             rst_ni)
  `ND_ASSERT(write_address_in_range_a, write_enable_i |-> (32'(write_address_i) < DEPTH), clk_i,
             rst_ni)

endmodule
