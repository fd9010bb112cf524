# ==============================================================================
# Makefile : Nuoro-RDC lint, test, elaboration and sign-off
# ==============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
OPT        ?= -O1
TOP_F      := rtl/nrc_top.f

# ------------------------------------------------------------------------------
# Simulation benches
# ------------------------------------------------------------------------------
BENCHES       := tb_top tb_det tb_interp tb_model tb_channel tb_servo
tb_top_F      := dv/tb/tb.f
tb_det_F      := dv/unit/det/tb.f
tb_interp_F   := dv/unit/interp/tb.f
tb_model_F    := dv/model/tb.f
tb_channel_F  := dv/unit/channel/tb.f
tb_servo_F    := dv/unit/servo/tb.f

VL_SIM_FLAGS  := --binary --timing --assert --x-initial unique --x-assign unique \
                 -Wno-fatal -Wno-lint -Wno-style -Irtl/common \
                 -j $(JOBS) -CFLAGS $(OPT)

TEST_LIST     := dv/tests/tests.txt
comma         := ,
space         := $(subst ,, )
KNOWN_ISSUES  := dv/tests/known_issues.txt

.PHONY: all ci lint test elab formal formal-compactor formal-nco formal-skid-order formal-skid \
        formal-adapt formal-servo-gate formal-servo-scale formal-delay-quiet formal-zone-hold \
        formal-equiv formal-mutants mutants \
        mutants-draw synth pnr pnr-report clean benches $(BENCHES) accept-ber accept-uc1 \
        coverage coverage-report

all: lint elab test

# CI keeps going past a failing stage, so one run reports every stage, and
# still fails when any of them failed
ci:
	$(MAKE) --no-print-directory -k lint elab coverage formal mutants

# ------------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build
# ------------------------------------------------------------------------------
# slang waivers: useless-cast, because width casts are kept for parameter
# values where the widths differ; case-redundant-default, because the default
# arm of a unique case keeps an illegal state code out of the X domain.
SLANG_WAIVERS := -Wno-useless-cast -Wno-case-redundant-default

lint:
	$(VERILATOR) --lint-only -Wall -Irtl/common --top-module nrc_top rtl/lint.vlt -f $(TOP_F)
	$(SLANG) --top nrc_top -Irtl/common -f $(TOP_F) --error-limit 50 -Wextra $(SLANG_WAIVERS) -Werror
	@echo "lint: clean"

# ------------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets
# ------------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	@echo "elab: clean"

# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------
benches: $(BENCHES)

$(BENCHES):
	@mkdir -p $(BUILD)/sim/$@
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module $@ -f $($@_F) \
	    -Mdir $(BUILD)/sim/$@ -o V$@ > $(BUILD)/sim/$@/build.log 2>&1 \
	    || { tail -40 $(BUILD)/sim/$@/build.log; exit 1; }

test: benches
	$(PYTHON) dv/scripts/run_tests.py --list $(TEST_LIST) --known $(KNOWN_ISSUES) \
	    --build $(BUILD)/sim --jobs $(JOBS)

# ------------------------------------------------------------------------------
# Coverage: RTL lines, branches and cover points over the whole test list
# ------------------------------------------------------------------------------
# CI runs the list once, on benches built with coverage, and a test passes or
# fails as in make test. The report counts files under rtl/ only and reads its
# waivers from COV_WAIVERS, each with its reason. The property checkers of the
# proofs are bound into tb_top here.
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD    := $(BUILD)/cov
COV_MIN      ?= 90
COV_WAIVERS  := dv/tests/coverage_waivers.txt
COV_BENCHES  := $(addprefix cov-,$(BENCHES))
COV_FLAGS    := --coverage-line --coverage-user dv/tb/coverage.vlt
COV_BINDS    := dv/formal/nco/nrc_nco_checker.sv dv/formal/skid/nrc_skid_checker.sv \
                dv/formal/step_clamp/nrc_loop_step_checker.sv \
                dv/formal/step_clamp/nrc_load_step_checker.sv dv/formal/binds.sv
