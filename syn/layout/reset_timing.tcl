# Reset timing after placement
# The constraints leave the clears of the registers out while the reset nets
# still have their full fan-out from synthesis. Placement has buffered them
# by now, so we time recovery and removal from here on.
unset_path_exceptions -to [all_registers -async_pins]
