rtl/regs/nrc_apb_bridge.sv
rtl/regs/nrc_regfile.sv
