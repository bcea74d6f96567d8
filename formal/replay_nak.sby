[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top gfl_replay_nak_formal gfl_replay_nak.v gfl_replay_nak_formal.sv
prep -top gfl_replay_nak_formal

[files]
gfl_defs.vh $FORMAL_DEFS/nak_scan/gfl_defs.vh
rtl/gfl_replay_nak.v
formal/gfl_replay_nak_formal.sv
