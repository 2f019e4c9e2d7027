# =============================================================================
# fhc_ru_top.sdc : timing constraints of the RU block
# =============================================================================

# Times are in picoseconds, the time unit of the ASAP7 libraries.

# =============================================================================
# Clock
# =============================================================================

set clock_period   2713.0
set io_share_max   0.30
set io_share_min   0.0

create_clock -name clk -period $clock_period [get_ports clk]

# =============================================================================
# Port delays
# =============================================================================

# Every port outside the clock gets 30% of the period as its late delay and
# none as its early delay.
set input_ports  [all_inputs -no_clocks]
set output_ports [all_outputs]

set io_delay_max [expr {$clock_period * $io_share_max}]
set io_delay_min [expr {$clock_period * $io_share_min}]

set_input_delay  -clock clk -max $io_delay_max $input_ports
set_input_delay  -clock clk -min $io_delay_min $input_ports
set_output_delay -clock clk -max $io_delay_max $output_ports
set_output_delay -clock clk -min $io_delay_min $output_ports

# =============================================================================
# Exceptions
# =============================================================================

# Synthesis leaves the reset net unbuffered and the clock stays ideal until
# clock tree synthesis, so the release of rst_n is cut from timing up to that
# step. The layout takes the exception back there (fhc_top_cts.sdc) and times
# the release with the port delays above, as recovery and removal at the
# asynchronous clear and set pins.
set_false_path -from [get_ports rst_n]
