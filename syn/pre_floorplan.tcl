# Floorplan timing repair without recovery and removal checks

# The internal reset is still one unbuffered net to every flop at this step,
# so its recovery slack of tens of nanoseconds would keep repair_timing busy
# on a path that placement buffers anyway. Later steps check it as usual.
set sta_recovery_removal_checks_enabled 0
