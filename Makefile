# Snooker-FHE build targets. Tool commands live in tools/flow.mk.
include tools/flow.mk

BUILD ?= build
PYTHON ?= python3
TOPS := full reduced
RTL_full := rtl/snk_rtl.f
RTL_reduced := rtl/snk_reduced.f
SIM_FILES := rtl/snk_chk.f

.PHONY: all lint test test-rows test-mul-accuracy test-release test-model accuracy stream-rotsum stream-conv stream-layer \
  stream-mul elab formal clean

all: lint test elab

# Verilator -Wall and slang on each shipped build
lint: $(foreach build,$(TOPS),lint-verilator-$(build) lint-slang-$(build))

lint-verilator-%:
	verilator --lint-only -Wall --top-module snk_top rtl/lint/waivers.vlt -f $(RTL_$*)

lint-slang-%:
	slang --top snk_top -Werror --error-limit=50 -f $(RTL_$*)

# Unit and top-level tests, directed and random on fixed seeds, and the model checks.
# CI runs every row here, the Verilator rows without the coverage counters.
# The model checks run on one core, so CI runs them beside the rows with make -j2.
TEST_SIMULATORS ?= sim verilator

test: test-model test-rows test-mul-accuracy

# The MUL accuracy row writes its decrypted product here, and NumPy checks it after the rows
MUL_DUMP := build/tests/top-mul_accuracy.txt

test-rows:
	rm -f $(MUL_DUMP)
	$(PYTHON) dv/run_tests.py --list dv/tests.txt --known dv/known_failures.txt --build $(BUILD)/tests \
	  --simulators "$(TEST_SIMULATORS)"

test-mul-accuracy: test-rows
	$(PYTHON) dv/model/mul_accuracy.py --check $(MUL_DUMP)

# More random seeds, a strict-read row and Verilator runs of tests that CI runs in the
# simulator, outside CI for their time
test-release:
	$(PYTHON) dv/run_tests.py --list dv/tests_release.txt --known dv/known_failures.txt --build $(BUILD)/tests \
	  --simulators "sim verilator"

MODEL_SOURCES := dv/model/snk_model.c dv/model/snk_ckks.c dv/model/snk_image.c dv/model/snk_dpi.c

# Reference model self-checks, its NTT against galois and the accuracy layer against NumPy
# (the self-checks run once, inside pytest, which also reads their summary)
test-model:
	mkdir -p $(BUILD)/model
	gcc -std=c99 -O2 -Wall -Wextra -Werror -o $(BUILD)/model/snk_model_check \
	  $(MODEL_SOURCES) dv/model/snk_model_main.c -lm
	SNK_MODEL_BIN=$(abspath $(BUILD))/model/snk_model_check $(PYTHON) -m pytest -q dv/model

# The accuracy layer on the engine against NumPy, outside make test (one to two hours).
# It runs alone, so the simulator takes every core, and the limit stays on wall-clock time.
ACCURACY_BUILD := build/accuracy
ACCURACY_ROW ?= top-accuracy
ACCURACY_TIMEOUT ?= 14400

accuracy:
	mkdir -p $(ACCURACY_BUILD)
	rm -f $(ACCURACY_BUILD)/$(ACCURACY_ROW).txt
	$(PYTHON) dv/run_tests.py --list dv/tests_accuracy.txt --known /dev/null --build $(ACCURACY_BUILD) \
	  --only '^$(ACCURACY_ROW)$$' --jobs 1 --sim-threads 0 --timeout $(ACCURACY_TIMEOUT) \
	  --wall-timeout $(ACCURACY_TIMEOUT)
	grep -h "test_accuracy" $(ACCURACY_BUILD)/$(ACCURACY_ROW)/run.log
	$(PYTHON) dv/model/accuracy.py $(ACCURACY_BUILD)/$(ACCURACY_ROW).txt

# Streamed runs at N = 2^16 with 32 limbs, outside make test (half an hour to an hour each).
# Each target runs its one row in a build folder of its own, so they can run side by side.
LONG_TIMEOUT ?= 14400