cov_tb_top_EXTRA := $(COV_BINDS)

$(COV_BENCHES): cov-%:
	@mkdir -p $(COV_BUILD)/sim/$*
	$(VERILATOR) $(VL_SIM_FLAGS) $(COV_FLAGS) --top-module $* -f $($*_F) $(cov_$*_EXTRA) \
	    -Mdir $(COV_BUILD)/sim/$* -o V$* > $(COV_BUILD)/sim/$*/build.log 2>&1 \
	    || { tail -40 $(COV_BUILD)/sim/$*/build.log; exit 1; }

coverage: $(COV_BENCHES)
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/tests_failed $(COV_BUILD)/merged.dat
	@mkdir -p $(COV_BUILD)/data
	$(PYTHON) dv/scripts/run_tests.py --list $(TEST_LIST) --known $(KNOWN_ISSUES) \
	    --build $(COV_BUILD)/sim --jobs $(JOBS) --coverage $(COV_BUILD)/data \
	    || touch $(COV_BUILD)/tests_failed
	$(MAKE) --no-print-directory coverage-report
	@! test -e $(COV_BUILD)/tests_failed || { echo "coverage: listed tests failed"; exit 1; }

coverage-report:
	@ls $(COV_BUILD)/data/*.dat > /dev/null || { echo "coverage: FAIL, no data files"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 \
	    $(COV_BUILD)/merged.dat > /dev/null
	$(PYTHON) dv/scripts/coverage_report.py $(COV_BUILD)/merged.dat \
	    --waivers $(COV_WAIVERS) --min $(COV_MIN) --uncovered $(COV_BUILD)/uncovered.txt

# ------------------------------------------------------------------------------
# Formal proofs
# ------------------------------------------------------------------------------
# Compactor bit conservation at two lanes, the NCO phase range and the skid
# buffer's beat order and overflow rule. The mutant proofs below them are run
# by make mutants, each from the row that names it: the skid buffer, the LMS
# update stage and the servo estimator against rows 22, 41 and 40 by
# k-induction from reset, and the servo scale operands against row 38. The
# slicer table check against rows 52 and 53 and the loop filter's clip flag
# against row 59 are miters as well. The step clamps are checked against
# 32-bit sums for every base step and integrator value.
SKID_MUTANT     := $(BUILD)/formal/skid_mutant
ADAPT_MUTANT    := $(BUILD)/formal/adapt_mutant
GATE_MUTANT     := $(BUILD)/formal/gate_mutant
DELAY_MUTANT    := $(BUILD)/formal/delay_mutant
SCALE_MUTANT    := $(BUILD)/formal/scale_mutant
FRONT_MUTANT    := $(BUILD)/formal/front_mutant
CLIP_MUTANT     := $(BUILD)/formal/clip_mutant
FLYWHEEL_MUTANT := $(BUILD)/formal/flywheel_mutant

formal: formal-compactor formal-nco formal-skid-order formal-step-clamp

formal-mutants: formal-skid formal-adapt formal-servo-gate formal-servo-scale formal-delay-quiet \
                formal-zone-hold formal-equiv formal-slicer-table formal-prop-clip \
                formal-flywheel-min

formal-compactor:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/compactor dv/formal/compactor/compactor.sby

formal-nco:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/nco dv/formal/nco/nco.sby

formal-skid-order:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/skid_order dv/formal/skid/skid.sby

formal-skid:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply 22 $(SKID_MUTANT)
	sed 's/^module nrc_skid$$/module nrc_skid_mutant/' $(SKID_MUTANT)/rtl/seq/nrc_skid.sv \
	    > $(BUILD)/formal/nrc_skid_mutant.sv
	NRC_SKID_MUTANT=$(abspath $(BUILD)/formal/nrc_skid_mutant.sv) \
	    sby -f -d $(BUILD)/formal/skid_reset dv/formal/skid/skid_reset.sby

formal-delay-quiet:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply 43 $(DELAY_MUTANT)
	sed 's/^module nrc_delay_line$$/module nrc_delay_line_mutant/' \
	    $(DELAY_MUTANT)/rtl/frontend/nrc_delay_line.sv > $(BUILD)/formal/nrc_delay_line_mutant.sv
	NRC_DELAY_MUTANT=$(abspath $(BUILD)/formal/nrc_delay_line_mutant.sv) \
	    sby -f -d $(BUILD)/formal/delay_quiet dv/formal/delay_quiet/delay_quiet.sby

# Row 71 through the readers of the zone-change history only. The rest of
# the front is the same in both copies, so equal readers leave it equal.
# The recipe stops when the uses of zone_change_q in the front change in
# number, because a new reader would be outside the miter.
formal-zone-hold:
	@mkdir -p $(BUILD)/formal
	@test $$(grep -ow zone_change_q rtl/seq/nrc_acq_front.sv | wc -l) -eq 6 || \
	    { echo "zone_change_q uses in nrc_acq_front.sv differ from the miter"; exit 1; }
	$(PYTHON) dv/scripts/mutants.py apply 71 $(FRONT_MUTANT)
	sed 's/^module nrc_acq_front$$/module nrc_acq_front_mutant/' \
	    $(FRONT_MUTANT)/rtl/seq/nrc_acq_front.sv > $(BUILD)/formal/nrc_acq_front_mutant.sv
	NRC_FRONT_MUTANT=$(abspath $(BUILD)/formal/nrc_acq_front_mutant.sv) \
	    sby -f -d $(BUILD)/formal/zone_hold dv/formal/zone_hold/zone_hold.sby

formal-adapt:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply 41 $(ADAPT_MUTANT)
	sed 's/^module nrc_eq_adapt$$/module nrc_eq_adapt_mutant/' \
	    $(ADAPT_MUTANT)/rtl/eq/nrc_eq_adapt.sv > $(BUILD)/formal/nrc_eq_adapt_mutant.sv
	NRC_ADAPT_MUTANT=$(abspath $(BUILD)/formal/nrc_eq_adapt_mutant.sv) \
	    sby -f -d $(BUILD)/formal/eq_adapt dv/formal/eq_adapt/eq_adapt.sby

formal-servo-gate:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply 40 $(GATE_MUTANT)
	sed 's/^module nrc_servo$$/module nrc_servo_mutant/' $(GATE_MUTANT)/rtl/servo/nrc_servo.sv \
	    > $(BUILD)/formal/nrc_servo_mutant.sv
	NRC_GATE_MUTANT=$(abspath $(BUILD)/formal/nrc_servo_mutant.sv) \
	    sby -f -d $(BUILD)/formal/servo_gate dv/formal/servo_gate/servo_gate.sby

# The scale select mutant read with every undefined bit as zero, the value
# Verilator gives it, against the original by equivalence induction
SCALE_SOURCES := rtl/common/nrc_pkg.sv rtl/servo/nrc_servo_pkg.sv rtl/common/nrc_fifo.sv \
                 rtl/common/nrc_cordic.sv
SCALE_ZERO    := read_slang -DSYNTHESIS -Irtl/common $(SCALE_SOURCES) \
                     rtl/servo/nrc_servo_out.sv --top nrc_servo_out; \
                 read_slang -DSYNTHESIS -Wno-error=range-oob -Irtl/common $(SCALE_SOURCES) \
                     $(BUILD)/formal/nrc_servo_out_mutant.sv --top nrc_servo_out_mutant; \
                 proc; memory -nomap; setundef -zero; opt -full; async2sync; \
                 equiv_make nrc_servo_out nrc_servo_out_mutant equiv; hierarchy -top equiv; \
                 equiv_simple -seq 2; equiv_induct; equiv_status -assert

# Rows proved equal to the original by equivalence induction, each with its
# module, its file and the sources it needs. Row 35 has a rule of its own.
EQUIV_ROWS       := 35 44 49 56 58 61 64 66 69 72
equiv_44_MODULE  := nrc_delay_line
equiv_44_FILE    := rtl/frontend/nrc_delay_line.sv
equiv_44_SOURCES := rtl/common/nrc_pkg.sv
equiv_49_MODULE  := nrc_servo_out
equiv_49_FILE    := rtl/servo/nrc_servo_out.sv
equiv_49_SOURCES := $(SCALE_SOURCES)
equiv_56_MODULE  := nrc_timing_loop
equiv_56_FILE    := rtl/timing/nrc_timing_loop.sv
equiv_56_SOURCES := rtl/common/nrc_pkg.sv rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_slicer.sv \
                    rtl/timing/nrc_loop_filter.sv
equiv_58_MODULE  := nrc_loop_filter
equiv_58_FILE    := rtl/timing/nrc_loop_filter.sv
equiv_58_SOURCES := rtl/common/nrc_pkg.sv rtl/timing/nrc_timing_pkg.sv
equiv_61_MODULE  := nrc_nco
equiv_61_FILE    := rtl/timing/nrc_nco.sv
equiv_61_SOURCES := rtl/common/nrc_pkg.sv
equiv_64_MODULE  := nrc_correlator
equiv_64_FILE    := rtl/seq/nrc_correlator.sv
equiv_64_SOURCES := rtl/common/nrc_pkg.sv rtl/common/nrc_fifo.sv rtl/common/nrc_cordic.sv \
                    rtl/seq/nrc_tone_table_pkg.sv
# Row 64 changes the saturation reference that only the assertions call. The
# equivalence run compiles the assertions out, so the reference is compared
# on its own by an sby check.
equiv_64_CHECK   := dv/formal/correlator_compare/correlator_compare.sby
equiv_66_MODULE  := nrc_acq_fit
equiv_66_FILE    := rtl/seq/nrc_acq_fit.sv
equiv_66_SOURCES := rtl/common/nrc_pkg.sv rtl/seq/nrc_acq_pkg.sv
equiv_69_MODULE  := nrc_acq_slot
equiv_69_FILE    := rtl/seq/nrc_acq_slot.sv
equiv_69_SOURCES := rtl/common/nrc_pkg.sv rtl/seq/nrc_acq_pkg.sv
equiv_69_UNMAP   := dffunmap;
equiv_72_MODULE  := nrc_regfile
equiv_72_FILE    := rtl/regs/nrc_regfile.sv
equiv_72_SOURCES := rtl/common/nrc_pkg.sv rtl/regs/nrc_servo_regs.sv
equiv_72_UNMAP   := dffunmap;

EQUIV_READ   = read_slang -DSYNTHESIS -Irtl/common $(equiv_$*_SOURCES) $(equiv_$*_FILE) \
                   --top $(equiv_$*_MODULE); \
               read_slang -DSYNTHESIS -Irtl/common $(equiv_$*_SOURCES) \
                   $(BUILD)/formal/equiv_$*.sv --top $(equiv_$*_MODULE)_mutant

# A row's UNMAP passes run before async2sync. With dffunmap every enable
# becomes a hold mux fed from the named register output, which equiv_make
# pairs, so equiv_simple settles the registers without a long induction.
EQUIV_SCRIPT = $(EQUIV_READ); \
               proc; memory -nomap; opt -full; $(equiv_$*_UNMAP) async2sync; \
               equiv_make $(equiv_$*_MODULE) $(equiv_$*_MODULE)_mutant equiv; hierarchy -top equiv; \
               equiv_simple -seq 2; equiv_induct; equiv_status -assert

# Large modules with multipliers, which SAT cannot pair cell by cell in
# useful time. Their identical cells are merged by structure first, leaving
# SAT the cells that differ. The cells on the mutated line stay out of the
# merge, because a forward merge through them would pair a signal that
# differs and leave an equivalence that can never be proved. ROMs are kept
# as multiplexers since the SAT passes have no model of a memory.
EQUIV_MERGED        := 56 64 66
EQUIV_LINE           = $$(diff $(equiv_$*_FILE) $(BUILD)/formal/equiv_$*_tree/$(equiv_$*_FILE) | \
                           sed -n 's/^\([0-9]*\)c.*/\1/p')
