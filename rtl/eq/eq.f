rtl/eq/nrc_eq_adapt.sv
rtl/eq/nrc_equalizer.sv
