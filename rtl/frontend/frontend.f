rtl/frontend/nrc_frontend.sv
rtl/frontend/nrc_delay_line.sv
