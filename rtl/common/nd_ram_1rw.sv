// Single-port RAM wrapper with one cycle of read latency. An array of over
// 4,096 bits is built from the PDK's single-port RAM macros, banked by the
// upper address bits and sliced by width, and a smaller one stays in flops.
// Both forms behave alike at the ports.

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

  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (WIDTH * DEPTH > MacroThresholdBits);

  logic read;
  assign read = enable_i && !write_enable_i;

  // A write cycle leaves the read data unchanged, and so does an idle cycle.
  if (UseMacros) begin : gen_macros
    localparam int unsigned MacroDepth = (DEPTH >= 2048) ? 2048 : ((DEPTH >= 256) ? 256 : 64);
    localparam int unsigned MacroWidth = (MacroDepth == 2048) ? 39 : ((MacroDepth == 256) ? 32 : 21);
    localparam int unsigned MacroAddressWidth = $clog2(MacroDepth);
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Slices = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned PaddedWidth = Slices * MacroWidth;

    logic [MacroAddressWidth-1:0] row;
    logic [BankWidth-1:0] bank_select;
    logic [BankWidth-1:0] read_bank_q;
    logic [PaddedWidth-1:0] write_padded;
    logic [PaddedWidth-1:0] bank_data[Banks];
    logic [PaddedWidth-1:0] read_padded;

    // Address split
    assign row = MacroAddressWidth'(address_i);
    if (Banks > 1) begin : gen_bank_select
      assign bank_select = BankWidth'(address_i >> MacroAddressWidth);
    end else begin : gen_one_bank
      assign bank_select = '0;
    end
    assign write_padded = PaddedWidth'(write_data_i);

    // Banks of macros
    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
      for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
        nd_ram_1rw_tile #(
            .DEPTH(MacroDepth)
        ) u_tile (
            .clk_i         (clk_i),
            .enable_i      (enable_i && (bank_select == BankWidth'(bank))),
            .write_enable_i(write_enable_i),
            .address_i     (row),
            .write_data_i  (write_padded[slice*MacroWidth+:MacroWidth]),
            .read_data_o   (bank_data[bank][slice*MacroWidth+:MacroWidth])
        );
      end
    end

    // Read bank select, moved only by a read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (read) begin
        read_bank_q <= bank_select;
      end
    end

    assign read_padded = bank_data[read_bank_q];

    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] unused_padding;
    assign unused_padding = read_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    assign read_data_o = read_padded[WIDTH-1:0];

  end else begin : gen_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (enable_i && write_enable_i) begin
        memory_q[address_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        read_data_q <= memory_q[address_i];
      end
    end

    assign read_data_o = read_data_q;
  end

  // Assertions
  `ND_ASSERT_KNOWN(enable_known_a, enable_i, clk_i, rst_ni)
  `ND_ASSERT(write_enable_known_a, enable_i |-> !$isunknown(write_enable_i), clk_i, rst_ni)
  `ND_ASSERT(address_known_a, enable_i |-> !$isunknown(address_i), clk_i, rst_ni)
  `ND_ASSERT(address_in_range_a, enable_i |-> (32'(address_i) < DEPTH), clk_i, rst_ni)

endmodule
