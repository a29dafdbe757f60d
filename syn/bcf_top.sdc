# Bebhionn-CF timing constraints, times in picoseconds

set core_period 2222
# The fastest pclk of the specification (200 MHz)
set apb_period 5000

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period [get_ports pclk]

# The only crossing is the APB request and acknowledge in bcf_regs. Single bits pass two-flop
# synchronizers, and the request and answer buses are held for the whole handshake. Each direction
# is bounded by the time the handshake gives a bus before it is read, and the synchronizer inputs
# share the bound. The core decodes the request two clk edges after its synchronizer can first take
# req, and the APB side takes the answer two pclk edges after its synchronizer can first take ack.
# Hold has no meaning between the two clocks. OpenSTA has no -datapath_only, and a path delay with
# the clock latencies ignored is its form of the same bound.
set_max_delay -ignore_clock_latency [expr {2 * $core_period}] -from [get_clocks pclk] -to [get_clocks clk]
set_max_delay -ignore_clock_latency [expr {2 * $apb_period}] -from [get_clocks clk] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

# Resets assert asynchronously and release through the reset synchronizers
set_false_path -from [get_ports {rst_n presetn}]

# Ports of each domain
set apb_inputs [get_ports {presetn paddr* psel penable pwrite pwdata* pstrb* pprot*}]
set apb_outputs [get_ports {pready prdata* pslverr}]
set core_inputs [get_ports {rst_n s_axis_tvalid s_axis_tdata* s_axis_tkeep* s_axis_tlast s_axis_tuser*
  m_axis_tready rx_*}]
set core_outputs [get_ports {s_axis_tready m_axis_tvalid m_axis_tdata* m_axis_tkeep* m_axis_tlast
  m_axis_tdest* m_axis_tuser* tx_* irq}]

# A third of the period outside the block, and a short minimum for hold
set_input_delay -clock clk -max [expr {$core_period / 3.0}] $core_inputs
set_input_delay -clock clk -min 20 $core_inputs
set_output_delay -clock clk -max [expr {$core_period / 3.0}] $core_outputs
set_output_delay -clock clk -min 20 $core_outputs
set_input_delay -clock pclk -max [expr {$apb_period / 3.0}] $apb_inputs
set_input_delay -clock pclk -min 20 $apb_inputs
set_output_delay -clock pclk -max [expr {$apb_period / 3.0}] $apb_outputs
set_output_delay -clock pclk -min 20 $apb_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]
