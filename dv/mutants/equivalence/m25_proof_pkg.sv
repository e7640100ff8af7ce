// Views of the broadcast operation for the m25 equivalence pieces

package m25_proof_pkg;

  import nd_pkg::*;

  localparam int unsigned NumColumns = MatrixCols / CoreSize;

  // Fanout word as the periphery packs it, strobe above the broadcast word
  typedef struct packed {
    logic stb;
    nd_bcast_t word;
  } feed_t;

  typedef feed_t [NumColumns-1:0] column_feeds_t;
  typedef nd_bcast_t [NumColumns-1:0] column_words_t;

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

  // The same word as word_canonical, with the operation code rebuilt through
  // the all_rows bit. A view that passed the code through would share its net
  // with the word it reads, and EQY would then cut the code off from the
  // all_rows bit held beside it in the column's pipeline.
  function automatic nd_bcast_t word_canonical_apart(input nd_bcast_t word);
    word_canonical_apart = word_canonical(word);
    word_canonical_apart.op.op = nd_bcast_op_e'((word.op.op & {3{word.op.all_rows}})
        | (word.op.op & ~{3{word.op.all_rows}}));
  endfunction

  function automatic column_words_t words_canonical(input column_words_t words);
    for (int unsigned column = 0; column < NumColumns; column++) begin
      words_canonical[column] = word_canonical(words[column]);
    end
  endfunction

  function automatic feed_t feed_canonical(input feed_t feed);
    feed_canonical = feed;
    feed_canonical.word = word_canonical(feed.word);
  endfunction

  function automatic column_feeds_t feeds_canonical(input column_feeds_t feeds);
    for (int unsigned column = 0; column < NumColumns; column++) begin
      feeds_canonical[column] = feed_canonical(feeds[column]);
    end
  endfunction

endpackage