stream-rotsum stream-conv stream-layer stream-mul: stream-%:
	$(PYTHON) dv/run_tests.py --list dv/tests_long.txt --known /dev/null --build build/long-$* \
	  --only '^top-stream_$*_2p16$$' --jobs 1 --timeout $(LONG_TIMEOUT)

# Synthesis lint of the whole design
elab: $(foreach build,$(TOPS),elab-$(build))

elab-%:
	$(ELAB_CMD) --top snk_top -f $(RTL_$*)

# Proofs, each bounded or unbounded as its file states. Anything but PASS in
# every task, a time-out or an undecided induction included, fails the target.
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))

formal: $(addprefix formal-,$(FORMAL_JOBS))

formal-%:
	@command -v sby >/dev/null || { echo "formal: sby is not on PATH"; exit 1; }
	mkdir -p $(BUILD)/formal
	rm -rf $(BUILD)/formal/$* $(BUILD)/formal/$*_*
	cd formal && sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby
	@found=0; for status in $(BUILD)/formal/$*/status $(BUILD)/formal/$*_*/status; do \
	  [ -f $$status ] || continue; found=1; \
	  grep -q '^PASS' $$status || { echo "$$status: $$(cat $$status)"; exit 1; }; \
	done; [ $$found = 1 ] || { echo "formal-$*: no result"; exit 1; }

clean:
	rm -rf $(BUILD)

# Synthesis of the full build and layout of the reduced build, one unit at a time
include syn/asap7.mk

