// Matrix: regions and cores, then columns, end-of-column buffers and the matrix
-f rtl/matrix_core.f
rtl/matrix/nd_readback_arbiter.sv
rtl/matrix/nd_eoc_buffer.sv
rtl/matrix/nd_column.sv
rtl/matrix/nd_matrix.sv
