// Simulation model of the PDK's single-port RAM macros, which have no write
// mask. Synthesis takes the macros from their Liberty files, so this file is
// hidden from it.

`ifndef SYNTHESIS

module nd_model_sram #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AddressWidth = $clog2(DEPTH)
) (
    input  logic                    clk,
    input  logic                    ce_in,
    input  logic                    we_in,
    input  logic [AddressWidth-1:0] addr_in,
    input  logic [       WIDTH-1:0] wd_in,
    output logic [       WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read or write
  // We take the read data to hold through write and idle cycles, and an
  // unknown control spoils the array and the read data.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        memory[entry] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule

`endif
