# Sarria-NPU timing constraints (ASAP7 times in ps)

current_design sn_top

set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]

# Port groups
set apb_in [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set apb_out [get_ports {prdata* pready pslverr}]
set axi_in [get_ports {m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp* m_axi_bvalid \
    m_axi_arready m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast m_axi_rvalid}]
set axi_out [get_ports {m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* \
    m_axi_awcache* m_axi_awprot* m_axi_awvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_wvalid \
    m_axi_bready m_axi_arid* m_axi_araddr* m_axi_arlen* m_axi_arsize* m_axi_arburst* \
    m_axi_arcache* m_axi_arprot* m_axi_arvalid m_axi_rready}]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# APB
# The bridge launches from its own flops and samples prdata into a flop, but
# prdata is decoded from paddr in the same cycle, so each side gets 30 %.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $apb_in
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $apb_in
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $apb_out
set_output_delay -min [expr {-0.05 * $clk_period}] -clock clk $apb_out

# AXI manager
# The interconnect puts an arbiter and a register slice between us and the
# memory, so half the cycle on each side.
set_input_delay -max [expr {0.50 * $clk_period}] -clock clk $axi_in
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $axi_in
set_output_delay -max [expr {0.50 * $clk_period}] -clock clk $axi_out
set_output_delay -min [expr {-0.05 * $clk_period}] -clock clk $axi_out

# Reset and interrupt
# rst_n comes from a synchronizer flop on clk and irq goes to one, so both
# get most of the cycle on our side. rst_n also gates pready and the AXI
# ready outputs directly.
set_input_delay -max [expr {0.20 * $clk_period}] -clock clk [get_ports rst_n]
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk [get_ports rst_n]
set_output_delay -max [expr {0.20 * $clk_period}] -clock clk [get_ports irq]
set_output_delay -min [expr {-0.05 * $clk_period}] -clock clk [get_ports irq]
