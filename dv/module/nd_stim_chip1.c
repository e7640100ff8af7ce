/* Stimulus generator of chip 1 of the module testbench */
#define ND_STIM_CHIP 1
#include "nd_stim_chip.h"
#include "../tb/nd_stim.c"
