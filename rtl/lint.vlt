// =============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The reset synchronizers carry assertions that sample the reset they
// synchronize, which Verilator counts as a synchronous use of that net.
lint_off -rule SYNCASYNCNET -file "*rtl/common/nrc_reset_sync.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/nrc_top.sv" -match "*preset_ni*"

// The interpolator takes each bit's sideband from the NCO word, so the
// sideband that arrives with the sample word is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/interp/nrc_interp.sv" -match "*word_i*"

// The occupancy assertion of a FIFO is constant when the depth fills the
// counter range, as for the 8-beat skid buffer queue.
lint_off -rule CMPCONST -file "*rtl/common/nrc_fifo.sv"