SYN_BUILD = $(BUILD)/syn
UNITS := snk_cmd snk_seq snk_dma snk_spad snk_ntt snk_lanes snk_auto snk_bconv snk_pwr
SYNTH_SOURCES := $(wildcard rtl/*.sv rtl/if/*.sv rtl/*.f) syn/snk_top.sdc tools/synth.tcl

# Synthesis of the full build keeps a setup margin (ps) for what layout adds
# beyond its estimate, and every unit must still meet the clock under it. The
# reduced build, whose netlists are laid out, and every timer and layout step
# read the SDC with no margin, so their slacks are against the real clock. The
# variable is therefore never exported, and the synthesis steps set it
# themselves and log it as the first line, where the figures step reads it.
SYNTH_SETUP_MARGIN ?= 111
SETUP_MARGIN_full = $(SYNTH_SETUP_MARGIN)
SETUP_MARGIN_reduced = 0
SETUP_AIM := 111
unexport SNK_SETUP_MARGIN
with_margin = echo "setup margin $(1) ps"; SNK_SETUP_MARGIN=$(1)

.PHONY: synth pnr

define synth_unit
$(SYN_BUILD)/$(1)/$(2)/$(2).v: $(SYNTH_SOURCES)
	mkdir -p $$(@D)
	{ $(call with_margin,$(SETUP_MARGIN_$(1))) \
	  $$(SYNTH_CMD) $(2) $$(RTL_$(1)) syn/snk_top.sdc $$(@D) $$(SYNTH_THREADS) "$$(SYNTH_DEFINES)" \
	  $$(ASAP7_WC_LIBS); } >$$(@D)/synth.log 2>&1 || { tail -20 $$(@D)/synth.log; exit 1; }

$(SYN_BUILD)/$(1)/$(2)/timing.txt: $(SYN_BUILD)/$(1)/$(2)/$(2).v syn/report_timing.tcl syn/read_design.tcl
	TOP=$(2) NETLIST=$$< SDC=syn/snk_top.sdc SUMMARY=$$@.part WC_LIBS="$$(ASAP7_WC_LIBS)" \
	  BC_LIBS="$$(ASAP7_BC_LIBS)" sta -no_splash -exit syn/report_timing.tcl >$$(@D)/timing.log 2>&1
	$$(SYNTH_FIGURES) $$(@D)/synth.log >$$(@D)/figures.txt
	mv $$@.part $$@
endef
$(foreach build,$(TOPS),$(foreach unit,$(UNITS),$(eval $(call synth_unit,$(build),$(unit)))))

# The full scratchpad does not fit the build machine's memory flat, so it is
# synthesized in parts: one bank, one write port's queue, the arbiter, and the
# ports, arbiter and return path together with every bank a black box
SPAD_PARTS := snk_spad_bank snk_spad_port snk_spad_arb snk_spad_xbar
PART_TOP_snk_spad_bank := snk_spad_bank
PART_PARAMETERS_snk_spad_bank := PORT_WRITE=240 BANK_INDEX=63
PART_TOP_snk_spad_port := snk_spad_port
PART_PARAMETERS_snk_spad_port := PORT_WRITE=240 SELF=4
PART_TOP_snk_spad_arb := snk_spad_arb
PART_TOP_snk_spad_xbar := snk_spad
PART_BLACKBOXES_snk_spad_xbar := snk_spad_bank

# Fastest builds of the two ends of the grant path, for the budget of the join
SPAD_JOIN_PARTS := snk_spad_bank_fast snk_spad_arb_fast
PART_TOP_snk_spad_bank_fast := snk_spad_bank
PART_PARAMETERS_snk_spad_bank_fast := $(PART_PARAMETERS_snk_spad_bank)
PART_GOAL_snk_spad_bank_fast := speed
PART_TOP_snk_spad_arb_fast := snk_spad_arb
PART_GOAL_snk_spad_arb_fast := speed

# The timer reads the crossbar's banks as the Liberty model of the bank row's
# netlist. Synthesis writes each bank as a black box with its parameters, which
# the timer refuses, so they are dropped in a copy of the netlist. Synthesis
# against the model itself was stopped by the machine running out of memory.
PART_BOX_MODEL_snk_spad_xbar := snk_spad_bank
part_model = $(SYN_BUILD)/full/$(1)/model
box_libs = $(if $(PART_BOX_MODEL_$(1)),$(call part_model,$(PART_BOX_MODEL_$(1)))_$(2).lib)
timed_netlist = $(SYN_BUILD)/full/$(1)/$(if $(PART_BOX_MODEL_$(1)),timed,$(PART_TOP_$(1))).v

define synth_part
$(SYN_BUILD)/full/$(1)/$(PART_TOP_$(1)).v: $(SYNTH_SOURCES)
	mkdir -p $$(@D)
	{ $(call with_margin,$(SETUP_MARGIN_full)) \
	  SYNTH_PARAMETERS="$(PART_PARAMETERS_$(1))" SYNTH_BLACKBOXES="$(PART_BLACKBOXES_$(1))" \
	  SYNTH_GOAL=$(or $(PART_GOAL_$(1)),balanced) \
	  $$(SYNTH_CMD) $(PART_TOP_$(1)) $$(RTL_full) syn/snk_top.sdc $$(@D) $$(SYNTH_THREADS) "$$(SYNTH_DEFINES)" \
	  $$(ASAP7_WC_LIBS); } >$$(@D)/synth.log 2>&1 || { tail -20 $$(@D)/synth.log; exit 1; }

$(foreach corner,WC BC,$(call part_model,$(1))_$(corner).lib): $(call part_model,$(1))_%.lib: \
  $(SYN_BUILD)/full/$(1)/$(PART_TOP_$(1)).v syn/timing_model.tcl syn/read_design.tcl
	TOP=$(PART_TOP_$(1)) NETLIST=$$< SDC=syn/snk_top.sdc MODEL=$(call part_model,$(1)) \
	  CORNERS=$$* $$*_LIBS="$$(ASAP7_$$*_LIBS)" \
	  sta -no_splash -exit syn/timing_model.tcl >$$(@D)/model_$$*.log 2>&1 || { tail -5 $$(@D)/model_$$*.log; exit 1; }

$(SYN_BUILD)/full/$(1)/timed.v: $(SYN_BUILD)/full/$(1)/$(PART_TOP_$(1)).v
	sed -E 's/^( *$(PART_TOP_$(PART_BOX_MODEL_$(1)))) #\(.*\) /\1 /' $$< >$$@

$(SYN_BUILD)/full/$(1)/timing.txt: $(call timed_netlist,$(1)) syn/report_timing.tcl syn/read_design.tcl \
  $(call box_libs,$(1),WC) \
  $(call box_libs,$(1),BC)
	TOP=$(PART_TOP_$(1)) NAME=$(1) NETLIST=$$< SDC=syn/snk_top.sdc SUMMARY=$$@.part \
	  WC_LIBS="$$(ASAP7_WC_LIBS) $(call box_libs,$(1),WC)" BC_LIBS="$$(ASAP7_BC_LIBS) $(call box_libs,$(1),BC)" \
	  sta -no_splash -exit syn/report_timing.tcl >$$(@D)/timing.log 2>&1 || { tail -5 $$(@D)/timing.log; exit 1; }
	$$(SYNTH_FIGURES) $$(@D)/synth.log >$$(@D)/figures.txt
	mv $$@.part $$@
endef
$(foreach part,$(SPAD_PARTS) $(SPAD_JOIN_PARTS),$(eval $(call synth_part,$(part))))

# Delays of the grant path's segments inside each part, for the budget of the
# joined path: the speed builds for the arbiter and the slot select, and the
# default build for the head and the pop of a port queue
SPAD_JOIN_ROWS := snk_spad_port snk_spad_arb_fast snk_spad_bank_fast

define spad_join
$(SYN_BUILD)/full/$(1)/join.txt: $(SYN_BUILD)/full/$(1)/$(PART_TOP_$(1)).v syn/spad_join.tcl syn/read_design.tcl
	TOP=$(PART_TOP_$(1)) NAME=$(1) NETLIST=$$< SDC=syn/snk_top.sdc SUMMARY=$$@.part WC_LIBS="$$(ASAP7_WC_LIBS)" \
	  BC_LIBS="$$(ASAP7_BC_LIBS)" sta -no_splash -exit syn/spad_join.tcl >$$(@D)/join.log 2>&1 || { tail -5 $$(@D)/join.log; exit 1; }
	mv $$@.part $$@
endef
$(foreach part,$(SPAD_JOIN_ROWS),$(eval $(call spad_join,$(part))))

.PHONY: synth-spad-join
synth-spad-join: $(foreach part,$(SPAD_JOIN_PARTS),$(SYN_BUILD)/full/$(part)/timing.txt) \
  $(foreach part,$(SPAD_JOIN_ROWS),$(SYN_BUILD)/full/$(part)/join.txt)
	cat $^ | tee $(SYN_BUILD)/full/join.txt

# Cells, macros, the synthesis margin, setup slack by the synthesis estimate
# under that margin and against the clock (estimate plus margin), worst setup
# and hold slack in the timer against the clock (ps), and the CPU time (s) and
# peak memory (MB) of synthesis, one row per unit or part before layout. A row
# under SETUP_AIM against the clock is marked short and fails the target.
SYNTH_FULL := $(filter-out snk_spad,$(UNITS)) $(SPAD_PARTS)
SYNTH_ROW := "%-14s %8s %6s %6s %9s %9s %5s %9s %8s %9s %8s %8s %8s\n"

synth: $(foreach unit,$(SYNTH_FULL),$(SYN_BUILD)/full/$(unit)/timing.txt)
	{ echo "Setup slack (ps): estimate under the margin that synthesis used, vs_clock = estimate + margin, aim $(SETUP_AIM)"; \
	  echo "The timer columns (setup_wc to hold_bc) read the SDC with no margin, against the real clock"; \
	  printf $(SYNTH_ROW) unit cells macros margin estimate vs_clock aim setup_wc hold_wc setup_bc hold_bc cpu_s memory_mb; \
	  for unit in $(SYNTH_FULL); do \
	    cat $(SYN_BUILD)/full/$$unit/timing.txt $(SYN_BUILD)/full/$$unit/figures.txt | tr '\n' ' '; echo; \
	  done | awk '{clock = $$14 + $$13; \
	    printf $(SYNTH_ROW), $$1, $$3, $$4, $$13, $$14, clock, (clock >= $(SETUP_AIM) ? "met" : "short"), \
	      $$5, $$6, $$11, $$12, $$15, $$16}'; } \
	  | tee $(SYN_BUILD)/full/summary.txt
	! awk '$$7 == "short"' $(SYN_BUILD)/full/summary.txt | grep . \
	  || { echo "synth: these rows have under $(SETUP_AIM) ps of setup slack against the clock"; exit 1; }

# Layout of the reduced build unit by unit: every net routed, no router DRC
# violation, no negative setup or hold slack at WC and BC, and the routed
# netlist proved equal to the RTL. The sequencer is taken as its two halves,
# because the proof of its whole netlist gave no answer.
SEQ_PARTS := snk_seq_expand snk_seq_dispatch
PNR_UNITS ?= $(patsubst snk_seq,$(SEQ_PARTS),$(UNITS))
# Wall and CPU seconds and the peak resident size of the largest process
RUN_TIME = /usr/bin/time -f '%e s wall, %U s user, %S s system, %M kB peak'
UNIT_CLOCKS_snk_dma := clk clk_dp
# Layout inputs that only one unit reads
PNR_INPUTS_snk_spad := syn/spad_macros.tcl
# Synthesis re-encodes the sequencer's state machines, so its proof starts both
# designs from reset
UNIT_RESET_snk_seq := rst_n
PNR_SIGNOFF = $(foreach unit,$(PNR_UNITS),$(SYN_BUILD)/pnr/$(unit)/check.txt $(SYN_BUILD)/pnr/$(unit)/equivalent)

define pnr_unit
$(SYN_BUILD)/pnr/$(1)/6_final.v: $(SYN_BUILD)/reduced/$(1)/$(1).v syn/config.mk syn/asap7.mk syn/snk_top.sdc \
  $(PNR_INPUTS_$(1))
	mkdir -p $$(@D)
	cd $$(@D) && MAKEFLAGS= $$(RUN_TIME) -o time.txt make -f $$(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$$(abspath syn/config.mk) UNIT=$(1) UNIT_NETLIST=$$(abspath $$<) \
	  OPENROAD_EXE=$$(PNR_EXE) NUM_CORES=$$(PNR_CORES) >flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	cp $$(@D)/results/asap7/$(1)/base/6_final.v $$@

$(SYN_BUILD)/pnr/$(1)/check.txt: $(SYN_BUILD)/pnr/$(1)/6_final.v syn/pnr_check.tcl
	TOP=$(1) RESULTS=$$(abspath $$(@D))/results/asap7/$(1)/base \
	  DRC_REPORT=$$(abspath $$(@D))/reports/asap7/$(1)/base/5_route_drc.rpt SUMMARY=$$@.part \
	  WC_LIBS="$$(ASAP7_WC_LIBS)" BC_LIBS="$$(ASAP7_BC_LIBS)" \
	  $$(PNR_EXE) -no_splash -exit syn/pnr_check.tcl >$$(@D)/check.log 2>&1 || { cat $$@.part; exit 1; }
	mv $$@.part $$@

$(SYN_BUILD)/pnr/$(1)/equivalent: $(SYN_BUILD)/pnr/$(1)/6_final.v
	EQ_CLOCKS="$$(or $$(UNIT_CLOCKS_$(1)),clk)" EQ_RESET="$$(UNIT_RESET_$(1))" \
	  $$(RUN_TIME) -o $$(@D)/eq_time.txt $$(EQ_CMD) $(1) $$(RTL_reduced) $$< $(SYN_BUILD)/reduced/$(1)/stages $$(@D)/eq "$$(SYNTH_DEFINES)" \
	  $$(ASAP7_WC_LIBS) >$$(@D)/eq.log 2>&1 || { tail -5 $$(@D)/eq.log; exit 1; }
	touch $$@

# The same proof on the netlist before layout
$(SYN_BUILD)/reduced/$(1)/equivalent: $(SYN_BUILD)/reduced/$(1)/$(1).v
	EQ_CLOCKS="$$(or $$(UNIT_CLOCKS_$(1)),clk)" EQ_RESET="$$(UNIT_RESET_$(1))" \
	  $$(EQ_CMD) $(1) $$(RTL_reduced) $$< $$(@D)/stages $$(@D)/eq "$$(SYNTH_DEFINES)" \
	  $$(ASAP7_WC_LIBS) >$$(@D)/eq.log 2>&1 || { tail -5 $$(@D)/eq.log; exit 1; }
	touch $$@
endef
$(foreach unit,$(UNITS),$(eval $(call pnr_unit,$(unit))))

# The sequencer's two halves as tops of their own, whose proofs are smaller
UNIT_RESET_snk_seq_expand := rst_n
UNIT_RESET_snk_seq_dispatch := rst_n
$(foreach unit,$(SEQ_PARTS),$(eval $(call synth_unit,reduced,$(unit))))
$(foreach unit,$(SEQ_PARTS),$(eval $(call pnr_unit,$(unit))))

.PHONY: equivalent-seq-parts
equivalent-seq-parts: $(foreach unit,$(SEQ_PARTS),$(SYN_BUILD)/reduced/$(unit)/equivalent)

# The sequencer with both halves as black boxes must come out as the two
# instances and nothing else, or the halves' layouts do not cover it
SEQ_WIRING = $(SYN_BUILD)/reduced/snk_seq_wiring
$(SEQ_WIRING)/snk_seq.v: $(SYNTH_SOURCES)
	mkdir -p $(@D)
	{ $(call with_margin,$(SETUP_MARGIN_reduced)) SYNTH_BLACKBOXES="$(SEQ_PARTS)" \
	  $(SYNTH_CMD) snk_seq $(RTL_reduced) syn/snk_top.sdc $(@D) $(SYNTH_THREADS) "$(SYNTH_DEFINES)" \
	  $(ASAP7_WC_LIBS); } >$(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }

$(SEQ_WIRING)/check.txt: $(SEQ_WIRING)/snk_seq.v
	awk '/^module /{top = ($$2 ~ /^snk_seq[( ]/ || $$2 == "snk_seq")} \
	  top && /^  [^ )]/ && $$1 !~ /^(input|output|inout|wire|reg|endmodule)$$/ {print $$1}' $< \
	  | sort >$@.cells
	printf 'snk_seq_dispatch\nsnk_seq_expand\n' | diff - $@.cells \
	  || { echo "snk_seq holds more than its two halves"; exit 1; }
	printf '%-10s %s\n' snk_seq "wiring only: $$(tr '\n' ' ' <$@.cells)" >$@

# A path between the two halves is timed in each half against the 30% of the
# period that the SDC leaves outside the port. The join adds the output's and
# the input's slack at WC and takes back the 40% of the period, less the
# uncertainty, that the two budgets held in reserve (838.8 ps at 2,222 ps).
# The wire between the halves is not counted.
$(SYN_BUILD)/pnr/%/port_slack.txt: $(SYN_BUILD)/pnr/%/6_final.v syn/port_slack.tcl
	RESULTS=$(abspath $(@D))/results/asap7/$*/base PORTS='seq.*' SLACKS=$@.part \
	  WC_LIBS="$(ASAP7_WC_LIBS)" $(PNR_EXE) -no_splash -exit syn/port_slack.tcl >$(@D)/port_slack.log 2>&1 \
	  || { tail -5 $(@D)/port_slack.log; exit 1; }
	mv $@.part $@

$(SEQ_WIRING)/join.txt: $(foreach part,$(SEQ_PARTS),$(SYN_BUILD)/pnr/$(part)/port_slack.txt) syn/seq_join.awk
	awk -v reserve=838.8 -f syn/seq_join.awk $(filter %.txt,$^) >$@.part || { cat $@.part; exit 1; }
	mv $@.part $@

# Instances, worst setup and hold slack (ps), unrouted nets and DRC violations
pnr: $(PNR_SIGNOFF) $(if $(filter $(SEQ_PARTS),$(PNR_UNITS)),$(SEQ_WIRING)/check.txt $(SEQ_WIRING)/join.txt)
	cat $(filter %.txt,$^) | tee $(SYN_BUILD)/pnr/summary.txt

# Reduced-build netlist of one unit started from unknown values
include tools/gate.mk

# Line, branch and cover-point coverage in Verilator
include dv/coverage.mk

# Mutants of the units whose own tests pass
include dv/mutants/mutants.mk
