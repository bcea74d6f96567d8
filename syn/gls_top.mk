# GATE-LEVEL TOP-LEVEL TEST
# tb_top runs one top-level test with the units in GLS_TOP_UNITS replaced by
# their synthesis netlists in every instance of both gfl_top. The netlists
# come from make synth-<unit> (make synth-full builds them all) and are
# synthesized here only when missing.
GLS_TOP_UNITS ?= gfl_regs gfl_link_ctrl gfl_spray gfl_replay gfl_fec_enc gfl_align gfl_rs_dec \
	gfl_rx_extract gfl_reseq
GLS_TOP_TEST ?= top_traffic_pam4x8
GLS_TOP_SEED ?= 1
GLS_TOP_BUILD = $(SYN_BUILD)/gls_top
GLS_TOP_TB = $(GLS_TOP_BUILD)/Vtb_top
GLS_TOP_GATES = $(GLS_TOP_BUILD)/gates
# tb_top builds gfl_top at eight lanes, so the lane units are synthesized at eight
GLS_TOP_LANES := 8

# NETLISTS
GLS_TOP_EMPTY :=
GLS_TOP_SPACE := $(GLS_TOP_EMPTY) $(GLS_TOP_EMPTY)
GLS_TOP_COMMA := ,
# Each encoder lane has its own netlist, because LANE_ID is folded into its logic
gls_top_netlist = $(SYN_RESULTS)/$(1)/1_2_yosys.v
GLS_TOP_ENC_NETLISTS = $(call gls_top_netlist,gfl_fec_enc) \
	$(foreach lane,$(SYN_FEC_LANES),$(call gls_top_netlist,gfl_fec_enc_lane$(lane)))
GLS_TOP_NETLISTS = $(foreach unit,$(filter-out gfl_fec_enc,$(GLS_TOP_UNITS)),$(call gls_top_netlist,$(unit))) \
	$(if $(filter gfl_fec_enc,$(GLS_TOP_UNITS)),$(GLS_TOP_ENC_NETLISTS))
GLS_TOP_WRAP_ARGS = $(foreach unit,$(filter-out gfl_fec_enc,$(GLS_TOP_UNITS)),$(unit)=$(call gls_top_netlist,$(unit))) \
	$(if $(filter gfl_fec_enc,$(GLS_TOP_UNITS)),gfl_fec_enc=$(subst $(GLS_TOP_SPACE),$(GLS_TOP_COMMA),$(strip $(GLS_TOP_ENC_NETLISTS))))
GLS_TOP_RTL = $(filter-out $(foreach unit,$(GLS_TOP_UNITS),rtl/$(unit).v rtl/$(unit)_%.v),$(TOP_RTL))

# Checkers bound into a swapped unit have nothing to bind to, and the decoder
# checker also reads state inside its ribm, roots and forney blocks
GLS_TOP_BOUND = $(shell grep -lE '^bind ($(subst $(GLS_TOP_SPACE),|,$(strip $(GLS_TOP_UNITS)))) ' $(TOP_CHECKERS))
GLS_TOP_DROPPED = $(GLS_TOP_BOUND) \
	$(if $(filter gfl_rs_ribm gfl_rs_roots gfl_rs_forney,$(GLS_TOP_UNITS)),dv/checkers/gfl_rs_dec_checker.sv)
GLS_TOP_CHECKERS = $(filter-out $(GLS_TOP_DROPPED),$(TOP_CHECKERS))

# Cell models
# Combinational cells use the platform models as shipped. The flops come from
# syn/models/asap7_flops.v in place of the platform's UDP models, which update
# in the active region and race the RTL flops that sample them.
GLS_TOP_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_TOP_FAMILIES := AO INVBUF OA SIMPLE
GLS_TOP_CELLS = $(foreach family,$(GLS_TOP_FAMILIES),$(wildcard $(GLS_TOP_STDCELL)/asap7sc7p5t_$(family)_RVT_*.v)) \
	syn/models/asap7_flops.v syn/models/fakeram7_256x256.v syn/models/fakeregfile_128x64.v

# Coverage is left out, because line coverage of netlists means nothing.
# Verilated once per instance, the netlists of every unit at eight lanes would
# need several times the memory of the machine, so each is a library.
GLS_TOP_VFLAGS = $(filter-out --coverage-%,$(VFLAGS)) --timescale 1ps/1ps

# A library is compiled at -O0 in GLS_TOP_LIB_GROUPS files, one after the
# other. At -O1 in one file, as --build-jobs 1 gives, the C++ of gfl_rs_ribm
# (26,000 cells) took about 12 minutes, and that file grows with the netlist.
GLS_TOP_LIB_GROUPS ?= 8
GLS_TOP_LIB_VFLAGS = --cc --build -O2 -Wno-fatal --x-initial unique --x-assign unique --timescale 1ps/1ps \
	--output-groups $(GLS_TOP_LIB_GROUPS) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0
GLS_TOP_GATE_NAMES = $(patsubst %,%_gates,$(filter-out gfl_fec_enc,$(GLS_TOP_UNITS))) \
	$(if $(filter gfl_fec_enc,$(GLS_TOP_UNITS)),$(foreach lane,0 $(SYN_FEC_LANES),gfl_fec_enc_lane$(lane)_gates))
GLS_TOP_LIBS = $(patsubst %,$(GLS_TOP_GATES)/%.done,$(GLS_TOP_GATE_NAMES))

.PHONY: gls-top gls-top-check gls-top-units

