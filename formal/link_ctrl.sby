[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top gfl_link_ctrl_formal gfl_link_ctrl.v gfl_link_ctrl_formal.sv
prep -top gfl_link_ctrl_formal

[files]
gfl_defs.vh $FORMAL_DEFS/small/gfl_defs.vh
rtl/gfl_link_ctrl.v
formal/gfl_link_ctrl_formal.sv
