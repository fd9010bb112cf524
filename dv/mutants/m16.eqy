# ==============================================================================
# m16.eqy : equivalence of mutant 16 with the register file
# ==============================================================================
# Run from the repository root after
#   python3 dv/scripts/mutants.py apply 16 build/mutant16

[gold]
read_slang -D SYNTHESIS -Irtl/common rtl/common/nrc_pkg.sv rtl/regs/nrc_regfile.sv --top nrc_regfile
prep -top nrc_regfile

[gate]
read_slang -D SYNTHESIS -Ibuild/mutant16/rtl/common build/mutant16/rtl/common/nrc_pkg.sv build/mutant16/rtl/regs/nrc_regfile.sv --top nrc_regfile
prep -top nrc_regfile

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
