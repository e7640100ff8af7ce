// Timeout bounds of the event builder, bound into nd_event_builder

`include "nd_assert.svh"

module nd_timeout_check
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COLUMNS = 50
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    waiting_i,
    input logic [CoreColWidth-1:0] wait_column_i,
    input logic                    timeout_i,
    input logic [            15:0] build_timeout_i,
    input logic [ NUM_COLUMNS-1:0] owing_i,
    input logic [ NUM_COLUMNS-1:0] ontime_done_i,
    input logic                    apply_i,
    input logic [CoreColWidth-1:0] apply_column_i,
    input logic [ NUM_COLUMNS-1:0] bound_hit_i,
    input logic [            15:0] resync_bound_i
);

  localparam int unsigned CycleWidth = 24;
  localparam int unsigned StepCycles = 64;

  // Counted cycles at the column the builder waits on
  // A cycle counts when the tag has closed, the column has nothing for the
  // builder and the output is not stalled. The timeout item goes out in the
  // counted cycle after the bound. Only with a bound of 0 can the output queue
  // be full then, which delays the item by one counted cycle.
  logic [CycleWidth-1:0] waited_q;
  logic [CoreColWidth-1:0] wait_column_q;
  logic waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
      wait_column_q <= '0;
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= waiting_i && !timeout_i;
      wait_column_q <= wait_column_i;
      if (!waiting_i || timeout_i) begin
        waited_q <= '0;
      end else if (!waiting_q || (wait_column_i != wait_column_q)) begin
        waited_q <= CycleWidth'(1);
      end else if (waited_q != '1) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  logic [CycleWidth-1:0] wait_limit;

  assign wait_limit = (build_timeout_i == '0) ? CycleWidth'(1) : CycleWidth'(build_timeout_i);

  `ND_ASSERT(column_timeout_bound_a, waited_q <= wait_limit, clk_i, rst_ni)

  // Owed cycles of each column
  // Every cycle in which the column owes a late done marker counts. A late
  // done marker leaves the count alone, so only a done marker taken on time
  // or a resync clears it.
  logic [NUM_COLUMNS-1:0][CycleWidth-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int column = 0; column < int'(NUM_COLUMNS); column++) begin
        if (ontime_done_i[column] || (apply_i && (apply_column_i == CoreColWidth'(column)))) begin
          owed_q[column] <= '0;
        end else if (owing_i[column] && (owed_q[column] != '1)) begin
          owed_q[column] <= owed_q[column] + 1'b1;
        end
      end
    end
  end

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column
    `ND_ASSERT(resync_not_late_a,
               (resync_bound_i == '1) || bound_hit_i[column] || !owing_i[column]
               || (owed_q[column] < (CycleWidth'(resync_bound_i) + 1'b1) * StepCycles),
               clk_i, rst_ni)
    `ND_ASSERT(resync_not_early_a,
               !bound_hit_i[column] || (owed_q[column] > CycleWidth'(resync_bound_i) * StepCycles),
               clk_i, rst_ni)
  end

endmodule
