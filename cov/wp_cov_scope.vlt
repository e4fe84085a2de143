`verilator_config

// Leave testbench, checker and cover point lines uncounted
// make coverage reads the line and branch points of rtl/ only, and counting the others costs
// run time in every instrumented simulation. The cover properties of these files still count.
coverage_off -file "dv/*"
coverage_off -file "cov/*"