gls-top-check: synth-check
	@test $(words $(GLS_TOP_CELLS)) -eq $$(($(words $(GLS_TOP_FAMILIES)) + 3)) || \
	  { echo "gls-top: FAILED, missing ASAP7 cell models in $(GLS_TOP_STDCELL)"; exit 1; }
	@test "$(SYN_LANES)" = "$(GLS_TOP_LANES)" || \
	  { echo "gls-top: FAILED, tb_top needs netlists at $(GLS_TOP_LANES) lanes, SYN_LANES is $(SYN_LANES)"; exit 1; }

# The unit list is kept in the build, so that a new list rebuilds the testbench
$(GLS_TOP_BUILD)/units.txt: gls-top-units
	@mkdir -p $(@D)
	@echo "$(GLS_TOP_UNITS)" | cmp -s - $@ || echo "$(GLS_TOP_UNITS)" >$@

$(SYN_RESULTS)/%/1_2_yosys.v:
	@$(MAKE) --no-print-directory synth-$*
	@test -f $@ || { echo "gls-top: FAILED, no netlist $@"; exit 1; }

$(SYN_RESULTS)/gfl_fec_enc_lane%/1_2_yosys.v:
	@$(MAKE) --no-print-directory synth-gfl_fec_enc-lane$*
	@test -f $@ || { echo "gls-top: FAILED, no netlist $@"; exit 1; }

# Each unit keeps its name and ports in a wrapper around its gates
$(GLS_TOP_GATES)/gate_wrappers.v: $(GLS_TOP_BUILD)/units.txt $(GLS_TOP_NETLISTS) syn/gls/gate_wrappers.py | gls-top-check
	@mkdir -p $(@D)
	@$(PYTHON) syn/gls/gate_wrappers.py wrap --lanes $(GLS_TOP_LANES) --out $@ $(GLS_TOP_WRAP_ARGS)

# Each netlist is renamed and verilated once into a library of its own,
# without timing, and every instance of its unit calls that library
define gls_top_library
$(GLS_TOP_GATES)/$(1).done: $(2) syn/gls/gate_wrappers.py $(GLS_TOP_CELLS) | gls-top-check
	@mkdir -p $(GLS_TOP_GATES)
	@echo "gls-top: verilating $(1)"
	@$(PYTHON) syn/gls/gate_wrappers.py rename --name $(1) --out $(GLS_TOP_GATES)/$(1).v $(2)
	@rm -rf $(GLS_TOP_GATES)/$(1)
	@$(VERILATOR) $(GLS_TOP_LIB_VFLAGS) --lib-create $(1) --top-module $(1) --build-jobs $(TOP_BUILD_JOBS) \
	  -Mdir $(GLS_TOP_GATES)/$(1) $(GLS_TOP_GATES)/$(1).v $(GLS_TOP_CELLS) >$(GLS_TOP_GATES)/$(1).log 2>&1 || \
	  { tail -n 20 $(GLS_TOP_GATES)/$(1).log; echo "gls-top: FAILED to verilate $(1)"; exit 1; }
	@touch $$@
endef
$(foreach unit,$(filter-out gfl_fec_enc,$(SYN_ALL_UNITS)),$(eval $(call gls_top_library,$(unit)_gates,$(call gls_top_netlist,$(unit)))))
$(eval $(call gls_top_library,gfl_fec_enc_lane0_gates,$(call gls_top_netlist,gfl_fec_enc)))
$(foreach lane,$(SYN_FEC_LANES),$(eval $(call gls_top_library,gfl_fec_enc_lane$(lane)_gates,$(call gls_top_netlist,gfl_fec_enc_lane$(lane)))))

# Verilator exits before the C++ is compiled, as in the build of make test
$(GLS_TOP_TB): $(GLS_TOP_GATES)/gate_wrappers.v $(GLS_TOP_LIBS) $(TOP_REF_SOURCES) $(TOP_TB_SOURCES) \
	  $(wildcard dv/tb/*.svh) $(TOP_CHECKERS) $(TOP_RTL) $(wildcard rtl/include/*.vh) | gls-top-check
	@mkdir -p $(GLS_TOP_BUILD)
	$(VERILATOR) $(filter-out --binary,$(GLS_TOP_VFLAGS)) --main --exe --output-groups $(TOP_BUILD_GROUPS) \
	  -Mdir $(GLS_TOP_BUILD) --top-module tb_top +incdir+dv/tb $(GLS_TOP_RTL) \
	  $(GLS_TOP_GATES)/gate_wrappers.v \
	  $(foreach gates,$(GLS_TOP_GATE_NAMES),$(GLS_TOP_GATES)/$(gates)/$(gates).sv $(GLS_TOP_GATES)/$(gates)/lib$(gates).a) \
	  $(TOP_REF_SOURCES) $(GLS_TOP_CHECKERS) $(TOP_TB_SOURCES) -LDFLAGS -lz
	$(MAKE) --no-print-directory -C $(GLS_TOP_BUILD) -f Vtb_top.mk -j$(TOP_BUILD_JOBS) $(VMAKEFLAGS) Vtb_top

gls-top: $(GLS_TOP_TB)
	@rm -f $(GLS_TOP_BUILD)/results/gls_$(GLS_TOP_TEST)
	@BUILD=$(GLS_TOP_BUILD) scripts/run_one.sh gls_$(GLS_TOP_TEST) $(GLS_TOP_TB) $(VRUN) \
	  +test=$(GLS_TOP_TEST) +seed=$(GLS_TOP_SEED)
	@grep -qx PASS $(GLS_TOP_BUILD)/results/gls_$(GLS_TOP_TEST) || \
	  { echo "gls-top: gls_$(GLS_TOP_TEST) FAILED"; exit 1; }
