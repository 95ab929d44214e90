# ============================================================================
# sno_top.sdc : clocks and port delays of sno_top
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# ============================================================================
# Clocks
# ============================================================================

set core_period 3000
set jtag_period 20000

create_clock -name clk -period $core_period [get_ports clk_i]
create_clock -name tck -period $jtag_period [get_ports tck_i]

# The TAP reaches the core only through synchronizers.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]

# ============================================================================
# Core ports
# ============================================================================

# The same file constrains the hub when it is laid out alone, so ports that
# only one of the two has are looked up with -quiet.
set core_inputs  [get_ports -quiet {apb_req_i* otp_rsp_i* por_run_i fn_req_i* quiesce_ack_i* \
                                    mem_rsp_i* cam_fn_req_i* cam_rsp_i* sb_down_ready_i* sb_up_i* \
                                    chain_i}]
set core_outputs [get_ports -quiet {apb_rsp_o* otp_req_o* irq_o busy_o error_o repair_ready_o \
                                    fn_rsp_o* quiesce_req_o* mem_req_o* cam_fn_rsp_o* cam_req_o* \
                                    ring_o* sb_down_o* sb_up_ready_o* \
                                    chain_o chain_shift_o chain_update_o chain_capture_o}]

set_input_delay  -clock clk -max [expr 0.30 * $core_period] $core_inputs
set_input_delay  -clock clk -min [expr 0.05 * $core_period] $core_inputs
set_output_delay -clock clk -max [expr 0.30 * $core_period] $core_outputs
set_output_delay -clock clk -min [expr 0.05 * $core_period] $core_outputs

# Inside sno_top the ring input of the hub comes straight from a register (a
# link stage or the output register of the last node). The hub alone gets the
# budget of that register rather than the one of a chip port.
set ring_inputs [get_ports -quiet {ring_i*}]
if {[llength $ring_inputs] > 0} {
  set_input_delay -clock clk -max [expr 0.10 * $core_period] $ring_inputs
  set_input_delay -clock clk -min [expr 0.05 * $core_period] $ring_inputs
}

# ============================================================================
# JTAG ports
# ============================================================================

set jtag_inputs  [get_ports {tms_i tdi_i}]
set jtag_outputs [get_ports {tdo_o tdo_en_o}]

set_input_delay  -clock tck -max [expr 0.30 * $jtag_period] $jtag_inputs
set_input_delay  -clock tck -min [expr 0.05 * $jtag_period] $jtag_inputs
set_output_delay -clock tck -max [expr 0.30 * $jtag_period] $jtag_outputs
set_output_delay -clock tck -min [expr 0.05 * $jtag_period] $jtag_outputs

# ============================================================================
# Resets
# ============================================================================

# Both resets are asserted asynchronously. rst_n_i reaches only its
# synchronizer, and trst_n_i also clears the TAP flops directly, so its
# release is timed against tck (recovery and removal).
set_input_delay  -clock clk -max [expr 0.30 * $core_period] [get_ports rst_n_i]
set_input_delay  -clock clk -min [expr 0.05 * $core_period] [get_ports rst_n_i]
set_input_delay  -clock tck -max [expr 0.30 * $jtag_period] [get_ports trst_n_i]
set_input_delay  -clock tck -min [expr 0.05 * $jtag_period] [get_ports trst_n_i]
