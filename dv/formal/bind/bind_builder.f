// Timeout checks alone, for the event builder test
+incdir+rtl/pkg
dv/formal/bind/nd_timeout_check.sv
dv/formal/bind/nd_timeout_bind.sv
