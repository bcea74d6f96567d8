# SYNTHESIS AND TIMING
# Each unit is synthesized on its own top from syn/config.mk and
# syn/constraint.sdc. gfl_top is linked from its unit netlists (synth-full).
# FLOW_HOME is the flow directory of an OpenROAD-flow-scripts install
SYN_BUILD = $(abspath $(BUILD))/syn
# The longest runs come first, so that they start first
SYN_UNITS ?= gfl_rx_extract gfl_spray gfl_rs_dec gfl_replay gfl_fec_enc gfl_reseq \
	gfl_regs gfl_align gfl_link_ctrl
# The decoder's sub-blocks can be synthesized and laid out on their own
SYN_SUB_UNITS := gfl_rs_syndrome gfl_rs_ribm gfl_rs_roots gfl_rs_forney \
	gfl_spray_ingress gfl_spray_intake gfl_spray_newbuf gfl_spray_dispatch gfl_spray_lane gfl_spray_ctrl \
	gfl_rx_lane gfl_rx_merge gfl_rx_check gfl_rx_loss gfl_rx_nak gfl_rx_thermo gfl_rx_health \
	gfl_replay_nak gfl_replay_ctrl gfl_replay_bank gfl_replay_output \
	gfl_reseq_bank gfl_reseq_window gfl_reseq_release gfl_reseq_slice
SYN_ALL_UNITS := $(sort $(SYN_UNITS) $(SYN_SUB_UNITS))
SYN_JOBS ?= 2
SYN_CORES ?= 2
SYN_LANES ?= 8

# A search from a list of start pins did not finish in 20 minutes on these two
# 35,000-flop units, so they are timed without the register to register and
# port to port searches of syn/sta.tcl
SYN_STA_UNFILTERED := gfl_spray gfl_rx_extract

# Yosys's abc hangs when TERM is unset or dumb and TMPDIR is long
SYN_ORFS = env TMPDIR=/tmp TERM=xterm $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD)/orfs \
	NUM_CORES=$(SYN_CORES) SYN_NUM_LANES=$(SYN_LANES)

.PHONY: synth synth-check gls gls-rams $(addprefix synth-,$(SYN_ALL_UNITS))

synth-check:
	@test -f "$(FLOW_HOME)/platforms/asap7/config.mk" || \
	  { echo "synth: FAILED, FLOW_HOME does not point at the OpenROAD flow"; exit 1; }

synth: synth-check
	@mkdir -p $(SYN_BUILD)
	-@$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix synth-,$(SYN_UNITS))
	@$(PYTHON) syn/report.py --dir $(SYN_BUILD) --lanes $(SYN_LANES) $(SYN_UNITS)

# FULL-SIZE BLOCK
# gfl_top at SYN_LANES is linked from unit netlists, because one flat run of
# about 1.6 M cells does not fit in memory. Every unit is synthesized once per
# parameter set (each encoder lane has its own LANE_ID), gfl_top is
# synthesized with its units as black boxes, and the linked netlist is loaded
# and timed as one design with the same SDC and syn/sta.tcl.
SYN_FULL_BOXES := gfl_regs gfl_link_ctrl gfl_spray gfl_replay gfl_fec_enc gfl_align \
	gfl_rs_dec gfl_rx_extract gfl_reseq
SYN_FULL_UNITS := $(filter-out gfl_fec_enc,$(SYN_FULL_BOXES))
SYN_FEC_LANES := $(shell seq 1 $$(($(SYN_LANES) - 1)))
SYN_RESULTS = $(SYN_BUILD)/orfs/results/asap7/gfl
SYN_FULL_NETLISTS = $(foreach u,$(SYN_FULL_UNITS),$(u)=$(SYN_RESULTS)/$(u)/1_2_yosys.v) \
	gfl_fec_enc_lane0=$(SYN_RESULTS)/gfl_fec_enc/1_2_yosys.v \
	$(foreach l,$(SYN_FEC_LANES),gfl_fec_enc_lane$(l)=$(SYN_RESULTS)/gfl_fec_enc_lane$(l)/1_2_yosys.v)

.PHONY: synth-full synth-full-link synth-gfl_top-shell $(addprefix synth-gfl_fec_enc-lane,$(SYN_FEC_LANES))

