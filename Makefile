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
KNOWN_ISSUES  := dv/tests/known_issues.txt

.PHONY: all ci lint test elab formal mutants mutants-draw synth clean benches $(BENCHES) \
        accept-ber

all: lint elab test

ci: lint elab test formal mutants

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
# Formal: compactor bit conservation at two lanes
# ------------------------------------------------------------------------------
formal:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/compactor dv/formal/compactor/compactor.sby

# ------------------------------------------------------------------------------
# Mutants: one-line faults from dv/mutants/mutants.tsv
# ------------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

mutants-draw:
	$(PYTHON) dv/scripts/mutants.py draw

# ------------------------------------------------------------------------------
# Detection quality at 2 million bits a point against the floating-point
# receiver, after make tb_top (outside CI). make -j3 runs the zones together,
# and BER_ARGS=+preset reads with the preset phase and exact frequency.
# ------------------------------------------------------------------------------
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
	grep -E "^(BER fixed|BER .* short|lost|PASS|FAIL|JITTER|TEST)" $(BER_LOG); \
	grep -q "TEST PASSED ber_point" $(BER_LOG)

# ------------------------------------------------------------------------------
# Synthesis and static timing on ASAP7 (outside CI)
# ------------------------------------------------------------------------------
# The whole design by default. One unit is synthesized with its own lists, for
# example SYNTH_TOP=nrc_framer SYNTH_F="rtl/common/common.f rtl/seq/seq.f".
SYNTH_TOP ?= nrc_top
SYNTH_F   ?= $(TOP_F)

synth:
	bash syn/synth.sh $(SYNTH_TOP) $(SYNTH_F)

clean:
	rm -rf $(BUILD)
