# Reset timing after placement
# The constraints leave the reset out while its nets still have their full
# fan-out from synthesis. Placement has buffered them by now, so we time
# recovery and removal at the clears from here on.
unset_path_exceptions -from [get_ports -quiet rst_ni]
unset_path_exceptions -to [all_registers -async_pins]
