# m31 changes only in_use, which drives a cover point and nothing else, so
# every register and output of the region buffer must match.
[strategy sat]
use sat
depth 5
