rtl/det/nrc_det_pkg.sv
rtl/det/nrc_det_dispatch.sv
rtl/det/nrc_det_engine.sv
rtl/det/nrc_det_merge.sv
rtl/det/nrc_det_postcoder.sv
rtl/det/nrc_det.sv
