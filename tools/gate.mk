# Gate-level runs in Poppy with the PDK's cell models and timing checks off.
# Include this after the synthesis rules, which give SYN_BUILD and the
# netlists' own rules.

GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_SIM = poppy sim --timescale 1ns/1ps -nospecify $(addprefix -v ,$(GATE_CELLS))

.PHONY: gate gate-xstart gate-top-regs gate-top-rotsum

gate: gate-xstart gate-top-regs gate-top-rotsum

GATE_TOP_DIR = $(SYN_BUILD)/gate/top
GATE_TIME = /usr/bin/time -f '%e s wall, %U s user, %S s system, %M kB peak'

# Each unit's netlist alone from unknown values, with random known inputs, in
# the testbench that wrap_netlist.py writes beside the unit's wrapper
GATE_SEED ?= 1
GATE_CYCLES ?= 2000

gate-xstart: $(addprefix gate-xstart-,$(UNITS))

define gate_xstart
.PHONY: gate-xstart-$(1)
gate-xstart-$(1): $$(GATE_TOP_DIR)/$(1)_wrap.sv dv/gate/fakeram7_models.sv
	mkdir -p $$(GATE_TOP_DIR)/xstart-$(1)
	$$(GATE_TIME) -o $$(GATE_TOP_DIR)/xstart-$(1)/time.txt \
	  $$(GATE_SIM) --top tb_$(1)_xstart --seed $$(GATE_SEED) dv/gate/fakeram7_models.sv \
	  $$(GATE_TOP_DIR)/$(1)_netlist.v $$(GATE_TOP_DIR)/$(1)_xstart.sv +SEED=$$(GATE_SEED) +CYCLES=$$(GATE_CYCLES) \
	  >$$(GATE_TOP_DIR)/xstart-$(1)/sim.log 2>&1 || { tail -20 $$(GATE_TOP_DIR)/xstart-$(1)/sim.log; exit 1; }
	grep -q '^TEST PASSED' $$(GATE_TOP_DIR)/xstart-$(1)/sim.log || { tail -20 $$(GATE_TOP_DIR)/xstart-$(1)/sim.log; exit 1; }
	grep '^TEST PASSED' $$(GATE_TOP_DIR)/xstart-$(1)/sim.log
	cat $$(GATE_TOP_DIR)/xstart-$(1)/time.txt
endef
$(foreach unit,$(UNITS),$(eval $(call gate_xstart,$(unit))))

# The top-level testbench with every unit's netlist behind its RTL ports; the
# top's wiring, clock gates and synchronizer stay RTL and the macros take the
# models in dv/gate. Every netlist starts from X, and its wrapper fails the run
# on an unknown control output after reset.
GATE_WRAPPERS = $(foreach unit,$(UNITS),$(GATE_TOP_DIR)/$(unit)_wrap.sv)
GATE_NETLISTS = $(foreach unit,$(UNITS),$(GATE_TOP_DIR)/$(unit)_netlist.v)
GATE_C_FILES = dv/tb/snk_tb_mem.c dv/tb/snk_tb_model.c dv/tb/snk_tb_regs.c dv/tb/snk_tb_score.c \
  $(MODEL_SOURCES)
GATE_TOP_SEED ?= 2
# The memory model fails on unknown bytes under the write strobe
GATE_TOP_PLUSARGS := +WRITE_X_CHECK
# The rotation sum runs its first job alone, which is bounded at gate level
GATE_PLUSARGS_rotsum := +ROTSUM_JOBS=1

define gate_wrap
$$(GATE_TOP_DIR)/$(1)_wrap.sv: $$(SYN_BUILD)/reduced/$(1)/$(1).v dv/gate/wrap_netlist.py
	mkdir -p $$(@D)
	$$(PYTHON) dv/gate/wrap_netlist.py $(1) rtl/$(1).sv $$< $$(@D)
endef
$(foreach unit,$(UNITS),$(eval $(call gate_wrap,$(unit))))

define gate_top
gate-top-$(1): $$(GATE_WRAPPERS) dv/gate/top_gate.f dv/gate/fakeram7_models.sv
	mkdir -p $$(GATE_TOP_DIR)/$(1)
	$$(GATE_TIME) -o $$(GATE_TOP_DIR)/$(1)/time.txt \
	  $$(GATE_SIM) --cache $$(GATE_TOP_DIR)/cache --top tb --seed $$(GATE_TOP_SEED) \
	  --c-include sw/include --c-include dv/model -f dv/gate/top_gate.f $$(GATE_WRAPPERS) $$(GATE_NETLISTS) \
	  $$(GATE_C_FILES) +TEST=$(1) +SEED=$$(GATE_TOP_SEED) $$(GATE_TOP_PLUSARGS) $$(GATE_PLUSARGS_$(1)) >$$(GATE_TOP_DIR)/$(1)/sim.log 2>&1 || \
	  { tail -20 $$(GATE_TOP_DIR)/$(1)/sim.log; exit 1; }
	! grep -q '^ERROR' $$(GATE_TOP_DIR)/$(1)/sim.log || { grep -m20 '^ERROR' $$(GATE_TOP_DIR)/$(1)/sim.log; exit 1; }
	grep -q '^TEST PASSED' $$(GATE_TOP_DIR)/$(1)/sim.log || { tail -20 $$(GATE_TOP_DIR)/$(1)/sim.log; exit 1; }
	grep '^TEST PASSED' $$(GATE_TOP_DIR)/$(1)/sim.log
	cat $$(GATE_TOP_DIR)/$(1)/time.txt
endef
$(foreach test,regs rotsum,$(eval $(call gate_top,$(test))))
