# =============================================================================
# servo_scale.sby : servo scale operands, design and select mutant
# =============================================================================
# Every undefined constant bit is replaced by a free value in every cycle,
# which is the four-state reading of an out-of-range select. The mutant task
# reads the copy that make formal-servo-scale writes from the mutant table
# and must fail.

[tasks]
design
mutant

[options]
design: mode prove
design: depth 1
mutant: mode bmc
mutant: depth 12
mutant: expect fail

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL -DSYNTHESIS -Wno-error=range-oob nrc_pkg.sv nrc_servo_pkg.sv nrc_fifo.sv nrc_cordic.sv nrc_servo_out.sv nrc_servo_scale_check.sv --top nrc_servo_scale_check
hierarchy -top nrc_servo_scale_check
proc
setundef -anyseq
prep -top nrc_servo_scale_check

[files]
rtl/common/nrc_assert.svh
rtl/common/nrc_pkg.sv
rtl/common/nrc_fifo.sv
rtl/common/nrc_cordic.sv
rtl/servo/nrc_servo_pkg.sv
design: rtl/servo/nrc_servo_out.sv
mutant: nrc_servo_out.sv $NRC_SCALE_MUTANT
dv/formal/servo_scale/nrc_servo_scale_check.sv
