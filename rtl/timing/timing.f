rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_nco.sv
rtl/timing/nrc_slicer.sv
rtl/timing/nrc_loop_filter.sv
rtl/timing/nrc_timing_loop.sv
