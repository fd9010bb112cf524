rtl/servo/nrc_servo_pkg.sv
rtl/servo/nrc_servo_mac.sv
rtl/servo/nrc_servo_out.sv
rtl/servo/nrc_servo.sv
