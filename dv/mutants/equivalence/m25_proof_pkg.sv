// Views of the broadcast operation for the m25 equivalence pieces

package m25_proof_pkg;

  import nd_pkg::*;

  // Operation with all_rows cleared on a pixel read
  function automatic nd_bcast_op_t read_rows_cleared(input nd_bcast_op_t op);
    read_rows_cleared = op;
    if (op.op == BcastPixRead) read_rows_cleared.all_rows = 1'b0;
  endfunction

  // Operation with all_rows cleared on everything but a pixel write
  function automatic nd_bcast_op_t op_canonical(input nd_bcast_op_t op);
    op_canonical = op;
    if (op.op != BcastPixWrite) op_canonical.all_rows = 1'b0;
  endfunction

  function automatic nd_bcast_t word_canonical(input nd_bcast_t word);
    word_canonical = word;
    word_canonical.op = op_canonical(word.op);
  endfunction

endpackage
