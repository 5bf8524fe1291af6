TOP := scp_vpu
# make synth, make sta and make pnr-run take one layout run with UNIT=<run>, and a unit whole with
# UNIT=scp_<unit> FLOW_VARIANT=whole
UNIT ?= $(TOP)
FLOW_VARIANT ?= base
RTL_LIST := rtl/scp_vpu.f
SIM_LIST := rtl/scp_vpu_sim.f
MACRO_MODELS := rtl/ram/sim/fakeregfile_64x64.v rtl/ram/sim/fakeregfile_128x64.v
RTL_FILES := $(sort $(shell find rtl -name '*.sv' -o -name '*.v'))
BUILD := build
JOBS ?= 2

export SCP_JOBS := $(JOBS)

# the synthesis build sees the macro models as library cells only, for their pin lists
SYNTH_VIEW := -DSYNTHESIS -f $(RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))
SIM_VIEW := -f $(SIM_LIST)

MURPHI_MODELS := $(wildcard dv/murphi/*.m)
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

ELAB_TOP ?= $(TOP)
ELAB_SOURCES ?= -f $(RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))

FLOW_WORK := $(CURDIR)/$(BUILD)/syn
# a macro's run comes before the run of the module that takes it
PNR_RUNS ?= scp_issue scp_shadow scp_perm_wbuf scp_rq_clip scp_rq_sum scp_perm_plan scp_rq_mul \
  scp_mac_queue scp_perm_reduce scp_perm_fetch scp_mask_fetch scp_mac_sum scp_mac_mul \
  scp_perm_gather scp_perm_exec scp_rq_queue scp_vrf_bank scp_vrf_return scp_seq_board \
  scp_seq_entry scp_seq_disp_alu scp_seq_disp_mac scp_seq_disp_rq scp_seq_disp_perm scp_seq_disp_mask \
  scp_seq_disp_lsu scp_seq_window \
  scp_alu_slot scp_alu_exec scp_alu_pipe scp_alu_div \
  scp_lsu_fetch_elem scp_lsu_elem_addr scp_lsu_elem_bus scp_lsu_elem scp_lsu_fetch_entry scp_lsu_table_bank \
  scp_lsu_table scp_lsu_check scp_lsu_rob scp_lsu_drain scp_lsu_st \
  scp_mask scp_perm scp_rq scp_mac scp_vrf scp_seq scp_alu scp_lsu
# units whose top has not passed layout yet
PNR_PENDING ?= scp_perm scp_rq scp_mac scp_alu scp_lsu scp_seq scp_vrf
# a run is named by its nickname, and syn/config.mk gives the module and parameters behind it
PNR_FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(FLOW_WORK) \
  DESIGN_NICKNAME=$(UNIT) FLOW_VARIANT=$(FLOW_VARIANT)

.PHONY: all lint lint-verilator lint-slang lint-verible lint-format elab test coverage formal model synth sta sta-block pnr \
  netlist-test netlist-reset pnr-run mutants clean

all: lint test elab

lint: lint-verilator lint-slang lint-verible lint-format

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt \
	  rtl/lint/verilator_synthesis.vlt $(SYNTH_VIEW)
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt $(SIM_VIEW)

lint-slang:
	slang -q --top $(TOP) -f rtl/lint/slang.f -Werror $(SYNTH_VIEW)
	slang -q --top $(TOP) -f rtl/lint/slang.f -Werror $(SIM_VIEW)

lint-verible:
	verible-verilog-lint --rules_config=rtl/lint/verible.rules \
	  --waiver_files=rtl/lint/verible.waiver $(RTL_FILES)

# --inplace only lets --verify take several files, nothing is rewritten
lint-format:
	verible-verilog-format --verify --inplace $(RTL_FILES)

# the yosys front end skips slang's data-flow analysis, so slang runs on its own first to
# report inferred latches, variables never assigned and input ports left open
elab:
	mkdir -p $(BUILD)/elab
	slang -q --top $(ELAB_TOP) -DSYNTHESIS -Werror=inferred-latch -Werror=unassigned-variable \
	  -Werror=unconnected-input-port $(ELAB_SOURCES)
	ELAB_TOP=$(ELAB_TOP) ELAB_SOURCES="$(ELAB_SOURCES)" \
	  yosys -q -l $(BUILD)/elab/$(ELAB_TOP).log -c scripts/elab.tcl \
	  || { grep -A12 -E '^(ERROR|Warning)|error:' $(BUILD)/elab/$(ELAB_TOP).log; exit 1; }

# the cases run in parallel, and the cover points are collected from all of them afterwards
test:
	rm -rf $(BUILD)/tb/run $(BUILD)/tb/results $(BUILD)/tb/harness
	mkdir -p $(BUILD)/tb
	touch $(BUILD)/tb/started
	status=0; \
	  python3 -m pytest -q -n $(JOBS) -o cache_dir=$(BUILD)/pytest_cache --ignore=dv/tb/test_top_cover.py dv || status=1; \
	  python3 -m pytest -q -o cache_dir=$(BUILD)/pytest_cache dv/tb/test_top_cover.py || status=1; \
	  exit $$status

# reads what the top-level tests of make test left, so it runs after them
coverage:
	python3 dv/coverage_report.py

# the proofs run at reduced sizes (8 shadow slots, a 4-entry window) from a copy of the package, and
# the Verilator run of their properties at full size runs beside them; sby exits non-zero on a
# failed, undecided or erroring proof and on an unreached cover, and a run past ten minutes is stopped
FORMAL_SIZES := -e 's/NSLOT = 16;/NSLOT = 8;/' -e 's/WIN = 16;/WIN = 4;/' -e 's/TAG_W = 6;/TAG_W = 4;/'
# FORMAL_TASKS=order FORMAL_SIM= runs the induction alone, as the planted faults do
FORMAL_TASKS ?= order owner owner_core owner_known owner_all owner_rank owner_free owner_pool owner_pick cover cover_deep
FORMAL_SIM ?= yes

formal:
	$(if $(FORMAL_PROOFS),,$(error no proofs in dv/formal))
	mkdir -p $(BUILD)/formal
	sed $(FORMAL_SIZES) rtl/scp_pkg.sv > $(BUILD)/formal/scp_pkg.sv
	test $$(diff rtl/scp_pkg.sv $(BUILD)/formal/scp_pkg.sv | grep -c '^>') -eq 3 \
	  || { echo "error: the package sizes the proofs change were not found" >&2; exit 1; }
	sim=; if [ -n "$(FORMAL_SIM)" ]; then \
	  python3 -m pytest -q -o cache_dir=$(BUILD)/pytest_cache dv/formal/sim_harness.py > $(BUILD)/formal/sim.log 2>&1 & \
	  sim=$$!; fi; \
	printf '%s\n' $(foreach proof,$(FORMAL_PROOFS),$(foreach task,$(FORMAL_TASKS),$(proof):$(task))) \
	  | xargs -P $(JOBS) -I{} sh -c 'proof=$${1%:*}; task=$${1#*:}; \
	    dir=$(abspath $(BUILD))/formal/$${proof}_$$task; \
	    (cd dv/formal && TMPDIR=/tmp timeout 600 sby -f -d $$dir $$proof.sby $$task > /dev/null 2>&1); \
	    grep -q "^PASS" $$dir/status 2>/dev/null && echo "$$proof $$task: pass" \
	    || { grep -hE "failed|DONE" $$dir/logfile.txt >&2; \
	      echo "error: $$proof $$task failed, was undecided or ran past ten minutes" >&2; exit 1; }' _ {}; \
	status=$$?; \
	if [ -n "$$sim" ]; then \
	  wait $$sim || { cat $(BUILD)/formal/sim.log; echo "error: the simulation of the properties failed" >&2; status=1; }; \
	  tail -n 1 $(BUILD)/formal/sim.log; \
	fi; \
	exit $$status

# a model that needs more than five minutes must be cut down, so the run is stopped there
model:
	$(if $(MURPHI_MODELS),,$(error no Murphi models in dv/murphi))
	mkdir -p $(BUILD)/model
	set -e; for model in $(MURPHI_MODELS); do \
	  name=$$(basename $$model .m); \
	  rumur --threads $(JOBS) --output $(BUILD)/model/$$name.c $$model; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$name \
	    || { echo "error: $$name failed or ran past five minutes" >&2; exit 1; }; \
	done

synth:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to the OpenROAD flow directory))
	$(PNR_FLOW) synth

# setup and hold at both corners of the netlist that synth leaves (or NETLIST), with the timing models
# of the run's macros
NETLIST ?= $(FLOW_WORK)/results/asap7/$(UNIT)/$(FLOW_VARIANT)/1_2_yosys.v
STA_RUN = PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SDC=syn/constraint.sdc sta -no_init -exit scripts/sta.tcl

sta:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to the OpenROAD flow directory))
	design=$$($(PNR_FLOW) -s --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: *//p'); \
	  views=$$($(PNR_FLOW) -s --no-print-directory print-BLOCK_VIEWS | sed -n 's/^BLOCK_VIEWS: *//p'); \
	  test -n "$$design" || { echo "error: no module for the run $(UNIT)" >&2; exit 1; }; \
	  NETLIST=$(NETLIST) TOP=$$design BLOCK_VIEWS="$$views" RESET_IDEAL=1 $(STA_RUN)

# The block top of the make synth netlist (or NETLIST) with each unit taken as the abstract of its
# layout in LAYOUT_WORK, so every path between units is timed with the wires inside the units. The
# wires of the block top are not, because the top is not laid out.
UNITS := scp_issue scp_shadow scp_seq scp_vrf scp_alu scp_lsu scp_mac scp_rq scp_perm scp_mask
LAYOUT_WORK ?= $(FLOW_WORK)
UNIT_VIEWS := $(foreach unit,$(UNITS),$(LAYOUT_WORK)/results/asap7/$(unit)/base/$(unit))

sta-block:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to the OpenROAD flow directory))
	missing=$$(for view in $(UNIT_VIEWS); do \
	    for file in $$view.lef $${view}_WC.lib $${view}_BC.lib; do \
	      test -f $$file || { basename $$view; break; }; \
	    done; \
	  done); \
	  test -z "$$missing" || { echo "error: no layout abstract of" $$missing >&2; exit 1; }
	mkdir -p $(BUILD)/sta
	sed -n -E '/^module $(TOP)\(/,/^endmodule/{s/^( *)\\(scp_[a-z]+)\$$$(TOP)\.u_[a-z]+ /\1\2 /;p}' $(NETLIST) \
	  > $(BUILD)/sta/$(TOP).v
	NETLIST=$(BUILD)/sta/$(TOP).v TOP=$(TOP) BLOCK_VIEWS="$(UNIT_VIEWS)" $(STA_RUN)