# The longest unit runs are listed first, so that they start first
synth-full: synth-check
	@mkdir -p $(SYN_BUILD)
	@$(MAKE) --no-print-directory -k -j$(SYN_JOBS) \
	  $(addprefix synth-,$(filter $(SYN_FULL_BOXES),$(SYN_UNITS))) \
	  $(addprefix synth-gfl_fec_enc-lane,$(SYN_FEC_LANES)) synth-gfl_top-shell
	@$(PYTHON) syn/report.py --dir $(SYN_BUILD) --lanes $(SYN_LANES) --out report_units.txt \
	  $(filter $(SYN_FULL_BOXES),$(SYN_UNITS))
	@$(MAKE) --no-print-directory synth-full-link

# Synthesis only, the paths are timed in the linked design
$(addprefix synth-gfl_fec_enc-lane,$(SYN_FEC_LANES)): synth-gfl_fec_enc-lane%: synth-check
	@mkdir -p $(SYN_BUILD)/full
	@echo "synth: gfl_fec_enc lane $* started"
	@$(SYN_ORFS) SYN_UNIT=gfl_fec_enc SYN_LANE_ID=$* FLOW_VARIANT=gfl_fec_enc_lane$* \
	  clean_synth >$(SYN_BUILD)/full/fec_enc_lane$*.log 2>&1
	@$(SYN_ORFS) SYN_UNIT=gfl_fec_enc SYN_LANE_ID=$* FLOW_VARIANT=gfl_fec_enc_lane$* \
	  $(SYN_RESULTS)/gfl_fec_enc_lane$*/1_2_yosys.v >>$(SYN_BUILD)/full/fec_enc_lane$*.log 2>&1 || \
	  { echo "synth: gfl_fec_enc lane $* FAILED, see $(SYN_BUILD)/full/fec_enc_lane$*.log"; exit 1; }
	@echo "synth: gfl_fec_enc lane $* done"

synth-gfl_top-shell: synth-check
	@mkdir -p $(SYN_BUILD)/full
	@$(SYN_ORFS) SYN_UNIT=gfl_top FLOW_VARIANT=gfl_top_shell clean_synth \
	  >$(SYN_BUILD)/full/shell.log 2>&1
	@$(SYN_ORFS) SYN_UNIT=gfl_top FLOW_VARIANT=gfl_top_shell "SYN_BLACKBOXES=$(SYN_FULL_BOXES)" \
	  $(SYN_RESULTS)/gfl_top_shell/1_2_yosys.v >>$(SYN_BUILD)/full/shell.log 2>&1 || \
	  { echo "synth: gfl_top with black-boxed units FAILED, see $(SYN_BUILD)/full/shell.log"; exit 1; }
	@echo "synth: gfl_top with black-boxed units done"

# Links and times what the runs above left, so it can follow make synth. Only
# the slow corner is loaded, which halves the timing data of 1.6 M cells, and
# syn/sta.tcl skips its register to register and port to port searches.
SYN_FULL_ORFS = $(SYN_ORFS) SYN_UNIT=gfl_top FLOW_VARIANT=gfl_top_full CORNERS=WC \
	SYN_STA_FILTERED=0

synth-full-link: synth-check
	@mkdir -p $(SYN_BUILD)/full/gfl_top
	@rm -f $(SYN_BUILD)/full/gfl_top/summary.txt $(SYN_BUILD)/full/gfl_top/timing.rpt
	@$(PYTHON) syn/link_full.py --shell $(SYN_RESULTS)/gfl_top_shell/1_2_yosys.v \
	  --lanes $(SYN_LANES) --out $(SYN_BUILD)/full/gfl_top_full.v $(SYN_FULL_NETLISTS)
	@$(SYN_FULL_ORFS) clean_synth >$(SYN_BUILD)/full/link.log 2>&1
	@start=$$(date +%s); \
	if ! $(SYN_FULL_ORFS) SYN_NETLIST=$(SYN_BUILD)/full/gfl_top_full.v synth >>$(SYN_BUILD)/full/link.log 2>&1; then \
	  echo "synth: linked gfl_top FAILED to load, see $(SYN_BUILD)/full/link.log"; \
	  grep -E "ERROR|Error|error:" $(SYN_BUILD)/full/link.log | head -n 20; \
	  exit 1; \
	fi; \
	if ! $(SYN_FULL_ORFS) SYN_REPORT_DIR=$(SYN_BUILD)/full/gfl_top RUN_LOG_NAME_STEM=sta \
	    RUN_SCRIPT=$(abspath syn/sta.tcl) run >$(SYN_BUILD)/full/sta.log 2>&1; then \
	  echo "synth: linked gfl_top FAILED in timing, see $(SYN_BUILD)/full/sta.log"; \
	  grep -E "Error|ERROR" $(SYN_BUILD)/full/sta.log | head -n 20; \
	  exit 1; \
	fi; \
	echo "synth: linked gfl_top done ($$(($$(date +%s) - start)) s)"
	@$(PYTHON) syn/report.py --dir $(SYN_BUILD)/full --lanes $(SYN_LANES) --out report_full.txt gfl_top

