// Packages and the shared include folder.
// Every file list names its paths from the repository root and is passed with
// -f from there (make always runs in the root). A list that needs another one
// uses -f with the root-relative path of that list.
+incdir+rtl/pkg
rtl/pkg/nd_pkg.sv
rtl/pkg/nd_reg_pkg.sv
