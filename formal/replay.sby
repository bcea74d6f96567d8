[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top gfl_replay_formal gfl_ram_1rw.v gfl_replay_nak_open.v gfl_replay_ctrl.v gfl_replay_bank.v gfl_replay_output.v gfl_replay.v gfl_replay_formal.sv
prep -top gfl_replay_formal

[files]
gfl_defs.vh $FORMAL_DEFS/replay_narrow/gfl_defs.vh
rtl/gfl_ram_1rw.v
formal/gfl_replay_nak_open.v
rtl/gfl_replay_ctrl.v
rtl/gfl_replay_bank.v
rtl/gfl_replay_output.v
rtl/gfl_replay.v
formal/gfl_replay_formal.sv
