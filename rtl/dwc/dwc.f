rtl/dwc/wp_axi_dwc_pkg.sv
rtl/dwc/wp_axi_dwc_tracker.sv
rtl/dwc/wp_axi_dwc_up.sv
rtl/dwc/wp_axi_dwc_down_wr.sv
rtl/dwc/wp_axi_dwc_down_rd.sv
rtl/dwc/wp_axi_dwc_down.sv
rtl/dwc/wp_axi_dwc.sv
