# Blocks of the hierarchical synthesis, built in this order. The core is built
# once and read by the blocks above it as a timing model, the column once and
# placed 50 times by the matrix, and the periphery whole. The chip top holds
# the reset synchronizer and places the matrix and the periphery.

SYNTH_BLOCKS := nd_core nd_column nd_matrix nd_periphery nd_top

# File list of each block, from the repository root
SYNTH_LIST = syn/lists/$(1).f
# Constraints of each block
SYNTH_SDC = syn/constraints/$(1).sdc

# Blocks read as timing models (built before, from their own constraints)
SYNTH_MODELS_nd_column := nd_core
SYNTH_MODELS_nd_matrix := nd_core
SYNTH_MODELS_nd_top := nd_core

# Modules left as boxes in synthesis
SYNTH_BOXES_nd_matrix := nd_column
SYNTH_BOXES_nd_top := nd_matrix nd_periphery

# Boxes that synthesis reads as timing models, while the timer reads their
# netlists. The chip top reads the periphery's model, so that its estimate
# sees the periphery's real ports. Without it, synthesis took the periphery's
# reset input for a reset net of unknown fan-out (3 pF) and the reset
# synchronizer missed the clock by 394 ps, where the synthesized periphery
# buffers that input to 8 fF. The matrix stays a plain box, whose port times
# synthesis guesses, so that the top need not wait for the matrix's timing,
# the largest step of all.
SYNTH_BOX_MODELS_nd_top := nd_periphery

# RAM macros of the platform, read from their Liberty files. The platform has
# them at one corner only, which serves for both.
SYNTH_MACROS_nd_periphery := fakeregfile_128x64

# Modules kept whole, so the three copies of a triplicated register stay apart
SYNTH_KEEP_nd_periphery := nd_tmr_copy

# Netlists timed together for each block, and the timing models of the
# blocks they place. The matrix and the chip read the column as a model, whose
# own paths the column's timing covers. Read as 50 netlists, the column took
# the matrix's timing past 6 GB.
#
# The column's model is written with its cores left as empty boxes, because
# with the cores' models inside it had not been written after 40 minutes. It
# holds the column's own registers at its ports (broadcast, enables, reset
# release, link and sums). Its pixel ports and column number reach the cores
# by wiring alone and carry no timing, so above the column they are timed
# only by the core's and the column's own budgets.
TIMING_PARTS_nd_core := nd_core
TIMING_PARTS_nd_column := nd_column
TIMING_PARTS_nd_matrix := nd_matrix
TIMING_PARTS_nd_periphery := nd_periphery
TIMING_PARTS_nd_top := nd_top nd_matrix nd_periphery
TIMING_MODELS_nd_column := nd_core
TIMING_MODELS_nd_matrix := nd_column
TIMING_MODELS_nd_top := nd_column

# Blocks whose timing model the level above reads, and the one whose
# broadcast exception is reported
TIMING_MODEL_BLOCKS := nd_core nd_periphery
TIMING_BOXED_MODEL_BLOCKS := nd_column
TIMING_CHECK_BLOCKS := nd_core

# Instances of each block in the full-size chip (384 x 400 pixels)
SYNTH_INSTANCES_nd_core := 2400
SYNTH_INSTANCES_nd_column := 50
SYNTH_INSTANCES_nd_matrix := 1
SYNTH_INSTANCES_nd_periphery := 1
SYNTH_INSTANCES_nd_top := 1
