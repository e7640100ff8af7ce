// Checkers of the formal properties, bound into the design for simulation
+incdir+rtl/pkg
dv/formal/bind/nd_gather_check.sv
dv/formal/bind/nd_gather_bind.sv
