// Lane framer, paths from the repository root
+incdir+rtl/pkg
rtl/periphery/nd_framer_scrambler.sv
rtl/periphery/nd_framer_service_count.sv
rtl/periphery/nd_framer_lane.sv
rtl/periphery/nd_lane_framer.sv
