/* Stimulus generator of chip 0 of the module testbench */
#define ND_STIM_CHIP 0
#include "nd_stim_chip.h"
#include "../tb/nd_stim.c"
