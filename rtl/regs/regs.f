rtl/regs/nrc_apb_bridge.sv
rtl/regs/nrc_servo_regs.sv
rtl/regs/nrc_regfile.sv
