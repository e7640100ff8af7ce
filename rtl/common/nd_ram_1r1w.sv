// Two-port RAM wrapper, one write port and one read port with one cycle of
// read latency. An array of over 4,096 bits is built from the PDK's register
// file macros, banked by the upper address bits and sliced by width, and a
// smaller one stays in flops. Both forms behave alike at the ports.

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

  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (WIDTH * DEPTH > MacroThresholdBits);

  // Collision rule: a read and a write of the same address in one cycle return
  // the old data. The read data holds its value in cycles without a read.
  if (UseMacros) begin : gen_macros
    localparam int unsigned MacroDepth = (DEPTH >= 128) ? 128 : ((DEPTH >= 64) ? 64 : 32);
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned MacroAddressWidth = $clog2(MacroDepth);
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Slices = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned PaddedWidth = Slices * MacroWidth;

    logic [MacroAddressWidth-1:0] read_row;
    logic [MacroAddressWidth-1:0] write_row;
    logic [BankWidth-1:0] read_bank;
    logic [BankWidth-1:0] write_bank;
    logic [BankWidth-1:0] read_bank_q;
    logic [PaddedWidth-1:0] write_padded;
    logic [PaddedWidth-1:0] bank_data[Banks];
    logic [PaddedWidth-1:0] read_padded;

    // Address split
    assign read_row  = MacroAddressWidth'(read_address_i);
    assign write_row = MacroAddressWidth'(write_address_i);
    if (Banks > 1) begin : gen_bank_select
      assign read_bank  = BankWidth'(read_address_i >> MacroAddressWidth);
      assign write_bank = BankWidth'(write_address_i >> MacroAddressWidth);
    end else begin : gen_one_bank
      assign read_bank  = '0;
      assign write_bank = '0;
    end
    assign write_padded = PaddedWidth'(write_data_i);

    // Banks of macros
    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
      for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
        nd_ram_1r1w_tile #(
            .DEPTH(MacroDepth)
        ) u_tile (
            .clk_i          (clk_i),
            .read_enable_i  (read_enable_i && (read_bank == BankWidth'(bank))),
            .read_address_i (read_row),
            .read_data_o    (bank_data[bank][slice*MacroWidth+:MacroWidth]),
            .write_enable_i (write_enable_i && (write_bank == BankWidth'(bank))),
            .write_address_i(write_row),
            .write_data_i   (write_padded[slice*MacroWidth+:MacroWidth])
        );
      end
    end

    // Read bank select
    // Only the bank that was read drives the output, and every bank holds its
    // last read word, so the select moves only on a read.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (read_enable_i) begin
        read_bank_q <= read_bank;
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
  end

  // Assertions
  `ND_ASSERT_KNOWN(enables_known_a, {read_enable_i, write_enable_i}, clk_i, rst_ni)
  `ND_ASSERT(read_address_known_a, read_enable_i |-> !$isunknown(read_address_i), clk_i, rst_ni)
  `ND_ASSERT(write_address_known_a, write_enable_i |-> !$isunknown(write_address_i), clk_i, rst_ni)
  `ND_ASSERT(read_address_in_range_a, read_enable_i |-> (32'(read_address_i) < DEPTH), clk_i,
             rst_ni)
  `ND_ASSERT(write_address_in_range_a, write_enable_i |-> (32'(write_address_i) < DEPTH), clk_i,
             rst_ni)

endmodule
