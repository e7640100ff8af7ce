// Simulation model of the PDK's two-port register file macros.
// Synthesis takes the macros from their Liberty files, so this file is hidden
// from it.

`ifndef SYNTHESIS

module nd_model_regfile #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned AddressWidth = $clog2(DEPTH)
) (
    input  logic                    rclk,
    input  logic                    ren_in,
    input  logic [AddressWidth-1:0] raddr_in,
    output logic [       WIDTH-1:0] rdata_out,
    input  logic                    wclk,
    input  logic                    wen_in,
    input  logic [AddressWidth-1:0] waddr_in,
    input  logic [       WIDTH-1:0] wdata_in,
    input  logic [       WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write with bit mask
  // An unknown enable, or an unknown address while enabled, spoils the whole
  // array, so a netlist that leaves reset with X on these pins fails loudly.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        memory[entry] <= 'x;
      end
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, holding the data while not enabled
  // A read of the address being written returns the old word.
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule

`endif
