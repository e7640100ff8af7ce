// Random-stimulus run of the nd_event_builder proof harness, so its properties are also checked in simulation

module tb_formal_event_builder;

  import nd_pkg::*;

  localparam int unsigned NumColumns = 2;
  localparam int unsigned Cycles = 200000;

  logic                                        clk;
  logic                                        rst_n;
  logic [NumColumns-1:0]                       item_valid;
  logic [NumColumns-1:0]                       item_done;
  logic [NumColumns-1:0][RegionIndexWidth-1:0] item_region;
  logic [NumColumns-1:0][    RegionPixels-1:0] item_hits;
  logic                                        accept;
  logic                                        accept_reject;
  logic [ L1idWidth-1:0]                       accept_reject_l1id;
  logic                                        close;
  logic                                        marker;
  logic                                        out_ready;
  logic [           1:0]                       timeout;

  formal_event_builder #(
      .NUM_COLUMNS(NumColumns)
  ) harness (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .item_valid_i        (item_valid),
      .item_done_i         (item_done),
      .item_region_i       (item_region),
      .item_hits_i         (item_hits),
      .accept_i            (accept),
      .accept_reject_i     (accept_reject),
      .accept_reject_l1id_i(accept_reject_l1id),
      .close_i             (close),
      .marker_i            (marker),
      .out_ready_i         (out_ready),
      .timeout_i           (timeout)
  );

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Items reached
  int unsigned headers;
  int unsigned records;
  int unsigned timeouts;
  int unsigned ends;
  int unsigned releases;
  int unsigned reject_markers;
  logic        reached;

  initial begin
    headers = 0;
    records = 0;
    timeouts = 0;
    ends = 0;
    releases = 0;
    reject_markers = 0;
  end

  always @(posedge clk) begin
    if (rst_n && harness.handed) begin
      headers += (harness.out_item.kind == BuildHeader);
      records += (harness.out_item.kind == BuildRecord);
      timeouts += (harness.out_item.kind == BuildTimeout);
      ends += (harness.out_item.kind == BuildEnd);
      reject_markers += harness.owed_q && (harness.out_item.kind == BuildMarker);
    end
    if (rst_n) begin
      releases += harness.release_valid;
    end
  end

  // One column is slow in some phases, so it times out and delivers late
  initial begin
    rst_n = 1'b0;
    item_valid = '0;
    item_done = '0;
    item_region = '0;
    item_hits = '0;
    accept = 1'b0;
    accept_reject = 1'b0;
    accept_reject_l1id = '0;
    close = 1'b0;
    marker = 1'b0;
    out_ready = 1'b0;
    timeout = 2'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      for (int column = 0; column < NumColumns; column++) begin
        item_valid[column] = ((column == 1) && ((cycle / 1000) % 3 == 1)) ?
            ($urandom_range(19) == 0) : ($urandom_range(2) != 0);
        item_done[column] = ($urandom_range(2) == 0);
        item_region[column] = RegionIndexWidth'($urandom);
        item_hits[column] = RegionPixels'($urandom);
      end
      accept = ($urandom_range(7) == 0);
      accept_reject = ($urandom_range(7) == 0);
      accept_reject_l1id = L1idWidth'($urandom);
      close = ($urandom_range(5) == 0);
      marker = ($urandom_range(99) == 0);
      out_ready = ($urandom_range(3) != 0);
    end

    $display("headers %0d, records %0d, timeouts %0d, ends %0d, releases %0d", headers, records,
             timeouts, ends, releases);
    $display("markers after an end item %0d", reject_markers);
    // With empty columns no late done marker arrives, so nothing is released
    reached = (headers != 0) && (ends != 0) && (timeouts != 0) && (reject_markers != 0);
`ifndef LIVENESS
    reached = reached && (records != 0) && (releases != 0);
`endif
    if (!reached) begin
      $error("stimulus did not reach every kind of item");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
