# Time the reset trees

# Synthesis leaves the asynchronous set and clear pins untimed, because their nets are
# unbuffered until placement. Placement has buffered them by now, so recovery and removal are
# checked from clock tree synthesis to sign-off.
unset_path_exceptions -to [all_registers -async_pins]
puts "time_resets: recovery and removal checks on [llength [all_registers -async_pins]] pins"
