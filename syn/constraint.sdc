current_design pk_top

# CLOCKS
# Liberty time unit is the picosecond.
create_clock -name clk -period 1875 [get_ports clk]
create_clock -name s_axil_aclk -period 5000 [get_ports s_axil_aclk]

# The two domains meet only in synchronizers and in the handshake, whose
# payload is held stable while the request is up.
set_clock_groups -asynchronous -group {clk} -group {s_axil_aclk}

# PORT DELAYS
set clk_inputs [get_ports {rst s_rpt_tvalid s_rpt_tdata* s_ntc_tvalid s_ntc_tdata* m_map_tready frame_strobe* phy_*}]
set axi_inputs [get_ports {s_axil_aresetn s_axil_awaddr* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid s_axil_bready s_axil_araddr* s_axil_arvalid s_axil_rready}]
set clk_outputs [get_ports {s_rpt_tready s_ntc_tready m_map_tvalid m_map_tdata* m_map_tlast brx_*}]
set axi_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready s_axil_rdata* s_axil_rresp* s_axil_rvalid irq}]

set_input_delay -max 600 -clock clk $clk_inputs
set_input_delay -min 50 -clock clk $clk_inputs
set_output_delay -max 600 -clock clk $clk_outputs
set_output_delay -min 50 -clock clk $clk_outputs

set_input_delay -max 1500 -clock s_axil_aclk $axi_inputs
set_input_delay -min 100 -clock s_axil_aclk $axi_inputs
set_output_delay -max 1500 -clock s_axil_aclk $axi_outputs
set_output_delay -min 100 -clock s_axil_aclk $axi_outputs
