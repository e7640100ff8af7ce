Block | Instances | Cells | Registers | Area (um2) | Setup slack WC, synthesis estimate (ps) | Setup slack WC, timer (ps) | Hold slack BC, timer (ps) | Synthesis CPU (s), peak (GB) | Timing wall (s), peak (GB)
--- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---:
nd_periphery | 1 | 354,181 | 90,478 | 56,851.4 | 22 | 162.0 | -58.6 | 169, 0.99 | 23, 1.44
whole chip | 1 | 354,181 | 90,478 | 56,851.4 | | 162.0 | -58.6 | |

Broadcast exception of nd_core: 4816 of its 4816 region registers end a relaxed path from the broadcast, the latest arriving at 1285.7 ps against 24900.2 ps required. Paths from the slot advances into the region state keep one cycle: 2020.1 ps required at most.
