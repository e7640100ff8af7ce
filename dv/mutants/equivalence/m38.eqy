# m38 changes the fine phase clamp only at 11, where both forms give 11, so
# every register and output of the calibration block must match.
[strategy sat]
use sat
depth 5
