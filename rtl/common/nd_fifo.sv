// Synchronous FIFO with flop storage and registered outputs.
// The head entry is kept in its own output register, which is loaded from the
// storage ring on a pop or straight from the input when the FIFO runs empty, so
// out_data_o, out_valid_o and in_ready_o all come from flops.

`include "nd_assert.svh"

module nd_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     WIDTH-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     WIDTH-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PointerWidth-1:0] LastIndex = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);
  localparam logic [CountWidth-1:0] OneCount = CountWidth'(1);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PointerWidth-1:0] write_pointer_d, write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d, read_pointer_q;
  logic [PointerWidth-1:0] read_pointer_next;
  logic [CountWidth-1:0] count_d, count_q;
  logic full_d, full_q;
  logic out_valid_d, out_valid_q;
  logic [WIDTH-1:0] out_data_d, out_data_q;
  logic push, pop;

  if (DEPTH < 2) begin : gen_depth_check
    $error("nd_fifo needs DEPTH of at least 2");
  end

  // Handshakes
  assign push = in_valid_i && !full_q;
  assign pop = out_valid_q && out_ready_i;

  // Pointers and count
  assign read_pointer_next = (read_pointer_q == LastIndex) ? '0 : read_pointer_q + 1'b1;

  always_comb begin
    write_pointer_d = write_pointer_q;
    read_pointer_d = read_pointer_q;
    count_d = count_q;

    if (push) begin
      write_pointer_d = (write_pointer_q == LastIndex) ? '0 : write_pointer_q + 1'b1;
    end
    if (pop) begin
      read_pointer_d = read_pointer_next;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      write_pointer_d = '0;
      read_pointer_d = '0;
      count_d = '0;
    end
  end

  assign full_d = (count_d == FullCount);
  assign out_valid_d = (count_d != '0);

  // Head register
  // A pop with two or more entries stored takes the next entry from the ring.
  // When the entry being pushed becomes the head, it bypasses the ring.
  always_comb begin
    out_data_d = out_data_q;
    if (pop && (count_q > OneCount)) begin
      out_data_d = storage_q[read_pointer_next];
    end else if (push && ((count_q == '0) || (pop && (count_q == OneCount)))) begin
      out_data_d = in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      write_pointer_q <= write_pointer_d;
      read_pointer_q <= read_pointer_d;
      count_q <= count_d;
      full_q <= full_d;
      out_valid_q <= out_valid_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    out_data_q <= out_data_d;
    if (push) begin
      storage_q[write_pointer_q] <= in_data_i;
    end
  end

  assign in_ready_o = !full_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign count_o = count_q;

  // Assertions
  `ND_ASSERT(count_in_range_a, count_q <= FullCount, clk_i, rst_ni)
  `ND_ASSERT(no_push_when_full_a, push |-> (count_q < FullCount), clk_i, rst_ni)
  `ND_ASSERT(no_pop_when_empty_a, pop |-> (count_q != '0), clk_i, rst_ni)
  `ND_ASSERT(full_matches_count_a, full_q == (count_q == FullCount), clk_i, rst_ni)
  `ND_ASSERT(valid_matches_count_a, out_valid_q == (count_q != '0), clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {in_valid_i, out_ready_i, flush_i}, clk_i, rst_ni)
  `ND_ASSERT(data_known_a, out_valid_o |-> !$isunknown(out_data_o), clk_i, rst_ni)
  `ND_ASSERT(out_held_until_ready_a,
             (out_valid_o && !out_ready_i && !flush_i) |=> (out_valid_o && $stable(out_data_o)),
             clk_i, rst_ni)
  `ND_COVER(full_c, full_q, clk_i, rst_ni)
  `ND_COVER(push_pop_full_c, full_q && pop, clk_i, rst_ni)

endmodule