# one layout at a time, each in its own folder under build/syn, then the figures of every run
pnr:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to the OpenROAD flow directory))
	status=0; \
	  for run in $(PNR_RUNS); do $(MAKE) UNIT=$$run pnr-run || status=1; done; \
	  python3 scripts/pnr_report.py --work $(FLOW_WORK) $(PNR_RUNS) || status=1; \
	  $(if $(PNR_PENDING),echo "error: no layout run yet for $(PNR_PENDING)" >&2; status=1;) \
	  exit $$status

# the abstract (LEF and a timing model per corner) lets a unit top take the run as a macro
pnr-run:
	$(PNR_FLOW)
	$(PNR_FLOW) do-generate_abstract

# gate-level cases of dv/tb/top_tests_netlist.py on the netlist that synth leaves, in Icarus with the
# ASAP7 cell models; both targets share one build
NETLIST_RUN = python3 dv/gate/run_netlist.py --netlist $(NETLIST) \
  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --build $(BUILD)/gate

netlist-test:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to the OpenROAD flow directory))
	$(NETLIST_RUN) --case netlist_smoke

netlist-reset:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to the OpenROAD flow directory))
	$(NETLIST_RUN) --case netlist_reset

mutants:
	scripts/mutants.sh run

clean:
	rm -rf $(BUILD)