EQUIV_MERGE_CELLS    = equiv/* equiv/a:src=*$(notdir $(equiv_$*_FILE)):$(EQUIV_LINE).* \
                       equiv/a:src=*equiv_$*.sv:$(EQUIV_LINE).* %u %d
EQUIV_MERGED_SCRIPT  = $(EQUIV_READ); \
                       proc; memory -norom; opt -full; async2sync; \
                       equiv_make $(equiv_$*_MODULE) $(equiv_$*_MODULE)_mutant equiv; \
                       hierarchy -top equiv; equiv_struct -icells -fwd $(EQUIV_MERGE_CELLS); \
                       equiv_simple; equiv_induct; equiv_status -assert

formal-equiv: $(addprefix formal-equiv-,$(EQUIV_ROWS))

# A row with a check file also runs that sby check on the mutant copy
formal-equiv-%:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply $* $(BUILD)/formal/equiv_$*_tree
	sed 's/^module $(equiv_$*_MODULE)$$/module $(equiv_$*_MODULE)_mutant/' \
	    $(BUILD)/formal/equiv_$*_tree/$(equiv_$*_FILE) > $(BUILD)/formal/equiv_$*.sv
	yosys -q -l $(BUILD)/formal/equiv_$*.log \
	    -p "$(if $(filter $*,$(EQUIV_MERGED)),$(EQUIV_MERGED_SCRIPT),$(EQUIV_SCRIPT))"
	$(if $(equiv_$*_CHECK),NRC_EQUIV_MUTANT=$(abspath $(BUILD)/formal/equiv_$*.sv) \
	    sby -f -d $(BUILD)/formal/equiv_$*_check $(equiv_$*_CHECK))

# Rows 52 and 53 each get their own task of one miter. Row 52 needs the
# unit of the specification, 1 to 31, and row 53 is proved for every unit.
SLICER_TASK_52 := threshold
SLICER_TASK_53 := level

.PHONY: formal-slicer-table formal-prop-clip formal-flywheel-min formal-step-clamp

formal-slicer-table: formal-slicer-table-52 formal-slicer-table-53

formal-slicer-table-%:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply $* $(BUILD)/formal/slicer_$*_tree
	sed 's/^module nrc_slicer$$/module nrc_slicer_mutant/' \
	    $(BUILD)/formal/slicer_$*_tree/rtl/timing/nrc_slicer.sv > $(BUILD)/formal/nrc_slicer_$*.sv
	NRC_SLICER_MUTANT=$(abspath $(BUILD)/formal/nrc_slicer_$*.sv) \
	    sby -f -d $(BUILD)/formal/slicer_table_$* dv/formal/slicer_table/slicer_table.sby \
	    $(SLICER_TASK_$*)

formal-prop-clip:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply 59 $(CLIP_MUTANT)
	sed 's/^module nrc_loop_filter$$/module nrc_loop_filter_mutant/' \
	    $(CLIP_MUTANT)/rtl/timing/nrc_loop_filter.sv > $(BUILD)/formal/nrc_loop_filter_mutant.sv
	NRC_CLIP_MUTANT=$(abspath $(BUILD)/formal/nrc_loop_filter_mutant.sv) \
	    sby -f -d $(BUILD)/formal/prop_clip dv/formal/prop_clip/prop_clip.sby

# Row 60 in two parts. Task miter compares the loop filters for a base step
# of at most StepMax, and task base proves that bound on the output of the
# acquisition machine. The recipe stops when the base step's path from that
# output to the loop filter changes, because a new driver would be outside
# the proof.
FLYWHEEL_RUN = NRC_FLYWHEEL_MUTANT=$(abspath $(BUILD)/formal/nrc_loop_filter_flywheel.sv) \
               sby -f -d $(BUILD)/formal/flywheel_min_$(1) dv/formal/flywheel_min/flywheel_min.sby $(1)

formal-flywheel-min:
	@mkdir -p $(BUILD)/formal
	@test $$(grep -ow base_step rtl/nrc_top.sv | wc -l) -eq 3 && \
	    grep -qE '^ *\.base_step_o +\(base_step\),$$' rtl/nrc_top.sv && \
	    grep -qE '^ *\.base_step_i +\(base_step\),$$' rtl/nrc_top.sv && \
	    test $$(grep -ow base_step_i rtl/timing/nrc_timing_loop.sv | wc -l) -eq 3 && \
	    grep -qE '^ *\.base_step_i +\(base_step_i\),$$' rtl/timing/nrc_timing_loop.sv || \
	    { echo "base step path to the loop filter differs from the proof"; exit 1; }
	$(PYTHON) dv/scripts/mutants.py apply 60 $(FLYWHEEL_MUTANT)
	sed 's/^module nrc_loop_filter$$/module nrc_loop_filter_mutant/' \
	    $(FLYWHEEL_MUTANT)/rtl/timing/nrc_loop_filter.sv > $(BUILD)/formal/nrc_loop_filter_flywheel.sv
	$(call FLYWHEEL_RUN,miter)
	$(call FLYWHEEL_RUN,base)

formal-step-clamp:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/step_clamp_filter dv/formal/step_clamp/step_clamp.sby filter
	sby -f -d $(BUILD)/formal/step_clamp_load dv/formal/step_clamp/step_clamp.sby load

# The CORDIC at the width of each instance in the design, through a wrapper
# read once with the original and once with the renamed mutant
CORDIC_SOURCES := rtl/common/nrc_pkg.sv rtl/servo/nrc_servo_pkg.sv
CORDIC_WIDTHS  := dv/formal/cordic_equiv/nrc_cordic_widths.sv
CORDIC_EQUIV    = read_slang -DSYNTHESIS -Irtl/common $(CORDIC_SOURCES) rtl/common/nrc_cordic.sv \
                      $(CORDIC_WIDTHS) --top nrc_cordic_widths; \
                  rename nrc_cordic_widths nrc_cordic_widths_gold; \
                  read_slang -DSYNTHESIS -DNRC_CORDIC_MODULE=nrc_cordic_mutant -Irtl/common \
                      $(CORDIC_SOURCES) $(BUILD)/formal/equiv_35.sv $(CORDIC_WIDTHS) \
                      --top nrc_cordic_widths; \
                  proc; memory -nomap; opt -full; dffunmap; async2sync; \
                  equiv_make nrc_cordic_widths_gold nrc_cordic_widths equiv; hierarchy -top equiv; \
                  equiv_simple -seq 2; equiv_induct; equiv_status -assert

formal-equiv-35:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply 35 $(BUILD)/formal/equiv_35_tree
	sed 's/^module nrc_cordic$$/module nrc_cordic_mutant/' \
	    $(BUILD)/formal/equiv_35_tree/rtl/common/nrc_cordic.sv > $(BUILD)/formal/equiv_35.sv
	yosys -q -l $(BUILD)/formal/equiv_35.log -p "$(CORDIC_EQUIV)"

formal-servo-scale:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) dv/scripts/mutants.py apply 38 $(SCALE_MUTANT)
	sby -f -d $(BUILD)/formal/servo_scale_design dv/formal/servo_scale/servo_scale.sby design
	NRC_SCALE_MUTANT=$(abspath $(SCALE_MUTANT)/rtl/servo/nrc_servo_out.sv) \
	    sby -f -d $(BUILD)/formal/servo_scale_mutant dv/formal/servo_scale/servo_scale.sby mutant
	sed 's/^module nrc_servo_out$$/module nrc_servo_out_mutant/' \
	    $(SCALE_MUTANT)/rtl/servo/nrc_servo_out.sv > $(BUILD)/formal/nrc_servo_out_mutant.sv
	yosys -q -l $(BUILD)/formal/servo_scale_zero.log -p "$(SCALE_ZERO)"

# ------------------------------------------------------------------------------
# Mutants: one-line faults from dv/mutants/mutants.tsv
# ------------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

mutants-draw:
	$(PYTHON) dv/scripts/mutants.py draw

# ------------------------------------------------------------------------------
# Acceptance runs after make tb_top (outside CI, which runs short fixed-seed
# shares of each). make -j3 runs the zones together.
# ------------------------------------------------------------------------------
.PHONY: accept-acq

# Detection quality at 2 million bits a point with the closed loops against
# the floating-point receiver. The ratio counts the sectors framed correctly.
# The log states beside it the failed sectors with their bits, the errors
# over every delivered bit, and the rms timing jitter with its limit.
# BER_ARGS=+preset reads with the preset phase.
BER_ZONES  ?= 0 7 15
BER_BITS   ?= 2000000
BER_SEED   ?= 1
BER_ARGS   ?=
BER_LOG     = $(BUILD)/ber/accept_z$*$(subst +,_,$(BER_ARGS)).log

accept-ber: $(addprefix accept-ber-z,$(BER_ZONES))

accept-ber-z%:
	@mkdir -p $(BUILD)/ber
	$(BUILD)/sim/tb_top/Vtb_top +test=ber_point +seed=$(BER_SEED) +zone=$* \
	    +ber_bits=$(BER_BITS) +ber_dir=$(BUILD)/ber +max_cycles=20000000 $(BER_ARGS) \
	    > $(BER_LOG) 2>&1; \
	grep -E "^(BER fixed|BER failed|BER delivered|PASS|FAIL|JITTER|TEST)" $(BER_LOG); \
	grep -q "TEST PASSED ber_point" $(BER_LOG)

# Acquisition at 26 dB, ACQ_COUNT attempts a zone, failing on any failed
# attempt, with the 20 dB figures of ACQ_LOW_COUNT attempts reported beside
# them and never failing the run
ACQ_ZONES     ?= 0 7 15
ACQ_COUNT     ?= 1000
ACQ_LOW_COUNT ?= 1000
ACQ_SEED      ?= 1
ACQ_LOG        = $(BUILD)/acq/accept_z$*_n$(ACQ_COUNT).log

accept-acq: $(addprefix accept-acq-z,$(ACQ_ZONES))

accept-acq-z%:
	@mkdir -p $(BUILD)/acq
	$(BUILD)/sim/tb_top/Vtb_top +test=acq_stats +seed=$(ACQ_SEED) +acq_zone=$* \
	    +acq_count=$(ACQ_COUNT) +low_count=$(ACQ_LOW_COUNT) +max_cycles=20000000 \
	    > $(ACQ_LOG) 2>&1; \
	grep -E "^(ACQ_STATS|EXPLAIN|TEST)" $(ACQ_LOG); \
	grep -q "TEST PASSED acq_stats" $(ACQ_LOG)

# ------------------------------------------------------------------------------
# Use case one over many random sectors at 26 dB, after make tb_top (outside
# CI). Every failed sector is explained in the log and the run fails on any.
# Modes: spindle keeps a zone's offset while it is read, run8 reads zones in
# runs of eight sectors with an offset of its own each, and preset8 does so
# with CTRL.PRESET_ON_READ set. make -j runs the seeds and modes together.
# ------------------------------------------------------------------------------
UC1_SECTORS ?= 1000
UC1_SEEDS   ?= 1
UC1_MODES   ?= spindle run8 preset8
uc1_args_spindle :=
uc1_args_run8    := +uc1_run=8 +uc1_new_offset
uc1_args_preset8 := +uc1_run=8 +uc1_new_offset +uc1_preset
UC1_RUNS     = $(foreach mode,$(UC1_MODES),$(foreach seed,$(UC1_SEEDS),accept-uc1-$(mode)-s$(seed)))

accept-uc1: $(UC1_RUNS)

accept-uc1-%:
	@mkdir -p $(BUILD)/uc1
	@mode=$(word 1,$(subst -s, ,$*)); seed=$(word 2,$(subst -s, ,$*)); \
	log=$(BUILD)/uc1/accept_$${mode}_s$${seed}_n$(UC1_SECTORS).log; \
	case $$mode in spindle) args="$(uc1_args_spindle)";; run8) args="$(uc1_args_run8)";; \
	    preset8) args="$(uc1_args_preset8)";; *) echo "unknown mode $$mode"; exit 1;; esac; \
	$(BUILD)/sim/tb_top/Vtb_top +test=uc1_random +seed=$$seed +sectors=$(UC1_SECTORS) $$args \
	    +keep_going +max_cycles=200000000 > $$log 2>&1; \
	grep -E "^(EXPLAIN|UC1|latency|TEST)" $$log | sed "s/^/$$mode s$$seed: /"; \
	grep -q "TEST PASSED uc1_random" $$log

# ------------------------------------------------------------------------------
# Synthesis and static timing on ASAP7 (outside CI)
# ------------------------------------------------------------------------------
# The whole design by default. One unit is synthesized with its own lists, for
# example SYNTH_TOP=nrc_framer SYNTH_F="rtl/common/common.f rtl/seq/seq.f".
SYNTH_TOP ?= nrc_top
SYNTH_F   ?= $(TOP_F)

synth:
	bash syn/synth.sh $(SYNTH_TOP) $(SYNTH_F)

# ------------------------------------------------------------------------------
# Layout on ASAP7 at 2.5 ns, unit by unit (outside CI)
# ------------------------------------------------------------------------------
# The whole design is far beyond what the flow routes on this machine, so
# each unit is laid out alone with the same config.mk and SDC, the detector
# as one engine. make pnr-<unit> lays out one unit, make pnr-report reads
# the routed units and fails on a miss or a missing report.
PNR_WORK  ?= $(abspath $(BUILD))/pnr
PNR_UNITS ?= det_engine det_dispatch det_merge det_postcoder timing_loop loop_filter nco acq \
             acq_front acq_fit correlator acq_slot equalizer framer skid servo interp compactor \
             frontend delay_line regfile apb_bridge

pnr_det_engine  := rtl/common/common.f rtl/det/det.f
pnr_timing_loop := rtl/common/common.f rtl/timing/timing.f rtl/eq/eq.f
pnr_nco         := rtl/common/common.f rtl/timing/timing.f
pnr_acq         := rtl/common/common.f rtl/seq/seq.f
pnr_equalizer   := rtl/common/common.f rtl/timing/timing.f rtl/eq/eq.f
pnr_framer      := rtl/common/common.f rtl/seq/seq.f
pnr_servo       := rtl/common/common.f rtl/servo/servo.f
pnr_interp      := rtl/common/common.f rtl/interp/interp.f
pnr_frontend    := rtl/common/common.f rtl/frontend/frontend.f
pnr_regfile     := rtl/common/common.f rtl/regs/regs.f
pnr_det_dispatch  := $(pnr_det_engine)
pnr_det_merge     := $(pnr_det_engine)
pnr_det_postcoder := $(pnr_det_engine)
pnr_skid          := $(pnr_framer)
pnr_compactor     := $(pnr_interp)
pnr_delay_line    := $(pnr_frontend)
pnr_apb_bridge    := $(pnr_regfile)
pnr_acq_front     := $(pnr_acq)
pnr_acq_slot      := $(pnr_acq)
pnr_acq_fit       := $(pnr_acq)
pnr_correlator    := $(pnr_acq)
pnr_loop_filter   := $(pnr_timing_loop)

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) --no-print-directory pnr-report

# A unit with more ports than a 40 % core has pin places gets a larger core
pnr_util_acq_slot  := 12

pnr-%:
	STAGE=layout WORK=$(PNR_WORK)/nrc_$* CORE_UTILIZATION=$(or $(pnr_util_$*),40) \
	    bash syn/synth.sh nrc_$* $(pnr_$*)

pnr-report:
	$(PYTHON) syn/pnr_report.py $(foreach unit,$(PNR_UNITS),nrc_$(unit)=$(PNR_WORK)/nrc_$(unit))

clean:
	rm -rf $(BUILD)
