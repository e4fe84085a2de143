# Hold repair buffer limit

# Let timing repair insert as many buffers as the block has cells. A block of few cells behind
# wide ports, such as the RAM wrapper, needs a hold buffer on most of its inputs, because the
# macros hold for 50 ps, and runs past the stock limit of 20 percent (RSZ-0060).
rename repair_timing_helper stock_repair_timing_helper
proc repair_timing_helper {args} {
  stock_repair_timing_helper -max_buffer_percent 100 {*}$args
}
