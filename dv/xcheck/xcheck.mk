# REDUCED SIZE, NETLIST AND FOUR-STATE RUNS
XC_DIR       := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
XC_ROOT      := $(abspath $(XC_DIR)/../..)
XC_BUILD     := $(XC_ROOT)/build/reduced
XC_CASES     := $(XC_BUILD)/cases
XC_CASE      ?= reduced_basic
XC_JOBS      ?= 2
XC_SEED      ?= 1
XC_VERILATOR ?= $(or $(VERILATOR),verilator)
XC_YOSYS     ?= $(or $(YOSYS),yosys)
XC_PYTHON    ?= $(or $(PYTHON),python3)
XC_IVERILOG  ?= iverilog
XC_VVP       ?= vvp

XC_MODEL     := $(wildcard $(XC_ROOT)/dv/model/*.py)
XC_RTL       := $(wildcard $(XC_ROOT)/rtl/*/*.sv) $(XC_ROOT)/rtl/qlb.f
XC_TB        := $(wildcard $(XC_ROOT)/dv/tb/*.sv) $(XC_ROOT)/dv/tb/qlb_tb.f $(XC_ROOT)/dv/tb/qlb_tb.vlt
XC_XTB       := $(XC_ROOT)/dv/xcheck/qlb_xcheck_tb.sv
XC_XHOST     := $(XC_ROOT)/dv/xcheck/qlb_xcheck_host.svh
XC_XFLAGS    := -g2012 -I$(XC_ROOT)/dv/xcheck
XC_MACRO     := $(XC_ROOT)/dv/asap7/fakeregfile_128x64.sv
XC_SIMLIB     = $(shell $(XC_YOSYS)-config --datdir)/simlib.v

# Both simulators take the platform's cell models as they are
XC_CELLS     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
XC_GL_CELLS   = $(wildcard $(XC_CELLS)/*RVT*.v) $(XC_CELLS)/empty.v

# The netlist is the flow's synthesis at the reduced size unless another one,
# such as the routed netlist of the layout, is given.
XC_SYNTH     := $(XC_BUILD)/synth
XC_SYNTH_NETLIST := $(XC_SYNTH)/results/asap7/qlb_top/base/1_2_yosys.v
GL_NETLIST   ?= $(XC_SYNTH_NETLIST)

XC_RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+$(XC_SEED)
XC_VFLAGS     = $(TB_VFLAGS) --build-jobs $(XC_JOBS) -DQLB_REDUCED

# A four-state run passes only on its own result line and with no assertion
# message from the macro model.
XC_JUDGE = if grep -q '^RESULT PASS' $(1) && ! grep -q '^ERROR' $(1); then \
	  grep -E '^(figure|unknown|RESULT)' $(1) | sed 's/^/$(2): /'; \
	else grep -E '^(FAIL|ERROR|unknown|figure|RESULT)' $(1) | head -40 | sed 's/^/$(2): /'; \
	  echo "$(2): FAILED, full log in $(1)"; exit 1; fi

# BEAT FILES
# Each four-state run writes every accepted beat, read and write response with its
# edge. The netlist run must give the RTL run's file line for line, and both are
# judged against the case's expected files.
XC_RUN       := $(XC_BUILD)/xcheck
XC_CHECK      = $(XC_PYTHON) $(XC_ROOT)/dv/xcheck/check_beats.py
XC_TAG       := $(XC_CASE)_seed$(XC_SEED)
XC_RTL_LOG   := $(XC_RUN)/rtl_$(XC_TAG).log
XC_RTL_BEATS := $(XC_RUN)/rtl_$(XC_TAG).beats
XC_GL_NAME   ?= gl
XC_GL_ARGS   ?=
XC_GL_LOG    := $(XC_RUN)/$(XC_GL_NAME)_$(XC_TAG).log
XC_GL_BEATS  := $(XC_RUN)/$(XC_GL_NAME)_$(XC_TAG).beats
XC_RUN_PLUS   = +stim=$(XC_CASES)/$(XC_CASE).stim +case=$(XC_CASE) +seed=$(XC_SEED)

# $(1) arguments of check_beats.py, $(2) its output file, $(3) the target
XC_SCRIPT = $(XC_CHECK) $(1) > $(2) 2>&1; result=$$?; sed 's/^/$(3): /' $(2); \
	test $$result -eq 0 || echo "$(3): FAILED, see $(2)"; test $$result -eq 0

.PHONY: reduced-cases reduced-tb-build reduced-test gl-synth gl-build gl-test xcheck-rtl xcheck-gl xcheck-fault

# CASES
reduced-cases: $(XC_CASES)/done

$(XC_CASES)/done: $(XC_MODEL)
	mkdir -p $(XC_CASES)
	QLB_SIZE=reduced $(XC_PYTHON) $(XC_ROOT)/dv/model/gen_reduced_cases.py --out $(XC_CASES) > $(XC_CASES)/gen.log
	@echo "reduced-cases: $$(wc -l < $(XC_CASES)/gen.log) cases written to $(XC_CASES)"
	touch $@

# RTL AT THE REDUCED SIZE
reduced-tb-build: $(XC_BUILD)/tb/obj/Vqlb_tb

$(XC_BUILD)/tb/obj/Vqlb_tb: $(XC_TB) $(XC_RTL)
	mkdir -p $(XC_BUILD)/tb
	$(XC_VERILATOR) $(XC_VFLAGS) -Mdir $(XC_BUILD)/tb/obj -o Vqlb_tb $(XC_ROOT)/dv/tb/qlb_tb.vlt \
	  -F $(XC_ROOT)/rtl/qlb.f -F $(XC_ROOT)/dv/tb/qlb_tb.f > $(XC_BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(XC_BUILD)/tb/build.log; exit 1; }

reduced-test: $(XC_BUILD)/tb/obj/Vqlb_tb $(XC_CASES)/done
	$(XC_PYTHON) $(XC_ROOT)/dv/tb/run_cases.py --binary $< --cases $(XC_CASES) --known $(TB_KNOWN) \
	  --logs $(XC_BUILD)/tb/logs --jobs $(XC_JOBS) -- $(XC_RUN_ARGS)

# NETLIST
# The stock flow's synthesis with the block's own configuration at the reduced size
gl-synth: $(XC_SYNTH_NETLIST)

$(XC_SYNTH_NETLIST): $(XC_RTL) $(XC_ROOT)/syn/config.mk $(XC_ROOT)/syn/constraints.sdc
	@test -n "$(FLOW_HOME)" || { echo "gl-synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(XC_SYNTH)
	env TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(XC_ROOT)/syn/config.mk WORK_HOME=$(XC_SYNTH) NUM_CORES=$(XC_JOBS) \
	  VERILOG_DEFINES="-DQLB_ASAP7 -DQLB_REDUCED" $@ > $(XC_SYNTH)/flow.log 2>&1 \
	  || { tail -30 $(XC_SYNTH)/flow.log; echo "gl-synth: failed"; exit 1; }

# The cell models' specify blocks are reported while parsing, before the waiver
# file applies, so that warning is turned off on the command line.
gl-build: $(XC_BUILD)/gl/obj/Vqlb_tb

$(XC_BUILD)/gl/obj/Vqlb_tb: $(XC_TB) $(GL_NETLIST) $(XC_MACRO) $(XC_ROOT)/rtl/pkg/qlb_pkg.sv $(XC_ROOT)/dv/xcheck/gl.vlt
	@test -n "$(FLOW_HOME)" || { echo "gl-build: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(XC_BUILD)/gl
	$(XC_VERILATOR) $(XC_VFLAGS) -Wno-SPECIFYIGN -Mdir $(XC_BUILD)/gl/obj -o Vqlb_tb $(XC_ROOT)/dv/tb/qlb_tb.vlt \
	  $(XC_ROOT)/dv/xcheck/gl.vlt $(XC_ROOT)/rtl/pkg/qlb_pkg.sv $(XC_GL_CELLS) $(XC_MACRO) $(GL_NETLIST) \
	  -F $(XC_ROOT)/dv/tb/qlb_tb.f > $(XC_BUILD)/gl/build.log 2>&1 \
	  || { tail -40 $(XC_BUILD)/gl/build.log; exit 1; }

gl-test: $(XC_BUILD)/gl/obj/Vqlb_tb $(XC_CASES)/done
	$(XC_PYTHON) $(XC_ROOT)/dv/tb/run_cases.py --binary $< --cases $(XC_CASES) --known $(TB_KNOWN) \
	  --logs $(XC_BUILD)/gl/logs --jobs $(XC_JOBS) -- $(XC_RUN_ARGS)

# FOUR-STATE RESET CHECK
# Icarus does not parse the RTL, so the RTL run takes the design as Yosys
# elaborates it, with processes turned into cells and nothing optimized.
# Assertions are left out because Yosys does not read them all.
$(XC_BUILD)/xcheck/rtl.v: $(XC_RTL) $(XC_ROOT)/dv/xcheck/xcheck.mk
	mkdir -p $(@D)
	$(XC_YOSYS) -q -l $(@D)/elab.log -p "read_slang -DQLB_REDUCED -DSYNTHESIS -F $(XC_ROOT)/rtl/qlb.f \
	  --top qlb_top; proc -noopt; write_verilog -noattr $@"

$(XC_BUILD)/xcheck/rtl.vvp: $(XC_XTB) $(XC_BUILD)/xcheck/rtl.v $(XC_XHOST)
	$(XC_IVERILOG) $(XC_XFLAGS) -o $@ -s qlb_xcheck_tb $(filter-out %.svh,$^) $(XC_SIMLIB) > $(@D)/rtl_compile.log 2>&1 \
	  || { tail -20 $(@D)/rtl_compile.log; exit 1; }

$(XC_RUN)/$(XC_GL_NAME).vvp: $(XC_XTB) $(GL_NETLIST) $(XC_MACRO) $(XC_XHOST)
	@test -n "$(FLOW_HOME)" || { echo "xcheck-gl: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(@D)
	$(XC_IVERILOG) $(XC_XFLAGS) -o $@ -s qlb_xcheck_tb $(filter-out %.svh,$^) $(XC_GL_CELLS) > $(@D)/$(XC_GL_NAME)_compile.log 2>&1 \
	  || { tail -20 $(@D)/$(XC_GL_NAME)_compile.log; exit 1; }

# The RTL run is repeated only when its design, testbench or case changes, so the
# netlist runs can take its beat file as the reference.
$(XC_RTL_LOG): $(XC_RUN)/rtl.vvp $(XC_CASES)/done
	$(XC_VVP) -n $< $(XC_RUN_PLUS) +beats=$(XC_RTL_BEATS) > $@.part 2>&1 || true
	mv $@.part $@

xcheck-rtl: $(XC_RTL_LOG)
	@status=0; \
	( $(call XC_JUDGE,$<,xcheck-rtl) ) || status=1; \
	$(call XC_SCRIPT,model $(XC_RTL_BEATS) $(XC_CASES)/$(XC_CASE),$(XC_RUN)/rtl_$(XC_TAG)_model.txt,xcheck-rtl) \
	  || status=1; \
	exit $$status

# The three checks run and print even when one of them fails, so a run that
# differs always shows its first differing beat.
xcheck-gl: xcheck-rtl $(XC_RUN)/$(XC_GL_NAME).vvp $(XC_CASES)/done
	$(XC_VVP) -n $(XC_RUN)/$(XC_GL_NAME).vvp $(XC_RUN_PLUS) +beats=$(XC_GL_BEATS) $(XC_GL_ARGS) \
	  > $(XC_GL_LOG) 2>&1 || true
	@status=0; \
	( $(call XC_JUDGE,$(XC_GL_LOG),xcheck-gl) ) || status=1; \
	$(call XC_SCRIPT,same $(XC_RTL_BEATS) $(XC_GL_BEATS),$(XC_RUN)/$(XC_GL_NAME)_$(XC_TAG)_same.txt,xcheck-gl) \
	  || status=1; \
	$(call XC_SCRIPT,model $(XC_GL_BEATS) $(XC_CASES)/$(XC_CASE),$(XC_RUN)/$(XC_GL_NAME)_$(XC_TAG)_model.txt,xcheck-gl) \
	  || status=1; \
	exit $$status

# PLANTED GATE FAULT
# A deliberate test bug in a copy of the netlist: one AND2 cell becomes an OR2 of
# the same drive. The default is the gate in the level beat assembly that gives
# best bid bit 0 (TUSER[64]) of every event and command beat, ANDed with the
# select of those beats, so every such beat with an even best bid changes. The
# run stops at its first beat that differs from the RTL run, and the target
# passes only when xcheck-gl fails with a differing beat.
XC_FAULT_MODULE  ?= qlb_best$$qlb_top.u_best
XC_FAULT_CELL    ?= _06127_
XC_FAULT_NETLIST := $(XC_RUN)/fault_netlist.v

$(XC_FAULT_NETLIST): $(XC_SYNTH_NETLIST) $(XC_ROOT)/dv/xcheck/xcheck.mk
	mkdir -p $(@D)
	awk -v module='\\$(XC_FAULT_MODULE)' -v cell='$(XC_FAULT_CELL)' \
	  '$$1 == "module" { inside = $$2 == module } \
	   inside && $$1 == "AND2x2_ASAP7_75t_R" && $$2 == cell { sub(/AND2x2/, "OR2x2"); changed++ } \
	   { print } END { exit changed != 1 }' $< > $@.part \
	  || { echo 'xcheck-fault: no single AND2x2 cell $(XC_FAULT_CELL) in $(XC_FAULT_MODULE)'; exit 1; }
	mv $@.part $@

xcheck-fault: $(XC_FAULT_NETLIST) xcheck-rtl
	@$(MAKE) --no-print-directory xcheck-gl GL_NETLIST=$(XC_FAULT_NETLIST) XC_GL_NAME=fault \
	  XC_GL_ARGS=+reference=$(XC_RTL_BEATS) > $(XC_RUN)/fault_$(XC_TAG).txt 2>&1; result=$$?; \
	grep -A2 'FAIL first differing beat' $(XC_RUN)/fault_$(XC_TAG).txt | sed 's/^xcheck-gl: /xcheck-fault: /'; \
	if [ $$result -ne 0 ] && grep -q 'FAIL first differing beat' $(XC_RUN)/fault_$(XC_TAG).txt; then \
	  echo 'xcheck-fault: PASS, xcheck-gl fails on the netlist with $(XC_FAULT_CELL) of $(XC_FAULT_MODULE) as OR2'; \
	else tail -20 $(XC_RUN)/fault_$(XC_TAG).txt; \
	  echo "xcheck-fault: FAILED, xcheck-gl on the faulty netlist showed no differing beat"; exit 1; fi
