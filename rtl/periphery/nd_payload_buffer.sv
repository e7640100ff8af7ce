// Payload buffer: 1,024 payloads in a two-port RAM with a four-entry output
// queue of flops. RAM reads are issued on credit, so the queue always has room
// for the read in flight and the output streams at one payload a cycle. While
// the RAM and the read stage are empty, a payload skips the RAM and goes
// straight to the queue.

`include "nd_assert.svh"

module nd_payload_buffer
  import nd_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  nd_payload_t in_payload_i,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output nd_payload_t out_payload_o,
    output logic        empty_o,
    output logic        full_o
);

  localparam int unsigned EntryWidth = $bits(nd_payload_t);
  localparam int unsigned AddressWidth = $clog2(PayloadBufferDepth);
  localparam int unsigned CountWidth = AddressWidth + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = 3;

  logic [AddressWidth-1:0] write_address_q, write_address_d;
  logic [AddressWidth-1:0] read_address_q, read_address_d;
  logic [CountWidth-1:0] stored_q, stored_d;
  logic full_q, full_d;
  logic read_pending_q;
  logic push;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic queue_push;
  logic queue_ready;
  logic [QueueCountWidth-1:0] queue_count;
  nd_payload_t ram_data;
  nd_payload_t queue_data;

  // Credit and bypass
  assign push = in_valid_i && in_ready_o;
  assign bypass = push && (stored_q == '0) && !read_pending_q && queue_ready;
  assign ram_write = push && !bypass;
  assign ram_read = (stored_q != '0)
      && ((QueueCountWidth + 1)'(queue_count) + read_pending_q < (QueueCountWidth + 1)'(QueueDepth));
  assign queue_push = read_pending_q || bypass;
  assign queue_data = read_pending_q ? ram_data : in_payload_i;

  always_comb begin
    write_address_d = write_address_q + AddressWidth'(ram_write);
    read_address_d = read_address_q + AddressWidth'(ram_read);
    stored_d = stored_q + CountWidth'(ram_write) - CountWidth'(ram_read);
    full_d = (stored_d == CountWidth'(PayloadBufferDepth));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_address_q <= '0;
      read_address_q <= '0;
      stored_q <= '0;
      full_q <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      write_address_q <= write_address_d;
      read_address_q <= read_address_d;
      stored_q <= stored_d;
      full_q <= full_d;
      read_pending_q <= ram_read;
    end
  end

  nd_ram_1r1w #(
      .WIDTH(EntryWidth),
      .DEPTH(PayloadBufferDepth)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_enable_i  (ram_read),
      .read_address_i (read_address_q),
      .read_data_o    (ram_data),
      .write_enable_i (ram_write),
      .write_address_i(write_address_q),
      .write_data_i   (in_payload_i)
  );

  nd_fifo #(
      .WIDTH(EntryWidth),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_payload_o),
      .count_o    (queue_count)
  );

  assign in_ready_o = !full_q;
  assign full_o = full_q;
  assign empty_o = (stored_q == '0) && !read_pending_q && !out_valid_o;

  // Assertions
  `ND_ASSERT_KNOWN(control_known_a, {in_valid_i, out_ready_i}, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(in_handshake_a, in_valid_i, in_ready_o, in_payload_i, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_payload_o, clk_i, rst_ni)
  `ND_ASSERT(stored_in_range_a, stored_q <= CountWidth'(PayloadBufferDepth), clk_i, rst_ni)
  `ND_ASSERT(no_payload_lost_a, queue_push |-> queue_ready, clk_i, rst_ni)
  `ND_ASSERT(bypass_in_order_a, bypass |-> ((stored_q == '0) && !read_pending_q), clk_i, rst_ni)
  `ND_ASSERT(full_matches_count_a, full_q == (stored_q == CountWidth'(PayloadBufferDepth)), clk_i,
             rst_ni)
  `ND_COVER(full_c, full_q, clk_i, rst_ni)
  `ND_COVER(bypass_c, bypass, clk_i, rst_ni)

endmodule
