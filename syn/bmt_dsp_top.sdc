# Reset input of the two tops

# Take the block reset pin as asynchronous
# At a top, rst_n reaches only the block reset synchronizer and, as the host
# port's rst_async_n, the core reset synchronizer. Both assert at once and
# release from their own flops, so no path from the pin is timed.
set_false_path -from [get_ports rst_n]
