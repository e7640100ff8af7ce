// Random-stimulus run of the nd_trigger_table proof harness, so its properties are also checked in simulation

module tb_formal_trigger_table;

  import nd_pkg::*;

  localparam int unsigned Cycles = 100000;

  logic                   clk;
  logic                   rst_n;
  logic                   cand_valid;
  logic                   cand_self;
  logic [ExtTagWidth-1:0] cand_ext_tag;
  logic                   settling;
  logic                   ecr;
  logic                   close_set;
  logic [   TagWidth-1:0] close_set_tag;
  logic                   emit;
  logic [   TagWidth-1:0] emit_tag;
  logic                   release_valid;
  logic [   TagWidth-1:0] release_tag;
  logic                   marker_take;

  formal_trigger_table harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cand_valid_i   (cand_valid),
      .cand_self_i    (cand_self),
      .cand_ext_tag_i (cand_ext_tag),
      .settling_i     (settling),
      .ecr_i          (ecr),
      .close_set_i    (close_set),
      .close_set_tag_i(close_set_tag),
      .emit_i         (emit),
      .emit_tag_i     (emit_tag),
      .release_i      (release_valid),
      .release_tag_i  (release_tag),
      .marker_take_i  (marker_take)
  );

  initial begin
    clk = 1'b0;
    forever #1.0 clk = !clk;
  end

  // Entries reached
  int unsigned accepts;
  int unsigned full_rejects;
  int unsigned releases;
  int unsigned late_closes;
  int unsigned open_rejects;
  int unsigned first_after_ecr;
  int unsigned first_at_ecr;
  int unsigned run_at_ecr;
  logic        ecr_since_accept;

  initial begin
    accepts = 0;
    full_rejects = 0;
    releases = 0;
    late_closes = 0;
    open_rejects = 0;
    first_after_ecr = 0;
    first_at_ecr = 0;
    run_at_ecr = 0;
    ecr_since_accept = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      accepts += harness.accept;
      full_rejects += harness.rejected_full;
      releases += release_valid;
      late_closes += close_set && !harness.entry_valid[close_set_tag];
      open_rejects += harness.rejected_full && !harness.entry_valid[harness.next_tag_q];
      if (harness.rejected && harness.joins_entry && !harness.counted_q[harness.last_tag_q]) begin
        first_after_ecr += ecr_since_accept || ecr;
        first_at_ecr += ecr;
      end
      if (harness.accept) begin
        ecr_since_accept = 1'b0;
      end else if (ecr) begin
        ecr_since_accept = 1'b1;
      end
      run_at_ecr += harness.rejected && !harness.joins_entry && ecr
          && (!harness.run_q || marker_take);
    end
  end

  // Random legal tag among those with the given state, or none
  function automatic logic pick(input logic [NumTags-1:0] candidates,
                                output logic [TagWidth-1:0] tag);
    int unsigned start;
    start = $urandom_range(NumTags - 1);
    tag   = '0;
    for (int offset = 0; offset < NumTags; offset++) begin
      if (candidates[(start+offset)%NumTags]) begin
        tag = TagWidth'((start + offset) % NumTags);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Hand-overs and releases slow down in some phases, so the table fills
  initial begin
    rst_n = 1'b0;
    cand_valid = 1'b0;
    cand_self = 1'b0;
    cand_ext_tag = '0;
    settling = 1'b0;
    ecr = 1'b0;
    close_set = 1'b0;
    close_set_tag = '0;
    emit = 1'b0;
    emit_tag = '0;
    release_valid = 1'b0;
    release_tag = '0;
    marker_take = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      logic slow;
      @(negedge clk);
      slow = ((cycle / 2000) % 2 == 1);
      cand_valid = ($urandom_range(2) == 0);
      cand_self = $urandom_range(1);
      cand_ext_tag = ExtTagWidth'($urandom);
      settling = ($urandom_range(49) == 0);
      ecr = ($urandom_range(49) == 0);
      close_set = pick(harness.open_q, close_set_tag) && ($urandom_range(slow ? 1 : 5) == 0);
      emit = pick(harness.entry_valid & ~harness.emitted_q, emit_tag) &&
          ($urandom_range(slow ? 9 : 1) == 0);
      release_valid = pick(harness.entry_valid & harness.emitted_q, release_tag) &&
          ($urandom_range(slow ? 9 : 1) == 0);
      marker_take = harness.marker_pending && ($urandom_range(3) == 0);
    end

    $display("accepts %0d, full rejects %0d (%0d by an open tag), releases %0d", accepts,
             full_rejects, open_rejects, releases);
    $display("closes after the release %0d", late_closes);
    $display("first rejections of an entry after an ECR %0d (%0d in its cycle)", first_after_ecr,
             first_at_ecr);
    $display("marker runs started in the cycle of an ECR %0d", run_at_ecr);
    if ((accepts == 0) || (full_rejects == 0) || (releases == 0) || (late_closes == 0) ||
        (open_rejects == 0) || (first_after_ecr == 0) || (first_at_ecr == 0) ||
        (run_at_ecr == 0)) begin
      $error("stimulus did not fill and drain the table or missed an ECR case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
