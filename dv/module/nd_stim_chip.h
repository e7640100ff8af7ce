/* Gives the stimulus generator's functions the chip's own names, so that each
   chip of the module testbench links a generator with state of its own */

#ifndef ND_STIM_CHIP
#error "ND_STIM_CHIP must name the chip"
#endif

#define ND_STIM_PASTE(chip, name) nd_stim##chip##_##name
#define ND_STIM_NAME(chip, name) ND_STIM_PASTE(chip, name)

#define nd_stim_open ND_STIM_NAME(ND_STIM_CHIP, open)
#define nd_stim_value ND_STIM_NAME(ND_STIM_CHIP, value)
#define nd_stim_symbol ND_STIM_NAME(ND_STIM_CHIP, symbol)
#define nd_stim_trigger ND_STIM_NAME(ND_STIM_CHIP, trigger)
#define nd_stim_next_command ND_STIM_NAME(ND_STIM_CHIP, next_command)
#define nd_stim_take_command ND_STIM_NAME(ND_STIM_CHIP, take_command)
#define nd_stim_lock ND_STIM_NAME(ND_STIM_CHIP, lock)
#define nd_stim_reset ND_STIM_NAME(ND_STIM_CHIP, reset)
#define nd_stim_phase ND_STIM_NAME(ND_STIM_CHIP, phase)
#define nd_stim_hold ND_STIM_NAME(ND_STIM_CHIP, hold)
#define nd_stim_changes ND_STIM_NAME(ND_STIM_CHIP, changes)
#define nd_stim_change ND_STIM_NAME(ND_STIM_CHIP, change)
#define nd_stim_cycle_changes ND_STIM_NAME(ND_STIM_CHIP, cycle_changes)
#define nd_stim_cycle_change ND_STIM_NAME(ND_STIM_CHIP, cycle_change)
#define nd_stim_inject ND_STIM_NAME(ND_STIM_CHIP, inject)
#define nd_stim_summary ND_STIM_NAME(ND_STIM_CHIP, summary)
#define nd_stim_crc ND_STIM_NAME(ND_STIM_CHIP, crc)
