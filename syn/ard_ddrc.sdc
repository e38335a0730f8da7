# Ardara-DDRC timing constraints, ASAP7 (times in ps)

# Controller clock at 575 MHz
create_clock -name clk -period 1739 [get_ports clk]

# Leave room for clock jitter and the skew of a tree not yet built
set_clock_uncertainty 50 [get_clocks clk]

# Port groups
set axi_in [get_ports {s_awvalid* s_awid* s_awaddr* s_awlen* s_awsize* s_awburst* s_wvalid* s_wdata* s_wstrb* s_wlast* s_bready* s_arvalid* s_arid* s_araddr* s_arlen* s_arsize* s_arburst* s_rready*}]
set axi_out [get_ports {s_awready* s_wready* s_bvalid* s_bid* s_bresp* s_arready* s_rvalid* s_rid* s_rdata* s_rresp* s_rlast*}]
set apb_in [get_ports {psel penable pwrite paddr* pwdata* pstrb*}]
set apb_out [get_ports {prdata* pready pslverr}]
set phy_in [get_ports {phy_rd_valid phy_rd_data* phy_init_done phy_freq_ack}]
set phy_out [get_ports {phy_cmd_* phy_wr_* phy_init_start phy_freq_req phy_freq_set*}]

# AXI ports
# max: the interconnect launches from its own register and crosses about a third of the period of fabric wiring
set_input_delay -clock clk -max 550 $axi_in
# min: a register of the interconnect placed beside the port, with no wire
set_input_delay -clock clk -min 30 $axi_in
# max: the interconnect's input logic and wire before its capture register take a third of the period
set_output_delay -clock clk -max 550 $axi_out
# min: the capture register beside the port, with its own hold time only
set_output_delay -clock clk -min 10 $axi_out

# APB ports
# max: the APB bridge launches PSEL, PADDR and PWDATA from its registers across the same fabric as AXI
set_input_delay -clock clk -max 550 $apb_in
# min: a bridge register beside the port
set_input_delay -clock clk -min 30 $apb_in
# max: the bridge muxes PRDATA from several slaves before its register
set_output_delay -clock clk -max 650 $apb_out
# min: the bridge register beside the port
set_output_delay -clock clk -min 10 $apb_out

# PHY ports
# max: the PHY sits next to the controller and launches read data and handshakes straight from its registers
set_input_delay -clock clk -max 300 $phy_in
# min: the same registers with no wire between
set_input_delay -clock clk -min 30 $phy_in
# max: the PHY captures the command slots and write data in registers at its edge after a short wire
set_output_delay -clock clk -max 300 $phy_out
# min: those registers' hold time with no wire
set_output_delay -clock clk -min 10 $phy_out

# Interrupt
# max: the interrupt controller synchronizes irq, but it is timed as a plain register input to keep it clean
set_output_delay -clock clk -max 550 [get_ports irq]
# min: the capture register beside the port
set_output_delay -clock clk -min 10 [get_ports irq]

# Reset
# max: the SoC reset controller releases rst_n from a register in this clock domain
set_input_delay -clock clk -max 550 [get_ports rst_n]
# min: that register beside the port
set_input_delay -clock clk -min 30 [get_ports rst_n]
# rst_n asserts asynchronously and is released through the reset synchronizer, so no path from it is timed
set_false_path -from [get_ports rst_n]
