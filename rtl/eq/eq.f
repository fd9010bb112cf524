rtl/eq/nrc_equalizer.sv
