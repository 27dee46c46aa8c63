# ==============================================================================
# slr_spad_top.sdc : clock and port timing of slr_spad_top
# ==============================================================================

# Times are in picoseconds, the unit of the ASAP7 cell libraries.

# ------------------------------------------------------------------------------
# Clock
# ------------------------------------------------------------------------------
set clock_period  2604
set clock_port    [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# ------------------------------------------------------------------------------
# Port delays
# ------------------------------------------------------------------------------
set io_max_share  0.30
set io_min_share  0.05

set io_max_delay  [expr {$io_max_share * $clock_period}]
set io_min_delay  [expr {$io_min_share * $clock_period}]

set inputs        [all_inputs -no_clocks]
set outputs       [all_outputs]

set_input_delay  -clock clk -max $io_max_delay $inputs
set_input_delay  -clock clk -min $io_min_delay $inputs
set_output_delay -clock clk -max $io_max_delay $outputs
set_output_delay -clock clk -min $io_min_delay $outputs

# ------------------------------------------------------------------------------
# Reset
# ------------------------------------------------------------------------------
# rst_n is asserted asynchronously and released only through the reset
# synchronizer inside the top, so no path from the port is timed.
set_false_path -from [get_ports rst_n]
