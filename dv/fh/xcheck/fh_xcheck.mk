# FEED HANDLER NETLIST AND FOUR-STATE RUNS
FX_DIR       := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FX_ROOT      := $(abspath $(FX_DIR)/../../..)
FX_BUILD     := $(FX_ROOT)/build/fh_reduced
FX_CASES     := $(FX_BUILD)/cases
FX_JOBS      ?= 2
FX_SEED      ?= 1
FX_VERILATOR ?= $(or $(VERILATOR),verilator)
FX_YOSYS     ?= $(or $(YOSYS),yosys)
FX_PYTHON    ?= $(or $(PYTHON),python3)
FX_IVERILOG  ?= iverilog
FX_VVP       ?= vvp

# The Verilator cases are the block generator's, written again at the reduced
# size. The four-state cases are the generator's own.
FH_GL_CASES  ?= loss_both_recover reset_mid_packet fh2_resync_gap resync_meets drop_order drop_runt \
                drop_oversize drop_keep overflow_both fh4_hold_words hold_descriptors event_base_top \
                retry_answered_twice
# Cases of FH_GL_CASES known to fail. They still run and are reported as known,
# and do not fail the target.
FH_GL_KNOWN  ?=
FX_XCASES    ?= xcheck_basic xcheck_drops

FX_MODEL     := $(wildcard $(FX_ROOT)/dv/fh/model/*.py) $(FX_DIR)/gen_fh_xcheck_cases.py
FX_RTL       := $(wildcard $(FX_ROOT)/rtl/fh/*.sv $(FX_ROOT)/rtl/common/*.sv $(FX_ROOT)/rtl/asap7/*.sv) \
                $(FX_ROOT)/rtl/qlb_fh.f
# The cover points and the bound formal checkers reach nets inside the RTL that
# a netlist does not keep, so both Verilator builds leave them and the files of
# formal/ out and differ only in the design.
FX_TB_LIST   := $(addprefix $(FX_ROOT)/dv/fh/tb/,$(filter-out qlb_fh_tb_cover.sv qlb_fh_tb_bind_%.sv ../../../formal/%,\
                $(filter %.sv,$(shell cat $(FX_ROOT)/dv/fh/tb/qlb_fh_tb.f))))
FX_TB        := $(FX_TB_LIST) $(FX_ROOT)/dv/fh/tb/qlb_fh_tb.f $(FX_ROOT)/dv/fh/tb/qlb_fh_tb.vlt \
                $(FX_DIR)/qlb_fh_gl_beats.sv
FX_XTB       := $(FX_DIR)/qlb_fh_xcheck_tb.sv
FX_XHOST     := $(FX_ROOT)/dv/xcheck/qlb_xcheck_host.svh
FX_XFLAGS    := -g2012 -I$(FX_ROOT)/dv/xcheck
FX_MACRO     := $(FX_ROOT)/dv/asap7/fakeregfile_128x64.sv
FX_SIMLIB     = $(shell $(FX_YOSYS)-config --datdir)/simlib.v
FX_CHECK_PY  := $(FX_DIR)/check_fh_beats.py $(FX_ROOT)/dv/xcheck/check_beats.py
FX_CHECK     := $(FX_PYTHON) $(FX_DIR)/check_fh_beats.py

# Both simulators take the platform's cell models as they are
FX_CELLS     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
FX_GL_CELLS   = $(wildcard $(FX_CELLS)/*RVT*.v) $(FX_CELLS)/empty.v

FX_RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+$(FX_SEED)
FX_VFLAGS     = $(FH_VFLAGS) -DQLB_REDUCED

.PHONY: FORCE fh-reduced-cases fh-gl-synth fh-gl-build fh-gl-test fh-xcheck-rtl fh-xcheck-gl fh-xcheck-fault

# CASES
fh-reduced-cases: $(FX_CASES)/done

# The list file changes only when FH_GL_CASES does, so a new list writes the
# cases again.
$(FX_CASES)/list: FORCE
	@mkdir -p $(@D)
	@echo '$(FH_GL_CASES)' | cmp -s - $@ || echo '$(FH_GL_CASES)' > $@

$(FX_CASES)/done: $(FX_MODEL) $(FX_CASES)/list
	$(FX_PYTHON) $(FX_DIR)/gen_fh_xcheck_cases.py --out $(FX_CASES) $(addprefix --case ,$(FH_GL_CASES)) \
	  > $(FX_CASES)/gen.log 2>&1 \
	  || { cat $(FX_CASES)/gen.log; echo "fh-reduced-cases: the generator failed"; exit 1; }
	@sed 's/^/fh-reduced-cases: /' $(FX_CASES)/gen.log
	touch $@

# NETLIST
# The stock flow's synthesis of the feed handler with the block's own
# configuration at the reduced size
FX_SYNTH     := $(FX_BUILD)/synth
FX_SYNTH_NETLIST := $(FX_SYNTH)/results/asap7/qlb_fh_top/base/1_2_yosys.v
FH_GL_NETLIST ?= $(FX_SYNTH_NETLIST)

fh-gl-synth: $(FX_SYNTH_NETLIST)

$(FX_SYNTH_NETLIST): $(FX_RTL) $(FX_ROOT)/syn/config.mk $(FX_ROOT)/syn/constraints.sdc
	@test -n "$(FLOW_HOME)" || { echo "fh-gl-synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(FX_SYNTH)
	env TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(FX_ROOT)/syn/config.mk WORK_HOME=$(FX_SYNTH) NUM_CORES=$(FX_JOBS) \
	  DESIGN_NAME=qlb_fh_top DESIGN_NICKNAME=qlb_fh_top \
	  VERILOG_DEFINES="-DQLB_ASAP7 -DQLB_REDUCED" $@ > $(FX_SYNTH)/flow.log 2>&1 \
	  || { tail -30 $(FX_SYNTH)/flow.log; echo "fh-gl-synth: failed"; exit 1; }
	@awk '/=== design hierarchy ===/ {top = 1} top && / cells$$/ && !cells {cells = $$1} \
	  top && /fakeregfile_128x64/ {macros = $$1} \
	  END {printf "fh-gl-synth: %d cells, %d macros\n", cells, macros}' \
	  $(FX_SYNTH)/reports/asap7/qlb_fh_top/base/synth_stat.txt

# VERILATOR ON THE NETLIST AND THE RTL
# The testbench is the block's own at the reduced size, with a beat recorder
# bound into it. The cell models' specify blocks are reported while parsing,
# before the waiver file applies, so that warning is turned off on the command line.
FX_TB_FILES   = $(FX_ROOT)/dv/fh/tb/qlb_fh_tb.vlt $(FX_TB_LIST) $(FX_DIR)/qlb_fh_gl_beats.sv

$(FX_BUILD)/rtl_tb/obj/Vqlb_fh_tb: $(FX_TB) $(FX_RTL)
	mkdir -p $(FX_BUILD)/rtl_tb
	$(FX_VERILATOR) $(FX_VFLAGS) -Mdir $(@D) -o Vqlb_fh_tb -F $(FX_ROOT)/rtl/qlb_fh.f $(FX_TB_FILES) \
	  > $(FX_BUILD)/rtl_tb/build.log 2>&1 || { tail -40 $(FX_BUILD)/rtl_tb/build.log; exit 1; }

fh-gl-build: $(FX_BUILD)/gl_tb/obj/Vqlb_fh_tb

$(FX_BUILD)/gl_tb/obj/Vqlb_fh_tb: $(FX_TB) $(FH_GL_NETLIST) $(FX_MACRO) $(FX_ROOT)/rtl/fh/qlb_fh_pkg.sv \
                                  $(FX_ROOT)/dv/xcheck/gl.vlt
	@test -n "$(FLOW_HOME)" || { echo "fh-gl-build: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(FX_BUILD)/gl_tb
	$(FX_VERILATOR) $(FX_VFLAGS) -Wno-SPECIFYIGN -Mdir $(@D) -o Vqlb_fh_tb $(FX_ROOT)/dv/xcheck/gl.vlt \
	  $(FX_ROOT)/rtl/fh/qlb_fh_pkg.sv $(FX_GL_CELLS) $(FX_MACRO) $(FH_GL_NETLIST) $(FX_TB_FILES) \
	  > $(FX_BUILD)/gl_tb/build.log 2>&1 || { tail -40 $(FX_BUILD)/gl_tb/build.log; exit 1; }

# Each run passes only on its own result line, and its result file holds the
# line that the target prints. A case passes when both runs pass and their beat
# files are the same, cycle included. The runs of one case do not depend on each
# other, so make -j2 runs two at a time.
FX_LOGS       := $(FX_BUILD)/gl_tb/logs
FX_TAG        := _seed$(FX_SEED)
FX_RESULTS    := $(foreach case,$(FH_GL_CASES),$(FX_LOGS)/same_$(case)$(FX_TAG).result)

# $(1) binary, $(2) log and beat file without extension, $(3) the design's name
FX_CASE_RUN   = $(1) +case=$* +cases=$(FX_CASES) +beats=$(2).beats $(FX_RUN_ARGS) > $(2).log 2>&1; \
	if grep -q '^RESULT PASS $*$$' $(2).log && ! grep -q '^FAIL\|%Error' $(2).log; then \
	  echo "pass $* $(3) pass, $$(grep -m1 '^cycles' $(2).log | cut -d' ' -f2) cycles in \
	$$(grep -o 'walltime [0-9.]*' $(2).log | cut -d' ' -f2) s"; \
	else echo "fail $* $(3) FAILED, $$(grep -m1 '^FAIL\|^RESULT\|%Error' $(2).log || echo 'no result line'), \
	full log in $(2).log"; fi > $@.part; mv $@.part $@

# Kept, so a case is run again only when its design, testbench or case changes
.PRECIOUS: $(FX_LOGS)/rtl_%$(FX_TAG).result $(FX_LOGS)/gl_%$(FX_TAG).result

$(FX_LOGS)/rtl_%$(FX_TAG).result: $(FX_BUILD)/rtl_tb/obj/Vqlb_fh_tb $(FX_CASES)/done
	@mkdir -p $(@D)
	@$(call FX_CASE_RUN,$<,$(FX_LOGS)/rtl_$*$(FX_TAG),RTL)

$(FX_LOGS)/gl_%$(FX_TAG).result: $(FX_BUILD)/gl_tb/obj/Vqlb_fh_tb $(FX_CASES)/done
	@mkdir -p $(@D)
	@$(call FX_CASE_RUN,$<,$(FX_LOGS)/gl_$*$(FX_TAG),netlist)

$(FX_LOGS)/same_%$(FX_TAG).result: $(FX_LOGS)/rtl_%$(FX_TAG).result $(FX_LOGS)/gl_%$(FX_TAG).result $(FX_CHECK_PY)
	@$(FX_CHECK) same $(FX_LOGS)/rtl_$*$(FX_TAG).beats $(FX_LOGS)/gl_$*$(FX_TAG).beats \
	  > $(FX_LOGS)/same_$*$(FX_TAG).txt 2>&1; result=$$?; \
	{ cat $(FX_LOGS)/rtl_$*$(FX_TAG).result $(FX_LOGS)/gl_$*$(FX_TAG).result; \
	  if [ $$result -eq 0 ]; then echo "pass $* $$(grep -m1 '^RESULT PASS' $(FX_LOGS)/same_$*$(FX_TAG).txt \
	    | cut -d' ' -f3-)"; \
	  else echo "fail $* beat comparison FAILED, $$(grep -m1 'FAIL' $(FX_LOGS)/same_$*$(FX_TAG).txt || echo 'no result line'), \
	see $(FX_LOGS)/same_$*$(FX_TAG).txt"; fi; } > $@.part; mv $@.part $@

# A known case that fails is counted as known, and one that passes is said to.
fh-gl-test: $(FX_RESULTS)
	@test -n "$(strip $(FH_GL_CASES))" || { echo "fh-gl-test: FH_GL_CASES is empty"; exit 1; }
	@passed=0; failed=0; known=0; \
	for case in $(FH_GL_CASES); do \
	  file=$(FX_LOGS)/same_$${case}$(FX_TAG).result; \
	  cut -d' ' -f2- $$file | sed 's/^/fh-gl-test: /'; \
	  if [ "$$(grep -c '^pass ' $$file)" -eq 3 ]; then passed=$$((passed + 1)); \
	    case " $(FH_GL_KNOWN) " in *" $$case "*) echo "fh-gl-test: $$case passes and is listed in FH_GL_KNOWN";; esac; \
	  else case " $(FH_GL_KNOWN) " in \
	    *" $$case "*) known=$$((known + 1)); echo "fh-gl-test: $$case known, listed in FH_GL_KNOWN";; \
	    *) failed=$$((failed + 1));; esac; fi; \
	done; \
	echo "fh-gl-test: $$passed passed, $$failed failed, $$known known"; \
	test $$failed -eq 0

# FOUR-STATE RESET CHECK
# Icarus does not parse the RTL, so the RTL run takes the design as Yosys
# elaborates it, with processes turned into cells and nothing optimized.
# Assertions are left out because Yosys does not read them all.
FX_RUN        := $(FX_BUILD)/xcheck
FX_RTL_LOGS   := $(foreach case,$(FX_XCASES),$(FX_RUN)/rtl_$(case).log)
FX_GL_NAME    ?= gl

# A four-state run passes only on its own result line and with no assertion
# message from the macro model.
FX_JUDGE = if grep -q '^RESULT PASS' $(1) && ! grep -q '^ERROR' $(1); then \
	  grep -E '^(figure|unknown|RESULT)' $(1) | sed "s/^/$(2): /"; \
	else grep -E '^(FAIL|ERROR|unknown|figure|RESULT)' $(1) | head -40 | sed "s/^/$(2): /"; \
	  echo "$(2): FAILED, full log in $(1)"; exit 1; fi

# $(1) arguments of check_fh_beats.py, $(2) its output file, $(3) the target
FX_SCRIPT = $(FX_CHECK) $(1) > $(2) 2>&1; result=$$?; sed "s/^/$(3): /" $(2); \
	test $$result -eq 0 || echo "$(3): FAILED, see $(2)"; test $$result -eq 0

$(FX_RUN)/rtl.v: $(FX_RTL) $(FX_DIR)/fh_xcheck.mk
	mkdir -p $(@D)
	$(FX_YOSYS) -q -l $(@D)/elab.log -p "read_slang -DQLB_REDUCED -DSYNTHESIS -F $(FX_ROOT)/rtl/qlb_fh.f \
	  --top qlb_fh_top; proc -noopt; write_verilog -noattr $@"

$(FX_RUN)/rtl.vvp: $(FX_XTB) $(FX_RUN)/rtl.v $(FX_XHOST)
	$(FX_IVERILOG) $(FX_XFLAGS) -o $@ -s qlb_fh_xcheck_tb $(filter-out %.svh,$^) $(FX_SIMLIB) > $(@D)/rtl_compile.log 2>&1 \
	  || { tail -20 $(@D)/rtl_compile.log; exit 1; }

$(FX_RUN)/$(FX_GL_NAME).vvp: $(FX_XTB) $(FH_GL_NETLIST) $(FX_MACRO) $(FX_XHOST)
	@test -n "$(FLOW_HOME)" || { echo "fh-xcheck-gl: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(@D)
	$(FX_IVERILOG) $(FX_XFLAGS) -o $@ -s qlb_fh_xcheck_tb $(filter-out %.svh,$^) $(FX_GL_CELLS) > $(@D)/$(FX_GL_NAME)_compile.log 2>&1 \
	  || { tail -20 $(@D)/$(FX_GL_NAME)_compile.log; exit 1; }

# The RTL run is repeated only when its design, testbench or case changes, so the
# netlist runs can take its beat file as the reference.
$(FX_RUN)/rtl_%.log: $(FX_RUN)/rtl.vvp $(FX_CASES)/done
	$(FX_VVP) -n $< +case=$(FX_CASES)/$* +beats=$(FX_RUN)/rtl_$*.beats > $@.part 2>&1 || true
	mv $@.part $@

fh-xcheck-rtl: $(FX_RTL_LOGS)
	@status=0; \
	for case in $(FX_XCASES); do \
	  stem=$(FX_RUN)/rtl_$$case; \
	  ( $(call FX_JUDGE,$$stem.log,fh-xcheck-rtl $$case) ) || status=1; \
	  $(call FX_SCRIPT,model $$stem.beats $(FX_CASES)/$$case,$${stem}_model.txt,fh-xcheck-rtl $$case) \
	    || status=1; \
	done; \
	exit $$status

# The three checks of each case run and print even when one of them fails.
fh-xcheck-gl: fh-xcheck-rtl $(FX_RUN)/$(FX_GL_NAME).vvp $(FX_CASES)/done
	@status=0; \
	for case in $(FX_XCASES); do \
	  stem=$(FX_RUN)/$(FX_GL_NAME)_$$case; \
	  start=$$(date +%s); \
	  $(FX_VVP) -n $(FX_RUN)/$(FX_GL_NAME).vvp +case=$(FX_CASES)/$$case +beats=$$stem.beats > $$stem.log 2>&1; \
	  echo "fh-xcheck-gl $$case: figure netlist_run=$$(($$(date +%s) - start)) s"; \
	  ( $(call FX_JUDGE,$$stem.log,fh-xcheck-gl $$case) ) || status=1; \
	  $(call FX_SCRIPT,same $(FX_RUN)/rtl_$$case.beats $$stem.beats,$${stem}_same.txt,fh-xcheck-gl $$case) \
	    || status=1; \
	  $(call FX_SCRIPT,model $$stem.beats $(FX_CASES)/$$case,$${stem}_model.txt,fh-xcheck-gl $$case) \
	    || status=1; \
	done; \
	exit $$status

# PLANTED GATE FAULT
# A deliberate test bug in a copy of the netlist: one cell becomes another of the
# same inputs. The default is the OA21 that gives bit 0 of the event FIFO's
# output (order ID bit 0 of o_ev_tdata), made an AO21, so an event changes
# whenever the gate's A1 and A2 agree and B differs from them. The target
# passes only when fh-xcheck-gl fails with a differing beat.
FH_FAULT_MODULE  ?= qlb_fifo$$qlb_fh_top.u_decode.u_event_fifo
FH_FAULT_CELL    ?= _3782_
FH_FAULT_FROM    ?= OA21x2_ASAP7_75t_R
FH_FAULT_TO      ?= AO21x2_ASAP7_75t_R
FX_FAULT_NETLIST := $(FX_RUN)/fault_netlist.v
FX_XTAG          := $(firstword $(FX_XCASES))

$(FX_FAULT_NETLIST): $(FX_SYNTH_NETLIST) $(FX_DIR)/fh_xcheck.mk
	mkdir -p $(@D)
	awk -v module='\\$(FH_FAULT_MODULE)' -v cell='$(FH_FAULT_CELL)' -v from='$(FH_FAULT_FROM)' \
	  -v to='$(FH_FAULT_TO)' \
	  '$$1 == "module" { inside = $$2 == module } \
	   inside && $$1 == from && $$2 == cell { $$1 = "  " to; changed++ } \
	   { print } END { exit changed != 1 }' $< > $@.part \
	  || { echo 'fh-xcheck-fault: no single $(FH_FAULT_FROM) cell $(FH_FAULT_CELL) in $(FH_FAULT_MODULE)'; exit 1; }
	mv $@.part $@

# The fault runs on the first four-state case only.
fh-xcheck-fault: $(FX_FAULT_NETLIST) fh-xcheck-rtl
	@$(MAKE) --no-print-directory fh-xcheck-gl FH_GL_NETLIST=$(FX_FAULT_NETLIST) FX_GL_NAME=fault \
	  FX_XCASES=$(FX_XTAG) > $(FX_RUN)/fault_$(FX_XTAG).txt 2>&1; result=$$?; \
	grep -A2 'FAIL first differing beat' $(FX_RUN)/fault_$(FX_XTAG).txt | sed 's/^fh-xcheck-gl /fh-xcheck-fault /'; \
	if [ $$result -ne 0 ] && grep -q 'FAIL first differing beat' $(FX_RUN)/fault_$(FX_XTAG).txt; then \
	  echo 'fh-xcheck-fault: PASS, fh-xcheck-gl fails on the netlist with $(FH_FAULT_CELL) of $(FH_FAULT_MODULE) as $(FH_FAULT_TO)'; \
	else tail -20 $(FX_RUN)/fault_$(FX_XTAG).txt; \
	  echo "fh-xcheck-fault: FAILED, fh-xcheck-gl on the faulty netlist showed no differing beat"; exit 1; fi
