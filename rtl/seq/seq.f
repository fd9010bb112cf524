rtl/seq/nrc_tone_table_pkg.sv
rtl/seq/nrc_acq_pkg.sv
rtl/seq/nrc_correlator.sv
rtl/seq/nrc_acq_fit.sv
rtl/seq/nrc_acq_front.sv
rtl/seq/nrc_acq_slot.sv
rtl/seq/nrc_acq_queue.sv
rtl/seq/nrc_acq.sv
rtl/seq/nrc_sync_search.sv
rtl/seq/nrc_framer_pkg.sv
rtl/seq/nrc_framer_records.sv
rtl/seq/nrc_framer_pack.sv
rtl/seq/nrc_framer_emit.sv
rtl/seq/nrc_framer.sv
rtl/seq/nrc_skid.sv
