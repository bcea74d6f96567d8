[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top gfl_spray_lane_formal gfl_spray_lane.v gfl_spray_lane_formal.sv
prep -top gfl_spray_lane_formal

[files]
rtl/include/gfl_defs.vh
rtl/include/gfl_crc_tables.vh
rtl/gfl_spray_lane.v
formal/gfl_spray_lane_formal.sv
