rtl/cdc/wp_cdc_phase.sv
rtl/cdc/wp_async_fifo.sv
rtl/cdc/wp_axi_cdc.sv
