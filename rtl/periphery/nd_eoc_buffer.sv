// End-of-column buffer of one core column, beside the event builder.
// Items arrive from the column link against credits, and every entry that
// leaves, or is discarded, sends one credit back up the credit pipe, at most
// one a cycle. Records and done markers wait at the head for the event builder,
// while a readback item at the head is moved into its own holding register for
// the readback merge, so it never blocks the builder. A flush marker from the
// column discards everything ahead of it and is reported on flushed_o. We keep
// running counts of the pixel hits and the readbacks held, so the marker gives
// the hits of the discarded records and the number of discarded readbacks
// without reading the entries.

`include "nd_assert.svh"

module nd_eoc_buffer
  import nd_pkg::*;
#(
    parameter int unsigned DEPTH = EocDepth,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   in_valid_i,
    input  nd_chain_item_t                         in_item_i,
    output logic                                   credit_o,
    output logic           [       CountWidth-1:0] held_o,
    output logic                                   flushed_o,
    output logic           [EocDropCountWidth-1:0] hits_dropped_o,
    output logic           [       CountWidth-1:0] reads_dropped_o,
    output logic                                   eoc_valid_o,
    output nd_chain_item_t                         eoc_item_o,
    input  logic                                   eoc_pop_i,
    output logic                                   readback_valid_o,
    output nd_chain_item_t                         readback_item_o,
    input  logic                                   readback_ready_i
);

  localparam int unsigned ItemWidth = $bits(nd_chain_item_t);

  logic marker;
  logic push;
  logic in_ready;
  logic head_valid;
  nd_chain_item_t head_item;
  logic [CountWidth-1:0] count;
  logic head_is_readback;
  logic move_readback;
  logic pop;
  logic [CountWidth-1:0] discard;
  logic [CountWidth:0] owed_total;
  logic [CountWidth-1:0] owed_d, owed_q;
  logic credit_d, credit_q;
  logic flushed_q;
  logic readback_valid_d, readback_valid_q;
  nd_chain_item_t readback_item_q;

  // Link input
  assign marker = in_valid_i && (in_item_i.kind == ItemFlush);
  assign push   = in_valid_i && !marker;

  // Storage
  nd_fifo #(
      .WIDTH(ItemWidth),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (marker),
      .in_valid_i (push),
      .in_ready_o (in_ready),
      .in_data_i  (in_item_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head_item),
      .count_o    (count)
  );

  // Head steering
  // Nothing leaves in the cycle the marker arrives, so every entry stored then
  // is discarded and owes one credit.
  assign head_is_readback = head_valid && (head_item.kind == ItemReadback);
  assign move_readback = head_is_readback && !readback_valid_q && !marker;
  assign pop = ((eoc_pop_i && !head_is_readback) || move_readback) && !marker;

  assign eoc_valid_o = head_valid && !head_is_readback;
  assign eoc_item_o = head_item;

  // Readback holding register
  // A flush leaves it alone, so a readback that reached it before the marker
  // is still answered.
  always_comb begin
    readback_valid_d = readback_valid_q;
    if (move_readback) begin
      readback_valid_d = 1'b1;
    end else if (readback_ready_i) begin
      readback_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
      readback_item_q  <= '0;
    end else begin
      readback_valid_q <= readback_valid_d;
      if (move_readback) begin
        readback_item_q <= head_item;
      end
    end
  end

  assign readback_valid_o = readback_valid_q;
  assign readback_item_o = readback_item_q;

  // Credit return
  // Discarded entries are owed and go back one a cycle like pops, so the
  // column never sees more credits than the link can carry.
  assign discard = marker ? count : '0;
  assign owed_total = (CountWidth + 1)'(owed_q) + (CountWidth + 1)'(pop)
      + (CountWidth + 1)'(discard);
  assign credit_d = (owed_total != '0);
  assign owed_d = CountWidth'(owed_total - (CountWidth + 1)'(credit_d));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      credit_q <= 1'b0;
      flushed_q <= 1'b0;
    end else begin
      owed_q <= owed_d;
      credit_q <= credit_d;
      flushed_q <= marker;
    end
  end

  assign credit_o  = credit_q;
  assign flushed_o = flushed_q;
  assign held_o    = count + owed_q + CountWidth'(credit_q);

  // Hits held
  logic [EocDropCountWidth-1:0] hits_in;
  logic [EocDropCountWidth-1:0] hits_out;
  logic [EocDropCountWidth-1:0] hits_held_d, hits_held_q;
  logic [EocDropCountWidth-1:0] hits_dropped_q;

  assign hits_in = (push && (in_item_i.kind == ItemRecord)) ? EocDropCountWidth'(nd_record_hits(
      in_item_i.tot
  )) : '0;
  assign hits_out = (pop && (head_item.kind == ItemRecord)) ? EocDropCountWidth'(nd_record_hits(
      head_item.tot
  )) : '0;
  assign hits_held_d = marker ? '0 : hits_held_q + hits_in - hits_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_held_q <= '0;
      hits_dropped_q <= '0;
    end else begin
      hits_held_q <= hits_held_d;
      hits_dropped_q <= marker ? hits_held_q : '0;
    end
  end

  assign hits_dropped_o = hits_dropped_q;

  // Readbacks held
  logic [CountWidth-1:0] reads_held_d, reads_held_q;
  logic [CountWidth-1:0] reads_dropped_q;

  assign reads_held_d = marker ? '0 : reads_held_q + CountWidth'(push && (in_item_i.kind == ItemReadback))
      - CountWidth'(move_readback);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_held_q <= '0;
      reads_dropped_q <= '0;
    end else begin
      reads_held_q <= reads_held_d;
      reads_dropped_q <= marker ? reads_held_q : '0;
    end
  end

  assign reads_dropped_o = reads_dropped_q;

  // Assertions
  `ND_ASSERT(hits_empty_a, (count == '0) |-> (hits_held_q == '0), clk_i, rst_ni)
  `ND_ASSERT(hits_in_range_a, hits_held_q <= EocDropCountWidth'(DEPTH * RegionPixels), clk_i,
             rst_ni)
  `ND_ASSERT(hits_never_below_zero_a, hits_out <= hits_held_q, clk_i, rst_ni)
  `ND_ASSERT(hits_dropped_with_marker_a, (hits_dropped_o != '0) |-> flushed_o, clk_i, rst_ni)
  `ND_COVER(marker_drops_hits_c, marker && (hits_held_q != '0), clk_i, rst_ni)
  `ND_ASSERT(reads_in_range_a, reads_held_q <= count, clk_i, rst_ni)
  `ND_ASSERT(reads_dropped_with_marker_a, (reads_dropped_o != '0) |-> flushed_o, clk_i, rst_ni)
  `ND_COVER(marker_drops_reads_c, marker && (reads_held_q != '0), clk_i, rst_ni)
  `ND_ASSERT(push_has_room_a, push |-> in_ready, clk_i, rst_ni)
  `ND_ASSERT(pop_has_item_a, eoc_pop_i |-> eoc_valid_o, clk_i, rst_ni)
  `ND_ASSERT(no_pop_at_marker_a, marker |-> !eoc_pop_i, clk_i, rst_ni)
  `ND_ASSERT(
      held_in_range_a,
      (CountWidth + 1)'(count) + (CountWidth + 1)'(owed_q) + (CountWidth + 1)'(credit_q) <= (CountWidth + 1)'(DEPTH),
      clk_i, rst_ni)
  `ND_ASSERT(marker_empties_a, marker |=> (count == '0), clk_i, rst_ni)
  `ND_ASSERT(
      credit_per_leaving_entry_a,
      ((CountWidth + 1)'(owed_d) + (CountWidth + 1)'(credit_d)) == ((CountWidth + 1)'(owed_q) + (CountWidth + 1)'(pop) + (CountWidth + 1)'(discard)),
      clk_i, rst_ni)
  `ND_ASSERT_KNOWN(control_known_a, {in_valid_i, eoc_pop_i, readback_ready_i}, clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(readback_handshake_a, readback_valid_o, readback_ready_i, readback_item_o,
                       clk_i, rst_ni)
  `ND_ASSERT(head_held_a, (eoc_valid_o && !eoc_pop_i && !marker) |=> (eoc_valid_o && $stable
                          (eoc_item_o)), clk_i, rst_ni)
  `ND_COVER(full_c, count == CountWidth'(DEPTH), clk_i, rst_ni)
  `ND_COVER(marker_discards_c, marker && (count != '0), clk_i, rst_ni)
  `ND_COVER(credits_owed_c, owed_q > CountWidth'(1), clk_i, rst_ni)
  `ND_COVER(readback_waits_c, readback_valid_o && !readback_ready_i && head_is_readback, clk_i,
            rst_ni)

endmodule
