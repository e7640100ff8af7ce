// Checkers of the formal properties, bound into the design for simulation
+incdir+rtl/pkg
dv/formal/bind/nd_gather_check.sv
dv/formal/bind/nd_gather_bind.sv
dv/formal/bind/nd_order_check.sv
dv/formal/bind/nd_order_bind.sv
dv/formal/bind/nd_timeout_check.sv
dv/formal/bind/nd_timeout_bind.sv
dv/formal/bind/nd_crossing_check.sv
dv/formal/bind/nd_crossing_bind.sv
