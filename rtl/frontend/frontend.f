rtl/frontend/nrc_frontend.sv
