/* Stimulus generator of chip 2 of the module testbench */
#define ND_STIM_CHIP 2
#include "nd_stim_chip.h"
#include "../tb/nd_stim.c"
