// Packages and the shared include folder.
// Every file list names its paths from the repository root and is passed with
// -f from there (make always runs in the root). A file appears in one list
// only, because synthesis refuses a file read twice. Unit lists hold their own
// files, and the top list (or a testbench list) gathers pkg.f, common.f and
// the unit lists with -f and their root-relative paths.
+incdir+rtl/pkg
rtl/pkg/nd_pkg.sv
rtl/pkg/nd_reg_pkg.sv
