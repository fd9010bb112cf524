rtl/seq/nrc_acq.sv
rtl/seq/nrc_sync_search.sv
rtl/seq/nrc_framer.sv
rtl/seq/nrc_skid.sv
