rtl/top/wp_noc.sv
