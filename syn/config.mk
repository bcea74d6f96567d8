# OpenROAD flow design config, one unit or gfl_top per run (SYN_UNIT)

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_UNIT ?= gfl_top
SYN_NUM_LANES ?= 8

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_UNIT)
export DESIGN_NICKNAME = gfl
export FLOW_VARIANT ?= $(SYN_UNIT)

# SOURCES
# Every RTL file is read, so units land without a file list change. The two
# RAM wrappers are replaced by their macro versions under syn/.
SYN_RAM_BEHAVIOURAL := $(SYN_ROOT)/rtl/gfl_ram_1rw.v $(SYN_ROOT)/rtl/gfl_ram_1r1w.v
export VERILOG_FILES = $(filter-out $(SYN_RAM_BEHAVIOURAL),$(sort $(wildcard $(SYN_ROOT)/rtl/gfl_*.v))) \
	$(SYN_ROOT)/syn/gfl_ram_1rw_macro.v \
	$(SYN_ROOT)/syn/gfl_ram_1r1w_macro.v
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl/include
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc

SYN_LANE_UNITS := gfl_top gfl_regs gfl_spray gfl_rx_extract \
	gfl_spray_dispatch gfl_spray_ctrl gfl_rx_merge gfl_rx_loss gfl_rx_health
ifneq ($(filter $(SYN_UNIT),$(SYN_LANE_UNITS)),)
  export VERILOG_TOP_PARAMS = NUM_LANES $(SYN_NUM_LANES)
endif
ifneq ($(SYN_LANE_ID),)
  export VERILOG_TOP_PARAMS = LANE_ID $(SYN_LANE_ID)
endif

# FULL-SIZE BLOCK
# synth-full synthesizes gfl_top with its units as black boxes (SYN_BLACKBOXES)
# and then loads the linked netlist of top and units (SYN_NETLIST) in place of
# a synthesis run.
ifneq ($(SYN_BLACKBOXES),)
  export SYNTH_BLACKBOXES = $(SYN_BLACKBOXES)
endif
ifneq ($(SYN_NETLIST),)
  export SYNTH_NETLIST_FILES = $(SYN_NETLIST)
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Two shallow arrays are flops by design and no macro has their shape: the
# sprayer's ingress buffer (8 flits, two writes and four reads a cycle) and the
# extractor's lane queues (2 flits each). Arrays up to 8192 bits are let through
# as flops. The RAMs proper sit behind the macro wrappers, so a wrapper that
# fails to map is still refused.
export SYNTH_MEMORY_MAX_BITS = 8192

# MACROS
SYN_MACROS := fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# Cells are padded by two sites a side in global placement and one in detailed
# placement, and the core is sized for 30% utilization. At 40% and unpadded,
# gfl_align (mux-dense, about 12 pins per um2) had no global routing overflow
# but left thousands of M2 end-of-line and spacing violations in detailed
# routing, because abutted ASAP7 cells leave too few M2 tracks for pin access.
# Padded, it routes clean in five passes (3,647 violations after the first),
# where before the second pass still had 2,829 at 70%.
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.55
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1

# DENSE PIN UNITS
# gfl_regs has 527 ports on a 12,000-cell core. Left to the pin placer, they
# bunch next to the logic they reach, and the M4 and M5 pin stubs then crowd
# the edge rows, where M2 and M3 are also needed to reach the cells. We spread the pins to
# six tracks, keep 2 um between core and die for the pin escapes and reserve
# more of M2 and M3 in global routing (syn/fastroute.tcl), so the detailed
# router keeps those layers for pin access. gfl_fec_enc shares the M2
# end-of-line problem and gets the same settings.
SYN_DENSE_PIN_UNITS := gfl_regs gfl_fec_enc
ifneq ($(filter $(SYN_UNIT),$(SYN_DENSE_PIN_UNITS)),)
  export PLACE_PINS_ARGS = -min_distance 6 -min_distance_in_tracks
  export CORE_MARGIN = 2
  export FASTROUTE_TCL = $(SYN_ROOT)/syn/fastroute.tcl
endif

# WIDE-PORT SUB-BLOCKS
# The data path sub-blocks pass whole flits across their ports, up to 10,290
# port bits (gfl_rx_merge). A die sized for 30% utilization
# has room on M4 and M5, two tracks apart, for about half of them. Their pins
# are placed on M4 to M7, and where even that is too few the die side is set
# from the port count, at 0.02 um per port bit, which leaves 40% of the pin
# positions free. The core then sits well below 30% utilization.
SYN_WIDE_PORT_UNITS := gfl_spray_intake gfl_spray_dispatch gfl_spray_ctrl gfl_spray_lane \
	gfl_rx_merge gfl_rx_check gfl_rx_loss gfl_rx_nak gfl_reseq_slice gfl_replay_output
SYN_DIE_SIDE_gfl_spray_dispatch := 128
SYN_DIE_SIDE_gfl_spray_ctrl := 96
SYN_DIE_SIDE_gfl_spray_lane := 144
SYN_DIE_SIDE_gfl_rx_merge := 208
ifneq ($(filter $(SYN_UNIT),$(SYN_WIDE_PORT_UNITS)),)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif
ifneq ($(SYN_DIE_SIDE_$(SYN_UNIT)),)
  SYN_DIE_SIDE := $(SYN_DIE_SIDE_$(SYN_UNIT))
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 $(SYN_DIE_SIDE) $(SYN_DIE_SIDE)
  export CORE_AREA = 2 2 $(shell expr $(SYN_DIE_SIDE) - 2) $(shell expr $(SYN_DIE_SIDE) - 2)
endif

# TIMING REPAIR
# Input delays count from the unit's earliest flop once the clock tree is
# built, so syn/post_cts.tcl sets them then and runs the repair that the flow
# would run at that point.
export POST_CTS_TCL = $(SYN_ROOT)/syn/post_cts.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# Hold is repaired with a 20 ps margin, because the repair works on estimated
# parasitics and the final check on parasitics extracted from the routes.
export HOLD_SLACK_MARGIN ?= 20
