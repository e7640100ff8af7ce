/* Stimulus generator of chip 3 of the module testbench */
#define ND_STIM_CHIP 3
#include "nd_stim_chip.h"
#include "../tb/nd_stim.c"
