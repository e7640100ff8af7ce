// Slot ownership checks alone, for the core test
+incdir+rtl/pkg
dv/formal/bind/nd_gather_check.sv
dv/formal/bind/nd_gather_bind.sv
