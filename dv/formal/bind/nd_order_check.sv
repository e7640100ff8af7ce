// Event order checks of the periphery, bound into nd_periphery

`include "nd_assert.svh"

module nd_order_check
  import nd_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             accept_i,
    input logic           [   TagWidth-1:0] accept_tag_i,
    input logic           [ExtTagWidth-1:0] accept_ext_tag_i,
    input logic           [  L1idWidth-1:0] accept_l1id_i,
    input logic                             emit_i,
    input logic           [   TagWidth-1:0] emit_tag_i,
    input logic                             header_i,
    input nd_trig_entry_t                   header_entry_i
);

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [ExtTagWidth-1:0] ext_tag;
    logic [L1idWidth-1:0] l1id;
  } accepted_t;

  // Accepted triggers not yet handed to the builder's output, oldest first,
  // and those handed over whose header has not left
  accepted_t accepted_q[$];
  accepted_t emitted_q[$];
  logic emit_in_order;
  logic header_in_order;

  always_comb begin
    emit_in_order = (accepted_q.size() != 0) && (accepted_q[0].tag == emit_tag_i);
    header_in_order = (emitted_q.size() != 0) && (emitted_q[0].ext_tag == header_entry_i.ext_tag)
        && (emitted_q[0].l1id == header_entry_i.l1id);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q.delete();
      emitted_q.delete();
    end else begin
      if (emit_i && emit_in_order) begin
        emitted_q.push_back(accepted_q.pop_front());
      end
      if (header_i && header_in_order) begin
        void'(emitted_q.pop_front());
      end
      if (accept_i) begin
        accepted_q.push_back('{tag: accept_tag_i, ext_tag: accept_ext_tag_i, l1id: accept_l1id_i
                             });
      end
    end
  end

  `ND_ASSERT(emit_in_table_order_a, emit_i |-> emit_in_order, clk_i, rst_ni)
  `ND_ASSERT(header_in_table_order_a, header_i |-> header_in_order, clk_i, rst_ni)
  `ND_ASSERT(accepted_within_table_a, accepted_q.size() <= NumTags, clk_i, rst_ni)

endmodule
