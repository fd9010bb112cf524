# =============================================================================
# servo_gate.sby : front end and servo estimator against the gate_q mutant
# =============================================================================
# NRC_GATE_MUTANT names the mutated copy, with its module renamed to
# nrc_servo_mutant, that make formal-servo-gate writes from the mutant table.
# The MAC and output stage of both copies are cut points, which keeps their
# multipliers out of the induction.

[options]
mode prove
depth 1

[engines]
smtbmc

[script]
read_slang -DFORMAL -DSYNTHESIS nrc_pkg.sv nrc_servo_pkg.sv nrc_fifo.sv nrc_cordic.sv nrc_frontend.sv nrc_servo_mac.sv nrc_servo_out.sv nrc_servo.sv nrc_servo_mutant.sv nrc_servo_gate_miter.sv --top nrc_servo_gate_miter
hierarchy -top nrc_servo_gate_miter
cutpoint nrc_servo_mac nrc_servo_out
prep -top nrc_servo_gate_miter

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/common/nrc_fifo.sv
rtl/common/nrc_cordic.sv
rtl/frontend/nrc_frontend.sv
rtl/servo/nrc_servo_pkg.sv
rtl/servo/nrc_servo_mac.sv
rtl/servo/nrc_servo_out.sv
rtl/servo/nrc_servo.sv
nrc_servo_mutant.sv $NRC_GATE_MUTANT
dv/formal/servo_gate/nrc_servo_gate_miter.sv
