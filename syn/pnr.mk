# LAYOUT
# Each unit in PNR_UNITS goes through the flow to detailed routing, then
# syn/pnr_sta.tcl extracts the routes and times both corners. Units run one
# after another because a layout run holds several GB.
PNR_BUILD = $(abspath $(BUILD))/pnr
PNR_UNITS ?= gfl_link_ctrl gfl_align gfl_regs gfl_rs_syndrome gfl_rs_ribm gfl_rs_roots \
	gfl_rx_lane gfl_rx_health gfl_reseq_release  # units with a completed layout run
PNR_CORES ?= 2

PNR_ORFS = env TMPDIR=/tmp TERM=xterm $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_BUILD)/orfs \
	NUM_CORES=$(PNR_CORES) SYN_NUM_LANES=$(SYN_LANES)

.PHONY: pnr $(addprefix pnr-,$(filter-out gfl_top,$(SYN_ALL_UNITS)))

pnr: synth-check
	@mkdir -p $(PNR_BUILD)
	-@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit; done
	@$(PYTHON) syn/pnr_report.py --dir $(PNR_BUILD) $(PNR_UNITS)

# One unit from a clean start: synthesis to detailed routing, then timing
$(addprefix pnr-,$(filter-out gfl_top,$(SYN_ALL_UNITS))): pnr-%: synth-check
	@mkdir -p $(PNR_BUILD)/$*
	@rm -f $(PNR_BUILD)/$*/summary.txt $(PNR_BUILD)/$*/timing.rpt $(PNR_BUILD)/$*/$*.v
	@echo "pnr: $* started"
	@$(PNR_ORFS) SYN_UNIT=$* clean_all >$(PNR_BUILD)/$*/flow.log 2>&1
	@start=$$(date +%s); \
	if ! $(PNR_ORFS) SYN_UNIT=$* route >>$(PNR_BUILD)/$*/flow.log 2>&1; then \
	  echo "pnr: $* FAILED in the flow, see $(PNR_BUILD)/$*/flow.log"; \
	  grep -E "ERROR|Error|error:" $(PNR_BUILD)/$*/flow.log | head -n 20; \
	  exit 1; \
	fi; \
	if ! $(PNR_ORFS) SYN_UNIT=$* PNR_REPORT_DIR=$(PNR_BUILD)/$* RUN_LOG_NAME_STEM=pnr_sta \
	    RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) run >$(PNR_BUILD)/$*/sta.log 2>&1; then \
	  echo "pnr: $* FAILED in timing, see $(PNR_BUILD)/$*/sta.log"; \
	  grep -E "Error|ERROR" $(PNR_BUILD)/$*/sta.log | head -n 20; \
	  exit 1; \
	fi; \
	echo "pnr: $* done ($$(($$(date +%s) - start)) s)"

# GATE-LEVEL CHECK OF UNITS
# Each unit runs its reset testbench in Icarus from unknown values, first on
# the RTL to check the testbench. The two runs must end on the same PASS line,
# whose counts and output signature show that the netlist ran as the RTL did. A unit in PNR_UNITS is checked on its routed
# netlist, and a missing one fails the check rather than starting a layout run.
# A unit in GLS_SYNTH_UNITS is checked on the netlist of its own synthesis run,
# which comes first.
# A routed unit without a testbench under syn/gls cannot be checked, so make gls
# names it first (gls-missing).
GLS_SYNTH_UNITS :=
GLS_TB_UNITS := $(filter-out gfl_rams,$(patsubst syn/gls/tb_gls_%.v,gfl_%,$(wildcard syn/gls/tb_gls_*.v)))
GLS_UNITS := $(filter $(GLS_TB_UNITS),$(filter-out $(GLS_SYNTH_UNITS),$(PNR_UNITS))) $(GLS_SYNTH_UNITS)
GLS_MISSING_UNITS := $(filter-out $(GLS_TB_UNITS),$(PNR_UNITS))
GLS_NAMES := $(foreach unit,$(GLS_UNITS),gls_$(unit:gfl_%=%)_rtl gls_$(unit:gfl_%=%)_netlist)

.PHONY: gls-missing
gls: gls-missing
gls-missing:
	@for unit in $(GLS_MISSING_UNITS); do echo "gls: $$unit is routed but has no testbench"; done

gls_netlist = $(if $(filter $(1),$(GLS_SYNTH_UNITS)),$(SYN_RESULTS)/$(1)/1_2_yosys.v,$(PNR_BUILD)/$(1)/$(1).v)
gls_source = $(if $(filter $(1),$(GLS_SYNTH_UNITS)),make synth-$(1),make pnr-$(1))

.PHONY: $(addprefix gls-,$(GLS_TB_UNITS))

$(addprefix gls-,$(GLS_SYNTH_UNITS)): gls-%: synth-%

$(addprefix gls-,$(GLS_TB_UNITS)): gls-gfl_%:
	@mkdir -p $(GLS_BUILD)
	@rm -f $(GLS_BUILD)/results/gls_$*_rtl $(GLS_BUILD)/results/gls_$*_netlist
	@test -f $(call gls_netlist,gfl_$*) || \
	  { echo "gls: gls_$*_netlist FAILED, no netlist, run $(call gls_source,gfl_$*) first"; exit 1; }
	@iverilog -g2012 -Irtl/include -y rtl -s tb_gls_$* -o $(GLS_BUILD)/$*_rtl.vvp \
	  syn/gls/tb_gls_$*.v rtl/gfl_$*.v
	@iverilog -g2012 -Irtl/include -s tb_gls_$* -o $(GLS_BUILD)/$*_netlist.vvp \
	  syn/gls/tb_gls_$*.v $(call gls_netlist,gfl_$*) $(GLS_CELLS) $(GLS_MODELS) \
	  >$(GLS_BUILD)/$*_compile.log 2>&1 || { cat $(GLS_BUILD)/$*_compile.log; exit 1; }
	@BUILD=$(GLS_BUILD) scripts/run_one.sh gls_$*_rtl vvp -n $(GLS_BUILD)/$*_rtl.vvp +seed=1
	@BUILD=$(GLS_BUILD) scripts/run_one.sh gls_$*_netlist vvp -n $(GLS_BUILD)/$*_netlist.vvp +seed=1
	@for name in gls_$*_rtl gls_$*_netlist; do \
	  grep -qx PASS $(GLS_BUILD)/results/$$name || { echo "gls: $$name FAILED"; exit 1; }; \
	done
	@grep "^TEST PASSED" $(GLS_BUILD)/logs/gls_$*_rtl.log >$(GLS_BUILD)/$*_rtl.pass
	@grep "^TEST PASSED" $(GLS_BUILD)/logs/gls_$*_netlist.log >$(GLS_BUILD)/$*_netlist.pass
	@cmp -s $(GLS_BUILD)/$*_rtl.pass $(GLS_BUILD)/$*_netlist.pass || \
	  { echo "gls: gls_$* FAILED, the netlist run ends differently from the RTL run"; \
	    cat $(GLS_BUILD)/$*_rtl.pass $(GLS_BUILD)/$*_netlist.pass; exit 1; }
