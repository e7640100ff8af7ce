// Readback merge beside the event builder: round-robin arbiters over groups of
// eight column links, then one over the groups. Each item is tagged with its
// column, and every arbiter stage has its own queue with a registered ready.

`include "nd_assert.svh"

module nd_readback_merge
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS = 50
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic           [ NUM_COLUMNS-1:0]         in_valid_i,
    output logic           [ NUM_COLUMNS-1:0]         in_ready_o,
    input  nd_chain_item_t [ NUM_COLUMNS-1:0]         in_item_i,
    output logic                                      out_valid_o,
    input  logic                                      out_ready_i,
    output nd_chain_item_t                            out_item_o,
    output logic           [CoreColWidth-1:0]         out_column_o
);

  localparam int unsigned GroupColumns = 8;
  localparam int unsigned Groups = (NUM_COLUMNS + GroupColumns - 1) / GroupColumns;
  localparam int unsigned ItemWidth = $bits(nd_chain_item_t);
  localparam int unsigned TaggedWidth = CoreColWidth + ItemWidth;

  // First level over groups of columns
  logic [Groups-1:0] group_valid;
  logic [Groups-1:0] group_ready;
  logic [Groups-1:0][TaggedWidth-1:0] group_data;
  logic [TaggedWidth-1:0] out_data;

  for (genvar group = 0; group < Groups; group++) begin : gen_group
    localparam int unsigned FirstColumn = group * GroupColumns;
    localparam int unsigned Inputs = (FirstColumn + GroupColumns > NUM_COLUMNS) ?
        NUM_COLUMNS - FirstColumn : GroupColumns;

    logic [Inputs-1:0][TaggedWidth-1:0] tagged_items;

    for (genvar input_index = 0; input_index < Inputs; input_index++) begin : gen_tag
      assign tagged_items[input_index] = {
        CoreColWidth'(FirstColumn + input_index), in_item_i[FirstColumn+input_index]
      };
    end

    nd_readback_arbiter #(
        .NUM_INPUTS(Inputs),
        .WIDTH     (TaggedWidth)
    ) u_group_arbiter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid_i[FirstColumn+:Inputs]),
        .in_ready_o (in_ready_o[FirstColumn+:Inputs]),
        .in_data_i  (tagged_items),
        .out_valid_o(group_valid[group]),
        .out_ready_i(group_ready[group]),
        .out_data_o (group_data[group])
    );
  end

  // Second level
  nd_readback_arbiter #(
      .NUM_INPUTS(Groups),
      .WIDTH     (TaggedWidth)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (group_valid),
      .in_ready_o (group_ready),
      .in_data_i  (group_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  assign {out_column_o, out_item_o} = out_data;

  // Assertions
  `ND_ASSERT(ready_only_valid_a, (in_ready_o & ~in_valid_i) == '0, clk_i, rst_ni)
  `ND_ASSERT(readback_kind_a, out_valid_o |-> (out_item_o.kind == ItemReadback), clk_i, rst_ni)
  `ND_ASSERT(column_in_range_a, out_valid_o |-> (out_column_o < CoreColWidth'(NUM_COLUMNS)),
             clk_i, rst_ni)
  `ND_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_data, clk_i, rst_ni)

endmodule
