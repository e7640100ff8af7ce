// Random traffic on one two-port RAM wrapper, checked against an array model.

module tb_ram_1r1w_check #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic read_enable;
  logic [AddressWidth-1:0] read_address;
  logic [WIDTH-1:0] read_data;
  logic write_enable;
  logic [AddressWidth-1:0] write_address;
  logic [WIDTH-1:0] write_data;

  nd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_enable_i  (read_enable),
      .read_address_i (read_address),
      .read_data_o    (read_data),
      .write_enable_i (write_enable),
      .write_address_i(write_address),
      .write_data_i   (write_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Addresses near the last write make collisions and bank changes common
  function automatic logic [AddressWidth-1:0] random_address(input logic [AddressWidth-1:0] near);
    if ($urandom_range(3) == 0) return near;
    return AddressWidth'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    logic [WIDTH-1:0] model[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] expected;
    bit expected_known;
    int unsigned reads;

    done_o = 1'b0;
    errors_o = 0;
    reads = 0;
    expected_known = 0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    wait (rst_ni === 1'b1);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (expected_known && read_data !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $error("%m: cycle %0d read data %h, expected %h", cycle, read_data, expected);
        end
      end

      read_enable = ($urandom_range(2) != 0);
      write_enable = ($urandom_range(2) != 0);
      write_address = random_address(write_address);
      read_address = ($urandom_range(4) == 0) ? write_address : random_address(read_address);
      write_data = random_word();

      // The read returns the word before this cycle's write
      if (read_enable) begin
        expected = model[read_address];
        expected_known = written[read_address];
        reads += int'(expected_known);
      end
      if (write_enable) begin
        model[write_address]   = write_data;
        written[write_address] = 1;
      end
    end
    @(negedge clk_i);
    read_enable  = 1'b0;
    write_enable = 1'b0;
    if (reads < CYCLES / 4) begin
      errors_o++;
      $error("%m: only %0d reads of written words were checked", reads);
    end
    $display("%m: %0d x %0d, %0d reads checked, %0d errors", DEPTH, WIDTH, reads, errors_o);
    done_o = 1'b1;
  end

endmodule