# One unit: the flow's synthesis step, then OpenSTA on its netlist
$(addprefix synth-,$(SYN_ALL_UNITS)): synth-%: synth-check
	@mkdir -p $(SYN_BUILD)/$*
	@rm -f $(SYN_BUILD)/$*/summary.txt $(SYN_BUILD)/$*/timing.rpt
	@echo "synth: $* started"
	@$(SYN_ORFS) SYN_UNIT=$* clean_synth >$(SYN_BUILD)/$*/synth.log 2>&1
	@start=$$(date +%s); \
	if ! $(SYN_ORFS) SYN_UNIT=$* synth >>$(SYN_BUILD)/$*/synth.log 2>&1; then \
	  echo "synth: $* FAILED in synthesis, see $(SYN_BUILD)/$*/synth.log"; \
	  grep -E "ERROR|Error|error:" $(SYN_BUILD)/$*/synth.log | head -n 20; \
	  exit 1; \
	fi; \
	if ! $(SYN_ORFS) SYN_UNIT=$* SYN_REPORT_DIR=$(SYN_BUILD)/$* RUN_LOG_NAME_STEM=sta \
	    $(if $(filter $*,$(SYN_STA_UNFILTERED)),SYN_STA_FILTERED=0) RUN_SCRIPT=$(abspath syn/sta.tcl) run >$(SYN_BUILD)/$*/sta.log 2>&1; then \
	  echo "synth: $* FAILED in timing, see $(SYN_BUILD)/$*/sta.log"; \
	  grep -E "Error|ERROR" $(SYN_BUILD)/$*/sta.log | head -n 20; \
	  exit 1; \
	fi; \
	echo "synth: $* done ($$(($$(date +%s) - start)) s)"

# GATE-LEVEL CHECK
# The unit checks are in syn/pnr.mk. Results are kept apart from build/results,
# which make test clears.
GLS_BUILD = $(SYN_BUILD)/gls
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MODELS := syn/models/fakeram7_256x256.v syn/models/fakeregfile_128x64.v

# The macro wrappers and models must behave as the behavioural wrappers do
gls-rams:
	@mkdir -p $(GLS_BUILD)
	@rm -f $(GLS_BUILD)/results/gls_rams_rtl $(GLS_BUILD)/results/gls_rams_macro
	@iverilog -g2012 -s tb_gls_rams -o $(GLS_BUILD)/rams_rtl.vvp syn/gls/tb_gls_rams.v \
	  rtl/gfl_ram_1rw.v rtl/gfl_ram_1r1w.v
	@iverilog -g2012 -s tb_gls_rams -o $(GLS_BUILD)/rams_macro.vvp syn/gls/tb_gls_rams.v \
	  syn/gfl_ram_1rw_macro.v syn/gfl_ram_1r1w_macro.v $(GLS_MODELS)
	@BUILD=$(GLS_BUILD) scripts/run_one.sh gls_rams_rtl vvp -n $(GLS_BUILD)/rams_rtl.vvp +seed=1
	@BUILD=$(GLS_BUILD) scripts/run_one.sh gls_rams_macro vvp -n $(GLS_BUILD)/rams_macro.vvp +seed=1

# Every check runs, and only the result files of this run decide
gls:
	@rm -f $(addprefix $(GLS_BUILD)/results/,gls_rams_rtl gls_rams_macro $(GLS_NAMES))
	-@$(MAKE) --no-print-directory gls-rams
	-@for unit in $(GLS_UNITS); do $(MAKE) --no-print-directory gls-$$unit; done
	@failed=0; \
	for name in gls_rams_rtl gls_rams_macro $(GLS_NAMES); do \
	  if grep -qx PASS $(GLS_BUILD)/results/$$name 2>/dev/null; then \
	    echo "gls: $$name passed"; \
	  else \
	    echo "gls: $$name FAILED"; failed=1; \
	  fi; \
	done; \
	exit $$failed
